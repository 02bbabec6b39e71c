nks_ref_phase_pkg.sv
nks_mapper_point.sv
nks_mapper.sv
