-F ../../macros/macros.f
-F ../../../rtl/chd_top.f
../../bfm/chd_tb_pkg.sv
../../bfm/chd_adc_player.sv
../../bfm/chd_llr_sink.sv
../../bfm/chd_axil_master.sv
../../bfm/chd_axi_mem.sv
../../bind/chd_top_chk.sv
../../bind/chd_fe_chk.sv
../../bind/chd_cdc_chk.sv
../../bind/chd_fft_chk.sv
../../bind/chd_tr_chk.sv
../../bind/chd_mimo_chk.sv
../../bind/chd_foe_chk.sv
../../bind/chd_cpr_chk.sv
../../bind/chd_fsync_chk.sv
../../bind/chd_llr_chk.sv
../../bind/chd_mon_chk.sv
../../bind/chd_ctl_chk.sv
../../bind/chd_chain_chk.sv
../../bind/chd_ring_chk.sv
../../bind/chd_commit_chk.sv
chd_top_harness.sv
