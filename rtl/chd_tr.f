chd_tr_mul.sv
chd_tr_tree.sv
chd_tr_pair.sv
chd_tr_detect.sv
chd_tr_rotation.sv
chd_tr_loop.sv
chd_tr_gearbox.sv
chd_tr.sv
