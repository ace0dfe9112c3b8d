-F ../../../rtl/chd_common.f
-F ../../macros/macros.f
-F ../../../rtl/chd_foe.f
-F ../../../rtl/chd_cpr.f
../../bind/chd_foe_chk.sv
../../bind/chd_cpr_chk.sv
../cpr_loop/tb.sv
