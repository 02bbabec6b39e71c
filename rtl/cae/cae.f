nks_cae_line.sv
nks_cae_region.sv
nks_cae_longest.sv
nks_cae_size.sv
nks_cae_queue.sv
nks_cae_backoff.sv
nks_cae_medium.sv
nks_cae_frame.sv
nks_cae_seq.sv
nks_cae_timing.sv
nks_cae_head.sv
nks_cae.sv
