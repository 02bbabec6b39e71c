# nks_rom is no package, so it is read from the tree above the job's folder
[gold]
read_slang nks_pkg.sv nks_ref_phase_pkg.sv nks_chest_tables_pkg.sv nks_chest_pkg.sv ../../../../rtl/common/nks_rom.sv gold/nks_chest_estimate.sv --top nks_chest_estimate --ignore-assertions
prep -top nks_chest_estimate
memory_map
opt_clean

[gate]
read_slang nks_pkg.sv nks_ref_phase_pkg.sv nks_chest_tables_pkg.sv nks_chest_pkg.sv ../../../../rtl/common/nks_rom.sv gate/nks_chest_estimate.sv --top nks_chest_estimate --ignore-assertions
prep -top nks_chest_estimate
memory_map
opt_clean

[strategy sby]
use sby
depth 5
engine smtbmc yices
