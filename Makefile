SHELL := bash
.SUFFIXES:
.DEFAULT_GOAL := all

JOBS ?= 2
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

.PHONY: all lint elab test model mutants help check-tools list-tests synth pnr coverage equiv formal ci
all: lint test elab

check-tools:
	@for tool in $(EDA_TOOLS) verilator slang; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@echo "tools found: $(EDA_TOOLS) verilator slang"

help:
	@echo "make ci | lint | test | regress | elab | model | test-NAME | run-NAME.K | coverage | coverage-ci | formal | mutants | synth | synth-paths | equiv | pnr | equiv-routed | gls | gls-rtl"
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
# Lint, tests and proofs run TEST_JOBS at a time. The whole block takes
# longest to lint, so it starts first.
TEST_JOBS ?= 1
top_first = $(filter nks_top,$(1)) $(filter-out nks_top,$(1))

# Every shipped build is linted twice, as two targets: as simulated, and as
# synthesis reads it with the macro models in place of the platform's memories.
LINT_SYN_VIEW = -DSYNTHESIS -F rtl/common/sim/macros.f

lint:
	@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) -Otarget \
	  $(foreach top,$(call top_first,$(LINT_TOPS)),lint-sim-$(top) lint-syn-$(top))
	@echo "lint passed: $(LINT_TOPS)"

lint-%: lint-sim-% lint-syn-%
	@:

lint-sim-%:
	@test -n "$($*_FILES)" || { echo "$*_FILES is not set in rtl/builds.mk"; exit 1; }
	verilator --lint-only -Wall $(VLT_WAIVERS) $(addprefix -F ,$($*_FILES)) --top-module $*
	slang -q -Werror $(addprefix -F ,$($*_FILES)) --top $*

lint-syn-%:
	@test -n "$($*_FILES)" || { echo "$*_FILES is not set in rtl/builds.mk"; exit 1; }
	verilator --lint-only -Wall $(VLT_WAIVERS) $(addprefix -F ,$($*_FILES)) $(LINT_SYN_VIEW) --top-module $*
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

# Every flop of nks_common_sample and of nks_top is cleared by its own reset
# synchronizer, which the equivalence check proves apart from the rest
nks_common_sample_RESET_SYNC := u_reset_sync
nks_top_RESET_SYNC := u_reset_sync
nks_top_EQUIV_WALL_S := 2400

equiv: synth
	$(call SYN_EQUIV,$(TOP),build/synth/$(TOP)/$(TOP).v,build/synth/$(TOP)/eq,$($(TOP)_FILES))

# The routed netlist of the last make pnr, against the RTL as it is now
.PHONY: equiv-routed
equiv-routed:
	@test -n "$($(TOP)_FILES)" || { echo "$(TOP)_FILES is not set in rtl/builds.mk"; exit 1; }
	$(call SYN_EQUIV,$(TOP),build/pnr/$(TOP)/results/asap7/$(TOP)/base/6_final.v,build/equiv/$(TOP),$($(TOP)_FILES))

# The worst paths between the units of the synthesized nks_top, one a pair of
# register buses. The reset synchronizer drives every clear and is left out.
PATH_UNITS := u_host u_rx_flight u_cae u_tx_status u_tx_bits u_mapper u_fft_arb u_fft u_fft_route u_shaper \
  u_rx_sync u_chest u_sound_region u_tonemap u_demapper u_turbo_dec u_rx_back
PATH_SLACK_LIMIT ?= 400
PATH_COUNT ?= 10

.PHONY: synth-paths
synth-paths:
	@test -f build/synth/nks_top/nks_top.v || { echo "no netlist of nks_top, run make synth TOP=nks_top"; exit 1; }
	$(call SYN_PATHS,build/synth/nks_top/nks_top.v,$(PATH_SLACK_LIMIT),$(PATH_UNITS),$(PATH_COUNT),build/synth/nks_top/inter_unit_paths.txt)
	@cat build/synth/nks_top/inter_unit_paths.txt

# The flow's own synthesis step only copies the netlist in
pnr: synth
	mkdir -p build/pnr/$(TOP)
	cd build/pnr/$(TOP) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  NKS_ROOT=$(CURDIR) DESIGN_NAME=$(TOP) NUM_CORES=$(NUM_CORES) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/build/synth/$(TOP)/$(TOP).v $(PNR_FLOW_VARS) \
	  WORK_HOME=$(CURDIR)/build/pnr/$(TOP)

