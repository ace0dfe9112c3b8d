-F ../../../rtl/chd_common.f
-F ../../macros/macros.f
-F ../../../rtl/chd_mimo.f
../../bind/chd_mimo_chk.sv
../mimo_common/mimo_tb.sv
