chd_fft_twiddle_pkg.sv
chd_fft_butterfly.sv
chd_fft_twiddle.sv
chd_fft.sv
