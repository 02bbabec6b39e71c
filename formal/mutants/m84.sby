[tasks]
induction

[options]
induction: mode prove
induction: depth 4

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions nks_pkg.sv nks_tonemap_pkg.sv gold_nks_top_sound_region.sv gate_nks_top_sound_region.sv nks_top_sound_region_miter.sv --top nks_mutant_miter
read_verilog -formal miter_top.v
hierarchy -top miter_top
proc
flatten
setundef -undriven -anyseq
prep -top miter_top
async2sync

[files]
nks_pkg.sv
nks_tonemap_pkg.sv
gold_nks_top_sound_region.sv gold/nks_top_sound_region.sv
gate_nks_top_sound_region.sv gate/nks_top_sound_region.sv
nks_top_sound_region_miter.sv ../../../../formal/mutants/nks_top_sound_region_miter.sv
miter_top.v ../../../../formal/mutants/miter_top.v
