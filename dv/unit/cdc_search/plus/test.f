-F ../../../../rtl/chd_common.f
-F ../../../../rtl/chd_cdc.f
../../../bind/chd_cdc_chk.sv
../tb.sv
