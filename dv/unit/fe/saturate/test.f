-F ../../../../rtl/chd_common.f
-F ../../../../rtl/chd_fe.f
../../../bind/chd_fe_chk.sv
../tb.sv
