-F ../common/files.f
../top_fe_silence/tb.sv
