nks_host_tb_top.sv
