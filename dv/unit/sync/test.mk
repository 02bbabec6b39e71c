UNIT_TESTS += sync
sync_TOP  := nks_sync_tb_top
sync_F    := rtl/common/common.f
sync_CPP  := dv/unit/sync/sync_tb.cpp
sync_FLAGS := dv/unit/sync/nks_sync_tb_top.sv
sync_RUNS := "+seed=1" "+seed=2 +verilator+rand+reset+2 +verilator+seed+2"
