nks_tx_chain_tb_top.sv
