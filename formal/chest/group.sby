[tasks]
induction

[options]
induction: mode prove
induction: depth 4

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions nks_pkg.sv nks_ref_phase_pkg.sv nks_fifo.sv nks_skid.sv nks_memories_free.sv nks_chest_tables_pkg.sv nks_chest_pkg.sv nks_chest_sincos.sv nks_chest_banks.sv nks_chest_preamble.sv nks_chest_prep.sv nks_chest_recip.sv nks_chest_walk.sv nks_chest_estimate.sv nks_chest_track.sv nks_chest_output.sv nks_chest.sv nks_chest_group_check.sv --top nks_chest_group_check
read_verilog -formal group_top.v
hierarchy -top group_top
proc
flatten
setundef -undriven -anyseq
prep -top group_top
async2sync

[files]
../../rtl/common/nks_pkg.sv
../../rtl/common/nks_ref_phase_pkg.sv
../../rtl/common/nks_fifo.sv
../../rtl/common/nks_skid.sv
nks_memories_free.sv
../../rtl/chest/nks_chest_tables_pkg.sv
../../rtl/chest/nks_chest_pkg.sv
../../rtl/chest/nks_chest_sincos.sv
../../rtl/chest/nks_chest_banks.sv
../../rtl/chest/nks_chest_preamble.sv
../../rtl/chest/nks_chest_prep.sv
../../rtl/chest/nks_chest_recip.sv
../../rtl/chest/nks_chest_walk.sv
../../rtl/chest/nks_chest_estimate.sv
../../rtl/chest/nks_chest_track.sv
../../rtl/chest/nks_chest_output.sv
../../rtl/chest/nks_chest.sv
nks_chest_group_check.sv
group_top.v
