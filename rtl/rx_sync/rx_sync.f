nks_rx_sync_ref_pkg.sv
nks_rx_sync_interp_pkg.sv
nks_rx_sync_detaper_pkg.sv
nks_rx_sync_buffer.sv
nks_rx_sync_front.sv
nks_rx_sync_xcorr.sv
nks_rx_sync_average.sv
nks_rx_sync_interp.sv
nks_rx_sync_detaper.sv
nks_rx_sync_feed.sv
nks_rx_sync_probe.sv
nks_rx_sync_detect.sv
nks_rx_sync_frame.sv
nks_rx_sync.sv
