../../../rtl/tonemap/nks_tonemap_store.sv
../../../rtl/tonemap/nks_tonemap_scan.sv
../../../rtl/tonemap/nks_tonemap.sv
../../../rtl/top/nks_top_rx_flight.sv
../../../rtl/top/nks_top_sound_region.sv
nks_host_tb_top.sv
