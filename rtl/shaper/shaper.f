nks_preamble_pkg.sv
nks_shaper_buffer.sv
nks_shaper_period.sv
nks_shaper.sv
