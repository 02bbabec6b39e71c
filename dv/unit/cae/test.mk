CAE_F   := rtl/common/common.f rtl/cae/cae.f dv/unit/cae/tb.f
CAE_CPP := dv/unit/cae/cae_tb.cpp

# One build serves every channel-access test. Each NAME sets the test's mode.
define CAE_TEST
UNIT_TESTS += $(1)
$(1)_TOP   := nks_cae_tb_top
$(1)_F     := $$(CAE_F)
$(1)_CPP   := $$(CAE_CPP)
$(1)_MODEL := yes
$(1)_FLAGS :=
$(1)_RUNS  := $(2)
endef

# Frames of every kind with exact tokens, FC fields and status records
$(eval $(call CAE_TEST,cae_basic,"+mode=0 +seed=1" "+mode=0 +seed=2 +verilator+rand+reset+2 +verilator+seed+2"))
# Frames at region ends with and without a response (DR-03)
$(eval $(call CAE_TEST,cae_region_end,"+mode=1 +seed=1"))
# An early and a late mains crossing (DR-15), loss of crossings and free-run,
# and a quarter-period step of the mains phase, early and late
$(eval $(call CAE_TEST,cae_line,"+mode=2 +seed=1" "+mode=3 +seed=1" "+mode=4 +seed=1" "+mode=19 +seed=1" "+mode=20 +seed=1"))
# An oversize frame and descriptors of 33 and 63 PBs rejected with their PBs
# consumed, then the next frame (DR-09)
$(eval $(call CAE_TEST,cae_oversize,"+mode=5 +seed=1"))
# Abort of a queued frame, an abort in the cycle its sizing starts, and an
# abort during back-off
$(eval $(call CAE_TEST,cae_abort,"+mode=6 +seed=1" "+mode=18 +seed=1"))
# Priority resolution for all sixteen priority pairs
$(eval $(call CAE_TEST,cae_priority,"+mode=7 +seed=1"))
# Back-off counts against the LFSR reference, with deferrals and collisions
$(eval $(call CAE_TEST,cae_backoff,"+mode=8 +seed=1"))
# TDMA and beacon regions
$(eval $(call CAE_TEST,cae_tdma_beacon,"+mode=9 +seed=1"))
# An automatic SACK that fits and one that does not
$(eval $(call CAE_TEST,cae_sack,"+mode=10 +seed=1"))
# Reset while a frame is on air, then a clean frame
$(eval $(call CAE_TEST,cae_reset,"+mode=11 +seed=1" "+mode=11 +seed=2 +verilator+rand+reset+2 +verilator+seed+5"))
# Random region tables, frames and receive traffic on fixed seeds
$(eval $(call CAE_TEST,cae_random,"+mode=12 +seed=1" "+mode=12 +seed=2" "+mode=12 +seed=3" "+mode=12 +seed=4"))
# Region-map frames on the tone-map region they start in
$(eval $(call CAE_TEST,cae_region_map,"+mode=13 +seed=1"))
# Nothing starts before the shaper's preamble is built
$(eval $(call CAE_TEST,cae_preamble,"+mode=14 +seed=1"))
# Sound frames against the model's transmitter, and sound descriptors that are rejected
$(eval $(call CAE_TEST,cae_sound,"+mode=15 +seed=1"))
# A frame refused at admission holds the medium for its length during back-off
$(eval $(call CAE_TEST,cae_refused,"+mode=16 +seed=1" "+mode=16 +seed=2"))
# An owed SACK in a lost round, in back-off, while deferring, after a refused
# FC and after an abort in back-off
$(eval $(call CAE_TEST,cae_sack_owed,"+mode=17 +seed=1 +case=0" "+mode=17 +seed=1 +case=1" "+mode=17 +seed=1 +case=2" "+mode=17 +seed=1 +case=3" "+mode=17 +seed=1 +case=4"))
# A round lost after the SACK owed in a lost round, whose winner never sends
$(eval $(call CAE_TEST,cae_lost_after_sack,"+mode=21 +seed=1"))
# An owed SACK while the host holds the TX status of an own frame
$(eval $(call CAE_TEST,cae_sack_held,"+mode=22 +seed=1"))
# An owed SACK while the engine waits for its own frame's response, the other
# frame 1,000, 4,500 and 8,000 cycles after the own frame
$(eval $(call CAE_TEST,cae_sack_resp,"+mode=23 +seed=1 +gap=1000" "+mode=23 +seed=1 +gap=4500" "+mode=23 +seed=1 +gap=8000"))
# An owed SACK whose token the bit path holds off past its limit is dropped
$(eval $(call CAE_TEST,cae_sack_stall,"+mode=22 +seed=1 +case=1"))
# An owed SACK whose FC comes during a host frame's final sizing goes first
$(eval $(call CAE_TEST,cae_sack_sizing,"+mode=22 +seed=1 +case=2"))
# Region-map TDMA frames that no tone-map region of their link's regions holds
# are rejected at the head (the second tone-map region from AU 6 and AU 9), a
# region-map CSMA frame that needs its round to open before its tone-map region
# is rejected, and random tables with region-map TDMA and CSMA frames, each
# started or rejected
$(eval $(call CAE_TEST,cae_map_fit,"+mode=26 +seed=1 +x=6" "+mode=26 +seed=1 +x=9" "+mode=26 +seed=2" "+mode=26 +seed=3" "+mode=26 +seed=4" "+mode=26 +seed=1 +csma=1"))
# fft_guard in the last part of priority slot 1 and of every back-off slot
$(eval $(call CAE_TEST,cae_fft_guard,"+mode=27 +seed=1"))
# Reset with mains_zc high, and with a rise 1, 100 and 5,000 cycles after reset
$(eval $(call CAE_TEST,cae_line_reset,"+mode=24 +seed=1 +case=0" "+mode=24 +seed=1 +case=1" "+mode=24 +seed=1 +case=2" "+mode=24 +seed=1 +case=3"))
# LFSR_SEED written with the seed in force, with no write, and with 0
$(eval $(call CAE_TEST,cae_lfsr_load,"+mode=25 +seed=1"))
# A frame whose checked air time fits its region but not with its start need
# is rejected, and one that meets it with at most 3 cycles to spare is sent:
# CSMA, TDMA, beacon, region-map TDMA, TDMA in a region that starts with the
# period, and a TDMA sound frame
$(eval $(call CAE_TEST,cae_start_need,"+mode=28 +seed=1 +case=0" "+mode=28 +seed=1 +case=1" "+mode=28 +seed=1 +case=2" "+mode=28 +seed=1 +case=3" "+mode=28 +seed=1 +case=4" "+mode=28 +seed=1 +case=5"))
# Frames of every kind sized from a few cycles short of the room in a random
# region to a few hundred over, with adjacent regions of one kind and link:
# each starts in the first room it has or is rejected at the head
$(eval $(call CAE_TEST,cae_try_random,"+mode=29 +seed=1" "+mode=29 +seed=2" "+mode=29 +seed=3" "+mode=29 +seed=4" "+mode=29 +seed=5"))
# A frame that only the later of two regions of its kind has room for, with 0
# to 135 cycles to spare, starts there at once, and so does the frame behind
# it: TDMA, TDMA with a response, beacon, region-map TDMA, CSMA with a
# response, and region-map CSMA. Then frames whose only region opens with the
# period (TDMA and region-map TDMA, CSMA and region-map CSMA, a region-map TDMA
# sound frame), whose tone-map region opens the second line cycle, and whose
# tone-map region ends inside the access region, and a CSMA frame that a
# freshly drawn 0 misses by one cycle and a kept 0 starts in the next region
$(eval $(call CAE_TEST,cae_try_room,"+mode=30 +seed=1 +case=0" "+mode=30 +seed=1 +case=1" "+mode=30 +seed=1 +case=2" "+mode=30 +seed=1 +case=3" "+mode=30 +seed=1 +case=4" "+mode=30 +seed=1 +case=5" \
  "+mode=30 +seed=1 +case=6" "+mode=30 +seed=1 +case=7" "+mode=30 +seed=1 +case=8" "+mode=30 +seed=1 +case=9" "+mode=30 +seed=1 +case=10" "+mode=30 +seed=1 +case=11" "+mode=30 +seed=1 +case=12" "+mode=30 +seed=1 +case=13"))
