-F ../../../rtl/chd_common.f
-F ../../../rtl/chd_fsync.f
-F ../../macros/macros.f
../../bind/chd_fsync_chk.sv
../fsync_model/fsync_tb.sv
