nks_mapper_point.sv
nks_mapper.sv
