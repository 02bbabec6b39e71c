# Mode combinations on the two-station loopback. The build and its variables
# come from dv/unit/top_errors/test.mk, which make reads first, so the mode
# and host error tests share one binary and pick their sequence by name.
MODES_TESTS := top_modes top_modes_top top_modes_corners
UNIT_TESTS += $(MODES_TESTS)

$(foreach t,$(MODES_TESTS),$(eval $(t)_TOP := nks_loopback_tb_top))
$(foreach t,$(MODES_TESTS),$(eval $(t)_F := $(MODES_F)))
$(foreach t,$(MODES_TESTS),$(eval $(t)_CPP := $(MODES_CPP)))
$(foreach t,$(MODES_TESTS),$(eval $(t)_MODEL := yes))
$(foreach t,$(MODES_TESTS),$(eval $(t)_FLAGS := $(MODES_FLAGS)))
$(foreach t,$(MODES_TESTS),$(eval build/test/$(t)/obj/$(t): $(MODES_DEPS)))
$(foreach t,$(MODES_TESTS),$(eval build/coverage/$(t)/obj/$(t): $(MODES_DEPS)))

# The pairwise plan of dv/top/mode_plan.h (seed 7): 48 frames in 16 runs
# cover all 256 pairs of PB size, rate, ROBO mode, GI, map, band and notches.
# The map with one loaded carrier is left out of the plan, because its frames
# run to hundreds of symbols, so its pairs are only in top_modes_full.
# The two runs whose frames are 4096-QAM at rate 8/9 are top_modes_top.
# make test runs every run of both. The binary prints the runs of a test
# without simulating when given +test=NAME +list=1.
top_modes_RUNS := $(foreach k,$(shell seq 1 14),+run=$(k))
top_modes_top_RUNS := +run=1 +run=2

# Checks that the runs make test takes of both cover every pair, and that
# the lists above hold every run of the plan
MODEL_SELFTESTS += selftest_modes_pairs
selftest_modes_pairs_CPP := dv/model/selftest_modes.cpp
selftest_modes_pairs_RUNS := "--pairs \
  --modes-runs=$(or $(top_modes_CI_COUNT),$(words $(top_modes_RUNS))) --modes-listed=$(words $(top_modes_RUNS)) \
  --top-runs=$(or $(top_modes_top_CI_COUNT),$(words $(top_modes_top_RUNS))) --top-listed=$(words $(top_modes_top_RUNS))"

# ROBO copies across notches, and a padded and an exactly filled last symbol
top_modes_corners_RUNS := +run=1 +run=2

# The whole product of dv/top/mode_plan.h, one frame a run (1,512 runs), is
# not part of make test.
top_modes_full_RUNS := $(foreach k,$(shell seq 1 1512),+run=$(k))

# One loaded carrier with a PB over 102 payload symbols, about 2,000,000
# cycles, is also kept out of make test.
top_modes_single_RUNS := "+run=3 +max_cycles=3000000"

.PHONY: test-top_modes_full test-top_modes_single
test-top_modes_full test-top_modes_single: test-%:
	@$(MAKE) --no-print-directory build/test/$(top_modes_BUILD)/obj/$(top_modes_BUILD)
	@scripts/run_test.sh $* build/test/$(top_modes_BUILD)/obj/$(top_modes_BUILD) $($*_RUNS)
