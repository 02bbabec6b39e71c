# Channel estimator against the chapter computed in double precision
CHEST_F := rtl/common/common.f rtl/chest/chest.f dv/unit/chest/tb.f

define CHEST_TEST
UNIT_TESTS += chest_$(1)
chest_$(1)_TOP  := nks_chest_tb_top
chest_$(1)_F    := $$(CHEST_F)
chest_$(1)_CPP  := dv/unit/chest/chest_tb.cpp
chest_$(1)_MODEL := yes
chest_$(1)_RUNS := "+mode=$(1) +seed=1" "+mode=$(1) +seed=2 +verilator+rand+reset+2 +verilator+seed+2"
endef

$(foreach mode,30m 50m single notch erased slips sound reset fcfail rate,$(eval $(call CHEST_TEST,$(mode))))
