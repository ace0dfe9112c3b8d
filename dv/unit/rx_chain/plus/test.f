-F ../../../../rtl/chd_common.f
-F ../../../macros/macros.f
-F ../../../../rtl/chd_mimo.f
-F ../../../../rtl/chd_foe.f
-F ../../../../rtl/chd_cpr.f
-F ../../../../rtl/chd_fsync.f
-F ../../../../rtl/chd_llr.f
../../../bind/chd_mimo_chk.sv
../../../bind/chd_foe_chk.sv
../../../bind/chd_cpr_chk.sv
../../../bind/chd_fsync_chk.sv
../../../bind/chd_llr_chk.sv
../../../bfm/chd_tb_pkg.sv
../../../bfm/chd_adc_player.sv
../../../bfm/chd_llr_sink.sv
../tb.sv
