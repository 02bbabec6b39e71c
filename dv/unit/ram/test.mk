# Behavioural arrays and the macro tiles (built with SYNTHESIS and the macro
# models), each against an array in the harness.

UNIT_TESTS += ram_1rw
ram_1rw_TOP   := nks_ram_1rw
ram_1rw_F     := rtl/common/common.f
ram_1rw_CPP   := dv/unit/ram/ram_tb.cpp
ram_1rw_FLAGS := -GDEPTH=600 -GWIDTH=40
ram_1rw_RUNS  := "+seed=1 +depth=600 +width=40"

# 128x64 tiles, five rows, the last one partly used
UNIT_TESTS += ram_1rw_tiles
ram_1rw_tiles_TOP   := nks_ram_1rw
ram_1rw_tiles_F     := rtl/common/common.f rtl/common/sim/macros.f
ram_1rw_tiles_CPP   := dv/unit/ram/ram_tb.cpp
ram_1rw_tiles_FLAGS := -GDEPTH=600 -GWIDTH=40 -DSYNTHESIS
ram_1rw_tiles_RUNS  := "+seed=1 +depth=600 +width=40" \
                       "+seed=2 +depth=600 +width=40 +verilator+rand+reset+2 +verilator+seed+2"

# 2048x39 tiles, two rows by two columns
UNIT_TESTS += ram_1rw_columns
ram_1rw_columns_TOP   := nks_ram_1rw
ram_1rw_columns_F     := rtl/common/common.f rtl/common/sim/macros.f
ram_1rw_columns_CPP   := dv/unit/ram/ram_tb.cpp
ram_1rw_columns_FLAGS := -GDEPTH=4096 -GWIDTH=60 -DSYNTHESIS
ram_1rw_columns_RUNS  := "+seed=1 +depth=4096 +width=60 +cycles=60000"

UNIT_TESTS += ram_1r1w
ram_1r1w_TOP   := nks_ram_1r1w
ram_1r1w_F     := rtl/common/common.f
ram_1r1w_CPP   := dv/unit/ram/ram_tb.cpp
ram_1r1w_FLAGS := -GDEPTH=300 -GWIDTH=80 -CFLAGS -DRAM_1R1W
ram_1r1w_RUNS  := "+seed=1 +depth=300 +width=80"

# 128x64 register files, three rows by two columns
UNIT_TESTS += ram_1r1w_tiles
ram_1r1w_tiles_TOP   := nks_ram_1r1w
ram_1r1w_tiles_F     := rtl/common/common.f rtl/common/sim/macros.f
ram_1r1w_tiles_CPP   := dv/unit/ram/ram_tb.cpp
ram_1r1w_tiles_FLAGS := -GDEPTH=300 -GWIDTH=80 -DSYNTHESIS -CFLAGS -DRAM_1R1W
ram_1r1w_tiles_RUNS  := "+seed=1 +depth=300 +width=80" \
                        "+seed=2 +depth=300 +width=80 +verilator+rand+reset+2 +verilator+seed+2"

UNIT_TESTS += rom
rom_TOP   := nks_rom_tb_top
rom_F     := rtl/common/common.f
rom_CPP   := dv/unit/ram/rom_tb.cpp
rom_FLAGS := dv/unit/ram/nks_rom_tb_top.sv
rom_RUNS  := "+seed=1" "+seed=2 +verilator+rand+reset+2 +verilator+seed+2"
