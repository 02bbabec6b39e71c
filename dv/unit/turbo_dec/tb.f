nks_turbo_dec_tb_top.sv
