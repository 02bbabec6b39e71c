../../../rtl/top/nks_top_fft_arb.sv
../../../rtl/top/nks_top_fft_route.sv
nks_top_fft_tb_top.sv
