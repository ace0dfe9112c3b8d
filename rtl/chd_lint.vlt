`verilator_config

// Shared constants: each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*/chd_pkg.sv"
