nks_demapper_pkg.sv
nks_demapper_llr.sv
nks_demapper_pack.sv
nks_demapper_rowgen.sv
nks_demapper_rows.sv
nks_demapper_fc.sv
nks_demapper.sv