# -----------------------------------------------------------------------------
# GATE-LEVEL SIMULATION
# -----------------------------------------------------------------------------
# The reset test of dv/gls on the synthesized netlist of nks_top, in four
# states and from unknown state, once a seed. The kit's cell models run
# without timing, with the macro models of rtl/common/sim. Then two runs of
# top_tx on the same netlist, in two states, every DAC sample compared with
# the model. Then the receive chain of dv/gls (demapper, turbo decoder and
# back end) on the netlists of those three units, in four states and from
# unknown state, every host stream word compared with the model. make gls
# synthesizes first, and make gls-sim, make gls-tx and make gls-rx reuse
# netlists newer than every RTL source. make gls-rtl runs the reset test and
# the receive chain on the RTL.
GLS_TOP := nks_top
GLS_SEEDS ?= 1 2 3 4 5
GLS_TB := dv/gls/nks_gls_tb.sv
GLS_NETLIST := build/synth/$(GLS_TOP)/$(GLS_TOP).v
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(sort $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)) $(GLS_CELL_DIR)/empty.v
GLS_TIMEOUT ?= 3600
GLS_TX_RUNS := "+seed=2" "+seed=3 +verilator+rand+reset+2 +verilator+seed+3"
GLS_TX_BINARY := build/gls/gls_top_tx/obj/gls_top_tx

# Receive chain: the seeds of rx_chain, then those of rx_chain_strong
GLS_RX_UNITS := nks_demapper nks_turbo_dec nks_rx_back
GLS_RX_NETLISTS := $(foreach unit,$(GLS_RX_UNITS),build/synth/$(unit)/$(unit).v)
GLS_RX_TB := dv/gls/nks_gls_rx_tb.sv
GLS_RX_SEEDS ?= 1 2 3
GLS_RX_STRONG_SEEDS ?= 1 3
GLS_RX_FRAMES ?= 8
GLS_RX_LIB := build/gls/rx/libgls_rx.so
GLS_RX_RTL_FILES := rtl/common/common.f rtl/demapper/demapper.f rtl/turbo_dec/turbo_dec.f rtl/rx_back/rx_back.f

.PHONY: gls gls-sim gls-tx gls-rx gls-netlist gls-rx-netlists gls-rtl
gls:
	$(MAKE) --no-print-directory synth TOP=$(GLS_TOP)
	@status=0; \
	  for unit in $(GLS_RX_UNITS); do $(MAKE) --no-print-directory synth TOP=$$unit || status=1; done; \
	  $(MAKE) --no-print-directory gls-sim || status=1; \
	  $(MAKE) --no-print-directory gls-tx || status=1; \
	  $(MAKE) --no-print-directory gls-rx || status=1; \
	  exit $$status

gls-netlist:
	@test -f $(GLS_NETLIST) || { echo "no netlist $(GLS_NETLIST), run make gls"; exit 1; }
	@test -z "$$(find $(RTL_SOURCES) -newer $(GLS_NETLIST))" || \
	  { echo "$(GLS_NETLIST) is older than the RTL, run make gls"; exit 1; }
	@test -n "$(GLS_CELL_MODELS)" || { echo "no cell models in $(GLS_CELL_DIR)"; exit 1; }

gls-rx-netlists:
	@for netlist in $(GLS_RX_NETLISTS); do \
	  test -f $$netlist || { echo "no netlist $$netlist, run make gls"; exit 1; }; \
	  test -z "$$(find $(RTL_SOURCES) -newer $$netlist)" || { echo "$$netlist is older than the RTL, run make gls"; exit 1; }; \
	done
	@test -n "$(GLS_CELL_MODELS)" || { echo "no cell models in $(GLS_CELL_DIR)"; exit 1; }

gls-sim: gls-netlist
	@scripts/run_gls.sh gls_top_reset build/gls/netlist "$(GLS_SEEDS)" $(GLS_TIMEOUT) \
	  $(call GLS_SIM,nks_gls_tb) $(CURDIR)/$(GLS_NETLIST) $(addprefix -v ,$(GLS_CELL_MODELS)) \
	  $(abspath $(MACRO_MODELS)) $(CURDIR)/$(GLS_TB)

