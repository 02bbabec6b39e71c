# Top-level loopback: two nks_top stations through the channel and AFE models.
# Every test builds the same harness, which picks its sequence by name.
LOOPBACK_F := rtl/common/common.f rtl/top/top.f
LOOPBACK_CPP := dv/top/loopback_tests.cpp dv/top/loopback.cpp dv/top/boundary.cpp dv/top/channel_model.cpp dv/top/afe_model.cpp
LOOPBACK_FLAGS := $(CURDIR)/dv/top/nks_loopback_tb_top.sv -CFLAGS -I$(CURDIR)/dv/top
LOOPBACK_DEPS := dv/top/nks_loopback_tb_top.sv $(wildcard dv/top/loopback*.h dv/top/boundary.h dv/top/afe_model.h dv/top/channel_model.h)

LOOPBACK_TESTS := top_tx_dac top_loopback_clean top_loopback_awgn top_loopback_reset top_random_init
UNIT_TESTS += $(LOOPBACK_TESTS)

$(foreach t,$(LOOPBACK_TESTS),$(eval $(t)_TOP := nks_loopback_tb_top))
$(foreach t,$(LOOPBACK_TESTS),$(eval $(t)_F := $(LOOPBACK_F)))
$(foreach t,$(LOOPBACK_TESTS),$(eval $(t)_CPP := $(LOOPBACK_CPP)))
$(foreach t,$(LOOPBACK_TESTS),$(eval $(t)_MODEL := yes))
$(foreach t,$(LOOPBACK_TESTS),$(eval $(t)_FLAGS := $(LOOPBACK_FLAGS)))
$(foreach t,$(LOOPBACK_TESTS),$(eval build/test/$(t)/obj/$(t): $(LOOPBACK_DEPS)))
$(foreach t,$(LOOPBACK_TESTS),$(eval build/coverage/$(t)/obj/$(t): $(LOOPBACK_DEPS)))

# A run stays well under the wall-clock limit, so the frames of a test are
# spread over runs: the longest frame alone, then two short ones back to back.
top_tx_dac_RUNS := +seed=1 +seed=2 +seed=3 +seed=4
top_loopback_clean_RUNS := "+seed=1 +frames=1 +max_pbs=20" "+seed=2 +frames=2 +max_pbs=8"
top_loopback_awgn_RUNS := "+seed=1 +snr_db=10 +frames=1 +max_pbs=20" "+seed=2 +snr_db=10 +frames=2 +max_pbs=8"
top_loopback_reset_RUNS := "+seed=1 +receiver=0" "+seed=1 +receiver=1"
top_random_init_RUNS := "+seed=1 +verilator+rand+reset+2 +verilator+seed+1" \
  "+seed=2 +verilator+rand+reset+2 +verilator+seed+2"

# The same bench under channel impairments and impulse noise, with its own sequences
CHANNEL_CPP := dv/top/test_channel_loopback.cpp dv/top/loopback.cpp dv/top/boundary.cpp dv/top/channel_model.cpp dv/top/afe_model.cpp
CHANNEL_TESTS := top_channel_impairments top_channel_impulses top_channel_impulse_fail
UNIT_TESTS += $(CHANNEL_TESTS)

$(foreach t,$(CHANNEL_TESTS),$(eval $(t)_TOP := nks_loopback_tb_top))
$(foreach t,$(CHANNEL_TESTS),$(eval $(t)_F := $(LOOPBACK_F)))
$(foreach t,$(CHANNEL_TESTS),$(eval $(t)_CPP := $(CHANNEL_CPP)))
$(foreach t,$(CHANNEL_TESTS),$(eval $(t)_MODEL := yes))
$(foreach t,$(CHANNEL_TESTS),$(eval $(t)_FLAGS := $(LOOPBACK_FLAGS)))
$(foreach t,$(CHANNEL_TESTS),$(eval build/test/$(t)/obj/$(t): $(LOOPBACK_DEPS)))
$(foreach t,$(CHANNEL_TESTS),$(eval build/coverage/$(t)/obj/$(t): $(LOOPBACK_DEPS)))

# Three taps, coloured noise at 20 dB, two tones and +40 ppm: the longest frame
# alone, then two shorter ones. Impulses 4 times the payload RMS twice a line
# cycle, over two frames of up to 8 PBs, then two of up to 16.
top_channel_impairments_RUNS := "+seed=1 +frames=1 +max_pbs=20" "+seed=2 +frames=2 +max_pbs=6"
top_channel_impulses_RUNS := "+seed=1 +frames=2 +max_pbs=8" "+seed=2 +frames=2 +max_pbs=16"

# A burst 30 times the payload RMS on payload symbols 3 and 4 of a 10-PB frame,
# so PBs fail while the FC passes. Every status record and body against the
# models on the RTL's rows, and the SACK's bits.
top_channel_impulse_fail_RUNS := "+seed=1 +max_pbs=10 +hit=3 +hits=2"
