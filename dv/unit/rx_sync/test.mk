# Receive synchronizer with the FFT, driven by model PPDUs through the channel and AFE models
RX_SYNC_F   := rtl/common/common.f rtl/fft/fft.f rtl/rx_sync/rx_sync.f dv/unit/rx_sync/tb.f
RX_SYNC_CPP := dv/unit/rx_sync/rx_sync_tb.cpp dv/top/channel_model.cpp dv/top/afe_model.cpp

UNIT_TESTS += rx_sync_frames
rx_sync_frames_TOP   := nks_rx_sync_tb_top
rx_sync_frames_F     := $(RX_SYNC_F)
rx_sync_frames_CPP   := $(RX_SYNC_CPP)
rx_sync_frames_MODEL := yes
rx_sync_frames_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_frames_RUNS  := "+seed=1 +scenario=0" "+seed=2 +scenario=0" "+seed=3 +scenario=0" \
                        "+seed=4 +scenario=0 +verilator+rand+reset+2 +verilator+seed+4" \
                        "+seed=5 +scenario=0 +snr=10" "+seed=6 +scenario=0 +snr=10" "+seed=108 +scenario=0" \
                        "+seed=7 +scenario=0 +fc_gi=556"

# Data frames of four 136-octet PBs at 4096-QAM rate 8/9 at payload GI 743, the
# highest GI whose window is de-tapered (receive chapter, "De-taper"): its falling
# ramp would start at sample 4,096, past the window. Then ROBO_GI 743 on the FC
# window as well, and on the FC window alone under sound frames.
UNIT_TESTS += rx_sync_gi743
rx_sync_gi743_TOP   := nks_rx_sync_tb_top
rx_sync_gi743_F     := $(RX_SYNC_F)
rx_sync_gi743_CPP   := $(RX_SYNC_CPP)
rx_sync_gi743_MODEL := yes
rx_sync_gi743_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_gi743_RUNS  := "+seed=201 +scenario=0 +gi=743 +data=1" "+seed=202 +scenario=0 +gi=743 +fc_gi=743 +data=1" \
                       "+seed=203 +scenario=0 +fc_gi=743"

UNIT_TESTS += rx_sync_tone
rx_sync_tone_TOP   := nks_rx_sync_tb_top
rx_sync_tone_F     := $(RX_SYNC_F)
rx_sync_tone_CPP   := $(RX_SYNC_CPP)
rx_sync_tone_MODEL := yes
rx_sync_tone_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_tone_RUNS  := "+seed=11 +scenario=1" "+seed=12 +scenario=1"

UNIT_TESTS += rx_sync_impulse
rx_sync_impulse_TOP   := nks_rx_sync_tb_top
rx_sync_impulse_F     := $(RX_SYNC_F)
rx_sync_impulse_CPP   := $(RX_SYNC_CPP)
rx_sync_impulse_MODEL := yes
rx_sync_impulse_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_impulse_RUNS  := "+seed=21 +scenario=2" "+seed=22 +scenario=2"

UNIT_TESTS += rx_sync_sco
rx_sync_sco_TOP   := nks_rx_sync_tb_top
rx_sync_sco_F     := $(RX_SYNC_F)
rx_sync_sco_CPP   := $(RX_SYNC_CPP)
rx_sync_sco_MODEL := yes
rx_sync_sco_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_sco_RUNS  := "+seed=31 +scenario=3" "+seed=32 +scenario=3"

# A steady tone under a clock offset of 150 ppm either way: off the carrier grid
# and as strong as the SYNCP, then a quarter bin off the grid and 10 dB weaker
UNIT_TESTS += rx_sync_tone_sco
rx_sync_tone_sco_TOP   := nks_rx_sync_tb_top
rx_sync_tone_sco_F     := $(RX_SYNC_F)
rx_sync_tone_sco_CPP   := $(RX_SYNC_CPP)
rx_sync_tone_sco_MODEL := yes
rx_sync_tone_sco_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_tone_sco_RUNS  := "+seed=33 +scenario=3 +tone_db=100 +tone_hz=21234567" \
                          "+seed=34 +scenario=3 +tone_db=90 +tone_hz=13330078"

