nks_common_sample.sv
