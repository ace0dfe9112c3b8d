-F ../common/files.f
../top_16qam_sop_rotation/tb.sv
