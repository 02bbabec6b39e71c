# nks_rom and nks_chest_sincos are no packages, so they are read from the tree
# above the job's folder
[gold]
read_slang nks_pkg.sv nks_ref_phase_pkg.sv nks_chest_tables_pkg.sv nks_chest_pkg.sv ../../../../rtl/common/nks_rom.sv ../../../../rtl/chest/nks_chest_sincos.sv gold/nks_chest_estimate.sv --top nks_chest_estimate --ignore-assertions
prep -top nks_chest_estimate
memory_map
opt_clean

[gate]
read_slang nks_pkg.sv nks_ref_phase_pkg.sv nks_chest_tables_pkg.sv nks_chest_pkg.sv ../../../../rtl/common/nks_rom.sv ../../../../rtl/chest/nks_chest_sincos.sv gate/nks_chest_estimate.sv --top nks_chest_estimate --ignore-assertions
prep -top nks_chest_estimate
memory_map
opt_clean

[strategy sby]
use sby
depth 5
engine smtbmc yices
