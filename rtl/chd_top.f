-F chd_common.f
-F chd_fe.f
-F chd_cdc.f
-F chd_tr.f
-F chd_mimo.f
-F chd_foe.f
-F chd_cpr.f
-F chd_fsync.f
-F chd_llr.f
-F chd_mon.f
-F chd_ctl.f
chd_top.sv
