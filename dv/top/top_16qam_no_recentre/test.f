-F ../common/files.f
../top_16qam_fixed_cd/tb.sv
