RX_BACK_F := rtl/common/common.f rtl/rx_back/rx_back.f dv/unit/rx_back/tb.f

UNIT_TESTS += rx_back_random
rx_back_random_TOP   := nks_rx_back_tb_top
rx_back_random_F     := $(RX_BACK_F)
rx_back_random_CPP   := dv/unit/rx_back/rx_back_tb.cpp
rx_back_random_MODEL := yes
rx_back_random_RUNS  := "+mode=random +seed=1" "+mode=random +seed=2" \
                        "+mode=random +seed=3 +verilator+rand+reset+2 +verilator+seed+3"

UNIT_TESTS += rx_back_stall
rx_back_stall_TOP   := nks_rx_back_tb_top
rx_back_stall_F     := $(RX_BACK_F)
rx_back_stall_CPP   := dv/unit/rx_back/rx_back_tb.cpp
rx_back_stall_MODEL := yes
rx_back_stall_RUNS  := "+mode=stall +seed=1" "+mode=stall +seed=2"

UNIT_TESTS += rx_back_missed
rx_back_missed_TOP   := nks_rx_back_tb_top
rx_back_missed_F     := $(RX_BACK_F)
rx_back_missed_CPP   := dv/unit/rx_back/rx_back_tb.cpp
rx_back_missed_MODEL := yes
rx_back_missed_RUNS  := "+mode=missed +seed=1" "+mode=missed +seed=2"

UNIT_TESTS += rx_back_reset
rx_back_reset_TOP   := nks_rx_back_tb_top
rx_back_reset_F     := $(RX_BACK_F)
rx_back_reset_CPP   := dv/unit/rx_back/rx_back_tb.cpp
rx_back_reset_MODEL := yes
rx_back_reset_RUNS  := "+mode=reset +seed=1" "+mode=reset +seed=2 +verilator+rand+reset+2 +verilator+seed+2"

UNIT_TESTS += rx_back_latency
rx_back_latency_TOP   := nks_rx_back_tb_top
rx_back_latency_F     := $(RX_BACK_F)
rx_back_latency_CPP   := dv/unit/rx_back/rx_back_tb.cpp
rx_back_latency_MODEL := yes
rx_back_latency_RUNS  := "+mode=latency +seed=1"

UNIT_TESTS += rx_back_fc_queue
rx_back_fc_queue_TOP   := nks_rx_back_tb_top
rx_back_fc_queue_F     := $(RX_BACK_F)
rx_back_fc_queue_CPP   := dv/unit/rx_back/rx_back_tb.cpp
rx_back_fc_queue_MODEL := yes
rx_back_fc_queue_RUNS  := "+mode=fc_queue +seed=1" "+mode=fc_queue +seed=2"

UNIT_TESTS += rx_back_fc_held
rx_back_fc_held_TOP   := nks_rx_back_tb_top
rx_back_fc_held_F     := $(RX_BACK_F)
rx_back_fc_held_CPP   := dv/unit/rx_back/rx_back_tb.cpp
rx_back_fc_held_MODEL := yes
rx_back_fc_held_RUNS  := "+mode=fc_held +seed=1" "+mode=fc_held +seed=2" "+mode=fc_held +seed=3"

# Demapper, decoder and back end together on noiseless points
RX_CHAIN_F := rtl/common/common.f rtl/demapper/demapper.f rtl/turbo_dec/turbo_dec.f rtl/rx_back/rx_back.f \
              dv/unit/rx_back/chain.f

UNIT_TESTS += rx_chain
rx_chain_TOP   := nks_rx_chain_tb_top
rx_chain_F     := $(RX_CHAIN_F)
rx_chain_CPP   := dv/unit/rx_back/rx_chain_tb.cpp
rx_chain_MODEL := yes
rx_chain_RUNS  := "+seed=1 +frames=8" "+seed=2 +frames=8" "+seed=3 +frames=8"

UNIT_TESTS += rx_chain_strong
rx_chain_strong_TOP   := nks_rx_chain_tb_top
rx_chain_strong_F     := $(RX_CHAIN_F)
rx_chain_strong_CPP   := dv/unit/rx_back/rx_chain_tb.cpp
rx_chain_strong_MODEL := yes
rx_chain_strong_RUNS  := "+seed=1 +frames=8 +strong=1" "+seed=3 +frames=8 +strong=1"

UNIT_TESTS += rx_chain_m12
rx_chain_m12_TOP   := nks_rx_chain_tb_top
rx_chain_m12_F     := $(RX_CHAIN_F)
rx_chain_m12_CPP   := dv/unit/rx_back/rx_chain_tb.cpp
rx_chain_m12_MODEL := yes
rx_chain_m12_FLAGS := -GMETRIC_WIDTH=12
rx_chain_m12_RUNS  := "+seed=1 +frames=8 +strong=1" "+seed=3 +frames=8 +strong=1"