UNIT_TESTS += rx_sync_prs
rx_sync_prs_TOP   := nks_rx_sync_tb_top
rx_sync_prs_F     := $(RX_SYNC_F)
rx_sync_prs_CPP   := $(RX_SYNC_CPP)
rx_sync_prs_MODEL := yes
rx_sync_prs_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_prs_RUNS  := "+seed=41 +scenario=4" "+seed=42 +scenario=4"

# PRSs under notch masks swapped in before the slots, with random values on
# syncp_keep outside the swap, and noise or a tone alone in the slot
UNIT_TESTS += rx_sync_prs_mask
rx_sync_prs_mask_TOP   := nks_rx_sync_tb_top
rx_sync_prs_mask_F     := $(RX_SYNC_F)
rx_sync_prs_mask_CPP   := $(RX_SYNC_CPP)
rx_sync_prs_mask_MODEL := yes
rx_sync_prs_mask_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_prs_mask_RUNS  := "+seed=171 +scenario=17 +mask=0" "+seed=172 +scenario=17 +mask=1" \
                          "+seed=173 +scenario=17 +mask=2" "+seed=174 +scenario=17 +mask=3" \
                          "+seed=175 +scenario=17 +mask=4" "+seed=176 +scenario=17 +mask=5" \
                          "+seed=177 +scenario=17 +mask=6" "+seed=178 +scenario=17 +mask=1 +content=1" \
                          "+seed=179 +scenario=17 +mask=3 +content=2" "+seed=180 +scenario=17 +mask=0 +content=2"

UNIT_TESTS += rx_sync_reset
rx_sync_reset_TOP   := nks_rx_sync_tb_top
rx_sync_reset_F     := $(RX_SYNC_F)
rx_sync_reset_CPP   := $(RX_SYNC_CPP)
rx_sync_reset_MODEL := yes
rx_sync_reset_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_reset_RUNS  := "+seed=51 +scenario=5" "+seed=52 +scenario=5 +verilator+rand+reset+2 +verilator+seed+52"

UNIT_TESTS += rx_sync_fcfail
rx_sync_fcfail_TOP   := nks_rx_sync_tb_top
rx_sync_fcfail_F     := $(RX_SYNC_F)
rx_sync_fcfail_CPP   := $(RX_SYNC_CPP)
rx_sync_fcfail_MODEL := yes
rx_sync_fcfail_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_fcfail_RUNS  := "+seed=61 +scenario=6" "+seed=62 +scenario=6"

UNIT_TESTS += rx_sync_late
rx_sync_late_TOP   := nks_rx_sync_tb_top
rx_sync_late_F     := $(RX_SYNC_F)
rx_sync_late_CPP   := $(RX_SYNC_CPP)
rx_sync_late_MODEL := yes
rx_sync_late_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_late_RUNS  := "+seed=71 +scenario=7" "+seed=72 +scenario=7"

# Frames under a steady tone 10 dB below the SYNCP, and -5 dB in one run
UNIT_TESTS += rx_sync_tone_frames
rx_sync_tone_frames_TOP   := nks_rx_sync_tb_top
rx_sync_tone_frames_F     := $(RX_SYNC_F)
rx_sync_tone_frames_CPP   := $(RX_SYNC_CPP)
rx_sync_tone_frames_MODEL := yes
rx_sync_tone_frames_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_tone_frames_RUNS  := "+seed=81 +scenario=8" "+seed=82 +scenario=8" "+seed=83 +scenario=8 +tone_db=95" \
                             "+seed=84 +scenario=8 +fc_gi=556"

# Frames under a steady tone as strong as the whole SYNCP
UNIT_TESTS += rx_sync_tone_strong
rx_sync_tone_strong_TOP   := nks_rx_sync_tb_top
rx_sync_tone_strong_F     := $(RX_SYNC_F)
rx_sync_tone_strong_CPP   := $(RX_SYNC_CPP)
rx_sync_tone_strong_MODEL := yes
rx_sync_tone_strong_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_tone_strong_RUNS  := "+seed=91 +scenario=8 +tone_db=100" "+seed=92 +scenario=8 +tone_db=100"

# Seeds of a sweep under a tone 10 dB below the SYNCP in which one frame was missed
UNIT_TESTS += rx_sync_tone_miss
rx_sync_tone_miss_TOP   := nks_rx_sync_tb_top
rx_sync_tone_miss_F     := $(RX_SYNC_F)
rx_sync_tone_miss_CPP   := $(RX_SYNC_CPP)
rx_sync_tone_miss_MODEL := yes
rx_sync_tone_miss_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_tone_miss_RUNS  := "+seed=315 +scenario=8" "+seed=323 +scenario=8"

