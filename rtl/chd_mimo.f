chd_mimo_pkg.sv
chd_mimo_csa_tree.sv
chd_mimo_filter_slice.sv
chd_mimo_filter_group.sv
chd_mimo_error_slice.sv
chd_mimo_gradient_slice.sv
chd_mimo_tap.sv
chd_mimo_filter_taps.sv
chd_mimo_filter_update.sv
chd_mimo_centroid.sv
chd_mimo_normalized_compare.sv
chd_mimo_rows.sv
chd_mimo_singularity.sv
chd_mimo.sv
