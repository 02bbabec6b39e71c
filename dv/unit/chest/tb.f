nks_chest_tb_top.sv
