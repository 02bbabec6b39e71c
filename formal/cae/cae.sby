[tasks]
prove main
cover main
deep main

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 44
deep: mode bmc
deep: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices
deep: smtbmc yices

[script]
main: read_slang -DFORMAL -I. nks_pkg.sv nks_sync_cell_formal.sv nks_cae_line.sv nks_cae_region.sv nks_cae_longest.sv nks_cae_size.sv nks_cae_queue.sv nks_cae_backoff.sv nks_cae_medium.sv nks_cae_frame.sv nks_cae_seq.sv nks_cae_timing.sv nks_cae_head.sv nks_cae.sv nks_cae_formal.sv --top nks_cae_formal
hierarchy -top nks_cae_formal
setundef -undriven -anyseq
prep -top nks_cae_formal
async2sync

[files]
../../rtl/common/nks_pkg.sv
nks_sync_cell_formal.sv
../../rtl/cae/nks_cae_line.sv
../../rtl/cae/nks_cae_region.sv
../../rtl/cae/nks_cae_longest.sv
../../rtl/cae/nks_cae_size.sv
../../rtl/cae/nks_cae_queue.sv
../../rtl/cae/nks_cae_backoff.sv
../../rtl/cae/nks_cae_medium.sv
../../rtl/cae/nks_cae_frame.sv
../../rtl/cae/nks_cae_seq.sv
../../rtl/cae/nks_cae_timing.sv
../../rtl/cae/nks_cae_head.sv
../../rtl/cae/nks_cae.sv
nks_cae_formal.sv
