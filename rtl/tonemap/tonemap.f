nks_tonemap_pkg.sv
nks_tonemap_store.sv
nks_tonemap_scan.sv
nks_tonemap.sv
