-F ../common/files.f
chd_checker_probe.sv
tb.sv
