chd_mon_log2_pkg.sv
chd_mon_band_pkg.sv
chd_mon_snr.sv
chd_mon_band.sv
chd_mon_ratio_db.sv
chd_mon_hist.sv
chd_mon_capture.sv
chd_mon.sv
