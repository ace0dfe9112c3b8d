-F ../../../rtl/chd_common.f
-F ../../macros/macros.f
-F ../../../rtl/chd_mimo.f
tb.sv
