nks_fft_twiddle_pkg.sv
nks_fft_scale.sv
nks_fft_delay.sv
nks_fft_stage.sv
nks_fft_rotate.sv
nks_fft.sv
