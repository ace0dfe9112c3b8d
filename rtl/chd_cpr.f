chd_cpr_delay.sv
chd_cpr_window.sv
chd_cpr_unwrap.sv
chd_cpr_bps_pkg.sv
chd_cpr_argmax.sv
chd_cpr_bps_score.sv
chd_cpr_bps_coarse.sv
chd_cpr_bps_fine.sv
chd_cpr_bps.sv
chd_cpr_pol.sv
chd_cpr.sv
