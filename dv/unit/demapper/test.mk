DEMAPPER_F := rtl/common/common.f rtl/demapper/demapper.f dv/unit/demapper/tb.f

UNIT_TESTS += demapper_random
demapper_random_TOP   := nks_demapper_tb_top
demapper_random_F     := $(DEMAPPER_F)
demapper_random_CPP   := dv/unit/demapper/demapper_tb.cpp
demapper_random_MODEL := yes
demapper_random_RUNS  := "+mode=random +seed=1 +frames=30" "+mode=random +seed=2 +frames=30" \
                         "+mode=random +seed=3 +verilator+rand+reset+2 +verilator+seed+3"

UNIT_TESTS += demapper_codes
demapper_codes_TOP   := nks_demapper_tb_top
demapper_codes_F     := $(DEMAPPER_F)
demapper_codes_CPP   := dv/unit/demapper/demapper_tb.cpp
demapper_codes_MODEL := yes
demapper_codes_RUNS  := "+mode=codes +seed=1" "+mode=codes +seed=2 +stall=0"

UNIT_TESTS += demapper_robo
demapper_robo_TOP   := nks_demapper_tb_top
demapper_robo_F     := $(DEMAPPER_F)
demapper_robo_CPP   := dv/unit/demapper/demapper_tb.cpp
demapper_robo_MODEL := yes
demapper_robo_RUNS  := "+mode=robo +seed=1 +frames=12" "+mode=robo +seed=2 +frames=12"

UNIT_TESTS += demapper_reset
demapper_reset_TOP   := nks_demapper_tb_top
demapper_reset_F     := $(DEMAPPER_F)
demapper_reset_CPP   := dv/unit/demapper/demapper_tb.cpp
demapper_reset_MODEL := yes
demapper_reset_RUNS  := "+mode=reset +seed=1" "+mode=reset +seed=2 +verilator+rand+reset+2 +verilator+seed+2"

UNIT_TESTS += demapper_rate
demapper_rate_TOP   := nks_demapper_tb_top
demapper_rate_F     := $(DEMAPPER_F)
demapper_rate_CPP   := dv/unit/demapper/demapper_tb.cpp
demapper_rate_MODEL := yes
demapper_rate_RUNS  := "+mode=rate +seed=1"

# Payload of frames whose information never comes, dropped at the frame's end,
# each followed by a good frame
UNIT_TESTS += demapper_orphan
demapper_orphan_TOP   := nks_demapper_tb_top
demapper_orphan_F     := $(DEMAPPER_F)
demapper_orphan_CPP   := dv/unit/demapper/demapper_tb.cpp
demapper_orphan_MODEL := yes
demapper_orphan_RUNS  := "+mode=orphan +seed=1 +frames=8" "+mode=orphan +seed=2 +frames=8 +stall=0" \
                         "+mode=orphan +seed=3 +frames=8 +verilator+rand+reset+2 +verilator+seed+3"

# Payload that ends after fewer symbols than the frame's PBs need, so the PBs
# it does not complete come out as fail records
UNIT_TESTS += demapper_short
demapper_short_TOP   := nks_demapper_tb_top
demapper_short_F     := $(DEMAPPER_F)
demapper_short_CPP   := dv/unit/demapper/demapper_tb.cpp
demapper_short_MODEL := yes
demapper_short_RUNS  := "+mode=short +seed=1" "+mode=short +seed=2 +verilator+rand+reset+2 +verilator+seed+2"
