chd_cpr_delay.sv
chd_cpr_window.sv
chd_cpr_unwrap.sv
chd_cpr_pol.sv
chd_cpr.sv
