nks_rx_back_check.sv
nks_rx_back_fc.sv
nks_rx_back_pb.sv
nks_rx_back.sv
