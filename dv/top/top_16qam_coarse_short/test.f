-F ../common/files.f
../top_qpsk_early_cma/tb.sv
