# Sound frames from A to B through the loopback channel, and B's tone-map
# estimator read through its registers against the bit-true model.
TONEMAP_F := rtl/common/common.f rtl/top/top.f
TONEMAP_CPP := dv/top/tonemap_tests.cpp dv/top/loopback.cpp dv/top/boundary.cpp dv/top/channel_model.cpp dv/top/afe_model.cpp
TONEMAP_FLAGS := $(CURDIR)/dv/top/nks_loopback_tb_top.sv -CFLAGS -I$(CURDIR)/dv/top
TONEMAP_DEPS := dv/top/nks_loopback_tb_top.sv $(wildcard dv/top/loopback*.h dv/top/boundary.h dv/top/afe_model.h dv/top/channel_model.h)

TONEMAP_TESTS := top_tonemap top_tonemap_loading top_tonemap_race
UNIT_TESTS += $(TONEMAP_TESTS)

$(foreach t,$(TONEMAP_TESTS),$(eval $(t)_TOP := nks_loopback_tb_top))
$(foreach t,$(TONEMAP_TESTS),$(eval $(t)_F := $(TONEMAP_F)))
$(foreach t,$(TONEMAP_TESTS),$(eval $(t)_CPP := $(TONEMAP_CPP)))
$(foreach t,$(TONEMAP_TESTS),$(eval $(t)_MODEL := yes))
$(foreach t,$(TONEMAP_TESTS),$(eval $(t)_FLAGS := $(TONEMAP_FLAGS)))
$(foreach t,$(TONEMAP_TESTS),$(eval build/test/$(t)/obj/$(t): $(TONEMAP_DEPS)))
$(foreach t,$(TONEMAP_TESTS),$(eval build/coverage/$(t)/obj/$(t): $(TONEMAP_DEPS)))

# Two symbols an average, one sound frame in each of four regions
top_tonemap_RUNS := "+seed=1 +average_log2=1 +symbols=2"

# Region words and carrier reads of B that meet evaluations and clears of
# their region, and a mask and band commit at both stations that meets
# partial averages
top_tonemap_race_RUNS := "+seed=7"

# Four regions of 54 allocation units in a line cycle of 884,736 cycles
TONEMAP_LARGE_REGIONS := +mains_period=221184 +region_au=54 +in_order=1

# Eight symbols an average (the thresholds' own) in one sound frame of eight
# symbols a region, on the same build and out of make test. The large
# regions take such a frame each, so one line cycle sounds all four.
top_tonemap_long_RUNS := "+seed=2 +average_log2=3 +symbols=8 +rounds=1 $(TONEMAP_LARGE_REGIONS)"
top_tonemap_long_BUILD = $(top_tonemap_BUILD)
.PHONY: test-top_tonemap_long
test-top_tonemap_long:
	@$(MAKE) --no-print-directory $(call test_binary,top_tonemap)
	@scripts/run_test.sh top_tonemap_long $(call test_binary,top_tonemap) $(top_tonemap_long_RUNS)

# The loading loop: B's estimate on the reset thresholds becomes A's map in
# each region, and A's region-map data frames must pass at a PB error rate of
# 10^-2 or less. Two regions make the line cycle (83 allocation units):
# region 0 is quiet, and the bursts fall in region 1 on the symbols of its
# sound frame and on the payload of its data frame, which ends as the region
# ends. Region 0 is long enough for B's estimate to be read before its data
# frame is queued in the next line cycle. One sound frame of four symbols a
# region fills the average, and one data frame of at most eight PBs goes to
# each region. The runs differ in their seed, and make test runs the first.
# The thresholds' own eight symbols would take about 900,000 cycles in this
# loop, so make model-tonemap-loading measures that case.
TONEMAP_LOADING := +average_log2=2 +symbols=4 +rounds=1 +regions=2 +region_au=50 +mains_period=84992 +sounded=3 \
  +impulse_from_milli=849 +impulse_to_milli=943 +data_pbs=8 +data_rounds=1
top_tonemap_loading_RUNS := "+seed=4 $(TONEMAP_LOADING)" "+seed=5 $(TONEMAP_LOADING)" "+seed=6 $(TONEMAP_LOADING)"

# The loading loop through the models alone, at least 100 PBs a region on the
# channel of these tests, out of make test (a few minutes). MODEL_CHAIN_ARGS
# can set +average_log2, +sound_symbols, +estimates, +frames, +pbs, +margin,
# +threads and +seed.
TONEMAP_CHAIN := build/model-chain/tonemap_chain
TONEMAP_CHAIN_CPP := dv/model/tonemap_chain.cpp dv/top/channel_model.cpp dv/top/afe_model.cpp
TONEMAP_CHAIN_MODEL_LIB := build/model/libnks_model.a

$(TONEMAP_CHAIN): $(TONEMAP_CHAIN_CPP) $(TONEMAP_CHAIN_MODEL_LIB) $(wildcard dv/model/*.h dv/top/*.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -Wall -Idv/model -Idv/top -o $@ $(TONEMAP_CHAIN_CPP) $(TONEMAP_CHAIN_MODEL_LIB) -lpthread

.PHONY: model-tonemap-loading
model-tonemap-loading: $(TONEMAP_CHAIN)
	@set -o pipefail; $(TONEMAP_CHAIN) $(MODEL_CHAIN_ARGS) | tee build/model-chain/tonemap_loading.log
