# The proof's checker in simulation, so that its checks also run on the simulator
UNIT_TESTS += fifo_check_flops
fifo_check_flops_TOP   := nks_fifo_check
fifo_check_flops_F     := rtl/common/common.f
fifo_check_flops_CPP   := dv/formal/fifo/check_tb.cpp
fifo_check_flops_FLAGS := dv/formal/fifo/nks_fifo_check.sv -GDEPTH=3
fifo_check_flops_RUNS  := "+seed=1" "+seed=2"

UNIT_TESTS += fifo_check_ram
fifo_check_ram_TOP   := nks_fifo_check
fifo_check_ram_F     := rtl/common/common.f
fifo_check_ram_CPP   := dv/formal/fifo/check_tb.cpp
fifo_check_ram_FLAGS := dv/formal/fifo/nks_fifo_check.sv -GDEPTH=4 -GUSE_RAM=1
fifo_check_ram_RUNS  := "+seed=1" "+seed=2"

UNIT_TESTS += fifo_check_slice
fifo_check_slice_TOP   := nks_fifo_check
fifo_check_slice_F     := rtl/common/common.f
fifo_check_slice_CPP   := dv/formal/fifo/check_tb.cpp
fifo_check_slice_FLAGS := dv/formal/fifo/nks_fifo_check.sv -GDEPTH=2 -GSLICE=1
fifo_check_slice_RUNS  := "+seed=1" "+seed=2"
