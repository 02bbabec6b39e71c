HOST_F := rtl/common/common.f rtl/host/host.f dv/unit/host/tb.f

UNIT_TESTS += host_regs
host_regs_TOP := nks_host_tb_top
host_regs_F   := $(HOST_F)
host_regs_CPP := dv/unit/host/host_tb.cpp
host_regs_MODEL := yes
host_regs_RUNS := "+mode=regs +seed=1" "+mode=regs +seed=2 +verilator+rand+reset+2 +verilator+seed+2"

UNIT_TESTS += host_maps
host_maps_TOP := nks_host_tb_top
host_maps_F   := $(HOST_F)
host_maps_CPP := dv/unit/host/host_tb.cpp
host_maps_MODEL := yes
host_maps_RUNS := "+mode=maps +seed=1" "+mode=maps +seed=2 +verilator+rand+reset+2 +verilator+seed+2" \
                  "+mode=maps +seed=3"

UNIT_TESTS += host_masks
host_masks_TOP := nks_host_tb_top
host_masks_F   := $(HOST_F)
host_masks_CPP := dv/unit/host/host_tb.cpp
host_masks_MODEL := yes
host_masks_RUNS := "+mode=masks +seed=1" "+mode=masks +seed=2"

UNIT_TESTS += host_hold
host_hold_TOP := nks_host_tb_top
host_hold_F   := $(HOST_F)
host_hold_CPP := dv/unit/host/host_tb.cpp
host_hold_MODEL := yes
host_hold_RUNS := "+mode=hold +seed=1" "+mode=hold +seed=2"

UNIT_TESTS += host_streams
host_streams_TOP := nks_host_tb_top
host_streams_F   := $(HOST_F)
host_streams_CPP := dv/unit/host/host_tb.cpp
host_streams_MODEL := yes
host_streams_RUNS := "+mode=streams +seed=1" "+mode=streams +seed=2"

UNIT_TESTS += host_reset
host_reset_TOP := nks_host_tb_top
host_reset_F   := $(HOST_F)
host_reset_CPP := dv/unit/host/host_tb.cpp
host_reset_MODEL := yes
host_reset_RUNS := "+mode=reset +seed=1" "+mode=reset +seed=2 +verilator+rand+reset+2 +verilator+seed+2"

UNIT_TESTS += host_busy
host_busy_TOP := nks_host_tb_top
host_busy_F   := $(HOST_F)
host_busy_CPP := dv/unit/host/host_tb.cpp
host_busy_MODEL := yes
host_busy_RUNS := "+mode=busy +seed=1" "+mode=busy +seed=2"

UNIT_TESTS += host_concurrent
host_concurrent_TOP := nks_host_tb_top
host_concurrent_F   := $(HOST_F)
host_concurrent_CPP := dv/unit/host/host_tb.cpp
host_concurrent_MODEL := yes
host_concurrent_RUNS := "+mode=concurrent +seed=1" "+mode=concurrent +seed=2"

UNIT_TESTS += host_preamble
host_preamble_TOP := nks_host_tb_top
host_preamble_F   := $(HOST_F)
host_preamble_CPP := dv/unit/host/host_tb.cpp
host_preamble_MODEL := yes
host_preamble_RUNS := "+mode=preamble +seed=1" "+mode=preamble +seed=2"

UNIT_TESTS += host_flight
host_flight_TOP := nks_host_tb_top
host_flight_F   := $(HOST_F)
host_flight_CPP := dv/unit/host/host_tb.cpp
host_flight_MODEL := yes
host_flight_RUNS := "+mode=flight +seed=1" "+mode=flight +seed=2"

UNIT_TESTS += host_limits
host_limits_TOP := nks_host_tb_top
host_limits_F   := $(HOST_F)
host_limits_CPP := dv/unit/host/host_tb.cpp
host_limits_MODEL := yes
host_limits_RUNS := "+mode=limits +seed=1" "+mode=limits +seed=2"

UNIT_TESTS += host_tme
host_tme_TOP := nks_host_tb_top
host_tme_F   := $(HOST_F)
host_tme_CPP := dv/unit/host/host_tb.cpp
host_tme_MODEL := yes
host_tme_RUNS := "+mode=tme +seed=1" "+mode=tme +seed=2" "+mode=tme +seed=3"
