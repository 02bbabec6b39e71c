# Nooksack-BPL

Nooksack-BPL is a broadband powerline OFDM baseband with its low MAC, in
SystemVerilog, on one 400 MHz clock in the ASAP7 kit. It has a shared
4096-point FFT, up to 1,974 carriers loaded from BPSK to 4096-QAM, a duobinary
tail-biting turbo code at rates 1/2, 16/21 and 8/9, three ROBO modes and
hardware channel access. The host sees AXI4-Lite registers and four
AXI4-Stream ports, and the analog front end a 100 MSa/s sample interface with a
tick, a gain word and two enables.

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
`make formal` beside them at a lower priority, then `make mutants`, and fails
if any of them failed (see `doc/verification.rst`). `make test` prints one line per run and ends with a
line giving the numbers of passed and failed runs, followed by its ten
longest runs in seconds. Tests listed in `dv/known_failing.txt` still run, and
their failures are reported but do not fail the target. Other targets are
`make test-NAME` for one test, `make coverage`, `make synth TOP=unit`,
`make equiv TOP=unit`, `make pnr TOP=unit`, `make study` and `make sync-figures`.

## What works

Every unit below is built in its final microarchitecture and passes its own
tests against the bit-true reference model, which was written from the
specification alone.

- Transmit bit path: CRC-24 and CRC-32, scrambler, turbo encoder with three PB
  buffers and the circulation pre-pass, puncturing, channel interleaver with
  sub-bank switching, ROBO copier, FC diversity copier and FC re-encode.
- Mapper with all eight constellations, reference phases, PN fill and the PN
  pad, and the symbol shaper with prefix, window, overlap, GI up to 4,712
  samples, preamble and PRS. The shaper builds the preamble's period from the
  notch mask and ends a PPDU at a late symbol. In `nks_top` the host does not
  request the build yet, so the preamble keeps the reset mask's period.
- Shared FFT/IFFT, checked against NumPy and bit for bit against the model.
- Receive synchronizer, channel estimator, soft demapper, turbo decoder and
  receive back end.
- Host interface with the register map, tone-map staging and commits, and the
  stream ports. Channel-access engine with the line timer, regions, CSMA with
  priority resolution and back-off, TDMA and beacon regions, automatic SACK and
  the AFE switch.
- `nks_top` connects all of them. One frame sent from the host ports comes out
  on `dac_data` equal to the model's samples (`make test-top_tx`).
- Tone-map estimator (`nks_tonemap`): per-region SNR from sound frames, bit
  loading with thresholds and margin, and the rate choice, with its own
  chapter, model and unit tests. `nks_top` connects it to the channel
  estimator, and the host maps its registers; no top-level test sends sound
  frames through it yet.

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
frame (`make test-top_review_underrun`). Every frame of a pairwise plan over
PB size, rate, ROBO mode, GI, tone map, band and notches, and the whole
product of those settings, comes back exact through the transmit model and
the receive models (`make test-selftest_modes`,
`make test-selftest_modes_full`). On the loopback, the plan's runs are
`make test-top_modes` and `make test-top_modes_top`, and RX backpressure,
refused, rejected and aborted frames and TX stream stalls are
`top_errors_backpressure`, `top_errors_refused`, `top_errors_rejected` and
`top_errors_stalls`. Some of these fail (see below). The receive synchronizer detects and
times the preamble by cross-correlation with the SYNCP period, which a steady
tone cannot satisfy, and leaves SYNCP periods hit by an impulse out of the
preamble average. A 32-PB top-mode frame (4096-QAM at rate 8/9) over the
noiseless channel is received in full on the 30 MHz band
(`make run-top_review_top_mode.3`), but on the 50 MHz band 2 of its 32 PBs
fail (`.1`), and under a tone off the carrier grid as strong as the SYNCP the
FC of a detected frame fails. These and the other failing tests are listed,
with the case seen, in `doc/known_issues.rst`.

## Not built yet

- MPDU bursts. The channel-access engine sends single frames.
- Layout of the whole block. Each unit is laid out alone.

## Measured results

Each figure names the make target that measured it. Timing from `make synth`
is an estimate at the slow corner before layout.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Encoder rate, 520-octet PBs | at least 1.3 bits a cycle | 1.59 / 1.64 / 1.66 at 1/2, 16/21, 8/9 | `make test-tx_bits_rate` |
| Decoder rate, 4 iterations, 520-octet PBs | at least 1.3 bits a cycle | 1.93 (2,155 cycles a PB) | `make test-turbo_dec_throughput` |
| Demapper, 1,974 carriers at 4096-QAM | 5,922 cycles | 5,909 cycles | `make test-demapper_rate` |
| Channel estimator output, 1,974 carriers | one carrier a cycle | 1,974 cycles | `make test-chest_rate` |
| Back end, decoder done to status beat | 300 cycles | 133 cycles at most | `make test-rx_back_latency` |
| FFT against exact DFT, worst RMS / peak error | 1.5 / 6 LSB | 1.05 / 3.23 LSB | `make test-fft_numpy`, `make test-fft_model` |
| IFFT against exact DFT, worst RMS / peak error | 3 / 12 LSB | 1.97 / 6.61 LSB | `make test-fft_numpy`, `make test-fft_model` |
| Fixed point against double at PER 10^-2, 4 iterations | within 0.5 dB | 0.10 dB MINI-ROBO, 0.08 ROBO, 0.04 HS-ROBO, 0.03 64-QAM 16/21, 0.04 4096-QAM 8/9, at the constellation level without FFT, sync or estimation | `make study` |
| Whole block at 2,500 ps | met | met by 74 ps; 419,370 cells, 86,290 registers, 131,454 um² (estimate before layout) | `make synth TOP=nks_top` |
| Layout at 2,500 ps, slow and fast corners | every net routed, no router DRC violation, no negative slack | met by each of the 12 unit builds and the common-library sample (for example `nks_cae`: setup +55.9 / +443.0 ps, hold +17.1 / +10.3 ps, 0 violations); the whole block is not laid out | `make pnr TOP=unit` (table in `doc/physical.rst`) |
| Routed netlist equal to its RTL | proved | equivalent for the 12 unit builds | `make equiv-routed TOP=unit` |
| Preamble notch depth, strongest notched SYNCP carrier against the mean used one | -50 dB, and within 3 dB of the payload's | -57.2 dB, payload -51.9 dB | `make test-shaper_notch_depth` |
| Last-PB status within 28,000 cycles of the last sample | 28,000 cycles | 11,049 cycles for a 32-PB top-mode frame on the 30 MHz band, every PB passed; 11,589 on the 50 MHz band with 2 PBs failed | `make test-top_review_top_mode` |
| Preamble detection: frames missed at a SYNCP 7 dB below the noise (MINI-ROBO near PER 10^-2), false detections over 10^7 samples each of noise, a tone on the grid and a tone off it | none given | 0 of 100 frames missed; 0, 0 and 0 false detections (synchronizer model) | `make sync-figures` |
| Line and branch coverage | 90% each | 80.8% lines, 83.8% branches, without the whole-block tests, and with the synchronizer's tests failing in that build (see `doc/verification.rst`) | `make coverage` |

The whole block is past 40,000 cells, so its units are laid out one by one
from one configuration and SDC (`syn/`). The
turbo decoder's memories are on the platform's register files (109,795 cells
for the decoder alone).

## Known issues

`doc/known_issues.rst` lists every failing test, missed target and feature not
yet built, a line and a reason each. `doc/design_review.rst` lists the review
cases and the test that covers each.
