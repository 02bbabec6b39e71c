# Accuracy study of the fixed-point receive model against the double model.
# The full sweeps run outside CI. Their quick forms are the model tests
# study_quick (constellation level) and chain_quick (whole receive chain).

STUDY_BIN := build/study/study
CHAIN_BIN := build/study/chain
STUDY_THREADS ?= 3
CHAIN_FLAGS ?=

$(STUDY_BIN): dv/study/study.cpp $(MODEL_LIB) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -Wall -Idv/model -o $@ dv/study/study.cpp $(MODEL_LIB) -lpthread

$(CHAIN_BIN): dv/study/chain.cpp dv/top/afe_model.cpp $(MODEL_LIB) $(wildcard dv/model/*.h dv/top/afe_model.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -Wall -Idv/model -Idv/top -o $@ dv/study/chain.cpp dv/top/afe_model.cpp \
	  $(MODEL_LIB) -lpthread

.PHONY: study study-chain study-chain-ideal study-thresholds
study: $(STUDY_BIN)
	set -o pipefail; $(STUDY_BIN) --threads=$(STUDY_THREADS) | tee $(dir $(STUDY_BIN))study.log

study-chain: $(CHAIN_BIN)
	set -o pipefail; $(CHAIN_BIN) --threads=$(STUDY_THREADS) --pbs=300 $(CHAIN_FLAGS) | tee $(dir $(CHAIN_BIN))chain.log

study-chain-ideal: $(CHAIN_BIN)
	set -o pipefail; $(CHAIN_BIN) --threads=$(STUDY_THREADS) --pbs=300 --ideal-timing $(CHAIN_FLAGS) | \
	  tee $(dir $(CHAIN_BIN))chain_ideal.log

study-thresholds: $(CHAIN_BIN)
	set -o pipefail; $(CHAIN_BIN) --thresholds --threads=$(STUDY_THREADS) --pbs=300 $(CHAIN_FLAGS) | \
	  tee $(dir $(CHAIN_BIN))thresholds.log
