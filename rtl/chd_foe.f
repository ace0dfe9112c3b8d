chd_foe_coarse.sv
chd_foe_loop.sv
chd_foe_phase.sv
chd_foe_nco.sv
chd_foe.sv
