# Nooksack-BPL

Nooksack-BPL is a broadband powerline OFDM baseband with its low MAC, in
SystemVerilog, on one 400 MHz clock in the ASAP7 kit. It has a shared
4096-point FFT, up to 1,974 carriers loaded from BPSK to 4096-QAM, a duobinary
tail-biting turbo code at rates 1/2, 16/21 and 8/9, three ROBO modes and
hardware channel access. The host sees AXI4-Lite registers and four
AXI4-Stream ports, and the analog front end a 100 MSa/s sample interface with a
tick, a gain word and two enables.

This is release 1.0 of the block. Its read-only `VERSION` register (0x0044)
reads 0x100.

```
 s_axis_txfc ─► nks_host ─► nks_cae ─(frame token)─► nks_tx_bits ─► nks_mapper ─► nks_fft ─► nks_shaper ─► dac_data
 s_axis_txpb ─► nks_host ─────────────────────────────┘    ▲                          (IFFT)     ▲ preamble, PRS
                                                           │ FC re-encode                        │
 adc_data ─► nks_rx_sync ─► nks_fft ─► nks_chest ─► nks_demapper ─► nks_turbo_dec ─► nks_rx_back ─► nks_host ─► m_axis_rxpb, m_axis_rxfc
               │ (FFT)                                                                   │
               └─ carrier sense, PRS ─► nks_cae ◄── frame info, SACK results ────────────┘
 mains_zc ─► nks_cae (line timer, regions)        tone maps, notch mask ◄─ nks_host
```

The specification is in `doc/` (start at `doc/specification.rst`). What the
ports and registers do is in `doc/interface.rst`, and the C register header is
`sw/nks_regs.h`. The RTL is in `rtl/`, one folder per unit with its `.f` file
list, and `rtl/top/top.f` lists the whole block. The testbenches, the bit-true
reference model and the accuracy study are in `dv/`, the formal proofs in
`formal/` and `dv/formal/`, and the synthesis constraints in `syn/`. Which tool
runs each step, and its version, is in `tools/README.rst`.

## Running the checks

CI runs the README's test command:

```
make ci
```

`make ci` runs `make lint`, then `make test` and `make elab` with
`make formal` and `make coverage-ci` beside them at a lower priority, then
`make mutants` while the coverage subset finishes, and fails if any of them
failed (see `doc/verification.rst`). `make test` prints one line per run and
ends with a line giving the numbers of passed and failed runs, its ten
longest runs in seconds, and its run count and wall time. Runs listed in
`dv/known_failing.txt` as `NAME.K` still run, and their failures are reported
but do not fail the target. A failed run that is not listed fails it.

To keep CI near half an hour, `make test` runs only the runs of the
whole-block tests that the CI set in the `Makefile` lists, one line a test,
chosen so that every feature and corner case of the specification is run
once. The list and the reasons are in `doc/verification.rst`. `make test
FULL=1` runs every run of every test, `make regress` adds the long tests kept
out of `make test`, and `make test-NAME` runs every run of one test. CI still takes longer
than half an hour on eight cores (82 minutes at commit `823246e` beside a whole-block
layout, where it failed only on mutant row 89, since listed as a survivor and not
rerun; 40 minutes at commit `77371dd` beside a layout's gate-level runs, 34 minutes
at commit `19916ca` alone, see `doc/known_issues.rst`).

Other targets are `make run-NAME.K` for one run, `make coverage`, `make coverage-ci`,
`make synth TOP=unit`, `make equiv TOP=unit`, `make pnr TOP=unit`,
`make equiv-routed TOP=unit`, `make synth-paths`, `make gls`, `make gls-rtl`,
`make study`, `make study-chain`, `make sync-figures`, `make sync-impulse-clean`,
`make sync-sco-study`, `make sync-agc-figures`, `make sync-mask-edges`,
`make model-mask-sidelobes` and `make model-tonemap-loading`.

## What works

Every unit below is built in its final microarchitecture and passes its own
tests against the bit-true reference model, which was written from the
specification alone.

- Transmit bit path: CRC-24 and CRC-32, scrambler, turbo encoder with three PB
  buffers and the circulation pre-pass, puncturing, channel interleaver with
  sub-bank switching, ROBO copier, FC diversity copier and FC re-encode.
