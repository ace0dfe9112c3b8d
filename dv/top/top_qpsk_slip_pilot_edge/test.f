-F ../common/files.f
../common/chd_slip_log.sv
../top_qpsk_slip_training/tb.sv
