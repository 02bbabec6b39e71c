# Model self-tests. Each is a plain C++ program linked with the model library
# that prints one PASS or FAIL line per run. They build into build/model-tests/
# and run through scripts/run_test.sh like the unit tests. The list is
# MODEL_SELFTESTS, so it does not clash with the Makefile's MODEL_TESTS.

MODEL_SELFTESTS += selftest_tx_bits
selftest_tx_bits_CPP := dv/model/selftest_tx_bits.cpp
selftest_tx_bits_RUNS := +seed=1 +seed=2

MODEL_SELFTESTS += selftest_tx_map
selftest_tx_map_CPP := dv/model/selftest_tx_map.cpp
selftest_tx_map_RUNS := +seed=1 +seed=2

MODEL_SELFTESTS += selftest_tx_fft
selftest_tx_fft_CPP := dv/model/selftest_tx_fft.cpp
selftest_tx_fft_RUNS := +seed=1 +seed=2

MODEL_SELFTESTS += selftest_tx_shape
selftest_tx_shape_CPP := dv/model/selftest_tx_shape.cpp
selftest_tx_shape_RUNS := +seed=1 +seed=2

MODEL_SELFTESTS += selftest_tx_frames
selftest_tx_frames_CPP := dv/model/selftest_tx_frames.cpp
selftest_tx_frames_RUNS := +seed=1 +seed=2

MODEL_SELFTESTS += selftest_tx_window
selftest_tx_window_CPP := dv/model/selftest_tx_window.cpp
selftest_tx_window_RUNS := +seed=1

MODEL_SELFTESTS += selftest_tx_robo
selftest_tx_robo_CPP := dv/model/selftest_tx_robo.cpp
selftest_tx_robo_RUNS := +seed=1

MODEL_SELFTESTS += test_channel
test_channel_CPP := dv/top/test_channel.cpp dv/top/channel_model.cpp
test_channel_RUNS := +seed=1 +seed=2

MODEL_SELFTESTS += test_channel_afe
test_channel_afe_CPP := dv/top/test_channel_afe.cpp dv/top/channel_model.cpp dv/top/afe_model.cpp
test_channel_afe_RUNS := +seed=1

MODEL_SELFTESTS += test_channel_frames
test_channel_frames_CPP := dv/top/test_channel_frames.cpp dv/top/channel_model.cpp dv/top/afe_model.cpp
test_channel_frames_RUNS := +seed=1 +seed=2

MODEL_SELFTESTS += selftest_rx
selftest_rx_CPP := dv/model/selftest_rx.cpp
selftest_rx_RUNS := +seed=1 +seed=2

MODEL_SELFTESTS += study_quick
study_quick_CPP := dv/study/study.cpp
study_quick_RUNS := "--quick --threads=2"

MODEL_SELFTESTS += chain_quick
chain_quick_CPP := dv/study/chain.cpp dv/top/afe_model.cpp
chain_quick_RUNS := "--quick --threads=2"

MODEL_SELFTESTS += selftest_chest
selftest_chest_CPP := dv/model/selftest_chest.cpp
selftest_chest_RUNS := +seed=1 +seed=2 +seed=3

MODEL_SELFTESTS += selftest_sync
selftest_sync_CPP := dv/model/selftest_sync.cpp
selftest_sync_RUNS := +seed=1 +seed=2 +seed=3

MODEL_SELFTESTS += selftest_tonemap
selftest_tonemap_CPP := dv/model/tonemap_selftest.cpp
selftest_tonemap_RUNS := +seed=1 +seed=2

# Every frame of the pairwise plan in dv/top/mode_plan.h, through the
# time-domain and the frequency-domain paths
MODEL_SELFTESTS += selftest_modes
selftest_modes_CPP := dv/model/selftest_modes.cpp
selftest_modes_RUNS := +seed=1 "+seed=1 --frequency"

MODEL_TEST_DIR ?= build/model-tests
MODEL_TEST_LIB ?= build/model/libnks_model.a

define MODEL_TEST_RULES
$(MODEL_TEST_DIR)/$(1)/obj/$(1): $$($(1)_CPP) $$(MODEL_TEST_LIB) $$(wildcard dv/model/*.h dv/top/*.h)
	@rm -f $$@
	@mkdir -p $$(@D)
	@echo "build $(1)"
	@$$(CXX) -O2 -std=c++17 -Wall -Idv/model -Idv/top -o $$@ $$($(1)_CPP) $$(MODEL_TEST_LIB) \
	  > $(MODEL_TEST_DIR)/$(1)/build.log 2>&1 || { tail -n 20 $(MODEL_TEST_DIR)/$(1)/build.log; rm -f $$@; exit 1; }

.PHONY: test-$(1)
test-$(1):
	@$$(MAKE) --no-print-directory -f $$(firstword $$(MAKEFILE_LIST)) $(MODEL_TEST_DIR)/$(1)/obj/$(1) || true
	@scripts/run_test.sh $(1) $(MODEL_TEST_DIR)/$(1)/obj/$(1) $$($(1)_RUNS)
endef

$(foreach t,$(MODEL_SELFTESTS),$(eval $(call MODEL_TEST_RULES,$(t))))

.PHONY: model-tests
model-tests:
	@status=0; for t in $(MODEL_SELFTESTS); do $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) test-$$t || status=1; done; exit $$status

# The whole mode product of dv/top/mode_plan.h (1,512 frames), outside make test
selftest_modes_full_CPP := dv/model/selftest_modes.cpp
selftest_modes_full_RUNS := "+seed=1 --full" "+seed=1 --full --frequency"
$(eval $(call MODEL_TEST_RULES,selftest_modes_full))
