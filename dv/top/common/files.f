-F ../../macros/macros.f
-F ../../../rtl/chd_top.f
../../bfm/chd_tb_pkg.sv
../../bfm/chd_adc_player.sv
../../bfm/chd_llr_sink.sv
../../bfm/chd_axil_master.sv
../../bfm/chd_axi_mem.sv
../../bind/chd_top_chk.sv
chd_top_harness.sv
