[tasks]
fc
induction

[options]
fc: mode bmc
fc: depth 72
induction: mode prove
induction: depth 4

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -F common.f nks_demapper_pkg.sv nks_demapper_rowgen.sv nks_demapper_fc.sv nks_rx_fc_check.sv --top nks_rx_fc_check
fc: read_verilog -formal -DSEQUENCE rx_fc_top.v
induction: read_verilog -formal rx_fc_top.v
prep -top rx_fc_top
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
../../rtl/demapper/nks_demapper_pkg.sv
../../rtl/demapper/nks_demapper_rowgen.sv
../../rtl/demapper/nks_demapper_fc.sv
nks_rx_fc_check.sv
rx_fc_top.v
