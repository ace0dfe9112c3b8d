-F ../common/files.f
tb.sv
