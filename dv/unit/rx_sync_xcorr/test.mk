# Cross-correlation alone against the correlator section of the receive chapter:
# searches of every length, blanked and full-scale samples, reference writes to
# both copies and swaps between searches, and a reset in mid-search
UNIT_TESTS += rx_sync_xcorr
rx_sync_xcorr_TOP   := nks_rx_sync_xcorr
rx_sync_xcorr_F     := rtl/common/common.f rtl/rx_sync/rx_sync.f
rx_sync_xcorr_CPP   := dv/unit/rx_sync_xcorr/xcorr_tb.cpp
rx_sync_xcorr_MODEL := yes
rx_sync_xcorr_RUNS  := "+seed=1" "+seed=2 +verilator+rand+reset+2 +verilator+seed+2" \
                       "+seed=3 +verilator+rand+reset+2 +verilator+seed+3"
