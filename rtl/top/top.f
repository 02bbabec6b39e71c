-F ../host/host.f
-F ../cae/cae.f
-F ../tx_bits/tx_bits.f
-F ../mapper/mapper.f
-F ../fft/fft.f
-F ../shaper/shaper.f
-F ../rx_sync/rx_sync.f
-F ../chest/chest.f
-F ../demapper/demapper.f
-F ../turbo_dec/turbo_dec.f
-F ../rx_back/rx_back.f
../tonemap/nks_tonemap_store.sv
../tonemap/nks_tonemap_scan.sv
../tonemap/nks_tonemap.sv
nks_top_fft_arb.sv
nks_top_fft_route.sv
nks_top_rx_flight.sv
nks_top_sound_region.sv
nks_top_tx_status.sv
nks_top.sv
