# Transmit and receive cases on the two-station loopback, built with the
# review harness, which picks the sequence by name
RXTX_TESTS := top_rxtx_underrun top_rxtx_gi743 top_rxtx_fc_held top_rxtx_probe_sizing
UNIT_TESTS += $(RXTX_TESTS)

$(foreach t,$(RXTX_TESTS),$(eval $(t)_TOP := nks_loopback_tb_top))
$(foreach t,$(RXTX_TESTS),$(eval $(t)_F := $(REVIEW_F)))
$(foreach t,$(RXTX_TESTS),$(eval $(t)_CPP := $(REVIEW_CPP)))
$(foreach t,$(RXTX_TESTS),$(eval $(t)_MODEL := yes))
$(foreach t,$(RXTX_TESTS),$(eval $(t)_FLAGS := $(REVIEW_FLAGS)))
$(foreach t,$(RXTX_TESTS),$(eval build/test/$(t)/obj/$(t): $(REVIEW_DEPS) dv/top/backoff_ref.h))
$(foreach t,$(RXTX_TESTS),$(eval build/coverage/$(t)/obj/$(t): $(REVIEW_DEPS) dv/top/backoff_ref.h))

# A TDMA frame of two PBs in one 16-QAM payload symbol. Its second body comes
# after the last sample (80,000 cycles after afe_tx_en rises), then 1,000
# samples before it.
top_rxtx_underrun_RUNS := "+seed=1 +late=80000" "+seed=2 +before_end=1000"

# Four PBs at payload GI 743 on the 30 MHz band, 4096-QAM at rate 8/9 and
# 1024-QAM at rate 16/21
top_rxtx_gi743_RUNS := "+seed=1 +qam=4096" "+seed=2 +qam=1024"

# Five and seven remote frames while B's host holds m_axis_rxfc
top_rxtx_fc_held_RUNS := "+seed=1 +frames=5" "+seed=2 +frames=7"

# The PRS 2,000 and 2,250 samples into slot 1
top_rxtx_probe_sizing_RUNS := "+seed=1 +offset=2000" "+seed=2 +offset=2250"