# Search started by a reset so that detection comes at the first sample it may, two or
# three periods before the boundary of a preamble whose SYNCM goes on
UNIT_TESTS += rx_sync_boundary
rx_sync_boundary_TOP   := nks_rx_sync_tb_top
rx_sync_boundary_F     := $(RX_SYNC_F)
rx_sync_boundary_CPP   := $(RX_SYNC_CPP)
rx_sync_boundary_MODEL := yes
rx_sync_boundary_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_boundary_RUNS  := "+seed=101 +scenario=9" "+seed=102 +scenario=9 +periods=3" "+seed=103 +scenario=9 +periods=2"

# A steady tone a fifth of a carrier spacing off the SYNCP grid, never detected
UNIT_TESTS += rx_sync_offgrid
rx_sync_offgrid_TOP   := nks_rx_sync_tb_top
rx_sync_offgrid_F     := $(RX_SYNC_F)
rx_sync_offgrid_CPP   := $(RX_SYNC_CPP)
rx_sync_offgrid_MODEL := yes
rx_sync_offgrid_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_offgrid_RUNS  := "+seed=111 +scenario=10" "+seed=112 +scenario=10"

# One or two steady tones on and off the carrier grid, each as strong as the SYNCP,
# with noise 15 or 20 dB below the SYNCP
UNIT_TESTS += rx_sync_tones
rx_sync_tones_TOP   := nks_rx_sync_tb_top
rx_sync_tones_F     := $(RX_SYNC_F)
rx_sync_tones_CPP   := $(RX_SYNC_CPP)
rx_sync_tones_MODEL := yes
rx_sync_tones_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_tones_RUNS  := "+seed=131 +scenario=8 +tone_db=100 +tone_hz=3320312 +second_db=100 +second_hz=21234567 +snr=20" \
                       "+seed=132 +scenario=8 +tone_db=100 +tone_hz=27343750 +snr=20" \
                       "+seed=133 +scenario=8 +tone_db=100 +tone_hz=5012345 +second_db=97 +second_hz=14648437 +snr=15"

# The 9.765625 MHz tone 10 dB above the SYNCP's power
UNIT_TESTS += rx_sync_tone_above
rx_sync_tone_above_TOP   := nks_rx_sync_tb_top
rx_sync_tone_above_F     := $(RX_SYNC_F)
rx_sync_tone_above_CPP   := $(RX_SYNC_CPP)
rx_sync_tone_above_MODEL := yes
rx_sync_tone_above_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_tone_above_RUNS  := "+seed=151 +scenario=8 +tone_db=110" "+seed=152 +scenario=8 +tone_db=110"

# A burst of 200 samples 30 dB above the signal centred on the SYNCP/SYNCM crossfade
UNIT_TESTS += rx_sync_impulse_boundary
rx_sync_impulse_boundary_TOP   := nks_rx_sync_tb_top
rx_sync_impulse_boundary_F     := $(RX_SYNC_F)
rx_sync_impulse_boundary_CPP   := $(RX_SYNC_CPP)
rx_sync_impulse_boundary_MODEL := yes
rx_sync_impulse_boundary_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_impulse_boundary_RUNS  := "+seed=141 +scenario=2 +burst=1" "+seed=148 +scenario=2 +burst=1 +snr=20"

# The same burst centred in each of the four averaged SYNCP periods in turn
UNIT_TESTS += rx_sync_impulse_periods
rx_sync_impulse_periods_TOP   := nks_rx_sync_tb_top
rx_sync_impulse_periods_F     := $(RX_SYNC_F)
rx_sync_impulse_periods_CPP   := $(RX_SYNC_CPP)
rx_sync_impulse_periods_MODEL := yes
rx_sync_impulse_periods_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_impulse_periods_RUNS  := "+seed=142 +scenario=2 +burst=2 +period=0" "+seed=143 +scenario=2 +burst=2 +period=1" \
                                 "+seed=144 +scenario=2 +burst=2 +period=2" "+seed=145 +scenario=2 +burst=2 +period=3"