- Mapper with all eight constellations, reference phases, PN fill and the PN
  pad, and the symbol shaper with prefix, window, overlap, GI up to 4,712
  samples, preamble and PRS. The preamble and PRS follow the notch mask: the
  shaper builds the new period in a shadow copy by direct synthesis and swaps
  it in at the commit, and after reset it builds the reset mask's period and
  reports it in `STATUS.PREAMBLE_READY`. A transmit symbol that comes late
  ends the PPDU and sets bit 20 of the frame's TX status.
- Shared FFT/IFFT, checked against NumPy and bit for bit against the model.
- Notch masks that keep the frame timing. The host refuses a mask commit that
  leaves fewer than 128 used carriers, 18 kept SYNCP carriers (`SYNCP_MIN`)
  or 16 usable probe carriers (`PROBE_FLOOR`), and computes for every
  accepted mask the offset `D` by which the receiver lowers its AGC target,
  so that a preamble weaker than its payload does not push the FC into the
  impulse threshold (`make test-host_limits`). The synchronizer takes the
  frame timing from the largest correlation over one SYNCP period from
  detection, and further while it is still rising, so a detection on a
  correlation sidelobe of a masked reference is timed on the true peak
  (`make test-rx_sync_sidelobe`, `make test-rx_sync_level`). Every masked
  run of the mode product keeps its frame through the models
  (`make model-mask-sidelobes`).
- Receive synchronizer, which detects and times the preamble by
  cross-correlation with the SYNCP period and leaves SYNCP periods hit by an
  impulse out of the preamble average. A tone up to the SYNCP's power no
  longer loses frames at unit level (`make test-rx_sync_tones`) or at the top
  level (`make test-top_review_tone`, `make test-top_review_tone_strong`,
  `make test-top_sync_tones`, with one tone on the carrier grid and one off
  it).
  Every window and the preamble block are read through a complex 8-tap
  interpolator that takes the sample-clock offset out of each window. In the
  model chain the top mode at +150 and -150 ppm then passes 32 of 32 PBs on
  the 30 MHz band, against none without it (`make model-top-mode-sco`).
  Below GI 744 the samples of a window that lie on its symbol's ramps are
  divided by the window value, which lowers the top mode's payload EVM at
  GI 556 by 3 to 5 dB in the model chain (`make model-top-mode-detaper`).
- Channel estimator, soft demapper, turbo decoder and receive back end. The
  demapper drops and counts payload whose frame information never came, at
  the frame end (`make test-demapper_orphan`).
- Host interface with the register map, tone-map staging and commits, and the
  stream ports. Channel-access engine, with its sequencer in `nks_cae_seq`:
  line timer, regions, CSMA with priority resolution and back-off, TDMA and
  beacon regions, automatic SACK, sound frames, the AFE switch, and no frame
  started before the preamble is ready.
- Tone-map estimator (`nks_tonemap`): per-region SNR from sound frames, each
  carrier loaded on the larger of the log mean and the power mean of its
  error, so impulses that hit a few symbols count by their energy, bit
  loading with thresholds and margin, the rate choice, and one band per
  average. `nks_top` instantiates it, and the host maps its registers at
  0x0500 to 0x05BC (`make test-host_tme`). At the top level B's estimate of
  four line-cycle regions equals the model in every word and carrier group
  (`make test-top_tonemap`), and host reads, clears, evaluations and a mask
  and band commit that meet each other give one complete update each
  (`make test-top_tonemap_race`).
- `nks_top` connects all of them. One frame sent from the host ports comes out
  on `dac_data` equal to the model's samples (`make test-top_tx`).

