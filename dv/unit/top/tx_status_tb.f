../../../rtl/top/nks_top_tx_status.sv
nks_top_tx_status_tb_top.sv
