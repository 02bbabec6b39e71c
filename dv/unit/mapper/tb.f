nks_mapper_tb_top.sv