# The harness library holds the model, so the expected streams never come
# from the design under test
$(GLS_RX_LIB): dv/gls/gls_rx_chain.cpp $(MODEL_SOURCES) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -shared -fPIC -Idv/model -o $@ dv/gls/gls_rx_chain.cpp $(MODEL_SOURCES)

GLS_RX_NETLIST_SOURCES = $(CURDIR)/rtl/common/nks_pkg.sv $(abspath $(GLS_RX_NETLISTS)) \
  $(addprefix -v ,$(GLS_CELL_MODELS)) $(abspath $(MACRO_MODELS)) $(CURDIR)/$(GLS_RX_TB)
GLS_RX_RTL_SOURCES = $(addprefix -F $(CURDIR)/,$(GLS_RX_RTL_FILES)) $(CURDIR)/$(GLS_RX_TB)

gls-rx: gls-rx-netlists $(GLS_RX_LIB)
	@status=0; \
	  scripts/run_gls.sh gls_rx_chain build/gls/rx_netlist "$(GLS_RX_SEEDS)" $(GLS_TIMEOUT) \
	    $(call GLS_SIM_DPI,nks_gls_rx_tb,$(CURDIR)/$(basename $(GLS_RX_LIB))) $(GLS_RX_NETLIST_SOURCES) \
	    +frames=$(GLS_RX_FRAMES) || status=1; \
	  scripts/run_gls.sh gls_rx_chain build/gls/rx_netlist_strong "$(GLS_RX_STRONG_SEEDS)" $(GLS_TIMEOUT) \
	    $(call GLS_SIM_DPI,nks_gls_rx_tb,$(CURDIR)/$(basename $(GLS_RX_LIB))) $(GLS_RX_NETLIST_SOURCES) \
	    +frames=$(GLS_RX_FRAMES) +strong=1 || status=1; \
	  exit $$status

gls-rtl: $(GLS_RX_LIB)
	@status=0; \
	  scripts/run_gls.sh gls_top_reset build/gls/rtl "$(GLS_SEEDS)" $(GLS_TIMEOUT) \
	    $(call GLS_SIM,nks_gls_tb) $(addprefix -F $(CURDIR)/,$($(GLS_TOP)_FILES)) $(CURDIR)/$(GLS_TB) || status=1; \
	  scripts/run_gls.sh gls_rx_chain build/gls/rx_rtl "$(GLS_RX_SEEDS)" $(GLS_TIMEOUT) \
	    $(call GLS_SIM_DPI,nks_gls_rx_tb,$(CURDIR)/$(basename $(GLS_RX_LIB))) $(GLS_RX_RTL_SOURCES) \
	    +frames=$(GLS_RX_FRAMES) || status=1; \
	  exit $$status

# The test build of top_tx on the netlist. A failed build leaves no binary,
# and both runs then fail.
$(GLS_TX_BINARY): $(GLS_NETLIST) $(top_tx_CPP) $(TB_HEADERS) $(MODEL_LIB)
	$(call SIM_BUILD,gls_top_tx,build/gls/gls_top_tx,build,$(test_BUILDER) --top-module $(GLS_TOP) \
	  $(GLS_NETLIST) $(GLS_CELL_MODELS) $(MACRO_MODELS) $(abspath $(top_tx_CPP)),$(test_CFLAGS),$(MODEL_LIB))

gls-tx: gls-netlist
	@$(MAKE) --no-print-directory $(MODEL_LIB) $(GLS_TX_BINARY)
	@RUN_TIMEOUT=$(GLS_TIMEOUT) scripts/run_test.sh gls_top_tx $(GLS_TX_BINARY) $(GLS_TX_RUNS)

# -----------------------------------------------------------------------------
# UNIT TESTS
# -----------------------------------------------------------------------------
# Each dv/unit/*/test.mk adds its tests to UNIT_TESTS and sets, for a test NAME:
# NAME_TOP (top module), NAME_F (.f files, rtl/common/common.f first), NAME_CPP
# (C++ harness), NAME_MODEL (yes to link the reference model), NAME_FLAGS (more
# simulator options) and NAME_RUNS (quoted plusarg sets, one run each). A run
# listed in dv/known_failing.txt as NAME.K with its reason still runs, and its
# failure does not fail make test. Every other run of its test does.
TB_INCLUDES := -I$(CURDIR)/dv/unit/common -I$(CURDIR)/dv/model
SIM_FLAGS := --cc --exe --build -j $(JOBS) --assert --x-initial unique --x-assign unique -Wno-fatal \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

