nks_rx_chain_tb_top.sv
