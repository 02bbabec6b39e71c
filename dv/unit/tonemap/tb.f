nks_tonemap_tb_top.sv