# A frame with a few cycles to spare in the later of two regions, kept from
# its try by an owed SACK, a held TX status, received traffic, a map commit or
# a late descriptor, goes in the room that the access chapter gives it next, or
# is rejected at the head or at its second missed room: TDMA, beacon, TDMA
# sound, CSMA, region-map CSMA, and region-map CSMA with a later tone-map
# region on a faster map
$(eval $(call CAE_TEST,cae_try_disturb,"+mode=31 +seed=1 +kind=0 +case=1 +delta=200" "+mode=31 +seed=1 +kind=0 +case=2 +delta=1" "+mode=31 +seed=1 +kind=0 +case=3 +delta=-1000" "+mode=31 +seed=1 +kind=0 +case=3 +delta=1" "+mode=31 +seed=1 +kind=0 +case=4" "+mode=31 +seed=1 +kind=0 +case=5 +delta=3886" "+mode=31 +seed=1 +kind=0 +case=6 +delta=3986" "+mode=31 +seed=1 +kind=0 +case=7" "+mode=31 +seed=1 +kind=0 +case=8" "+mode=31 +seed=1 +kind=0 +case=9 +delta=1" "+mode=31 +seed=1 +kind=3 +case=1 +delta=200" "+mode=31 +seed=1 +kind=3 +case=2 +delta=1" "+mode=31 +seed=1 +kind=3 +case=3 +delta=-1000" "+mode=31 +seed=1 +kind=3 +case=3 +delta=1" "+mode=31 +seed=1 +kind=3 +case=4" "+mode=31 +seed=1 +kind=3 +case=5 +delta=39950" "+mode=31 +seed=1 +kind=3 +case=6 +delta=40050" "+mode=31 +seed=1 +kind=3 +case=7" "+mode=31 +seed=1 +kind=3 +case=8" "+mode=31 +seed=1 +kind=3 +case=9 +delta=1" "+mode=31 +seed=1 +kind=5 +case=1 +delta=200" "+mode=31 +seed=1 +kind=5 +case=2 +delta=1" "+mode=31 +seed=1 +kind=5 +case=3 +delta=-1000" "+mode=31 +seed=1 +kind=5 +case=3 +delta=1" "+mode=31 +seed=1 +kind=5 +case=4" "+mode=31 +seed=1 +kind=5 +case=5 +delta=39950" "+mode=31 +seed=1 +kind=5 +case=6 +delta=40050" "+mode=31 +seed=1 +kind=5 +case=7" "+mode=31 +seed=1 +kind=5 +case=8" "+mode=31 +seed=1 +kind=5 +case=9 +delta=1" "+mode=31 +seed=1 +kind=1 +case=1 +delta=200" "+mode=31 +seed=1 +kind=1 +case=2 +delta=1" "+mode=31 +seed=1 +kind=1 +case=3 +delta=1" "+mode=31 +seed=1 +kind=1 +case=5 +delta=3886" "+mode=31 +seed=1 +kind=1 +case=7" "+mode=31 +seed=1 +kind=1 +case=9 +delta=1" "+mode=31 +seed=1 +kind=2 +case=1 +delta=200" "+mode=31 +seed=1 +kind=2 +case=2 +delta=1" "+mode=31 +seed=1 +kind=2 +case=3 +delta=1" "+mode=31 +seed=1 +kind=2 +case=5 +delta=3886" "+mode=31 +seed=1 +kind=2 +case=7" "+mode=31 +seed=1 +kind=2 +case=9 +delta=1" "+mode=31 +seed=1 +kind=4 +case=2 +delta=1" "+mode=31 +seed=1 +kind=4 +case=6 +delta=39950" "+mode=31 +seed=1 +kind=4 +case=7" "+mode=31 +seed=1 +kind=3 +case=0 +spare=0" "+mode=31 +seed=1 +kind=3 +case=1 +spare=0" "+mode=31 +seed=1 +kind=3 +case=7 +spare=0"))
# A back-off that reaches a period boundary ends there and the frame is probed
# again at the next period start
$(eval $(call CAE_TEST,cae_backoff_boundary,"+mode=32 +seed=1"))
# A count that reaches 0 as its CSMA region ends is kept without a sizing in
# the TDMA region that follows
$(eval $(call CAE_TEST,cae_backoff_region_end,"+mode=33 +seed=1"))
# A head frame that was at the head when its only room began, kept from it by
# the medium in two periods, is rejected as the room passes in the second, and
# the frame behind it follows: TDMA, beacon, TDMA sound, CSMA, region-map TDMA
# and region-map CSMA, held by virtual or physical carrier sense. A first miss
# is forgiven (and a fresh 0 with no cycle to spare makes the second), a frame
# that reaches the head after its region began or with transmission disabled
# misses nothing, and a miss noticed after a lost round or an owed SACK counts
$(eval $(call CAE_TEST,cae_try_miss,"+mode=34 +seed=1 +kind=0 +case=0" "+mode=34 +seed=1 +kind=1 +case=0" "+mode=34 +seed=1 +kind=2 +case=0" "+mode=34 +seed=1 +kind=3 +case=0" \
  "+mode=34 +seed=1 +kind=4 +case=0" "+mode=34 +seed=1 +kind=5 +case=0" "+mode=34 +seed=1 +kind=0 +case=0 +sense=1" "+mode=34 +seed=1 +kind=1 +case=0 +sense=1" \
  "+mode=34 +seed=1 +kind=2 +case=0 +sense=1" "+mode=34 +seed=1 +kind=3 +case=0 +sense=1" "+mode=34 +seed=1 +kind=4 +case=0 +sense=1" "+mode=34 +seed=1 +kind=5 +case=0 +sense=1" \
  "+mode=34 +seed=1 +kind=0 +case=1" "+mode=34 +seed=1 +kind=1 +case=1" "+mode=34 +seed=1 +kind=2 +case=1" "+mode=34 +seed=1 +kind=3 +case=1" \
  "+mode=34 +seed=1 +kind=4 +case=1" "+mode=34 +seed=1 +kind=5 +case=1" "+mode=34 +seed=1 +kind=3 +case=1 +spare=0" "+mode=34 +seed=1 +kind=5 +case=1 +spare=0" \
  "+mode=34 +seed=1 +kind=0 +case=2" "+mode=34 +seed=1 +kind=0 +case=2 +held=1" "+mode=34 +seed=1 +kind=3 +case=2" "+mode=34 +seed=1 +kind=3 +case=2 +held=1" \
  "+mode=34 +seed=1 +kind=0 +case=3" "+mode=34 +seed=1 +kind=0 +case=3 +held=1" "+mode=34 +seed=1 +kind=3 +case=3" "+mode=34 +seed=1 +kind=3 +case=3 +held=1" \
  "+mode=34 +seed=1 +kind=0 +case=4" "+mode=34 +seed=1 +kind=0 +case=4 +from=1" "+mode=34 +seed=1 +kind=3 +case=4" "+mode=34 +seed=1 +kind=3 +case=4 +from=1" \
  "+mode=34 +seed=1 +kind=3 +case=5" "+mode=34 +seed=1 +kind=5 +case=5" "+mode=34 +seed=1 +kind=0 +case=6" "+mode=34 +seed=1 +kind=3 +case=6"))
