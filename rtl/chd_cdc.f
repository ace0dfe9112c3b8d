-F chd_fft.f
chd_cdc_table_pkg.sv
chd_cdc_serial_mult.sv
chd_cdc_coef.sv
chd_cdc_mult.sv
chd_cdc_power.sv
chd_cdc_search.sv
chd_cdc_centre.sv
chd_cdc_branch.sv
chd_cdc_bin.sv
chd_cdc_bin_group.sv
chd_cdc.sv
