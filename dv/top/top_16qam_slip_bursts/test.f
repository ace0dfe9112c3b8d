-F ../common/files.f
../common/chd_carrier_log.sv
tb.sv
