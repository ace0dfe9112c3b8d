chd_pkg.sv
chd_reset_sync.sv
chd_cfg_commit.sv
chd_ram_sp.sv
chd_ram_2p.sv
chd_delay_line.sv
chd_cordic.sv
chd_sum_tree.sv
