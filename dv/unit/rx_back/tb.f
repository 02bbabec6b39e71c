nks_rx_back_tb_top.sv
