TURBO_DEC_F := rtl/common/common.f rtl/turbo_dec/turbo_dec.f dv/unit/turbo_dec/tb.f
TURBO_DEC_CPP := dv/unit/turbo_dec/turbo_dec_tb.cpp

# name, runs
define TURBO_DEC_TEST
UNIT_TESTS += $(1)
$(1)_TOP   := nks_turbo_dec_tb_top
$(1)_F     := $(TURBO_DEC_F)
$(1)_CPP   := $(TURBO_DEC_CPP)
$(1)_MODEL := yes
$(1)_RUNS  := $(2)
endef

$(eval $(call TURBO_DEC_TEST,turbo_dec_random,\
  "+mode=random +seed=1 +blocks=24" "+mode=random +seed=2 +blocks=24" \
  "+mode=random +seed=3 +blocks=24 +gaps=0 +verilator+rand+reset+2 +verilator+seed+3" \
  "+mode=random +seed=5 +blocks=30 +flood=1"))
$(eval $(call TURBO_DEC_TEST,turbo_dec_noiseless,"+mode=noiseless +seed=1" "+mode=noiseless +seed=2"))
$(eval $(call TURBO_DEC_TEST,turbo_dec_saturated,"+mode=saturated +seed=1"))
$(eval $(call TURBO_DEC_TEST,turbo_dec_limits,"+mode=limits +seed=1" "+mode=limits +seed=2"))
$(eval $(call TURBO_DEC_TEST,turbo_dec_overlap,"+mode=overlap +seed=1" "+mode=overlap +seed=2"))
$(eval $(call TURBO_DEC_TEST,turbo_dec_throughput,"+mode=throughput +seed=1 +blocks=8" \
  "+mode=throughput +seed=2 +blocks=8 +early_stop=0 +clean=1"))
$(eval $(call TURBO_DEC_TEST,turbo_dec_backlog,"+mode=backlog +seed=1" "+mode=backlog +seed=2" \
  "+mode=backlog +seed=3 +early_stop=0 +clean=1"))
$(eval $(call TURBO_DEC_TEST,turbo_dec_deadline,"+mode=deadline +seed=1" "+mode=deadline +seed=2 +early_stop=0 +clean=1"))

# Early stop off (RX_CFG bit 8 clear): payload blocks run to their limit, or
# to a cut, whatever their verdicts
$(eval $(call TURBO_DEC_TEST,turbo_dec_no_early_stop,\
  "+mode=random +seed=6 +blocks=24 +early_stop=0" "+mode=random +seed=7 +blocks=30 +flood=1 +early_stop=0" \
  "+mode=noiseless +seed=3 +early_stop=0"))
$(eval $(call TURBO_DEC_TEST,turbo_dec_fc_first,"+mode=fc_first +seed=1" "+mode=fc_first +seed=2"))
$(eval $(call TURBO_DEC_TEST,turbo_dec_reset,\
  "+mode=reset +seed=1" "+mode=reset +seed=2 +verilator+rand+reset+2 +verilator+seed+2"))
$(eval $(call TURBO_DEC_TEST,turbo_dec_short,"+mode=short +seed=1" "+mode=short +seed=2"))

# The model's default metric width, against the same RTL built with it
$(eval $(call TURBO_DEC_TEST,turbo_dec_m12,\
  "+mode=random +seed=4 +blocks=24" "+mode=noiseless +seed=4" "+mode=saturated +seed=4"))
turbo_dec_m12_FLAGS := -GMETRIC_WIDTH=12
