# Channel estimator against the bit-true model, exactly, and against the
# chapter computed in double precision, within its accuracy bound
CHEST_F := rtl/common/common.f rtl/chest/chest.f dv/unit/chest/tb.f

# Bands, notches and tone maps, and runs of masked SYNCP carriers
UNIT_TESTS += chest_bands
chest_bands_TOP   := nks_chest_tb_top
chest_bands_F     := $(CHEST_F)
chest_bands_CPP   := dv/unit/chest/chest_tb.cpp
chest_bands_MODEL := yes
chest_bands_RUNS  := "+mode=30m +seed=1" "+mode=50m +seed=2 +verilator+rand+reset+2 +verilator+seed+2" \
                     "+mode=single +seed=3" "+mode=notch +seed=4" "+mode=exponent +seed=5" \
                     "+mode=syncp +seed=6" "+mode=syncp +seed=7"

# Erasure, window slips, sound frames, reset in mid-frame, a failed FC,
# frames back to back whose FC items end in a short beat, and an erased FC
# symbol whose FC passes
UNIT_TESTS += chest_events
chest_events_TOP   := nks_chest_tb_top
chest_events_F     := $(CHEST_F)
chest_events_CPP   := dv/unit/chest/chest_tb.cpp
chest_events_MODEL := yes
chest_events_RUNS  := "+mode=erased +seed=1" "+mode=slips +seed=2" "+mode=sound +seed=3" \
                      "+mode=reset +seed=4 +verilator+rand+reset+2 +verilator+seed+4" "+mode=fcfail +seed=5" \
                      "+mode=frames +seed=6" "+mode=fcerased +seed=7"

# Preamble averaged over two periods, and over one with no clock-offset estimate
UNIT_TESTS += chest_periods
chest_periods_TOP   := nks_chest_tb_top
chest_periods_F     := $(CHEST_F)
chest_periods_CPP   := dv/unit/chest/chest_tb.cpp
chest_periods_MODEL := yes
chest_periods_RUNS  := "+mode=periods2 +seed=1" "+mode=periods1 +seed=2"

# Output rate with the demapper always ready
UNIT_TESTS += chest_rate
chest_rate_TOP   := nks_chest_tb_top
chest_rate_F     := $(CHEST_F)
chest_rate_CPP   := dv/unit/chest/chest_tb.cpp
chest_rate_MODEL := yes
chest_rate_RUNS  := "+mode=rate +seed=1"

# A group with one used carrier and a small FC residual, held at the noise
# floor (1.01 dB below the double-precision SNR without it)
UNIT_TESTS += chest_weights
chest_weights_TOP   := nks_chest_tb_top
chest_weights_F     := $(CHEST_F)
chest_weights_CPP   := dv/unit/chest/chest_tb.cpp
chest_weights_MODEL := yes
chest_weights_RUNS  := "+mode=notch +seed=22"
