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
# run to hundreds of symbols, so its pairs are only in top_modes_full and
# top_modes_single.
# The two runs whose frames are 4096-QAM at rate 8/9 are top_modes_top.
# make test runs the runs of the Makefile's CI set, which hold every level of
# every setting, and make test FULL=1 and make regress every run of both. The binary prints the runs of a test
# without simulating when given +test=NAME +list=1.
top_modes_RUNS := $(foreach k,$(shell seq 1 14),+run=$(k))
top_modes_top_RUNS := +run=1 +run=2

# 48 runs of the whole product drawn by sample_runs() in dv/top/mode_plan.h
# (seed 23), with every level of every setting in at least one run, but no
# run of the map with one loaded carrier. Each run is the same as that run of
# top_modes_full. Not part of make test.
top_modes_sample_RUNS := $(foreach k,$(shell seq 1 48),+run=$(k))

# Checks that the runs of both cover every pair, that the
# lists above hold every run of the plan, and that the sample holds every
# level of every setting
MODEL_SELFTESTS += selftest_modes_pairs
selftest_modes_pairs_CPP := dv/model/selftest_modes.cpp
selftest_modes_pairs_RUNS := "--pairs \
  --modes-runs=$(words $(top_modes_RUNS)) --modes-listed=$(words $(top_modes_RUNS)) \
  --top-runs=$(words $(top_modes_top_RUNS)) --top-listed=$(words $(top_modes_top_RUNS)) \
  --sample-listed=$(words $(top_modes_sample_RUNS))"

# ROBO copies across notches, and a padded and an exactly filled last symbol
top_modes_corners_RUNS := +run=1 +run=2

# Runs 5 and 11 of the plan with CSMA access instead of TDMA: each frame
# contends at a priority that steps through 0 to 3, with its PRS checked
# against the model, and asks for a SACK, whose results must reach A's TX
# status. A run takes 12 to 15 minutes, so neither is in make test. Against
# the TDMA runs they add the CIFS, PRS and back-off ahead of each frame and
# the SACK after it, the SACK at every ROBO_GI of the run.
top_modes_csma_RUNS := +run=1 +run=2

# The whole product of dv/top/mode_plan.h, one frame a run (1,512 runs), is
# not part of make test.
top_modes_full_RUNS := $(foreach k,$(shell seq 1 1512),+run=$(k))

# One loaded carrier, 2,000,000 to 3,700,000 cycles on air a run, is also
# kept out of make test. Run 1 is a PB over 102 payload symbols at GI 756 on
# an unnotched 30 MHz mask. The others are runs of top_modes_full, so that
# with run 1 every rate, GI, band and notch setting of a 136-octet frame on
# this map is run: 1028 (rate 16/21, GI 556, 50 MHz, random notches), 1479
# (rate 8/9, GI 1,500, 50 MHz, many notches), 1270 (rate 1/2, GI 556, 50 MHz,
# many notches) and 408 (rate 8/9, GI 4,712, 30 MHz, random notches). A
# 520-octet PB on this map takes 7,300,000 to 24,500,000 cycles on air.
top_modes_single_RUNS := "+run=3 +max_cycles=3000000" +full=1028 +full=1479 +full=1270 +full=408

# These tests share the mode tests' build but are not in UNIT_TESTS, so they
# have rules of their own for make test-NAME and make run-NAME.K. A run of
# top_modes_single takes up to about half an hour on the loaded machine, and
# the longest run of top_modes_full, 24,500,000 cycles on air, some three hours.
PRODUCT_TESTS := top_modes_csma top_modes_full top_modes_sample top_modes_single
$(foreach t,top_modes_csma top_modes_sample top_modes_single,$(eval test-$(t) run-$(t).%: export RUN_TIMEOUT := 3600))
test-top_modes_full run-top_modes_full.%: export RUN_TIMEOUT := 14400

.PHONY: $(addprefix test-,$(PRODUCT_TESTS))
$(addprefix test-,$(PRODUCT_TESTS)): test-%:
	@$(MAKE) --no-print-directory build/test/$(top_modes_BUILD)/obj/$(top_modes_BUILD)
	@scripts/run_test.sh $* build/test/$(top_modes_BUILD)/obj/$(top_modes_BUILD) $($*_RUNS)

define PRODUCT_RUN
run-$(1).%:
	@$$(MAKE) --no-print-directory build/test/$$(top_modes_BUILD)/obj/$$(top_modes_BUILD)
	@scripts/run_test.sh --run $$* $(1) build/test/$$(top_modes_BUILD)/obj/$$(top_modes_BUILD) $$($(1)_RUNS)
endef
$(foreach t,$(PRODUCT_TESTS),$(eval $(call PRODUCT_RUN,$(t))))
