chd_frame_pkg.sv
chd_fsync_popcount.sv
chd_fsync_detect.sv
chd_fsync_track.sv
chd_fsync_align.sv
chd_fsync_slot.sv
chd_fsync_branch.sv
chd_fsync_trellis.sv
chd_fsync_slip.sv
chd_fsync_output.sv
chd_fsync.sv
