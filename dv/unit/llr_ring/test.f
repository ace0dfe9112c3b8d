-F ../../../rtl/chd_common.f
-F ../../../rtl/chd_llr.f
../../bind/chd_llr_chk.sv
../llr_model/llr_tb.sv