# Tests with the same top, files, harness, model and flags share one build,
# named after the first of them (NAME_BUILD). The others run its binary with
# +test=NAME. A test whose sources use NKS_TEST_NAME, but none of which reads
# +test=NAME, may pick its sequence by the name it was compiled with, so it
# keeps a build of its own.
TEST_HARNESSES := $(sort $(foreach t,$(UNIT_TESTS),$($(t)_CPP)))
NAME_USERS := $(shell grep -l NKS_TEST_NAME $(TEST_HARNESSES) 2> /dev/null)
NAME_READERS := $(shell grep -l '"+test=' $(TEST_HARNESSES) 2> /dev/null)
empty :=
space := $(empty) $(empty)
named_test = $(if $(filter $(NAME_USERS),$($(1)_CPP)),$(if $(filter $(NAME_READERS),$($(1)_CPP)),,$(1)))
build_key = $(subst $(space),|,$(strip $($(1)_TOP) $($(1)_F) $($(1)_CPP) $(filter yes,$($(1)_MODEL)) $($(1)_FLAGS) \
  $(call named_test,$(1))))
first_build = $(firstword $(foreach other,$(UNIT_TESTS),$(if $(filter $($(1)_KEY),$($(other)_KEY)),$(other))))
$(foreach t,$(UNIT_TESTS),$(eval $(t)_KEY := $$(call build_key,$(t))))
$(foreach t,$(UNIT_TESTS),$(eval $(t)_BUILD := $$(call first_build,$(t))))
SIM_BUILDS := $(foreach t,$(UNIT_TESTS),$(if $(filter $(t),$($(t)_BUILD)),$(t)))

# The simulator counts no coverage, so coverage builds use Verilator itself.
# Harnesses write their counts through nks::Bench in dv/unit/common. Code that
# runs once at start-up, the coverage tables among it, is compiled without
# optimization. For that to hold, the generated files are compiled one by one
# (--output-groups 0), because grouping put megabytes of code into each
# compile, and no -O2 goes into CFLAGS, where it came after OPT_SLOW and
# overrode it. The harness is compiled with OPT_FAST. Builds that differ only
# in their harness share the compiled model through build/coverage/cache.
COVERAGE_FLAGS := --cc --exe --output-groups 0 --assert --coverage-line --coverage-user \
  --x-initial unique --x-assign unique -Wno-fatal
test_BUILDER = $(SIM_VERILATE) $(SIM_FLAGS)
coverage_BUILDER = scripts/coverage_build.sh $(CURDIR)/build/coverage/cache $(JOBS) \
  "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" verilator $(COVERAGE_FLAGS)
test_CFLAGS := -O2
coverage_CFLAGS :=

# One simulator build into FOLDER/obj/NAME, its log in FOLDER/build.log. A
# failed build leaves no binary, and every run of its tests then fails.
# $(1) NAME, $(2) FOLDER, $(3) what the build is printed as, $(4) builder with
# its sources and options, $(5) harness compile flags, $(6) model library or empty
define SIM_BUILD
	@rm -f $@
	@mkdir -p $(2)
	@echo "$(3) $(1)"
	@$(4) -CFLAGS '$(5) -DNKS_TEST_NAME=\"$(1)\" $(TB_INCLUDES)' \
	  $(if $(6),-LDFLAGS $(CURDIR)/$(6)) -Mdir $(2)/obj -o $(1) > $(2)/build.log 2>&1 \
	  || { tail -n 20 $(2)/build.log; rm -f $@; }
endef

