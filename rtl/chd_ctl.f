chd_ctl_reg_pkg.sv
chd_ctl_pkg.sv
chd_ctl_axil.sv
chd_ctl_regfile.sv
chd_ctl_commit.sv
chd_ctl_seq.sv
chd_ctl_irq.sv
chd_ctl.sv
