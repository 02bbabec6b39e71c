nks_demapper_tb_top.sv
