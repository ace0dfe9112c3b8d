-F ../../../rtl/chd_common.f
-F ../../macros/macros.f
-F ../../../rtl/chd_cpr.f
../../bind/chd_cpr_chk.sv
../cpr/tb.sv
