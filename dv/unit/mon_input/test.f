-F ../../../rtl/chd_common.f
-F ../../macros/macros.f
-F ../../../rtl/chd_mon.f
../../bind/chd_mon_chk.sv
tb.sv
