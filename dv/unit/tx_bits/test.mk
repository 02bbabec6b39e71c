TX_BITS_F   := rtl/common/common.f rtl/tx_bits/tx_bits.f
TX_BITS_CPP := dv/unit/tx_bits/tx_bits_tb.cpp

# Every run compares both output streams with the model.
# Every size, rate and ROBO mode, then random frames with input gaps, output
# backpressure, discarded, sound and SACK frames, and FC re-encode requests.
# The +stall runs add stalls of up to 3,000 cycles on every port.
UNIT_TESTS += tx_bits_frames
tx_bits_frames_TOP   := nks_tx_bits_tb_top
tx_bits_frames_F     := $(TX_BITS_F) dv/unit/tx_bits/tb.f
tx_bits_frames_CPP   := $(TX_BITS_CPP)
tx_bits_frames_MODEL := yes
tx_bits_frames_RUNS  := "+mode=0 +seed=1" "+mode=0 +seed=2" "+mode=0 +seed=3" \
                        "+mode=0 +seed=4 +verilator+rand+reset+2 +verilator+seed+4" \
                        "+mode=0 +seed=5 +stall=3000" "+mode=0 +seed=6 +stall=3000"

# PB bodies that end early or run long
UNIT_TESTS += tx_bits_length
tx_bits_length_TOP   := nks_tx_bits_tb_top
tx_bits_length_F     := $(TX_BITS_F) dv/unit/tx_bits/tb.f
tx_bits_length_CPP   := $(TX_BITS_CPP)
tx_bits_length_MODEL := yes
tx_bits_length_RUNS  := "+mode=1 +seed=1" "+mode=1 +seed=2"

# Reset in mid-frame, ports during and after reset, then exact frames
UNIT_TESTS += tx_bits_reset
tx_bits_reset_TOP   := nks_tx_bits_tb_top
tx_bits_reset_F     := $(TX_BITS_F) dv/unit/tx_bits/tb.f
tx_bits_reset_CPP   := $(TX_BITS_CPP)
tx_bits_reset_MODEL := yes
tx_bits_reset_RUNS  := "+mode=2 +seed=1" "+mode=2 +seed=2" \
                       "+mode=2 +seed=3 +verilator+rand+reset+2 +verilator+seed+3"

# Sustained encoder rate over eight 520-octet PBs at each code rate
UNIT_TESTS += tx_bits_rate
tx_bits_rate_TOP   := nks_tx_bits_tb_top
tx_bits_rate_F     := $(TX_BITS_F) dv/unit/tx_bits/tb.f
tx_bits_rate_CPP   := $(TX_BITS_CPP)
tx_bits_rate_MODEL := yes
tx_bits_rate_RUNS  := "+mode=3 +seed=1 +rate=0" "+mode=3 +seed=1 +rate=1" "+mode=3 +seed=1 +rate=2"

# Discard tokens of 33 PBs up to the field's maximum of 63, each followed by a
# one-PB frame
UNIT_TESTS += tx_bits_rejected
tx_bits_rejected_TOP   := nks_tx_bits_tb_top
tx_bits_rejected_F     := $(TX_BITS_F) dv/unit/tx_bits/tb.f
tx_bits_rejected_CPP   := $(TX_BITS_CPP)
tx_bits_rejected_MODEL := yes
tx_bits_rejected_RUNS  := "+mode=4 +seed=1" "+mode=4 +seed=2 +stall=3000"