The two-station loopback testbench puts two `nks_top` instances back to back
through channel and AFE models. Frames of random 136-octet PBs at QPSK rate 1/2
go from station A's host ports to station B's RX streams exact, with one pass
status per PB, B's FC record and B's automatic SACK reaching A's TX status:
over an ideal channel and at 10 dB AWGN, at priority 0 and 1
(`make test-top_loopback_clean`, `make test-top_loopback_awgn`), through
multipath, coloured noise, tones, impulses and clock offsets up to 150 ppm
(`make test-top_channel_impairments`, `top_channel_impulses`,
`top_review_sco`), after a reset of either station in mid-frame
(`make test-top_loopback_reset`), from random initial state
(`make test-top_random_init`), and with a PB stream that runs dry inside a
frame (`make test-top_review_underrun`). Every frame of a
pairwise plan over PB size, rate, ROBO mode, GI, tone map, band and notches,
and the whole product of those settings, comes back exact through the
transmit model and the receive models (`make test-selftest_modes`,
`make test-selftest_modes_full`). On the block the plan's 16 runs pass, and
`make test FULL=1` runs all 16, which hold every pair of settings
(`make test-top_modes`, `top_modes_top`, `selftest_modes_pairs`), while
`make test` runs the three that hold every level of every setting. A PB that
an impulse breaks gets the status record, body and SACK bit that the models
give from the receiver's own LLRs (`make test-top_channel_impulse_fail`).
When both stations queue a frame in one
CSMA round, the smaller back-off draw goes first, and each frame's slot count
and both stations' `BACKOFF_STATE` registers follow the back-off rules
(`make test-top_access_contention`). With half of the 30 MHz band notched on
both stations, the station that listens in a priority slot detects the other's
PRS and sends after it, with both stations' `BACKOFF_STATE` following the
rules (`make test-top_access_prs_mask`). The synchronizer's PRS probe counts
only the SYNCP carriers that the committed mask keeps and needs at least 16
usable carriers to report a PRS (`make test-rx_sync_prs_mask`, receive
chapter). With the mains 5% off `LINE_CFG`, and
with its frequency stepping inside a frame, no station sends in stay-out and
every frame comes back exact (`make test-top_access_mains`). A frame refused
at admission holds off the receiving station's own frame, which is in
back-off, for its whole length (`make test-top_errors_refused`), and the
automatic SACK starts no earlier than `RIFS` after the frame's last sample
(`make test-top_access_regions`). An owed SACK goes out `RIFS` after the frame while the
host holds the TX status path and while the block waits for its own frame's
response (`make test-top_access_sack_status`, `top_access_sack_resp`). A
reset with `mains_zc` high opens the first beacon period at the first rising
edge after it (`make test-top_access_reset_mains`), a region-map frame that
no tone-map region of its region holds is rejected and the frame behind it
sent (`make test-top_access_region_map_reject`), a frame that only the
later of two adjacent TDMA regions has room for starts there in the first
beacon period and the frame behind it follows
(`make test-top_access_try_adjacent`), a frame that another station's frame
and its virtual carrier sense keep from its room in two beacon periods is
rejected with its TX status while the frame behind it is sent, TDMA and CSMA
(`make test-top_access_try_ifs`), and a write of
`LFSR_SEED` with the seed it holds restarts the LFSR
(`make test-top_access_lfsr_reload`). A TX underrun whose late bodies come
after the frame's last sample is reported in the TX status
(`make test-top_rxtx_underrun`), frames at GI 743 decode in one iteration
(`make test-top_rxtx_gi743`), a held FC record stream refuses and counts
the frames it has no room for (`make test-top_rxtx_fc_held`), and a frame
sized when a PRS probe asks for the FFT goes out exact
(`make test-top_rxtx_probe_sizing`). A notch-mask commit at the receiver, in the
sender's preamble before detection, in its FC symbol or in its payload, takes
effect once and never while the receiver has a frame in flight, and the
receiver's units equal models whose synchronizer swaps at the unit's own
sample (`make test-top_errors_mask_swap`). Every register reads the reset
value and follows the access type of the interface chapter's table at the
address of `sw/nks_regs.h`, `VERSION` reading release 1.0
(`make run-top_registers.2`).

The top mode (4096-QAM at rate 8/9, GI 556, 520-octet PBs) is received in
full over the noiseless channel: 32 of 32 PBs on the 30 MHz band, the last
PB status 10,200 cycles after the last sample (`make run-top_review_top_mode.3`),
and 32 of 32 on the 50 MHz band within 3 iterations each, the last status
after 9,254 cycles (`make run-top_review_top_mode.1`). On both bands B's SACK
reaches A's TX status with every PB marked received. On the 50 MHz band
with impulse bursts, every PB whose symbols no impulse touched passes, and
the others pass or are reported failed (`make run-top_review_top_mode.2`).
With early stop off (`RX_CFG` bit 8 clear) the 50 MHz frame passes 32 of 32
PBs at exactly four iterations each (`make run-top_sustained.1`). At an
iteration limit of 16 the backlog cap ends 26 PBs, none before four
iterations, and the deadline ends the last PB (`make run-top_sustained.2`).

