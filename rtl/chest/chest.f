nks_chest_tables_pkg.sv
nks_chest_pkg.sv
nks_chest_sincos.sv
nks_chest_banks.sv
nks_chest_preamble.sv
nks_chest_prep.sv
nks_chest_recip.sv
nks_chest_walk.sv
nks_chest_estimate.sv
nks_chest_track.sv
nks_chest_output.sv
nks_chest.sv
