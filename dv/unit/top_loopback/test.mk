# Top-level loopback: two nks_top stations through the channel and AFE models.
# Every test builds the same harness, which picks its sequence by name.
LOOPBACK_F := rtl/common/common.f rtl/top/top.f
LOOPBACK_CPP := dv/top/loopback_tests.cpp dv/top/loopback.cpp dv/top/channel_model.cpp dv/top/afe_model.cpp
LOOPBACK_FLAGS := $(CURDIR)/dv/top/nks_loopback_tb_top.sv -CFLAGS -I$(CURDIR)/dv/top
LOOPBACK_DEPS := dv/top/nks_loopback_tb_top.sv $(wildcard dv/top/loopback*.h dv/top/afe_model.h dv/top/channel_model.h)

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
