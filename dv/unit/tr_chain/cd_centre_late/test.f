-F ../../../../rtl/chd_common.f
-F ../../../../rtl/chd_fe.f
-F ../../../../rtl/chd_cdc.f
-F ../../../../rtl/chd_tr.f
../../../bind/chd_tr_chk.sv
../tb.sv
