SHELL := bash
.SUFFIXES:
.DEFAULT_GOAL := all

JOBS ?= 4
CXX ?= g++
CXXFLAGS_COMMON := -O2 -std=c++17

include tools/tools.mk
include rtl/builds.mk
include $(sort $(wildcard dv/unit/*/test.mk dv/formal/*/test.mk formal/*/formal.mk))
include dv/model/test.mk

VLT_WAIVERS := rtl/lint/verilator.vlt
MACRO_MODELS := $(sort $(wildcard rtl/common/sim/*.sv))
RTL_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f') $(VLT_WAIVERS)
TB_HEADERS := $(wildcard dv/unit/common/*.h)

.PHONY: all lint elab test model mutants help check-tools list-tests synth pnr coverage equiv formal
all: lint test elab

check-tools:
	@for tool in $(EDA_TOOLS) verilator slang; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@echo "tools found: $(EDA_TOOLS) verilator slang"

help:
	@echo "make lint | test | elab | model | test-NAME | coverage | formal | mutants | synth | equiv | pnr"
	@echo "tests: $(UNIT_TESTS)"

# -----------------------------------------------------------------------------
# REFERENCE MODEL
# -----------------------------------------------------------------------------
# Files that define main are the model's own test programs and stay out of the library.
MODEL_SOURCES := $(if $(wildcard dv/model/*.cpp),$(shell grep -L '^int main' dv/model/*.cpp))
MODEL_OBJECTS := $(MODEL_SOURCES:dv/model/%.cpp=build/model/%.o)
MODEL_LIB := build/model/libnks_model.a

model: $(MODEL_LIB)

# The accuracy study; its quick form runs as the model test study_quick
include dv/study/study.mk

$(MODEL_LIB): $(MODEL_OBJECTS)
	@mkdir -p $(@D)
	@if [ -z "$(MODEL_OBJECTS)" ]; then echo "no model sources in dv/model"; exit 1; fi
	rm -f $@
	ar rcs $@ $^

build/model/%.o: dv/model/%.cpp $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -Wall -Idv/model -c -o $@ $<

# -----------------------------------------------------------------------------
# LINT
# -----------------------------------------------------------------------------
# Every shipped build is linted twice: as simulated, and as synthesis reads it
# with the macro models in place of the platform's memories.
LINT_SYN_VIEW = -DSYNTHESIS -F rtl/common/sim/macros.f

lint: $(addprefix lint-,$(LINT_TOPS))
	@echo "lint passed: $(LINT_TOPS)"

lint-%:
	@test -n "$($*_FILES)" || { echo "$*_FILES is not set in rtl/builds.mk"; exit 1; }
	verilator --lint-only -Wall $(VLT_WAIVERS) $(addprefix -F ,$($*_FILES)) --top-module $*
	verilator --lint-only -Wall $(VLT_WAIVERS) $(addprefix -F ,$($*_FILES)) $(LINT_SYN_VIEW) --top-module $*
	slang -q -Werror $(addprefix -F ,$($*_FILES)) --top $*
	slang -q -Werror $(addprefix -F ,$($*_FILES)) $(LINT_SYN_VIEW) --top $*

# -----------------------------------------------------------------------------
# ELABORATION
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(ELAB_TOPS))
	@echo "elab passed: $(ELAB_TOPS)"

elab-%:
	@test -n "$($*_FILES)" || { echo "$*_FILES is not set in rtl/builds.mk"; exit 1; }
	@mkdir -p build/elab
	@echo "elab $*"
	@$(call SYN_ELAB_CMD,$*,$($*_FILES)) > build/elab/$*.log 2>&1; status=$$?; \
	  grep -E '^(Warning|ERROR)' build/elab/$*.log; \
	  if [ $$status -ne 0 ]; then echo "elab of $* failed, see build/elab/$*.log"; exit 1; fi

# -----------------------------------------------------------------------------
# SYNTHESIS AND LAYOUT
# -----------------------------------------------------------------------------
TOP ?= $(firstword $(ELAB_TOPS))
NUM_CORES ?= 4

synth:
	@test -n "$($(TOP)_FILES)" || { echo "$(TOP)_FILES is not set in rtl/builds.mk"; exit 1; }
	$(call SYN_SYNTH,$(TOP),build/synth/$(TOP),$($(TOP)_FILES))

equiv: synth
	$(call SYN_EQUIV,$(TOP),$($(TOP)_FILES))

# The flow's own synthesis step only copies the netlist in
pnr: synth
	mkdir -p build/pnr/$(TOP)
	cd build/pnr/$(TOP) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  NKS_ROOT=$(CURDIR) DESIGN_NAME=$(TOP) NUM_CORES=$(NUM_CORES) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/build/synth/$(TOP)/$(TOP).v $(PNR_FLOW_VARS) \
	  WORK_HOME=$(CURDIR)/build/pnr/$(TOP)

# -----------------------------------------------------------------------------
# UNIT TESTS
# -----------------------------------------------------------------------------
# Each dv/unit/*/test.mk adds its tests to UNIT_TESTS and sets, for a test NAME:
# NAME_TOP (top module), NAME_F (.f files, rtl/common/common.f first), NAME_CPP
# (C++ harness), NAME_MODEL (yes to link the reference model), NAME_FLAGS (more
# simulator options) and NAME_RUNS (quoted plusarg sets, one run each). Tests
# listed in dv/known_failing.txt, one name and a reason a line, still run, and
# their failures do not fail make test.
TB_INCLUDES := -I$(CURDIR)/dv/unit/common -I$(CURDIR)/dv/model
SIM_FLAGS := --cc --exe --build -j $(JOBS) --assert --x-initial unique --x-assign unique -Wno-fatal \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

define TEST_RULES
build/test/$(1)/obj/$(1): $$($(1)_CPP) $$(RTL_SOURCES) $$(TB_HEADERS) $$(wildcard dv/unit/*/test.mk) \
    $(if $(filter yes,$($(1)_MODEL)),$(MODEL_LIB))
	@rm -f $$@
	@mkdir -p build/test/$(1)
	@echo "build $(1)"
	@$$(SIM_VERILATE) $$(SIM_FLAGS) $$(VLT_WAIVERS) --top-module $$($(1)_TOP) \
	  $$(addprefix -F ,$$($(1)_F)) $$($(1)_FLAGS) $$(abspath $$($(1)_CPP)) \
	  -CFLAGS '-O2 -DNKS_TEST_NAME=\"$(1)\" $$(TB_INCLUDES)' \
	  $(if $(filter yes,$($(1)_MODEL)),-LDFLAGS $(CURDIR)/$(MODEL_LIB)) \
	  -Mdir build/test/$(1)/obj -o $(1) > build/test/$(1)/build.log 2>&1 \
	  || { tail -n 20 build/test/$(1)/build.log; rm -f $$@; exit 1; }

.PHONY: test-$(1)
test-$(1):
	@$$(MAKE) --no-print-directory build/test/$(1)/obj/$(1) || true
	@scripts/run_test.sh $(1) build/test/$(1)/obj/$(1) $$($(1)_RUNS)
endef

$(foreach t,$(UNIT_TESTS),$(eval $(call TEST_RULES,$(t))))

# Deliberate test bugs from dv/mutants.tsv, each run on a copy of the tree
MUTANT_JOBS ?= 2

mutants: $(MODEL_LIB)
	python3 scripts/mutants.py run --jobs $(MUTANT_JOBS)
	python3 scripts/mutants.py equiv

# Survivors marked equivalent in the table, each proved with formal/mutants/m<id>.eqy
mutants-equiv:
	python3 scripts/mutants.py equiv

# One line a test: name, top and .f files, read by scripts/mutants.py
list-tests:
	@$(foreach t,$(UNIT_TESTS),echo "$(t)|$($(t)_TOP)|$(strip $($(t)_F))";)

# -----------------------------------------------------------------------------
# FORMAL
# -----------------------------------------------------------------------------
# Each formal/<unit>/formal.mk defines a target formal-<unit> of its own, and
# each job dv/formal/*/<name>.sby is proved with all its tasks by formal-<name>.
# The folders run TEST_JOBS at a time. A failed or undecided task fails the
# target.
FORMAL_UNITS := $(patsubst formal/%/formal.mk,%,$(wildcard formal/*/formal.mk))
FORMAL_SBY := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_CHECKS := $(basename $(notdir $(FORMAL_SBY)))

formal:
	@mkdir -p build/formal
	@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) -Otarget $(addprefix formal-,$(FORMAL_UNITS) $(FORMAL_CHECKS))

define FORMAL_CHECK
.PHONY: formal-$(1)
formal-$(1):
	@mkdir -p build/formal
	@( cd $(dir $(2)) && TMPDIR=/tmp sby -f --prefix $(CURDIR)/build/formal/$(1) $(1).sby ) \
	  > build/formal/$(1).log 2>&1; status=$$$$?; \
	  grep -E 'DONE \(' build/formal/$(1).log || echo "$(1): no result"; exit $$$$status
endef

$(foreach sby,$(FORMAL_SBY),$(eval $(call FORMAL_CHECK,$(basename $(notdir $(sby))),$(sby))))

# The proof tool copies only the [files] of a job into its work folder, so
# before the proofs of a folder run, every source that a job's script names,
# and every entry of a .f list it reads, must be listed there.
define FORMAL_FILES
formal-$(1): formal-files-$(1)
.PHONY: formal-files-$(1)
formal-files-$(1):
	@python3 scripts/check_sby_files.py $(2)
endef

$(foreach unit,$(FORMAL_UNITS),$(eval $(call FORMAL_FILES,$(unit),$(wildcard formal/$(unit)/*.sby))))
$(foreach sby,$(FORMAL_SBY),$(eval $(call FORMAL_FILES,$(basename $(notdir $(sby))),$(sby))))


# -----------------------------------------------------------------------------
# COVERAGE
# -----------------------------------------------------------------------------
# The simulator counts no coverage, so these builds use Verilator itself.
# Harnesses write their counts through nks::Bench in dv/unit/common.
COVERAGE_FLAGS := --cc --exe --build -j $(JOBS) --assert --coverage-line --coverage-user \
  --x-initial unique --x-assign unique -Wno-fatal -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

define COVERAGE_RULES
build/coverage/$(1)/obj/$(1): $$($(1)_CPP) $$(RTL_SOURCES) $$(TB_HEADERS) $$(wildcard dv/unit/*/test.mk) \
    $(if $(filter yes,$($(1)_MODEL)),$(MODEL_LIB))
	@rm -f $$@
	@mkdir -p build/coverage/$(1)
	@echo "coverage build $(1)"
	@verilator $$(COVERAGE_FLAGS) $$(VLT_WAIVERS) --top-module $$($(1)_TOP) \
	  $$(addprefix -F ,$$($(1)_F)) $$($(1)_FLAGS) $$(abspath $$($(1)_CPP)) \
	  -CFLAGS '-O2 -DNKS_TEST_NAME=\"$(1)\" $$(TB_INCLUDES)' \
	  $(if $(filter yes,$($(1)_MODEL)),-LDFLAGS $(CURDIR)/$(MODEL_LIB)) \
	  -Mdir build/coverage/$(1)/obj -o $(1) > build/coverage/$(1)/build.log 2>&1 \
	  || { tail -n 20 build/coverage/$(1)/build.log; rm -f $$@; exit 1; }

.PHONY: coverage-$(1)
coverage-$(1):
	@$$(MAKE) --no-print-directory build/coverage/$(1)/obj/$(1) || true
	@rm -f build/coverage/$(1)/*.dat
	@COVERAGE_DIR=build/coverage/$(1) scripts/run_test.sh $(1) build/coverage/$(1)/obj/$(1) $$($(1)_RUNS)
endef

$(foreach t,$(UNIT_TESTS),$(eval $(call COVERAGE_RULES,$(t))))

coverage:
	@mkdir -p build/coverage
	@rm -f build/coverage/results.log
	@$(if $(MODEL_TESTS),$(MAKE) --no-print-directory $(MODEL_LIB) || true)
	@printf '%s\n' $(UNIT_TESTS) | xargs -P $(TEST_JOBS) -I {} sh -c \
	  '$(MAKE) --no-print-directory coverage-{} > build/coverage/{}.out 2>&1; cat build/coverage/{}.out' \
	  | tee build/coverage/results.log
	@scripts/run_test.sh --summary build/coverage/results.log || true
	python3 scripts/coverage.py build/coverage/*/*.dat

# Tests run TEST_JOBS at a time, and each prints its lines when it ends.
TEST_JOBS ?= 1

MODEL_TESTS := $(strip $(foreach t,$(UNIT_TESTS),$(if $(filter yes,$($(t)_MODEL)),$(t))))

# The model library is built once up front, so parallel tests do not race on it.
# Each run counts its own copy of the lines, so that two runs in one tree do
# not count each other's.
test:
	@mkdir -p build/test
	@$(if $(MODEL_TESTS)$(MODEL_SELFTESTS),$(MAKE) --no-print-directory $(MODEL_LIB) || true)
	@results=build/test/results-$$$$.log; \
	  printf '%s\n' $(UNIT_TESTS) $(MODEL_SELFTESTS) | xargs -P $(TEST_JOBS) -I {} sh -c \
	    '$(MAKE) --no-print-directory test-{} > build/test/{}.out 2>&1; cat build/test/{}.out' \
	    | tee $$results; \
	  cp $$results build/test/results.log; \
	  scripts/run_test.sh --summary $$results; status=$$?; rm -f $$results; exit $$status
