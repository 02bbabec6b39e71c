nks_shaper_tb_top.sv
