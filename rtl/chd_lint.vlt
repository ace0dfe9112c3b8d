`verilator_config

// Shared constants: each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*/chd_pkg.sv"

// The synchronizer's last stage is the block's asynchronous reset by design
lint_off -rule SYNCASYNCNET -file "*/chd_reset_sync.sv"

// The equalizer's compressor class lives in its package, so that every tree shares it
lint_off -rule DECLFILENAME -file "*/chd_mimo_pkg.sv" -match "*CLASS name: 'csa'"
