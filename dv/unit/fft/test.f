-F ../../../rtl/chd_fft.f
../../bind/chd_fft_chk.sv
tb.sv
