# Accuracy study of the fixed-point receive model against the double model.
# The full sweep runs outside CI; its quick form is the model test study_quick.

STUDY_BIN := build/study/study

$(STUDY_BIN): dv/study/study.cpp $(MODEL_LIB) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -Wall -Idv/model -o $@ dv/study/study.cpp $(MODEL_LIB) -lpthread

.PHONY: study
study: $(STUDY_BIN)
	set -o pipefail; $(STUDY_BIN) --threads=4 | tee $(dir $(STUDY_BIN))study.log
