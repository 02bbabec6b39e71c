# Preamble detection at the top level: the two-station loopback under steady
# tones and under impulse bursts on the preamble. One harness serves every test
# and picks its sequence by name.
SYNC_TOP_F := rtl/common/common.f rtl/top/top.f
SYNC_TOP_CPP := dv/top/sync_tests.cpp dv/top/boundary.cpp dv/top/loopback.cpp dv/top/channel_model.cpp dv/top/afe_model.cpp
SYNC_TOP_FLAGS := $(CURDIR)/dv/top/nks_loopback_tb_top.sv -CFLAGS -I$(CURDIR)/dv/top
SYNC_TOP_DEPS := dv/top/nks_loopback_tb_top.sv $(wildcard dv/top/loopback*.h dv/top/afe_model.h dv/top/channel_model.h)

SYNC_TOP_TESTS := top_sync_tones top_sync_tone_above top_sync_burst
UNIT_TESTS += $(SYNC_TOP_TESTS)

$(foreach t,$(SYNC_TOP_TESTS),$(eval $(t)_TOP := nks_loopback_tb_top))
$(foreach t,$(SYNC_TOP_TESTS),$(eval $(t)_F := $(SYNC_TOP_F)))
$(foreach t,$(SYNC_TOP_TESTS),$(eval $(t)_CPP := $(SYNC_TOP_CPP)))
$(foreach t,$(SYNC_TOP_TESTS),$(eval $(t)_MODEL := yes))
$(foreach t,$(SYNC_TOP_TESTS),$(eval $(t)_FLAGS := $(SYNC_TOP_FLAGS)))
$(foreach t,$(SYNC_TOP_TESTS),$(eval build/test/$(t)/obj/$(t): $(SYNC_TOP_DEPS)))
$(foreach t,$(SYNC_TOP_TESTS),$(eval build/coverage/$(t)/obj/$(t): $(SYNC_TOP_DEPS)))

# Two tones as strong as the SYNCP, one on the carrier grid at 9.765625 MHz
# and one off it, with noise 20 dB below the SYNCP; then the on-grid tone at
# 27.34375 MHz alone with noise 10 dB below; then the off-grid tone alone at
# +40 ppm
top_sync_tones_RUNS := +seed=1 "+seed=2 +tone_hz=27343750 +second=0 +snr=10" \
  "+seed=3 +tone_hz=21234567 +second=0 +ppm=40"

# The 9.765625 MHz tone 10 dB above the SYNCP's power
top_sync_tone_above_RUNS := +seed=1

# A 200-sample burst 30 dB above the SYNCP, locked to the mains phase, centred
# on the SYNCP/SYNCM crossfade and in each averaged SYNCP period in turn
top_sync_burst_RUNS := "+seed=1 +at=3964" "+seed=2 +at=1760" "+seed=3 +at=2272" "+seed=4 +at=2784" \
  "+seed=5 +at=3296"
