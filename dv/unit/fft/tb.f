nks_fft_tb_top.sv
