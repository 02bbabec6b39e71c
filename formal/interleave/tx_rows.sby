[tasks]
rate_1_2
rate_16_21
rate_8_9
induction

[options]
rate_1_2: mode bmc
rate_1_2: depth 552
rate_16_21: mode bmc
rate_16_21: depth 365
rate_8_9: mode bmc
rate_8_9: depth 314
induction: mode prove
induction: depth 4

[engines]
rate_1_2: smtbmc yices
rate_16_21: smtbmc yices
rate_8_9: smtbmc yices
induction: smtbmc yices

[script]
rate_1_2: read_slang --ignore-assertions -F common.f -F tx_bits.f nks_tx_rows_check.sv --top nks_tx_rows_check -G RATE=0
rate_16_21: read_slang --ignore-assertions -F common.f -F tx_bits.f nks_tx_rows_check.sv --top nks_tx_rows_check -G RATE=1
rate_8_9: read_slang --ignore-assertions -F common.f -F tx_bits.f nks_tx_rows_check.sv --top nks_tx_rows_check -G RATE=2
induction: read_slang --ignore-assertions -F common.f -F tx_bits.f nks_tx_rows_check.sv --top nks_tx_rows_check -G RATE=0
rate_1_2: read_verilog -formal -DSEQUENCE tx_rows_top.v
rate_16_21: read_verilog -formal -DSEQUENCE tx_rows_top.v
rate_8_9: read_verilog -formal -DSEQUENCE tx_rows_top.v
induction: read_verilog -formal tx_rows_top.v
prep -top tx_rows_top
async2sync

[files]
../../rtl/common/common.f
../../rtl/common/nks_pkg.sv
../../rtl/common/nks_ref_phase_pkg.sv
../../rtl/common/nks_fifo.sv
../../rtl/common/nks_skid.sv
../../rtl/common/nks_robo_search.sv
../../rtl/common/nks_ram_1rw.sv
../../rtl/common/nks_ram_1r1w.sv
../../rtl/common/nks_rom.sv
../../rtl/common/nks_sync_cell.sv
../../rtl/common/nks_reset_sync.sv
../../rtl/tx_bits/tx_bits.f
../../rtl/tx_bits/nks_circulation_pkg.sv
../../rtl/tx_bits/nks_tx_bits_pkg.sv
../../rtl/tx_bits/nks_tx_bits_fc.sv
../../rtl/tx_bits/nks_tx_bits_fc_in.sv
../../rtl/tx_bits/nks_tx_bits_load.sv
../../rtl/tx_bits/nks_tx_bits_buffers.sv
../../rtl/tx_bits/nks_tx_bits_turbo.sv
../../rtl/tx_bits/nks_tx_bits_punct.sv
../../rtl/tx_bits/nks_tx_bits_robo.sv
../../rtl/tx_bits/nks_tx_bits_out.sv
../../rtl/tx_bits/nks_tx_bits.sv
nks_tx_rows_check.sv
tx_rows_top.v
