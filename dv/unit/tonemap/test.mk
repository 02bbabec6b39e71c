TONEMAP_F   := rtl/common/common.f rtl/tonemap/tonemap.f dv/unit/tonemap/tb.f
TONEMAP_CPP := dv/unit/tonemap/tonemap_tb.cpp

# One build serves every tone-map estimator test. Each NAME sets the test's mode.
define TONEMAP_TEST
UNIT_TESTS += $(1)
$(1)_TOP   := nks_tonemap_tb_top
$(1)_F     := $$(TONEMAP_F)
$(1)_CPP   := $$(TONEMAP_CPP)
$(1)_MODEL := yes
$(1)_FLAGS :=
$(1)_RUNS  := $(2)
endef

# Symbols in every region, each rate choice, reads of every group
$(eval $(call TONEMAP_TEST,tonemap_basic,"+mode=0 +seed=1" "+mode=0 +seed=2 +verilator+rand+reset+2 +verilator+seed+2"))
# Random frames, regions, notches, erasures, configurations, commands and reads
$(eval $(call TONEMAP_TEST,tonemap_random,"+mode=1 +seed=1" "+mode=1 +seed=2" "+mode=1 +seed=3" "+mode=1 +seed=4"))
# Reset in mid-symbol, during the reset clear and during an evaluation
$(eval $(call TONEMAP_TEST,tonemap_reset,"+mode=2 +seed=1" "+mode=2 +seed=2 +verilator+rand+reset+2 +verilator+seed+7"))
# Back-to-back updates of one word and reads of the word being written
$(eval $(call TONEMAP_TEST,tonemap_hazard,"+mode=3 +seed=1" "+mode=3 +seed=2"))
# Reads and commands in one cycle, results watched through each command, a
# clear that meets an open symbol, symbols of the other band
$(eval $(call TONEMAP_TEST,tonemap_race,"+mode=4 +seed=1" "+mode=4 +seed=2" "+mode=4 +seed=3"))