Failing tests are listed, with the case seen, in `doc/known_issues.rst`. Among
them:

- At +150 ppm the top mode passes 32 of 32 PBs on the 30 MHz band at the top
  level (`make run-top_mode_channels.2`), but on the 50 MHz band only 15 of
  32 at GI 4,712 and -150 ppm (`make run-top_mode_channels.3`) and 23 and 22
  of 32 at GI 556 and +150 and -150 ppm (runs 11 and 12 of
  `make test-top_mode_channels_all`). The 8-tap window interpolator turns
  the mirrors of the carriers next to half the sample rate the wrong way, and
  their leak reaches the carriers above about 1,500. In the model chain an
  exact real interpolator passes every PB (`make model-top-mode-sco`), but it
  needs hundreds of taps.
- Under a tone 10 dB above the SYNCP the second of two frames is never
  recorded (`top_sync_tone_above`).
- In the tone-map loading loop at the top level the data frame of the region
  with impulses, whose payload lies under the bursts, loses 3 of 8 PBs in two
  of three runs, while the quiet region loses none (`top_tonemap_loading`).
  Through the models, with frames placed at random in their regions, every
  region meets 10^-2 at eight symbols an average, and the region with
  impulses misses it at four and two (`make model-tonemap-loading`).
- A station that takes the other's preamble for a PRS in its listening slot
  receives nothing of that frame, and holds off for `EIFS` only
  (`make test-top_errors_lost_round` passes with an `EIFS` longer than the
  frame).
- Accepted masks that keep SYNCP carriers in short runs at a regular pitch
  have correlation sidelobes above half the peak, and through the models
  24 of 848 of their frames are lost without noise (`make sync-mask-edges`).
- Mask commits of two stations are not lined up, so a commit that lands
  between a received frame and its SACK sends the SACK under the new mask.

## Not built yet

- MPDU bursts. The channel-access engine sends single frames.

## Measured results

