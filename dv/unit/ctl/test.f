-F ../../../rtl/chd_common.f
-F ../../../rtl/chd_ctl.f
../../bind/chd_ctl_chk.sv
tb.sv
