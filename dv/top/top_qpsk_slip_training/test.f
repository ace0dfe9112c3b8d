-F ../common/files.f
../common/chd_slip_log.sv
tb.sv
