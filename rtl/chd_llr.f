chd_llr_divider.sv
chd_llr_noise.sv
chd_llr_slice.sv
chd_llr.sv
