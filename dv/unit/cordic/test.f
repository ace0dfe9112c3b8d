-F ../../../rtl/chd_common.f
tb.sv
