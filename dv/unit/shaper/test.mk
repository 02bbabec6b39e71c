SHAPER_F := rtl/common/common.f rtl/shaper/shaper.f dv/unit/shaper/tb.f

UNIT_TESTS += shaper_ppdu
shaper_ppdu_TOP   := nks_shaper_tb_top
shaper_ppdu_F     := $(SHAPER_F)
shaper_ppdu_CPP   := dv/unit/shaper/shaper_tb.cpp
shaper_ppdu_MODEL := yes
shaper_ppdu_RUNS  := "+mode=ppdu +seed=1" "+mode=ppdu +seed=2" \
                     "+mode=ppdu +seed=3 +verilator+rand+reset+2 +verilator+seed+3"

UNIT_TESTS += shaper_reset
shaper_reset_TOP   := nks_shaper_tb_top
shaper_reset_F     := $(SHAPER_F)
shaper_reset_CPP   := dv/unit/shaper/shaper_tb.cpp
shaper_reset_MODEL := yes
shaper_reset_RUNS  := "+mode=reset +seed=1" "+mode=reset +seed=2 +verilator+rand+reset+2 +verilator+seed+2"

UNIT_TESTS += shaper_mask
shaper_mask_TOP   := nks_shaper_tb_top
shaper_mask_F     := $(SHAPER_F)
shaper_mask_CPP   := dv/unit/shaper/shaper_tb.cpp
shaper_mask_MODEL := yes
shaper_mask_RUNS  := "+mode=mask +seed=1" "+mode=mask +seed=2" \
                     "+mode=mask +seed=3 +verilator+rand+reset+2 +verilator+seed+3"

UNIT_TESTS += shaper_late
shaper_late_TOP   := nks_shaper_tb_top
shaper_late_F     := $(SHAPER_F)
shaper_late_CPP   := dv/unit/shaper/shaper_tb.cpp
shaper_late_MODEL := yes
shaper_late_RUNS  := "+mode=late +seed=1" "+mode=late +seed=2 +verilator+rand+reset+2 +verilator+seed+2"

# Mapper, FFT and shaper together against the whole transmit model, with real deadlines
TX_CHAIN_F := rtl/common/common.f rtl/mapper/mapper.f rtl/fft/fft.f rtl/shaper/shaper.f dv/unit/shaper/chain.f

UNIT_TESTS += shaper_tx_chain
shaper_tx_chain_TOP   := nks_tx_chain_tb_top
shaper_tx_chain_F     := $(TX_CHAIN_F)
shaper_tx_chain_CPP   := dv/unit/shaper/tx_chain_tb.cpp
shaper_tx_chain_MODEL := yes
shaper_tx_chain_RUNS  := "+mode=random +seed=1" "+mode=random +seed=2" "+mode=underrun +seed=1" \
                         "+mode=top +seed=1 +bitrate=55"

# Notch depth of the preamble against the payload's, on DAC samples checked against the model
UNIT_TESTS += shaper_notch_depth
shaper_notch_depth_TOP   := nks_tx_chain_tb_top
shaper_notch_depth_F     := $(TX_CHAIN_F)
shaper_notch_depth_CPP   := dv/unit/shaper/tx_chain_tb.cpp
shaper_notch_depth_MODEL := yes
shaper_notch_depth_RUNS  := "+mode=notch +seed=1" "+mode=notch +seed=2"
