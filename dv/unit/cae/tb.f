nks_cae_tb_top.sv
