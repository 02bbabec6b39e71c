MAPPER_F := rtl/common/common.f rtl/mapper/mapper.f dv/unit/mapper/tb.f

UNIT_TESTS += mapper_random
mapper_random_TOP   := nks_mapper_tb_top
mapper_random_F     := $(MAPPER_F)
mapper_random_CPP   := dv/unit/mapper/mapper_tb.cpp
mapper_random_MODEL := yes
mapper_random_RUNS  := "+mode=random +seed=1" "+mode=random +seed=2" \
                       "+mode=random +seed=3 +verilator+rand+reset+2 +verilator+seed+3"

UNIT_TESTS += mapper_corner
mapper_corner_TOP   := nks_mapper_tb_top
mapper_corner_F     := $(MAPPER_F)
mapper_corner_CPP   := dv/unit/mapper/mapper_tb.cpp
mapper_corner_MODEL := yes
mapper_corner_RUNS  := "+mode=corner +seed=1" "+mode=corner +seed=2"

UNIT_TESTS += mapper_underrun
mapper_underrun_TOP   := nks_mapper_tb_top
mapper_underrun_F     := $(MAPPER_F)
mapper_underrun_CPP   := dv/unit/mapper/mapper_tb.cpp
mapper_underrun_MODEL := yes
mapper_underrun_RUNS  := "+mode=underrun +seed=1" "+mode=underrun +seed=2"

# Underruns whose late bits come only after the frame's last symbol has left (as
# after the PPDU's last sample): the status must report the underrun two cycles
# after the deadline strobe that made the frame late, before the late bits come.
# The first frame is a 16-QAM map with one payload symbol, the third has reserved
# codes, of which only those placed before the underrun count.
UNIT_TESTS += mapper_underrun_tail
mapper_underrun_tail_TOP   := nks_mapper_tb_top
mapper_underrun_tail_F     := $(MAPPER_F)
mapper_underrun_tail_CPP   := dv/unit/mapper/mapper_tb.cpp
mapper_underrun_tail_MODEL := yes
mapper_underrun_tail_RUNS  := "+mode=underrun_tail +seed=1" "+mode=underrun_tail +seed=2" \
                              "+mode=underrun_tail +seed=3" "+mode=underrun_tail +seed=4"

UNIT_TESTS += mapper_reset
mapper_reset_TOP   := nks_mapper_tb_top
mapper_reset_F     := $(MAPPER_F)
mapper_reset_CPP   := dv/unit/mapper/mapper_tb.cpp
mapper_reset_MODEL := yes
mapper_reset_RUNS  := "+mode=reset +seed=1" "+mode=reset +seed=2 +verilator+rand+reset+2 +verilator+seed+2"

# Random data on the tone-map and mask response buses in every cycle without a response
UNIT_TESTS += mapper_idle_data
mapper_idle_data_TOP   := nks_mapper_tb_top
mapper_idle_data_F     := $(MAPPER_F)
mapper_idle_data_CPP   := dv/unit/mapper/mapper_tb.cpp
mapper_idle_data_MODEL := yes
mapper_idle_data_RUNS  := "+mode=random +seed=4 +idle_data=1" "+mode=corner +seed=3 +idle_data=1"
