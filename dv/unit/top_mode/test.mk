# The top mode through the receive models alone, from the transmit model's DAC
# samples over the channel and converter models. It reports and does not judge,
# so it stays out of make test.
TOP_MODE_CHAIN := build/model-chain/top_mode_chain
TOP_MODE_CHAIN_CPP := dv/model/top_mode_chain.cpp dv/top/channel_model.cpp dv/top/afe_model.cpp

$(TOP_MODE_CHAIN): $(TOP_MODE_CHAIN_CPP) $(MODEL_LIB) $(wildcard dv/model/*.h dv/top/*.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -Wall -Idv/model -Idv/top -o $@ $(TOP_MODE_CHAIN_CPP) $(MODEL_LIB)

# MODEL_CHAIN_ARGS picks cases, for example "+band=1 +gi=556 +medium=0"
.PHONY: model-top-mode
model-top-mode: $(TOP_MODE_CHAIN)
	@$(TOP_MODE_CHAIN) $(MODEL_CHAIN_ARGS) | tee build/model-chain/top_mode.log
