`verilator_config

// Shared constants: each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*/chd_pkg.sv"

// The synchronizer's last stage is the block's asynchronous reset by design
lint_off -rule SYNCASYNCNET -file "*/chd_reset_sync.sv"
