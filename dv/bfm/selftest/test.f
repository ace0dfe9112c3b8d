../../../rtl/chd_pkg.sv
../chd_tb_pkg.sv
../chd_adc_player.sv
../chd_llr_sink.sv
../chd_axil_master.sv
../chd_axi_mem.sv
../../bind/chd_top_chk.sv
loopback.sv
tb.sv
