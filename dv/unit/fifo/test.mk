UNIT_TESTS += fifo_flops
fifo_flops_TOP   := nks_fifo
fifo_flops_F     := rtl/common/common.f
fifo_flops_CPP   := dv/unit/fifo/fifo_tb.cpp
fifo_flops_FLAGS := -GDEPTH=5
fifo_flops_RUNS  := "+seed=1 +depth=5" "+seed=2 +depth=5" "+seed=3 +depth=5" \
                    "+seed=4 +depth=5 +verilator+rand+reset+2 +verilator+seed+4"

UNIT_TESTS += fifo_pair
fifo_pair_TOP   := nks_fifo
fifo_pair_F     := rtl/common/common.f
fifo_pair_CPP   := dv/unit/fifo/fifo_tb.cpp
fifo_pair_FLAGS := -GDEPTH=2
fifo_pair_RUNS  := "+seed=1 +depth=2" "+seed=2 +depth=2 +verilator+rand+reset+2 +verilator+seed+2"

UNIT_TESTS += fifo_ram
fifo_ram_TOP   := nks_fifo
fifo_ram_F     := rtl/common/common.f
fifo_ram_CPP   := dv/unit/fifo/fifo_tb.cpp
fifo_ram_FLAGS := -GDEPTH=48 -GUSE_RAM=1
fifo_ram_RUNS  := "+seed=1 +depth=48 +latency=3" "+seed=2 +depth=48 +latency=3" \
                  "+seed=3 +depth=48 +latency=3 +verilator+rand+reset+2 +verilator+seed+3"

# The RAM path again, through the register-file macro models
UNIT_TESTS += fifo_ram_macros
fifo_ram_macros_TOP   := nks_fifo
fifo_ram_macros_F     := rtl/common/common.f rtl/common/sim/macros.f
fifo_ram_macros_CPP   := dv/unit/fifo/fifo_tb.cpp
fifo_ram_macros_FLAGS := -GDEPTH=200 -DSYNTHESIS
fifo_ram_macros_RUNS  := "+seed=1 +depth=200 +latency=3" \
                         "+seed=2 +depth=200 +latency=3 +verilator+rand+reset+2 +verilator+seed+2"
