# Host errors on the two-station loopback. The harness also holds the mode
# tests of dv/unit/top_modes/test.mk, which use the variables below.
MODES_F := rtl/common/common.f rtl/top/top.f
MODES_CPP := dv/top/mode_tests.cpp dv/top/error_tests.cpp dv/top/loopback.cpp dv/top/boundary.cpp \
  dv/top/channel_model.cpp dv/top/afe_model.cpp
MODES_FLAGS := $(CURDIR)/dv/top/nks_loopback_tb_top.sv -CFLAGS -I$(CURDIR)/dv/top
MODES_DEPS := dv/top/nks_loopback_tb_top.sv dv/top/mode_plan.h dv/top/mode_bench.h dv/top/backoff_ref.h \
  $(wildcard dv/top/loopback*.h dv/top/boundary.h dv/top/afe_model.h dv/top/channel_model.h)

ERRORS_TESTS := top_errors_backpressure top_errors_refused top_errors_lost_round top_errors_rejected top_errors_stalls \
  top_errors_impulse_records top_errors_commit_in_flight top_errors_mask_swap
UNIT_TESTS += $(ERRORS_TESTS)

$(foreach t,$(ERRORS_TESTS),$(eval $(t)_TOP := nks_loopback_tb_top))
$(foreach t,$(ERRORS_TESTS),$(eval $(t)_F := $(MODES_F)))
$(foreach t,$(ERRORS_TESTS),$(eval $(t)_CPP := $(MODES_CPP)))
$(foreach t,$(ERRORS_TESTS),$(eval $(t)_MODEL := yes))
$(foreach t,$(ERRORS_TESTS),$(eval $(t)_FLAGS := $(MODES_FLAGS)))
$(foreach t,$(ERRORS_TESTS),$(eval build/test/$(t)/obj/$(t): $(MODES_DEPS)))
$(foreach t,$(ERRORS_TESTS),$(eval build/coverage/$(t)/obj/$(t): $(MODES_DEPS)))

# The host stalls B's RX streams through a frame of 8 PBs, which are sent
# again with the host reading
top_errors_backpressure_RUNS := "+seed=1 +pbs=8"

# A frame of 20 PBs waits in B's status FIFO, so the next one is refused while
# B's own frame, queued in the same cycle, is in back-off
top_errors_refused_RUNS := "+seed=1 +pbs=20"

# B queues a frame as A's 8-PB PPDU starts and takes its preamble for a PRS,
# with B's EIFS at 200,000 cycles
top_errors_lost_round_RUNS := "+seed=1 +pbs=8 +eifs=200000"

# A 40-PB descriptor, a frame of more than 4,095 symbols and an aborted frame
top_errors_rejected_RUNS := +seed=1

# Both TX streams stall for 600 cycles before each descriptor word and at
# the start, second word, middle and last word of each of 3 bodies, one frame
# a point (about 170,000 cycles each), five points a run
top_errors_stalls_RUNS := "+seed=1 +stall=600 +first=0 +count=5" "+seed=2 +stall=600 +first=5 +count=5" \
  "+seed=3 +stall=600 +first=10 +count=5"

# A burst 30 times the payload RMS on two payload symbols of a QPSK frame at
# rate 1/2, first with B's host stalled so that PBs past the body buffer are
# dropped, then with the host reading. The PBs not received are sent again.
top_errors_impulse_records_RUNS := "+seed=1 +pbs=8 +hit=1 +hits=2 +stall=1 +max_cycles=3000000" \
  "+seed=2 +pbs=12 +hit=3 +hits=2 +stall=0 +max_cycles=3000000"

# B commits 2,000 samples after a frame's preamble at its ADC, between the
# preamble block and the FC block: a QPSK map into the logical map of A's
# 64-QAM frames, so the next frame gives short PBs, which are sent again, and
# then a mask with 16 carriers notched, which A then commits as well, with
# the synchronizer model on B
top_errors_commit_in_flight_RUNS := "+seed=1 +pbs=8 +mask=0 +max_cycles=3000000" \
  "+seed=2 +pbs=8 +mask=1 +sync_model=1 +max_cycles=3000000"

# B holds the reset mask while A sends on the 30 MHz band with carriers from
# 652 up notched, and B commits A's mask at one moment of A's 2-PB frame: in
# the preamble before detection, in the FC symbol (2,000 samples in) or in the
# payload, then commits it again at the same moment of the next frame. The
# channel's latency of 4,096 samples leaves time to time a commit into the
# preamble. B's synchronizer model swaps at the unit's sample.
top_errors_mask_swap_RUNS := "+seed=1 +moment=0 +offset=64 +max_cycles=3000000" \
  "+seed=2 +moment=1 +offset=2000 +max_cycles=3000000" "+seed=3 +moment=2 +offset=1000 +max_cycles=3000000" \
  "+seed=4 +moment=0 +offset=1200 +max_cycles=3000000"
