UNIT_TESTS += skid
skid_TOP   := nks_skid
skid_F     := rtl/common/common.f
skid_CPP   := dv/unit/skid/skid_tb.cpp
skid_RUNS  := "+seed=1" "+seed=2" "+seed=3" "+seed=4 +verilator+rand+reset+2 +verilator+seed+4"
