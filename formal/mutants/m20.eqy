[gold]
read_slang nks_pkg.sv nks_turbo_dec_pkg.sv gold/nks_turbo_dec_extr.sv --top nks_turbo_dec_extr
prep -top nks_turbo_dec_extr
memory_map
opt_clean

[gate]
read_slang nks_pkg.sv nks_turbo_dec_pkg.sv gate/nks_turbo_dec_extr.sv --top nks_turbo_dec_extr
prep -top nks_turbo_dec_extr
memory_map
opt_clean

[strategy sby]
use sby
depth 5
engine smtbmc yices
