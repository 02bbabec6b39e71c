nks_rx_sync_tb_top.sv
