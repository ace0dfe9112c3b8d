chd_fe_pkg.sv
chd_fe_sum_tree.sv
chd_fe_lane.sv
chd_fe_gsop.sv
chd_fe.sv
