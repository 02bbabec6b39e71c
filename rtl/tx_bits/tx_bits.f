nks_circulation_pkg.sv
nks_tx_bits_pkg.sv
nks_tx_bits_fc.sv
nks_tx_bits_fc_in.sv
nks_tx_bits_load.sv
nks_tx_bits_buffers.sv
nks_tx_bits_turbo.sv
nks_tx_bits_punct.sv
nks_tx_bits_robo.sv
nks_tx_bits_out.sv
nks_tx_bits.sv
