# Top-level cases of the design review on the two-station loopback. One
# harness serves every test and picks its sequence by name.
REVIEW_F := rtl/common/common.f rtl/top/top.f
REVIEW_CPP := dv/top/review_tests.cpp dv/top/loopback.cpp dv/top/boundary.cpp dv/top/channel_model.cpp dv/top/afe_model.cpp
REVIEW_FLAGS := $(CURDIR)/dv/top/nks_loopback_tb_top.sv -CFLAGS -I$(CURDIR)/dv/top
REVIEW_DEPS := dv/top/nks_loopback_tb_top.sv $(wildcard dv/top/loopback*.h dv/top/boundary.h dv/top/afe_model.h dv/top/channel_model.h)

REVIEW_TESTS := top_review_frames top_review_sco top_review_commits top_review_underrun \
  top_review_top_mode top_review_tone top_review_tone_strong top_review_mask_detect \
  top_review_mask_blocks top_review_mask_sparse
UNIT_TESTS += $(REVIEW_TESTS)

$(foreach t,$(REVIEW_TESTS),$(eval $(t)_TOP := nks_loopback_tb_top))
$(foreach t,$(REVIEW_TESTS),$(eval $(t)_F := $(REVIEW_F)))
$(foreach t,$(REVIEW_TESTS),$(eval $(t)_CPP := $(REVIEW_CPP)))
$(foreach t,$(REVIEW_TESTS),$(eval $(t)_MODEL := yes))
$(foreach t,$(REVIEW_TESTS),$(eval $(t)_FLAGS := $(REVIEW_FLAGS)))
$(foreach t,$(REVIEW_TESTS),$(eval build/test/$(t)/obj/$(t): $(REVIEW_DEPS)))
$(foreach t,$(REVIEW_TESTS),$(eval build/coverage/$(t)/obj/$(t): $(REVIEW_DEPS)))

# Each run stays near three minutes of wall time, so long frames get runs of
# their own.

# QPSK at rate 1/2, 136-octet PBs: frames of 1 to 20 PBs until 16 PBs are spent
top_review_frames_RUNS := +seed=1 +seed=2 +seed=3

# DR-01: one long frame under a clock offset, the design review's 40 ppm at
# GI 556 and the receive chapter's 150 ppm either way
top_review_sco_RUNS := "+seed=1 +ppm=40 +gi=556 +pbs=14" "+seed=2 +ppm=150 +gi=556 +pbs=12" \
  "+seed=3 +ppm=-150 +gi=556 +pbs=12"

# DR-02: a map commit from A to B, then mask commits from B to A on each band
top_review_commits_RUNS := "+seed=1 +mask=0" "+seed=2 +mask=1 +band=0" "+seed=3 +mask=1 +band=1"

# DR-09: the PB stream runs dry inside a payload symbol, and before the first
top_review_underrun_RUNS := "+seed=1 +pbs=6 +ready=2" "+seed=2 +pbs=3 +ready=0"

# DR-04: the top mode clean, then with impulses and an iteration limit of 16,
# and clean on the 30 MHz band
top_review_top_mode_RUNS := "+seed=1 +impulses=0" "+seed=2 +impulses=1" "+seed=3 +impulses=0 +band=0"

# DR-14: a steady tone 10 dB below the SYNCP, and one as strong as the SYNCP
top_review_tone_RUNS := +seed=1
top_review_tone_strong_RUNS := +seed=1

# Frames after two mask commits made on both stations while idle: the 30 MHz
# band's carriers from 652 up notched, then those below 652
top_review_mask_detect_RUNS := +seed=1

# The same with SYNCP carriers kept in alternate blocks of four, then the
# other blocks
top_review_mask_blocks_RUNS := +seed=1

# A mask of ten kept SYNCP carriers, which both stations must refuse, then
# notches over those ten. Run 2 keeps exactly 18 SYNCP carriers in one run,
# on the 50 MHz band and then on the 30 MHz band.
top_review_mask_sparse_RUNS := +seed=1 "+seed=2 +syncp_min=1"
