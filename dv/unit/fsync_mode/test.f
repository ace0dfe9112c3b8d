-F ../../../rtl/chd_common.f
-F ../../../rtl/chd_fsync.f
-F ../../macros/macros.f
-F ../../../rtl/chd_llr.f
../../bind/chd_fsync_chk.sv
../../bind/chd_llr_chk.sv
fsync_llr_tb.sv
