UNIT_TESTS += top_reset
top_reset_TOP  := nks_top
top_reset_F    := rtl/common/common.f rtl/top/top.f
top_reset_CPP  := dv/unit/top/top_reset_tb.cpp
top_reset_RUNS := "+seed=1" "+seed=2 +verilator+rand+reset+2 +verilator+seed+2" \
                  "+seed=3 +verilator+rand+reset+2 +verilator+seed+3"

# One frame from the host ports to dac_data, compared with the model's transmitter
UNIT_TESTS += top_tx
top_tx_TOP   := nks_top
top_tx_F     := rtl/common/common.f rtl/top/top.f
top_tx_CPP   := dv/unit/top/top_tx_tb.cpp
top_tx_MODEL := yes
top_tx_RUNS  := "+seed=2" "+seed=4" "+seed=3 +verilator+rand+reset+2 +verilator+seed+3" \
                "+seed=1 +mapped=1" "+seed=2 +mapped=1 +verilator+rand+reset+2 +verilator+seed+2"

# The shared FFT, its arbiter and router under random traffic from both
# directions. Runs 5 and 6 place a probe block every 16 cycles of a sweep
# around a contention sizing and check the transmit deadlines.
UNIT_TESTS += top_fft
top_fft_TOP  := nks_top_fft_tb_top
top_fft_F    := rtl/common/common.f rtl/fft/fft.f dv/unit/top/fft_tb.f
top_fft_CPP  := dv/unit/top/top_fft_tb.cpp
top_fft_RUNS := "+seed=1" "+seed=2" "+seed=3 +verilator+rand+reset+2 +verilator+seed+3" "+seed=4 +episodes=40" \
                "+seed=5 +mode=1 +step=32 +phase=0 +watchdog=20000000" \
                "+seed=6 +mode=1 +step=32 +phase=16 +watchdog=20000000"

# Every register of the interface chapter at the header's address: reset
# value, read-only and reserved fields, byte enables, checked writes,
# write-one-to-clear and unmapped addresses. Run 1 writes the staging area as
# soon as a refused mask commit reads done, run 2 waits 2,000 cycles first.
UNIT_TESTS += top_registers
top_registers_TOP   := nks_top
top_registers_F     := rtl/common/common.f rtl/top/top.f
top_registers_CPP   := dv/top/register_tests.cpp
top_registers_FLAGS := -CFLAGS -I$(CURDIR)/sw
top_registers_RUNS  := "+seed=1" "+seed=2 +settle=2000"

# TX status records with late cuts, backpressure and resets between records
UNIT_TESTS += top_tx_status
top_tx_status_TOP  := nks_top_tx_status_tb_top
top_tx_status_F    := rtl/common/common.f dv/unit/top/tx_status_tb.f
top_tx_status_CPP  := dv/unit/top/top_tx_status_tb.cpp
top_tx_status_RUNS := "+seed=1" "+seed=2" "+seed=3 +verilator+rand+reset+2 +verilator+seed+3"

# Frames in flight with drops, late tokens and resets between frames
UNIT_TESTS += top_rx_flight
top_rx_flight_TOP  := nks_top_rx_flight
top_rx_flight_F    := rtl/common/common.f dv/unit/top/rx_flight_tb.f
top_rx_flight_CPP  := dv/unit/top/top_rx_flight_tb.cpp
top_rx_flight_RUNS := "+seed=1" "+seed=2" "+seed=3 +verilator+rand+reset+2 +verilator+seed+3"
