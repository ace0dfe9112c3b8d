-F ../common/files.f
../top_16qam_threshold_recentre/tb.sv