Each figure names the make target that measured it. Timing from `make synth`
is an estimate at the slow corner before layout.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Encoder rate, 520-octet PBs | at least 1.3 bits a cycle | 1.59 / 1.64 / 1.66 at 1/2, 16/21, 8/9 | `make test-tx_bits_rate` |
| Decoder rate, 4 iterations, 520-octet PBs | at least 1.3 bits a cycle | 1.93 (2,155 cycles a PB) in the unit; 1.90 at the top level, over the cycles in which a PB waited or was decoded, for a 32-PB frame on all 1,974 carriers of the 50 MHz band with early stop off and every PB decoded in exactly four iterations | `make test-turbo_dec_throughput`, `make run-top_sustained.1` |
| Demapper, 1,974 carriers at 4096-QAM | 5,922 cycles | 5,909 cycles | `make test-demapper_rate` |
| Channel estimator output, 1,974 carriers | one carrier a cycle | 1,974 cycles | `make test-chest_rate` |
| Back end, decoder done to status beat | 300 cycles | 133 cycles at most | `make test-rx_back_latency` |
| FFT against exact DFT, worst RMS / peak error | 2 / 12 LSB at the receive level of the FFT chapter | 1.52 / 8.03 LSB | `make test-fft_numpy`, `make test-fft_model` |
| IFFT against exact DFT, worst RMS / peak error | 3 / 12 LSB | 1.97 / 6.61 LSB | `make test-fft_numpy`, `make test-fft_model` |
| Fixed point against double at PER 10^-2, 4 iterations, whole receive chain | within 0.5 dB | MINI-ROBO, ROBO and HS-ROBO 0.00 dB, 64-QAM 16/21 0.07 dB, 4096-QAM 8/9 0.09 dB (37.90 against 37.81 dB) | `make study-chain` |
| Fixed point against double at PER 10^-2, 4 iterations, at the constellation | within 0.5 dB | 0.10 dB MINI-ROBO, 0.08 ROBO, 0.04 HS-ROBO, 0.03 64-QAM 16/21, 0.04 4096-QAM 8/9, without FFT, sync or estimation | `make study` |
| Whole block at 2,500 ps | met | met by 46 ps in synthesis, 490,979 cells, 101,404 registers, 169,698 um² (RTL of commit `cece517`); on the netlist of commit `b90a7a4` a timing without wire buffers put two paths between units below zero, both over the tone-map store's 65-pin read-address net (worst -612.8 ps), and the store has since been split into eight banks with their own address copies (+1,774 ps on that path, commit `e58c21a`); every path meets after layout | `make synth TOP=nks_top`, `make synth-paths` |
| Layout at 2,500 ps, slow and fast corners | every net routed, no router DRC violation, no negative slack | met by the whole block laid out flat on the RTL of commit `cece517` (613,472 cells and 224 macros after layout, 183,013 um², setup +260.1 / +761.6 ps, hold +24.5 / +12.4 ps, 0 violations, 27 minutes beside a CI run), and by each of the 12 unit builds and the common-library sample; `nks_cae` was laid out again on that commit and `nks_mapper`, `nks_rx_back` and `nks_rx_sync` on commit `0639dc5`, and the layouts of `nks_host` and `nks_tonemap` predate the host's pending refused commit and the tone-map store's banks (known issues) | `make pnr TOP=nks_top`, `make pnr TOP=unit` (table in `doc/physical.rst`) |
| Routed netlist equal to its RTL | proved | equivalent for the 12 unit builds as laid out (`nks_cae` on commit `cece517`, and `nks_mapper`, `nks_rx_back` and `nks_rx_sync` on commit `0639dc5`) and for the common-library sample in two parts around its reset synchronizer; for `nks_top` only the reset synchronizer's part was proved, and the rest gave no verdict in 2,400 s on the layouts of commits `b90a7a4`, `0639dc5` and `51c76fe`, and none in the 720 s it ran on the layout of `cece517` (missed after the second attempt, known issues) | `make equiv-routed TOP=unit` |
| Synthesized netlists from unknown state: every control output known from the first edge in reset, and top-level and receive tests passed | passes | on the netlists of commit `cece517`: `nks_top` reset test 5 of 5 seeds in four states and `top_tx` 2 of 2 runs with every DAC sample equal to the model's; receive chain on the netlists of `nks_demapper`, `nks_turbo_dec` and `nks_rx_back`, 5 of 5 runs with every host stream word equal to the model's; cell timing off | `make gls` |
| Top mode over three taps and at +150 and -150 ppm, GI 556, 756 and 4,712, both bands | every PB within 4 iterations | missed on the 50 MHz band at 150 ppm. 30 MHz band: 32 of 32 PBs in `make run-top_mode_channels.2` and in runs 1 to 9 of `top_mode_channels_all`; 50 MHz band: 32 of 32 in `make run-top_mode_channels.1` and in runs 13 and 16 of the eighteen (three taps, GI 756 and 4,712), 15 of 32 in its run 3, 23 and 22 of 32 in runs 11 and 12 (GI 556, +150 and -150 ppm), and 19, 23, 20 and 21 of 32 in runs 14, 15, 17 and 18 (GI 756 and 4,712 at +150 and -150 ppm); runs 4 to 9 on the RTL of commit `e60ddd1`, runs 13 to 18 on that of `5463b63` (known issues) | `make test-top_mode_channels`, `make test-top_mode_channels_all` |
| Top mode at +150 and -150 ppm through the receive models, GI 556 | none given | 32 of 32 PBs on the 30 MHz band, 28 and 27 of 32 on the 50 MHz band (28 and 28 through a channel exact up to carrier 2,047, and 32 and 32 within 3 iterations with an exact real interpolator of reach 1,000 in place of the 8-tap one); 0 of 32 on both without the window interpolator | `make model-top-mode-sco` |
| Top mode through the receive models, GI 556, noiseless channel, worst payload symbol's EVM up to carrier 1,228 | none given | 30 MHz band -39.3 dB with the de-taper, -34.7 dB without; 50 MHz band -39.2 and -35.4 dB, 32 of 32 PBs either way | `make model-top-mode-detaper` |
| Preamble notch depth, strongest notched SYNCP carrier against the mean used one | -50 dB, and within 3 dB of the payload's | -57.2 dB, payload -51.9 dB | `make test-shaper_notch_depth` |
| Last-PB status within 28,000 cycles of the last sample | 28,000 cycles | 10,200 cycles for a 32-PB top-mode frame on the 30 MHz band (`make run-top_review_top_mode.3`); on the 50 MHz band with early stop off, 12,083 at four iterations a PB (`make run-top_sustained.1`) and 21,513 at limit 16, where the deadline ends the last PB (`make run-top_sustained.2`); every PB passed, noiseless channel | `make test-top_review_top_mode`, `make test-top_sustained` |
| Preamble detection: frames missed at a SYNCP 7 dB below the noise (MINI-ROBO near PER 10^-2), false detections over 10^7 samples each of noise, a tone on the grid and a tone off it | none given | 1 of 100 frames missed; 0, 0 and 0 false detections (synchronizer model) | `make sync-figures` |
| Clean top-mode windows erased by the impulse rule, both bands, ideal channel and three taps, SYNCP across the AGC window, under the reset mask and four masks at the commit limits | none given | reset mask: 0 of 20,000, every frame found, highest 16-sample power 2.7 dB below the threshold; four masks at the commit limits with their `D`: 0 of 8,620, highest 2.0 dB below, 7 of 800 frames not found (block of 18 at the high end, ideal channel), so the target exits with an error (synchronizer model, known issues) | `make sync-impulse-clean` |
| Masked preambles: frames found under every masked run of the mode product, and under the 106 accepted mask and band pairs at the commit limits without noise, 10 dB below the masked SYNCP and with noise 5 dB below the reset mask's SYNCP | none given | mode product: 2,016 of 2,016. Accepted masks: 824, 845 and 794 of 848, 51 of 2,544 established more than 24 samples off, no window erased with `D` (48 pairs erase windows with `D` held at 0); 24 pairs lost a frame without noise or at the masked SNR, so the target exits with an error (synchronizer model, known issues) | `make model-mask-sidelobes MASK_SIDELOBES_ARGS=+full=1`, `make sync-mask-edges` |
| Tone-map estimate at the top level against the model | every word and carrier group equal | equal in 4 of 4 regions, 3 words and 512 carrier groups each (1,155 seen carriers), at two symbols an average, and in 2 of 2 regions at four symbols in each run of `top_tonemap_loading`; at eight symbols (`top_tonemap_long`) not run on the power sums | `make test-top_tonemap`, `make test-top_tonemap_loading`, `make test-top_tonemap_long` |
| Tone-map loading: PB error rate of data frames on B's estimate, every region | at most 10^-2 | met at eight symbols an average through the models, 1,536 PBs a region on three seeds: region 1 with impulses 10 failed (0.65%, 6 of 512 on the first seed alone), quiet regions 0 to 1; missed in region 1 at four symbols (12 of 512, 2.3%) and two (45 of 512, 8.8%). Missed at the top level, four symbols an average, one frame of 8 PBs a region a run: region 1 lost 3 of 8 PBs in runs 1 and 3 and none in run 2, region 0 none in each | `make model-tonemap-loading`, `make test-top_tonemap_loading` |
| Tone-map loading of the region with impulses | lower than every quiet region | 9,020 against 10,757 to 10,792 coded bits a symbol, mean of 48 estimates a region at eight symbols through the models; 8,423 to 8,978 against 11,040 to 11,079 in the three runs at the top level | `make model-tonemap-loading`, `make test-top_tonemap_loading` |
| Tone-map estimator synthesis at 2,500 ps | met | met by 23 ps, 9,807 cells, 1,304 registers, 64 register files in eight banks, 18,936 um² (estimate before layout); the layout, made before the store had banks, gave setup +54.1 / +426.0 ps, hold +49.3 / +10.3 ps, 0 violations | `make synth TOP=nks_tonemap`, `make pnr TOP=nks_tonemap` |
| Line and branch coverage | 90% each | 99.5% lines, 98.7% branches over one whole `make coverage` (334 unit runs and the 31 whole-block runs of the CI set) on the RTL of commit `aabe08a`, with 64 of the 81 whole-block cover points hit; 98.9% / 97.9% in the CI subset on the same RTL (exclusions, holes and their reasons in `doc/verification.rst`) | `make coverage`, `make coverage-ci` |

The whole block and each unit are laid out from one configuration and SDC
(`syn/`). The turbo decoder's memories are on the platform's register files
(109,721 cells for the decoder alone).

## Known issues

`doc/known_issues.rst` lists every failing test, missed target and feature not
yet built, a line and a reason each. `doc/design_review.rst` lists the review
cases and the test that covers each.
