nks_tx_bits_tb_top.sv