# Bursts locked to the mains phase, one 30 dB burst inside the preamble
UNIT_TESTS += rx_sync_impulse_mains
rx_sync_impulse_mains_TOP   := nks_rx_sync_tb_top
rx_sync_impulse_mains_F     := $(RX_SYNC_F)
rx_sync_impulse_mains_CPP   := $(RX_SYNC_CPP)
rx_sync_impulse_mains_MODEL := yes
rx_sync_impulse_mains_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_impulse_mains_RUNS  := "+seed=146 +scenario=2 +burst=3" "+seed=147 +scenario=2 +burst=3"

# Detection figures of the synchronizer model, outside CI: missed frames at the
# SNR where MINI-ROBO reaches a PB error rate of 10^-2, and false detections on
# noise alone and on a tone alone
SYNC_FIGURES_BIN := build/sync_figures/sync_figures

$(SYNC_FIGURES_BIN): dv/unit/rx_sync/sync_figures.cpp dv/unit/rx_sync/figures.h dv/top/channel_model.cpp dv/top/afe_model.cpp build/model/libnks_model.a \
    $(wildcard dv/model/*.h dv/top/*_model.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -Wall -Idv/model -Idv/top -o $@ dv/unit/rx_sync/sync_figures.cpp \
	  dv/top/channel_model.cpp dv/top/afe_model.cpp build/model/libnks_model.a

.PHONY: sync-figures
sync-figures: $(SYNC_FIGURES_BIN)
	$(SYNC_FIGURES_BIN) +seed=1 +frames=100 +snr=-7 +samples=10000000

# PRS figures of the synchronizer model under notch masks, outside CI: the probe
# alone on noise and tone blocks, and priority slots with a PRS, noise or a tone
PRS_FIGURES_BIN := build/sync_figures/prs_figures

$(PRS_FIGURES_BIN): dv/unit/rx_sync/prs_figures.cpp dv/unit/rx_sync/figures.h dv/top/channel_model.cpp dv/top/afe_model.cpp build/model/libnks_model.a \
    $(wildcard dv/model/*.h dv/top/*_model.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -Wall -Idv/model -Idv/top -o $@ dv/unit/rx_sync/prs_figures.cpp \
	  dv/top/channel_model.cpp dv/top/afe_model.cpp build/model/libnks_model.a

.PHONY: sync-prs-figures
sync-prs-figures: $(PRS_FIGURES_BIN)
	$(PRS_FIGURES_BIN) +seed=1 +blocks=100000 +slots=100

# Clock-offset estimate of the synchronizer model under tones, noise, the three
# taps and offsets up to 150 ppm, for the chapter's rule and candidate rules
# (receive chapter, "Sample-clock offset"). About 6,000 preambles, so it stays
# out of make test.
SCO_STUDY_BIN := build/sync_figures/sco_study

$(SCO_STUDY_BIN): dv/unit/rx_sync/sco_study.cpp dv/top/channel_model.cpp dv/top/afe_model.cpp \
    build/model/libnks_model.a $(wildcard dv/model/*.h dv/top/*_model.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -Wall -Idv/model -Idv/top -o $@ dv/unit/rx_sync/sco_study.cpp \
	  dv/top/channel_model.cpp dv/top/afe_model.cpp build/model/libnks_model.a -lpthread

.PHONY: sync-sco-study
sync-sco-study: $(SCO_STUDY_BIN)
	set -o pipefail; $(SCO_STUDY_BIN) +seeds=6 +threads=2 | tee $(dir $(SCO_STUDY_BIN))sco_study.log

# The longest frame (4,095 payload symbols at GI 556) under 150 ppm either way. A run
# is about 76 million cycles, so the target stays out of make test, shares the build
# of rx_sync_frames and lifts the wall-clock limit of a run. make run-rx_sync_long.K
# runs one of them.
rx_sync_long_BUILD := rx_sync_frames
test-rx_sync_long run-rx_sync_long.1 run-rx_sync_long.2: export RUN_TIMEOUT := 7200
rx_sync_long_RUNS  := "+seed=121 +scenario=11 +bank_hold=12000 +watchdog=100000000" \
                      "+seed=122 +scenario=11 +fast=1 +bank_hold=12000 +watchdog=100000000"

.PHONY: test-rx_sync_long
test-rx_sync_long: build/test/rx_sync_frames/obj/rx_sync_frames
	@scripts/run_test.sh rx_sync_long $< $(rx_sync_long_RUNS)

UNIT_TESTS += rx_sync_reference
rx_sync_reference_TOP   := nks_rx_sync_tb_top
rx_sync_reference_F     := $(RX_SYNC_F)
rx_sync_reference_CPP   := $(RX_SYNC_CPP)
rx_sync_reference_MODEL := yes
rx_sync_reference_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_reference_RUNS  := "+seed=161 +scenario=12" "+seed=162 +scenario=12"

# A notched mask that keeps few SYNCP carriers swapped in with its D on
# syncp_level, and two PPDUs with that mask's preamble: a block of 18 at either
# end of the band. Two runs swap at the end of an AGC block in the idle medium.
UNIT_TESTS += rx_sync_level
rx_sync_level_TOP   := nks_rx_sync_tb_top
rx_sync_level_F     := $(RX_SYNC_F)
rx_sync_level_CPP   := $(RX_SYNC_CPP)
rx_sync_level_MODEL := yes
rx_sync_level_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_level_RUNS  := "+seed=163 +scenario=12 +mask=1" "+seed=164 +scenario=12 +mask=2" \
                       "+seed=166 +scenario=12 +mask=1 +swap_edge=1" \
                       "+seed=167 +scenario=12 +mask=2 +swap_edge=1 +swap_offset=2"

# The same under four runs of six every 36 SYNCP carriers, whose reference has a
# positive sidelobe 42 samples early at 0.65 of the peak: the first frame is
# detected on the preamble's ramp and its peak taken on that sidelobe of the
# next period (listed as known failing)
UNIT_TESTS += rx_sync_level_ramp
rx_sync_level_ramp_TOP   := nks_rx_sync_tb_top
rx_sync_level_ramp_F     := $(RX_SYNC_F)
rx_sync_level_ramp_CPP   := $(RX_SYNC_CPP)
rx_sync_level_ramp_MODEL := yes
rx_sync_level_ramp_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_level_ramp_RUNS  := "+seed=165 +scenario=12 +mask=3"

# Detection on a correlation sidelobe of a masked reference: search started by a
# reset where the model detects at the first sample it may, +lag less 1,000
# samples from an aligned sample, under the mask of full product run +run (0 for
# alternate blocks of four)
UNIT_TESTS += rx_sync_sidelobe
rx_sync_sidelobe_TOP   := nks_rx_sync_tb_top
rx_sync_sidelobe_F     := $(RX_SYNC_F)
rx_sync_sidelobe_CPP   := $(RX_SYNC_CPP)
rx_sync_sidelobe_MODEL := yes
rx_sync_sidelobe_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_sidelobe_RUNS  := "+seed=191 +scenario=18 +run=746 +lag=968" "+seed=192 +scenario=18 +run=0 +lag=938" \
                          "+seed=193 +scenario=18 +run=0 +lag=1062" "+seed=194 +scenario=18 +run=519 +lag=945" \
                          "+seed=195 +scenario=18 +run=520 +lag=975" "+seed=196 +scenario=18 +run=707 +lag=1035"

# Clean top-mode frames on both bands, ideal and over three taps, at 50 channel
# gains from 0 to -4.9 dB: erased windows and the highest 16-sample power against
# the impulse threshold (receive chapter, "Impulse detection"), under the reset
# mask and then at one frame a gain under four edge masks with their D. About
# 2,800 frames, so it stays out of make test.
IMPULSE_CLEAN_BIN := build/sync_figures/impulse_clean

$(IMPULSE_CLEAN_BIN): dv/unit/rx_sync/impulse_clean.cpp dv/unit/rx_sync/mask_frames.h dv/top/channel_model.cpp dv/top/afe_model.cpp \
    build/model/libnks_model.a $(wildcard dv/model/*.h dv/top/*_model.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -Wall -Idv/model -Idv/top -o $@ dv/unit/rx_sync/impulse_clean.cpp \
	  dv/top/channel_model.cpp dv/top/afe_model.cpp build/model/libnks_model.a

.PHONY: sync-impulse-clean
sync-impulse-clean: $(IMPULSE_CLEAN_BIN)
	$(IMPULSE_CLEAN_BIN) +seed=1 +frames=10
	$(IMPULSE_CLEAN_BIN) +seed=1 +frames=1 +masks=1

# Frame information of a SACK one sample before, at and after the end of its tail
# hold, and of a data frame around its INFO_LIMIT deadline, then a second frame
UNIT_TESTS += rx_sync_late_info
rx_sync_late_info_TOP   := nks_rx_sync_tb_top
rx_sync_late_info_F     := $(RX_SYNC_F)
rx_sync_late_info_CPP   := $(RX_SYNC_CPP)
rx_sync_late_info_MODEL := yes
rx_sync_late_info_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_late_info_RUNS  := "+seed=171 +scenario=13 +late=0" "+seed=172 +scenario=13 +late=1" \
                           "+seed=173 +scenario=13 +late=2" "+seed=174 +scenario=13 +late=1 +info_cycle=0" \
                           "+seed=175 +scenario=14 +late=0" "+seed=176 +scenario=14 +late=1" \
                           "+seed=177 +scenario=14 +late=2" "+seed=178 +scenario=14 +late=1 +info_cycle=3"

# A frame lost because no AGC block keeps the gain by the boundary, and one lost
# because a burst after the frozen gain hits every averaged SYNCP period, each
# followed by a frame received
UNIT_TESTS += rx_sync_lost
rx_sync_lost_TOP   := nks_rx_sync_tb_top
rx_sync_lost_F     := $(RX_SYNC_F)
rx_sync_lost_CPP   := $(RX_SYNC_CPP)
rx_sync_lost_MODEL := yes
rx_sync_lost_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_lost_RUNS  := "+seed=181 +scenario=15" "+seed=182 +scenario=15" "+seed=184 +scenario=16" \
                      "+seed=185 +scenario=16"

# The burst case at a seed where the search that follows the lost frame
# establishes a frame in that frame's FC symbol
UNIT_TESTS += rx_sync_lost_fc
rx_sync_lost_fc_TOP   := nks_rx_sync_tb_top
rx_sync_lost_fc_F     := $(RX_SYNC_F)
rx_sync_lost_fc_CPP   := $(RX_SYNC_CPP)
rx_sync_lost_fc_MODEL := yes
rx_sync_lost_fc_FLAGS := -CFLAGS -I$(CURDIR)/dv/top
rx_sync_lost_fc_RUNS  := "+seed=183 +scenario=16"

# Gain-control figures of the synchronizer model, outside CI: frames found and
# first detections that fail, over 1,000 seeds at each of seven SNRs, and frames
# found under the 9.765625 MHz tone 10 dB above the SYNCP over 32 tone phases
AGC_FIGURES_BIN := build/sync_figures/agc_figures

$(AGC_FIGURES_BIN): dv/unit/rx_sync/agc_figures.cpp dv/unit/rx_sync/figures.h dv/top/channel_model.cpp dv/top/afe_model.cpp \
    build/model/libnks_model.a $(wildcard dv/model/*.h dv/top/*_model.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -Wall -Idv/model -Idv/top -o $@ dv/unit/rx_sync/agc_figures.cpp \
	  dv/top/channel_model.cpp dv/top/afe_model.cpp build/model/libnks_model.a

.PHONY: sync-agc-figures
sync-agc-figures: $(AGC_FIGURES_BIN)
	$(AGC_FIGURES_BIN) +seed=1 +seeds=1000
	$(AGC_FIGURES_BIN) +seed=1 +tone=1 +phases=32 +tone_db=10 +snr=20

# Frames under masks at the edges of the commit limits (SYNCP_MIN, PROBE_FLOOR)
# through the synchronizer model, with D and with D held at 0, outside CI
# (receive chapter, "Masked preamble")
MASK_EDGES_BIN := build/sync_figures/mask_edges

$(MASK_EDGES_BIN): dv/unit/rx_sync/mask_edges.cpp dv/unit/rx_sync/mask_frames.h dv/unit/rx_sync/figures.h \
    dv/top/channel_model.cpp dv/top/afe_model.cpp build/model/libnks_model.a $(wildcard dv/model/*.h dv/top/*_model.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_COMMON) -Wall -Idv/model -Idv/top -o $@ dv/unit/rx_sync/mask_edges.cpp \
	  dv/top/channel_model.cpp dv/top/afe_model.cpp build/model/libnks_model.a

.PHONY: sync-mask-edges
sync-mask-edges: $(MASK_EDGES_BIN)
	set -o pipefail; $(MASK_EDGES_BIN) +seed=1 +frames=8 | tee $(dir $(MASK_EDGES_BIN))mask_edges.log
