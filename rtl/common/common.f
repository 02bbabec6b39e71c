nks_pkg.sv
nks_ref_phase_pkg.sv
nks_fifo.sv
nks_skid.sv
nks_robo_search.sv
nks_ram_1rw.sv
nks_ram_1r1w.sv
nks_rom.sv
nks_sync_cell.sv
nks_reset_sync.sv
