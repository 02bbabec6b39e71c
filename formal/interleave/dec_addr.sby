[tasks]
fc size_fc
pb136 size_136
pb136_once size_136
pb520 size_520
pb520_once size_520

[options]
fc: mode prove
fc: depth 16
pb136: mode prove
pb136: depth 16
pb136_once: mode bmc
pb136_once: depth 76
pb520: mode prove
pb520: depth 16
pb520_once: mode bmc
pb520_once: depth 268

[engines]
smtbmc yices

[script]
size_fc: read_slang --ignore-assertions -F common.f nks_turbo_dec_pkg.sv nks_turbo_dec_seq.sv nks_dec_addr_props.sv nks_dec_addr_check.sv --top nks_dec_addr_check -G SIZE=0
size_136: read_slang --ignore-assertions -F common.f nks_turbo_dec_pkg.sv nks_turbo_dec_seq.sv nks_dec_addr_props.sv nks_dec_addr_check.sv --top nks_dec_addr_check -G SIZE=1
size_520: read_slang --ignore-assertions -F common.f nks_turbo_dec_pkg.sv nks_turbo_dec_seq.sv nks_dec_addr_props.sv nks_dec_addr_check.sv --top nks_dec_addr_check -G SIZE=2
fc: read_verilog -formal dec_addr_top.v
pb136_once: read_verilog -formal -DFIRST_ONLY dec_addr_top.v
pb136: read_verilog -formal -DNO_ONCE dec_addr_top.v
pb520: read_verilog -formal -DNO_ONCE dec_addr_top.v
pb520_once: read_verilog -formal -DFIRST_ONLY dec_addr_top.v
prep -top dec_addr_top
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
../../rtl/turbo_dec/nks_turbo_dec_pkg.sv
../../rtl/turbo_dec/nks_turbo_dec_seq.sv
nks_dec_addr_props.sv
nks_dec_addr_check.sv
dec_addr_top.v
