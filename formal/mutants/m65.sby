[tasks]
induction

[options]
induction: mode prove
induction: depth 4

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions nks_pkg.sv gold_nks_cae_seq.sv nks_cae_seq_gap_check.sv --top nks_mutant_check
read_verilog -formal check_top.v
hierarchy -top check_top
proc
flatten
setundef -undriven -anyseq
prep -top check_top
async2sync

[files]
nks_pkg.sv
gold_nks_cae_seq.sv gold/nks_cae_seq.sv
nks_cae_seq_gap_check.sv ../../../../formal/mutants/nks_cae_seq_gap_check.sv
check_top.v ../../../../formal/mutants/check_top.v
