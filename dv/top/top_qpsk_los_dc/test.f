-F ../common/files.f
../top_los/tb.sv
