-F ../../../rtl/chd_common.f
-F ../../../rtl/chd_foe.f
../../bind/chd_foe_chk.sv
tb.sv
