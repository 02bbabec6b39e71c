# Channel access between two stations on the loopback bench. One harness
# serves every test and picks its sequence with +test=NAME.
ACCESS_F := rtl/common/common.f rtl/top/top.f
ACCESS_CPP := dv/top/access_tests.cpp dv/top/loopback.cpp dv/top/boundary.cpp dv/top/channel_model.cpp dv/top/afe_model.cpp
ACCESS_FLAGS := $(CURDIR)/dv/top/nks_loopback_tb_top.sv -CFLAGS -I$(CURDIR)/dv/top
ACCESS_DEPS := dv/top/nks_loopback_tb_top.sv dv/top/backoff_ref.h $(wildcard dv/top/loopback*.h dv/top/boundary.h dv/top/afe_model.h dv/top/channel_model.h)

ACCESS_TESTS := top_access_regions top_access_contention top_access_adjacent top_access_mains top_access_prs_mask \
  top_access_prs_sack top_access_sack_status top_access_sack_resp top_access_reset_mains \
  top_access_region_map_reject top_access_lfsr_reload top_access_try_adjacent top_access_try_map top_access_try_ifs
UNIT_TESTS += $(ACCESS_TESTS)

$(foreach t,$(ACCESS_TESTS),$(eval $(t)_TOP := nks_loopback_tb_top))
$(foreach t,$(ACCESS_TESTS),$(eval $(t)_F := $(ACCESS_F)))
$(foreach t,$(ACCESS_TESTS),$(eval $(t)_CPP := $(ACCESS_CPP)))
$(foreach t,$(ACCESS_TESTS),$(eval $(t)_MODEL := yes))
$(foreach t,$(ACCESS_TESTS),$(eval $(t)_FLAGS := $(ACCESS_FLAGS)))
$(foreach t,$(ACCESS_TESTS),$(eval build/test/$(t)/obj/$(t): $(ACCESS_DEPS)))
$(foreach t,$(ACCESS_TESTS),$(eval build/coverage/$(t)/obj/$(t): $(ACCESS_DEPS)))

# Each run simulates 230,000 to 750,000 cycles of two stations. make test
# runs the sets of the Makefile's CI set, and make test-top_access_all and
# make regress every set.

# One beacon period of beacon, TDMA, CSMA and stay-out regions and three
# tone-map regions, with frames from both stations
top_access_regions_RUNS := +seed=1

# Both stations in one CSMA round, first draws two or more slots apart, and
# one slot apart. With +limit the deferral limit of BPC 0 is written, so the
# loser keeps its count.
top_access_contention_RUNS := "+seed=2 +priority=1 +apart=3" "+seed=4 +priority=3 +apart=4 +limit=1"
top_access_contention_all_RUNS := "+seed=1 +priority=0 +apart=2" $(top_access_contention_RUNS) \
  "+seed=3 +priority=2 +apart=2"
top_access_adjacent_RUNS := "+seed=1 +priority=2 +apart=1"
top_access_adjacent_all_RUNS := $(top_access_adjacent_RUNS) "+seed=2 +priority=0 +apart=1"

# Half of the 30 MHz band notched on both stations (+mask=1 the upper half,
# +mask=2 the lower), and a PRS of priority +high that the station at +low
# must detect under that mask. The frames of top_access_prs_sack ask for a
# SACK, which the station at +low owes while its round is lost.
top_access_prs_mask_RUNS := "+seed=1 +high=3 +low=2 +mask=1" "+seed=2 +high=1 +low=0 +mask=2"
top_access_prs_sack_RUNS := "+seed=3 +high=3 +low=2 +mask=1"

# Mains 5% faster and 5% slower than LINE_CFG, and with +jump a step of the
# mains period to that many per mille from LINE_CFG inside the first frame;
# with +shift a move of the mains phase by that many per mille there instead
top_access_mains_RUNS := "+seed=1 +step=-50 +jump=30"
top_access_mains_all_RUNS := $(top_access_mains_RUNS) "+seed=2 +step=50" "+seed=3 +step=50 +jump=-30" \
  "+seed=4 +step=0 +shift=250"

# A SACK owed while the engine holds an untaken TX status (record path held),
# and while it waits out RESP_WAIT for its own frame's response
top_access_sack_status_RUNS := +seed=1
top_access_sack_resp_RUNS := +seed=1

# mains_zc high through the reset, the first crossing half a line cycle later
top_access_reset_mains_RUNS := +seed=1

# A region-map TDMA frame that fits neither tone-map part of its link's
# region, with the tone-map boundary at AU +boundary
top_access_region_map_reject_RUNS := "+seed=1 +boundary=6" "+seed=2 +boundary=9"

# LFSR_SEED written twice with one seed, a priority-3 frame after each write
top_access_lfsr_reload_RUNS := +seed=1

# A TDMA frame that only the second of two adjacent regions of its link holds
top_access_try_adjacent_RUNS := +seed=1

# A region-map TDMA frame that only the second tone-map region of its link's region holds
top_access_try_map_RUNS := +seed=1

# Station B's frame in every period ends shortly before A's TDMA region
# (+csma=1 CSMA region), so A's first frame misses its room twice and is
# rejected, and the frame behind it goes out. With +idle=1 B's frame ends
# early enough for both frames to start at the region's first cycle.
top_access_try_ifs_RUNS := +seed=1 "+seed=2 +csma=1" "+seed=3 +idle=1" "+seed=4 +csma=1 +idle=1"

.PHONY: test-top_access_all
test-top_access_all:
	@$(MAKE) --no-print-directory $(call test_binary,top_access_regions)
	@binary=$(call test_binary,top_access_regions); status=0; \
	  scripts/run_test.sh top_access_regions $$binary $(top_access_regions_RUNS) || status=1; \
	  scripts/run_test.sh top_access_contention $$binary $(top_access_contention_all_RUNS) || status=1; \
	  scripts/run_test.sh top_access_adjacent $$binary $(top_access_adjacent_all_RUNS) || status=1; \
	  scripts/run_test.sh top_access_mains $$binary $(top_access_mains_all_RUNS) || status=1; \
	  exit $$status
