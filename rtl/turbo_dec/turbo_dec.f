nks_turbo_dec_pkg.sv
nks_turbo_dec_acs.sv
nks_turbo_dec_extr.sv
nks_turbo_dec_engine.sv
nks_turbo_dec_seq.sv
nks_turbo_dec_ram.sv
nks_turbo_dec_buffer.sv
nks_turbo_dec_rows.sv
nks_turbo_dec_hd.sv
nks_turbo_dec_ctrl.sv
nks_turbo_dec.sv
