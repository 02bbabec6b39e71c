../tonemap/nks_tonemap_pkg.sv
nks_host_pkg.sv
nks_host_walk.sv
nks_host_maps.sv
nks_host_regs.sv
nks_host_tme.sv
nks_host_txfc.sv
nks_host_rxfc.sv
nks_host.sv