# $(1) build, $(2) test or coverage
define BUILD_RULES
build/$(2)/$(1)/obj/$(1): $$($(1)_CPP) $$(RTL_SOURCES) $$(TB_HEADERS) $$(wildcard dv/unit/*/test.mk) \
    $(if $(filter yes,$($(1)_MODEL)),$(MODEL_LIB))
	$$(call SIM_BUILD,$(1),build/$(2)/$(1),$(if $(filter coverage,$(2)),coverage build,build),$$($(2)_BUILDER) \
	  $$(VLT_WAIVERS) --top-module $$($(1)_TOP) $$(addprefix -F ,$$($(1)_F)) $$($(1)_FLAGS) \
	  $$(abspath $$($(1)_CPP)),$$($(2)_CFLAGS),$(if $(filter yes,$($(1)_MODEL)),$(MODEL_LIB)))
endef

# make test-NAME runs the runs of one test in turn. A run of coverage keeps its
# counts only if it passed.
define TEST_RULES
.PHONY: test-$(1) coverage-$(1)
test-$(1): build/test/$($(1)_BUILD)/obj/$($(1)_BUILD)
	@scripts/run_test.sh $(1) $$< $$($(1)_RUNS)

coverage-$(1): build/coverage/$($(1)_BUILD)/obj/$($(1)_BUILD)
	@rm -f $(COVERAGE_DATA)/$(1)/*.dat*
	@mkdir -p build/test/$(1) $(COVERAGE_DATA)/$(1)
	@COVERAGE_DIR=$(COVERAGE_DATA)/$(1) TIMES_DIR=$(COVERAGE_DATA)/times scripts/run_test.sh $(1) $$< $$($(1)_RUNS)
endef

$(foreach b,$(SIM_BUILDS),$(eval $(call BUILD_RULES,$(b),test)))
$(foreach b,$(SIM_BUILDS),$(eval $(call BUILD_RULES,$(b),coverage)))
$(foreach t,$(UNIT_TESTS),$(eval $(call TEST_RULES,$(t))))

test_binary = $(if $($(1)_BUILD),build/test/$($(1)_BUILD)/obj/$($(1)_BUILD),$(MODEL_TEST_DIR)/$(1)/obj/$(1))

# make test and make coverage run every run on its own, TEST_JOBS at a time.
# run-NAME.K and coverage-run-NAME.K run the Kth plusarg set of test NAME.
.SECONDEXPANSION:
run-%: $$(call test_binary,$$(basename $$*))
	@scripts/run_test.sh --run $(subst .,,$(suffix $*)) $(basename $*) $< $($(basename $*)_RUNS)

# Harnesses may write files of their own under build/test/NAME.
coverage-run-%: build/coverage/$$($$(basename $$*)_BUILD)/obj/$$($$(basename $$*)_BUILD)
	@mkdir -p build/test/$(basename $*)
	@mkdir -p $(COVERAGE_DATA)/$(basename $*)
	@COVERAGE_DIR=$(COVERAGE_DATA)/$(basename $*) TIMES_DIR=$(COVERAGE_DATA)/times \
	  scripts/run_test.sh --run $(subst .,,$(suffix $*)) $(basename $*) $< $($(basename $*)_RUNS)

# -----------------------------------------------------------------------------
# CI SET
# -----------------------------------------------------------------------------
# make test, and with it CI, runs every run of a test without a line here. A
# test with a line runs only the runs it lists, or none, and its other runs
# are in make regress only. The runs kept exercise every feature and corner
# case of the specification once (doc/verification.rst gives the reason for
# each line). make test FULL=1 runs every run of every test.
top_tx_CI := none
top_tx_dac_CI := none
top_random_init_CI := 1
top_loopback_clean_CI := none
top_loopback_awgn_CI := 1
top_loopback_reset_CI := 1 2
top_channel_impairments_CI := 1
top_channel_impulses_CI := none
top_channel_impulse_fail_CI := none
top_modes_CI := 2 11 13
top_modes_top_CI := none
top_modes_corners_CI := 1 2
top_mode_channels_CI := none
top_sustained_CI := none
top_review_top_mode_CI := 1
top_review_sco_CI := 2
top_review_frames_CI := none
top_review_commits_CI := 1 2
top_review_underrun_CI := 1
top_review_tone_CI := none
top_review_tone_strong_CI := none
top_review_mask_detect_CI := 1
top_review_mask_blocks_CI := none
top_review_mask_sparse_CI := none
top_rxtx_underrun_CI := 1
top_rxtx_gi743_CI := 1
top_rxtx_fc_held_CI := 1
top_rxtx_probe_sizing_CI := 1
top_sync_tones_CI := 3
top_sync_tone_above_CI := none
top_sync_burst_CI := 1
top_tonemap_CI := 1
top_tonemap_race_CI := none
top_tonemap_loading_CI := none
top_access_regions_CI := 1
top_access_contention_CI := 2
top_access_adjacent_CI := none
top_access_mains_CI := 1
top_access_prs_mask_CI := 2
top_access_prs_sack_CI := 1
top_access_sack_status_CI := none
top_access_sack_resp_CI := none
top_access_reset_mains_CI := 1
top_access_region_map_reject_CI := 1
top_access_try_adjacent_CI := 1
top_access_try_map_CI := none
top_access_try_ifs_CI := 1 2
top_access_lfsr_reload_CI := 1
top_errors_backpressure_CI := none
top_errors_refused_CI := 1
top_errors_lost_round_CI := 1
top_errors_rejected_CI := 1
top_errors_stalls_CI := none
top_errors_impulse_records_CI := 1
top_errors_commit_in_flight_CI := 1
top_errors_mask_swap_CI := 1

ci_runs = $(if $(FULL),all,$(if $(filter undefined,$(origin $(1)_CI)),all,$(or $($(1)_CI),all)))

$(foreach v,$(filter %_CI_COUNT,$(.VARIABLES)),$(error $(v) is not read, list the test's CI runs as $(v:_CI_COUNT=_CI) in the Makefile))

# Tests of the whole block start first, those whose runs took longest in make
# test ahead, then the longest unit tests.
LONG_TESTS := top_tonemap top_modes_corners top_modes top_loopback_reset top_review_sco top_channel_impairments \
  top_loopback_awgn top_review_top_mode top_random_init \
  cae_random cae_try_random shaper_tx_chain cae_backoff rx_sync_frames cae_line rx_chain
ALL_TESTS := $(UNIT_TESTS) $(MODEL_SELFTESTS)
BLOCK_TESTS := $(foreach t,$(ALL_TESTS),$(if $(filter rtl/top/top.f,$($(t)_F)),$(t)))
unique = $(if $(1),$(firstword $(1)) $(call unique,$(filter-out $(firstword $(1)),$(1))))
TEST_ORDER := $(call unique,$(filter $(BLOCK_TESTS),$(LONG_TESTS)) $(BLOCK_TESTS) \
  $(filter $(ALL_TESTS),$(LONG_TESTS)) $(ALL_TESTS))

# The shell splits each test's plusarg sets, as run_test.sh receives them, into
# one make target a run, and keeps those that ci_runs names. A run number
# beyond the test's sets stops the target. $(1) tests, $(2) target prefix
list_runs = $(foreach t,$(1),set -- $($(t)_RUNS); k=0; keep=" $(call ci_runs,$(t)) "; \
  for run in "$$@"; do k=$$((k + 1)); \
    if [[ $$keep == " all " || $$keep == *" $$k "* ]]; then runs="$$runs $(2)$(t).$$k"; fi; done; \
  for n in $(filter-out all none,$(call ci_runs,$(t))); do \
    [ $$n -le $$k ] || { echo "$(t)_CI names run $$n, the test has $$k"; exit 1; }; done; \
  [ $$k -gt 0 ] || [[ $$keep == " none " ]] || runs="$$runs $(2)$(t).1";)

RUN_ALL = $(MAKE) --no-print-directory -k -j$(TEST_JOBS) -Otarget

MODEL_TESTS := $(strip $(foreach t,$(UNIT_TESTS),$(if $(filter yes,$($(t)_MODEL)),$(t))))

# $(1) shell code that sets runs, $(2) stem of the result log
define RUN_SET
	@mkdir -p build/test
	@$(if $(MODEL_TESTS)$(MODEL_SELFTESTS),$(MAKE) --no-print-directory -j$(TEST_JOBS) $(MODEL_LIB))
	@started=$$SECONDS; runs=""; $(1) \
	  [ -n "$$runs" ] || { echo "no tests"; exit 1; }; \
	  results=build/test/$(2)-$$$$.log; \
	  $(RUN_ALL) $$runs 2>&1 | tee $$results; \
	  cp $$results build/test/$(2).log; \
	  scripts/run_test.sh --summary $$results $$(wc -w <<< "$$runs"); status=$$?; rm -f $$results; \
	  scripts/run_test.sh --longest 10 $$runs; \
	  echo "$$(wc -w <<< "$$runs") runs took $$((SECONDS - started)) s"; exit $$status
endef

# The model library is built up front, so parallel tests do not race on it.
# Each make test counts its own copy of the lines, so that two in one tree do
# not count each other's.
test:
	$(call RUN_SET,$(call list_runs,$(TEST_ORDER),run-),results)

# -----------------------------------------------------------------------------
# REGRESSION
# -----------------------------------------------------------------------------
# Every run of every test, as make test FULL=1 runs them, and the tests kept
# out of make test: the mode product and its sample, the single-carrier map
# and the CSMA mode runs, all eighteen top-mode channels, the long tone-map
# average, the longest synchronizer frames and the model's whole product. The
# access tests run their longer lists in place of their own. The long tests
# start first.
REGRESS_TESTS := top_modes_single top_modes_full top_modes_csma top_modes_sample top_mode_channels_all \
  top_tonemap_long rx_sync_long selftest_modes_full
REGRESS_SETS := top_access_contention top_access_adjacent top_access_mains
REGRESS_ORDER := $(filter-out $(REGRESS_SETS),$(TEST_ORDER))

# A longer list of plusarg sets, run under its test's name
define REGRESS_SET
regress-run-$(1)_all.%:
	@$$(MAKE) --no-print-directory $$(call test_binary,$(1))
	@scripts/run_test.sh --run $$* $(1) $$(call test_binary,$(1)) $$($(1)_all_RUNS)
endef
$(foreach t,$(REGRESS_SETS),$(eval $(call REGRESS_SET,$(t))))

.PHONY: regress
regress: FULL := 1
regress:
	$(call RUN_SET,$(call list_runs,$(REGRESS_TESTS),run-) \
	  $(call list_runs,$(addsuffix _all,$(REGRESS_SETS)),regress-run-) \
	  $(call list_runs,$(REGRESS_ORDER),run-),regress)

# -----------------------------------------------------------------------------
# CI
# -----------------------------------------------------------------------------
# Lint, then the proofs and the coverage subset beside the tests and the
# elaboration, then the mutants. The proofs end with a few long bounded checks
# on one core each, so they start with the tests at nice 5, which gives a proof
# about a quarter of a test run's share of a core, and finish on the cores that
# the last runs leave idle. Coverage runs at nice 10 on COVERAGE_CI_JOBS
# slots, mostly in the same idle tail, and goes on beside the mutants. The
# mutants start after the tests and proofs because their runs have wall-clock
# limits, which a coverage run at nice 10 barely slows. Every stage runs, and
# the target fails if any of them failed.
COVERAGE_CI_JOBS ?= 2

ci:
	@mkdir -p build
	@status=0; \
	  $(MAKE) --no-print-directory lint || status=1; \
	  $(MAKE) --no-print-directory $(MODEL_LIB) || status=1; \
	  nice -n 5 $(MAKE) --no-print-directory formal > build/ci-formal.log 2>&1 & formal=$$!; \
	  nice -n 10 $(MAKE) --no-print-directory coverage-ci TEST_JOBS=$(COVERAGE_CI_JOBS) \
	    > build/ci-coverage.log 2>&1 & coverage=$$!; \
	  $(MAKE) --no-print-directory test || status=1; \
	  $(MAKE) --no-print-directory elab || status=1; \
	  wait $$formal || status=1; \
	  echo "formal:"; cat build/ci-formal.log; \
	  $(MAKE) --no-print-directory mutants || status=1; \
	  wait $$coverage || status=1; \
	  echo "coverage:"; cat build/ci-coverage.log; \
	  exit $$status

# -----------------------------------------------------------------------------
# COVERAGE
# -----------------------------------------------------------------------------
# Line and branch coverage of the RTL over the passing runs of every unit test,
# or of the tests in COVERAGE_TESTS, as make test chooses their runs. make
# coverage-ci runs only the runs in COVERAGE_CI_RUNS. The report fails the
# target when a data file is unreadable or holds an unparsed line, when a
# source of the design has no points, or when a passing run left no data. A
# failed run not listed as NAME.K in dv/known_failing.txt fails the target
# too, and so does a line or branch figure under COVERAGE_TARGET.
COVERAGE_TESTS ?= $(UNIT_TESTS)
COVERAGE_TARGET := 90
# Folder of the data files, results and report. Two coverage targets that run
# at once in one tree need folders of their own, because each clears its data
# first.
COVERAGE_DATA ?= build/coverage

# Runs left out of make coverage. top_reset.3 starts from random flop values,
# and Verilator sees no falling edge of rst_n at time 0, so the flops of the
# asynchronous reset keep their random values until the first clock edge, where
# the assertions of nks_rx_sync and nks_turbo_dec already fire. The simulator
# passes this run in make test.
COVERAGE_SKIP_RUNS := top_reset.3
# The runs of make coverage-ci, picked from those of make coverage for the most
# points a second of build and run time. fft_numpy is left out because its
# runs write under build/test, where make test runs it at the same time.
COVERAGE_CI_RUNS := cae_abort.1 cae_basic.2 cae_line.3 cae_oversize.1 cae_preamble.1 cae_priority.1 cae_random.3 \
  cae_refused.1 cae_region_end.1 cae_region_map.1 cae_reset.2 cae_sound.1 chest_bands.1 \
  chest_bands.6 chest_events.3 chest_events.5 chest_weights.1 demapper_codes.1 \
  demapper_orphan.3 demapper_short.2 fifo_ram_macros.2 host_masks.1 host_regs.1 host_regs.2 \
  host_reset.1 host_streams.1 host_tme.3 ram_1rw_columns.1 rx_back_fc_queue.1 rx_chain.1 \
  rx_sync_boundary.1 rx_sync_fcfail.1 rx_sync_frames.4 rx_sync_impulse.2 \
  rx_sync_impulse_boundary.2 rx_sync_prs.2 rx_sync_reset.2 shaper_late.1 shaper_tx_chain.2 \
  shaper_tx_chain.3 shaper_tx_chain.4 tonemap_random.3 top_random_init.1 turbo_dec_deadline.1 \
  turbo_dec_limits.2 turbo_dec_overlap.1 turbo_dec_random.3 tx_bits_length.1 tx_bits_length.2

coverage_builds = $(sort $(foreach t,$(1),$(if $($(t)_BUILD),build/coverage/$($(t)_BUILD)/obj)))

# $(1) shell code that sets runs, $(2) stem of the result and report files,
# $(3) the tests
define COVERAGE_RECIPE
	@mkdir -p $(COVERAGE_DATA)
	@$(if $(MODEL_TESTS),$(MAKE) --no-print-directory -j$(TEST_JOBS) $(MODEL_LIB))
	@rm -f $(COVERAGE_DATA)/*/run*.dat*
	@started=$$SECONDS; runs=""; $(1) \
	  [ -n "$$runs" ] || { echo "no tests"; exit 1; }; \
	  $(RUN_ALL) $$runs 2>&1 | tee $(COVERAGE_DATA)/$(2)-results.log; \
	  shopt -s nullglob; \
	  python3 scripts/coverage.py --target $(COVERAGE_TARGET) --fail-under $(COVERAGE_TARGET) --results $(COVERAGE_DATA)/$(2)-results.log \
	    --builds $(call coverage_builds,$(3)) -- $(COVERAGE_DATA)/*/run*.dat* | tee $(COVERAGE_DATA)/$(2)-report.txt; report=$${PIPESTATUS[0]}; \
	  scripts/run_test.sh --summary $(COVERAGE_DATA)/$(2)-results.log $$(wc -w <<< "$$runs"); summary=$$?; \
	  echo "$(2) took $$((SECONDS - started)) s"; \
	  [ $$report -eq 0 ] && [ $$summary -eq 0 ]
endef

.PHONY: coverage-ci
coverage:
	$(call COVERAGE_RECIPE,$(call list_runs,$(filter $(COVERAGE_TESTS),$(TEST_ORDER)),coverage-run-) \
	  runs=$$(printf '%s\n' $$runs | grep -vxF $(foreach run,$(COVERAGE_SKIP_RUNS),-e coverage-run-$(run)));,coverage,$(COVERAGE_TESTS))

coverage-ci:
	$(call COVERAGE_RECIPE,runs="$(addprefix coverage-run-,$(COVERAGE_CI_RUNS))";,coverage-ci,$(basename $(COVERAGE_CI_RUNS)))

# -----------------------------------------------------------------------------
# MUTANTS
# -----------------------------------------------------------------------------
# Deliberate test bugs from dv/mutants.tsv, each run on a copy of the tree.
# MUTANT_IDS (comma separated) runs only those rows.
MUTANT_JOBS ?= 2
MUTANT_IDS ?=

mutants: $(MODEL_LIB)
	python3 scripts/mutants.py run --jobs $(MUTANT_JOBS) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))
	python3 scripts/mutants.py equiv $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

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

