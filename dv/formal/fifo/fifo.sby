[tasks]
flops
ram
slice

[options]
mode prove
flops: depth 8
ram: depth 10
slice: depth 8

[engines]
abc pdr

[script]
flops: read_slang --ignore-assertions -F common.f nks_fifo_check.sv --top nks_fifo_check -G DEPTH=3 -G USE_RAM=0
ram: read_slang --ignore-assertions -F common.f nks_fifo_check.sv --top nks_fifo_check -G DEPTH=4 -G USE_RAM=1
slice: read_slang --ignore-assertions -F common.f nks_fifo_check.sv --top nks_fifo_check -G DEPTH=2 -G SLICE=1
read_verilog -formal formal_top.v
prep -top formal_top
async2sync

[files]
../../../rtl/common/common.f
../../../rtl/common/nks_pkg.sv
../../../rtl/common/nks_ref_phase_pkg.sv
../../../rtl/common/nks_fifo.sv
../../../rtl/common/nks_skid.sv
../../../rtl/common/nks_robo_search.sv
../../../rtl/common/nks_ram_1rw.sv
../../../rtl/common/nks_ram_1r1w.sv
../../../rtl/common/nks_rom.sv
../../../rtl/common/nks_sync_cell.sv
../../../rtl/common/nks_reset_sync.sv
nks_fifo_check.sv
formal_top.v
