# The top mode through the receive models alone, from the transmit model's DAC
# samples over the channel and converter models. It reports and does not judge,
# so it stays out of make test.
TOP_MODE_CHAIN := build/model-chain/top_mode_chain
TOP_MODE_CHAIN_CPP := dv/model/top_mode_chain.cpp dv/top/channel_model.cpp dv/top/afe_model.cpp

# The model library's variable is set after this file is read, so its path is spelt out.
TOP_MODE_MODEL_LIB := build/model/libnks_model.a

$(TOP_MODE_CHAIN): $(TOP_MODE_CHAIN_CPP) $(TOP_MODE_MODEL_LIB) $(wildcard dv/model/*.h dv/top/*.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -Wall -Idv/model -Idv/top -o $@ $(TOP_MODE_CHAIN_CPP) $(TOP_MODE_MODEL_LIB)

# MODEL_CHAIN_ARGS picks cases, for example "+band=1 +gi=556 +medium=0"
.PHONY: model-top-mode
model-top-mode: $(TOP_MODE_CHAIN)
	@$(TOP_MODE_CHAIN) $(MODEL_CHAIN_ARGS) | tee build/model-chain/top_mode.log

# The clock-offset cases at GI 556 on both bands, with the window interpolator
# and without it, then on the 50 MHz band through the channel resampler of
# reach 6,144 with the interpolator and with exact real interpolators of
# reach 128 and 1,000 in its place (receive chapter, "Interpolation")
.PHONY: model-top-mode-sco
model-top-mode-sco: $(TOP_MODE_CHAIN)
	@for interp in 1 0; do for medium in 2 3; do \
	  echo "interpolator $$interp"; $(TOP_MODE_CHAIN) +gi=556 +medium=$$medium +interp=$$interp; \
	done; done | tee build/model-chain/top_mode_sco.log
	@for exact in 0 128 1000; do for medium in 2 3; do \
	  echo "channel reach 6144, exact interpolator reach $$exact"; \
	  $(TOP_MODE_CHAIN) +gi=556 +band=1 +medium=$$medium +reach=6144 +exact=$$exact; \
	done; done | tee -a build/model-chain/top_mode_sco.log

# GI 556 on both bands over the noiseless channel and at +150 ppm, with the
# de-taper and without it (receive chapter, "De-taper")
.PHONY: model-top-mode-detaper
model-top-mode-detaper: $(TOP_MODE_CHAIN)
	@for detaper in 1 0; do for medium in 0 2; do \
	  echo "de-taper $$detaper"; $(TOP_MODE_CHAIN) +gi=556 +medium=$$medium +detaper=$$detaper; \
	done; done | tee build/model-chain/top_mode_detaper.log

# Top-mode frames on the two-station loopback, with the receive units compared
# with the models at their boundaries. The review harness picks the sequence.
TOP_MODE_F := rtl/common/common.f rtl/top/top.f
TOP_MODE_CPP := dv/top/review_tests.cpp dv/top/loopback.cpp dv/top/boundary.cpp dv/top/channel_model.cpp \
  dv/top/afe_model.cpp
TOP_MODE_FLAGS := $(CURDIR)/dv/top/nks_loopback_tb_top.sv -CFLAGS -I$(CURDIR)/dv/top
TOP_MODE_DEPS := dv/top/nks_loopback_tb_top.sv $(wildcard dv/top/loopback*.h dv/top/boundary.h dv/top/afe_model.h \
  dv/top/channel_model.h)

TOP_MODE_TESTS := top_sustained top_mode_channels
UNIT_TESTS += $(TOP_MODE_TESTS)

$(foreach t,$(TOP_MODE_TESTS),$(eval $(t)_TOP := nks_loopback_tb_top))
$(foreach t,$(TOP_MODE_TESTS),$(eval $(t)_F := $(TOP_MODE_F)))
$(foreach t,$(TOP_MODE_TESTS),$(eval $(t)_CPP := $(TOP_MODE_CPP)))
$(foreach t,$(TOP_MODE_TESTS),$(eval $(t)_MODEL := yes))
$(foreach t,$(TOP_MODE_TESTS),$(eval $(t)_FLAGS := $(TOP_MODE_FLAGS)))
$(foreach t,$(TOP_MODE_TESTS),$(eval build/test/$(t)/obj/$(t): $(TOP_MODE_DEPS)))
$(foreach t,$(TOP_MODE_TESTS),$(eval build/coverage/$(t)/obj/$(t): $(TOP_MODE_DEPS)))

# Noiseless 32-PB frames, +medium=1 three taps, +medium=2 a clock offset of
# +ppm. Three fixed cases, of which make test runs those of the Makefile's CI
# set, and all eighteen in make test-top_mode_channels_all.
top_mode_channels_RUNS := "+seed=1 +band=1 +gi=556 +medium=1" "+seed=2 +band=0 +gi=756 +medium=2 +ppm=150" \
  "+seed=3 +band=1 +gi=4712 +medium=2 +ppm=-150"
top_mode_channels_all_RUNS := $(foreach band,0 1,$(foreach gi,556 756 4712,\
  "+seed=1 +band=$(band) +gi=$(gi) +medium=1" "+seed=1 +band=$(band) +gi=$(gi) +medium=2 +ppm=150" \
  "+seed=1 +band=$(band) +gi=$(gi) +medium=2 +ppm=-150"))

# DR-13: one frame of 32 PBs, the most a frame carries, in back-to-back
# top-mode symbols on the 50 MHz band, with early stop off at the receiver.
# Run 1 decodes every PB in exactly four iterations and measures the rate, and
# run 2 at limit 16 leaves the PBs to the backlog cap and the deadline.
top_sustained_RUNS := "+seed=1 +band=1 +gi=556 +pbs=32 +limit=4 +early_stop=0" \
  "+seed=1 +band=1 +gi=556 +pbs=32 +limit=16 +early_stop=0"

# The eighteen cases run on the build of top_mode_channels, which takes its
# sequence from +test, and stay out of make test
top_mode_channels_all_BUILD = $(top_mode_channels_BUILD)
.PHONY: test-top_mode_channels_all
test-top_mode_channels_all:
	@$(MAKE) --no-print-directory $(call test_binary,top_mode_channels)
	@scripts/run_test.sh top_mode_channels_all $(call test_binary,top_mode_channels) $(top_mode_channels_all_RUNS)

# Correlation sidelobes of the SYNCP reference under the mask of every masked
# sample run, and two sound PPDUs a run through the synchronizer model with the
# mask committed (MASK_SIDELOBES_ARGS=+full=1 for the whole product). Fails if
# a frame is lost (receive chapter, "Boundary and frame timing").
MASK_SIDELOBES := build/model-chain/mask_sidelobes

$(MASK_SIDELOBES): dv/unit/top_mode/mask_sidelobes.cpp dv/unit/rx_sync/mask_frames.h dv/top/channel_model.cpp \
    dv/top/afe_model.cpp $(TOP_MODE_MODEL_LIB) $(wildcard dv/model/*.h dv/top/*.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -Wall -Idv/model -Idv/top -Idv/unit/rx_sync -o $@ dv/unit/top_mode/mask_sidelobes.cpp \
	  dv/top/channel_model.cpp dv/top/afe_model.cpp $(TOP_MODE_MODEL_LIB)

.PHONY: model-mask-sidelobes
model-mask-sidelobes: $(MASK_SIDELOBES)
	set -o pipefail; $(MASK_SIDELOBES) $(MASK_SIDELOBES_ARGS) | tee build/model-chain/mask_sidelobes.log
