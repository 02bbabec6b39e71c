../../../rtl/top/nks_top_rx_flight.sv
