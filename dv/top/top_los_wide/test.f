-F ../common/files.f
../top_los_flip/tb.sv
