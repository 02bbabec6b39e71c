[tasks]
induction

[options]
induction: mode prove
induction: depth 4

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions nks_pkg.sv nks_memories_free.sv nks_rx_sync_ref_pkg.sv nks_rx_sync_xcorr.sv nks_rx_sync_first_check.sv --top nks_rx_sync_first_check
read_verilog -formal first_top.v
hierarchy -top first_top
proc
flatten
setundef -undriven -anyseq
prep -top first_top
async2sync

[files]
../../rtl/common/nks_pkg.sv
../chest/nks_memories_free.sv
../../rtl/rx_sync/nks_rx_sync_ref_pkg.sv
../../rtl/rx_sync/nks_rx_sync_xcorr.sv
nks_rx_sync_first_check.sv
first_top.v
