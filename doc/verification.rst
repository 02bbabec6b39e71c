Verification
============

Nooksack-BPL is checked against one bit-true transaction-level reference model,
written in C++ from the specification chapters and the interface document
alone. The RTL must match the model on every coded bit, frequency-domain
point, FFT output, DAC sample, LLR, decoded bit and status record. Where the
two disagree, the specification decides which one is fixed. Expected values
come from the model or from an independent implementation (NumPy's FFT, a
double-precision DFT, a byte-wise CRC, a brute-force search), never from the
RTL.

Testbenches are C++ harnesses around the design as the simulator builds it
from Verilator's options (``tools/README.rst`` names the tool), with
assertions on. Every test prints one ``PASS NAME`` or ``FAIL NAME: reason``
line per run, and ``scripts/run_test.sh`` turns a missing line, a crash or a
time-out into a failure. Random tests run on fixed seeds given as
``+seed=N``.

The reference model
-------------------

The model is ``dv/model/``. The transmit side is declared in
``nks_model.h`` and the receive side in ``nks_model_rx.h``. ``make model``
builds both into ``build/model/libnks_model.a``, which the unit testbenches
link.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Functions
     - Chapter
     - What they produce
   * - ``crc24_append``, ``crc32_append``, ``scramble``
     - Coding: checksums, scrambler
     - Block bits with the checksum appended, scrambled PBs
   * - ``turbo_encode``, ``turbo_interleaver``, ``circulation_state``
     - Coding: turbo encoder
     - Both parity streams, zero-state end states and circulation states
   * - ``puncture``, ``channel_interleaver_map``, ``channel_interleave``
     - Coding: puncturing, channel interleaver
     - Kept parity bits, the interleaved block and its permutation
   * - ``robo_start``, ``robo_copy``, ``fc_copy``
     - Coding: ROBO and FC copiers
     - Copy start bits, the copies, the FC item
   * - ``fc_block``, ``fc_item``, ``payload_item``, ``symbol_count``
     - Frame, coding: streams to the mapper
     - The two items of a frame, as ``to_beats`` cuts them for the mapper port
   * - ``map_symbol``, ``map_frame``, ``carrier_point``
     - Modulation
     - The 4,096 IFFT input bins of every symbol, with PN fill, padding and
       underrun
   * - ``fft``, ``ifft``
     - FFT
     - Output mantissas in natural order, saturation flags, exponent
   * - ``body_levels``, ``shape_ppdu``, ``shape_prs``
     - Symbol
     - Pre-window levels and the DAC codes of a PPDU or a PRS
   * - ``fft_window_offset``, ``fft_window_turn``, ``ppdu_samples``,
       ``air_time_cycles``
     - Symbol, frame
     - The receiver's FFT window, PPDU length and the air time checked at
       sizing
   * - ``map_totals``
     - Interface: tone maps, mask and commits
     - Coded bits per symbol, loaded carriers and the reserved-code flag
   * - ``transmit``, ``frame_from_descriptor``
     - Frame, interface
     - Everything above for one frame from its descriptor and PB words

The model stops with a message on any input the specification does not allow,
instead of guessing.

Model self-tests
~~~~~~~~~~~~~~~~

The self-tests check properties the chapters promise, with oracles written
differently from the model. ``dv/model/test.mk`` defines them, with a
``test-NAME`` rule each and ``model-tests`` for all. The receive model's own
tests (``selftest_rx``, ``study_quick``, ``chain_quick``) are listed in the
same file, and ``make test`` runs them all with the unit tests.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``selftest_tx_bits``
     - CRC-32 against a byte-wise reflected CRC and the check value of
       "123456789". CRC-24 against a byte-wise reflected CRC, and single-bit
       error detection. The scrambler sequence follows x^10 + x^3 + 1 from
       all ones, has period 1,023, and scrambling twice restores the block.
       The turbo interleaver is a permutation and contention-free for eight
       windows at every size. The zero-input state cycle has period 7, and
       the code is recursive. For every size, every encoder pass ends in its
       start state, and that start state is the only one of the eight found
       by brute force to close the circle. The code is linear. Block
       geometry equals the coding table, and every parity quarter holds
       ``P/4`` kept bits. The channel interleaver is a permutation for every
       size and rate, rate 1/2 alternates from an information row, each
       output row spans four window pairs, and sub-bank switching takes
       columns in the stated order. Every FC bit is on air exactly when
       ``U >= 128``. ROBO start bits are whole rows inside the block, and
       every copy is the whole block rotated. FC fields round-trip and sit at the stated octets.
   * - ``selftest_tx_map``
     - Scale constants and level powers equal the modulation table, and the
       level powers are the mean over every pattern. Gray labelling on every
       rail, distinct points, 8-QAM is 4 x 2. Unity average power within
       2 x 10^-4 of 2^26 at every phase. Every point is within 1 LSB of the
       exact rotated point. The largest rail value is 13,969. Preamble
       carriers carry the rounded chirp. PN fill equals the scrambler
       sequence after an initial one. A symbol walk written separately
       matches ``map_symbol`` across notches, reserved codes and both bands.
       Padding, a cut carrier, sound frames and an underrun follow the
       chapter.
   * - ``selftest_tx_fft``
     - Convergent rounding, saturation and the twiddle values listed in the
       chapter. Error against a double-precision DFT within 2 LSB RMS and
       12 LSB (FFT) and 3 LSB RMS and 12 LSB (IFFT) for ADC-like, full-scale
       complex and unity-power transmit blocks. A DC block of 6,000 sets
       the flag of bin 0 only. The IFFT of unity-power points has an RMS of
       ``8192 sqrt(n) / 64`` at exponent -7, and a real input of RMS 8,192 on
       1,974 carriers gives bins of about 1,043 at exponent 5.
   * - ``selftest_tx_shape``
     - The window ramps add to one. The SYNCP peak is 12,870 and its RMS
       6,144, and its spectrum holds carriers 8m (m = 10 to 153) at the
       reference phases. Untapered preamble samples, period 512, lag-512
       correlation of +1 inside SYNCP and -1 against SYNCM. PPDU length and
       prefix placement for GIs of 556, 756, 1,000 and 4,712. A frame read
       back by an ideal receiver (the chapter's FFT window, its turn
       removed, nearest-point slicing) returns every payload bit for
       QPSK and 4096-QAM, and the DAC level is within 3% of the stated 503
       steps for 1,974 carriers. Descriptor fields reach the FC. A
       floating-point PPDU built separately from the mapper's bins (exact
       IFFT, window and SYNCP) stays within 2 DAC steps and 0.5 RMS of the
       bit-true codes at GIs of 600 and 4,712 in the 50 MHz band.
   * - ``selftest_tx_frames``
     - Whole frames from ``transmit`` for every PB size and rate, every
       ROBO mode, both bands, GIs from 556 to 4,712 and random tone maps with
       reserved codes. A separate slicer (reference phase undone, nearest odd
       level, Gray bits rebuilt) reads the DAC samples back, and every FC and
       PB passes its checksum and equals what was sent after the interleaver
       and scrambler are undone.
   * - ``selftest_tx_window``
     - The receiver's FFT window placement of the symbol chapter, and the
       error power of the points seen through it over a noiseless channel:
       below -55 dB for GIs of 744, 756 and 1,000, and within 1 dB of
       -41.6 dB at 556.
   * - ``selftest_modes``
     - Every frame of the pairwise plan of ``dv/top/mode_plan.h`` (48
       frames, without the map of one loaded carrier) goes through ``transmit`` and back through the receive
       models (``receive_frame``: demapper, row writer, turbo decoder and
       back end), and every PB must pass with its body and status. The time
       path cuts each symbol's FFT window from the DAC samples where the
       symbol chapter places it, runs the model's FFT with the DAC codes at
       the top of its 16-bit input, removes the window turn, and divides by
       one real gain fitted on the FC symbol's known points. Its SNR weight
       is the SNR measured over the frame. The frequency path feeds the
       mapper's points to the demapper. Neither path runs the synchronizer
       or the channel estimator models. ``make test-selftest_modes_full``
       runs the whole product (1,512 frames) outside ``make test``.
   * - ``selftest_modes_pairs``
     - The pair coverage of the loopback's mode runs. It
       takes every run of ``top_modes`` and ``top_modes_top`` (their run
       lists in ``dv/unit/top_modes/test.mk``), collects the pairs of every frame in
       them, and fails for each of the 256 pairs of the plan's settings that
       no frame has, and when the Makefile does not list every run of the
       plan. It prints how many frames each pair of factors is in. It also
       fails when ``top_modes_sample`` repeats a run, holds a run of the map
       with one loaded carrier, misses a level of any other setting, or has
       another number of runs than the Makefile lists.
   * - ``selftest_tx_robo``
     - For every used-carrier count from 128 to 1,974 and every ROBO mode,
       the copies of each coded bit sit on different used carriers, at least
       ``U/(3C)`` carriers apart, checked bit by bit.

Top-mode chain on the models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make model-top-mode`` (``dv/model/top_mode_chain.cpp``) sends a 32-PB
top-mode frame (4096-QAM, rate 8/9, 520-octet PBs, every carrier of the
band) from ``transmit`` through the channel and AFE models into the
synchronizer, FFT, channel estimator, demapper and decoder models, with the
FC decoded by the models and its frame information and re-encoded item fed
back as the block does. It runs both bands at GI 556, 756 and 4,712, over an
ideal channel, three taps (0, 9 and 23 samples at 1, 0.3 and -0.12) and
+150 and -150 ppm. For each case it prints the PBs passed, the iterations of
each PB at a limit of 16, the EVM of the equalized points against the sent
points, the share of payload LLRs with the wrong sign, the frame start
against the PPDU and the ADC conversions at the rails. It judges nothing and
is not part of ``make test``. ``+band``, ``+gi`` and ``+medium`` in
``MODEL_CHAIN_ARGS`` pick cases.

With the current model no case receives every PB. Over the ideal channel:

=========  =======  ===========  ======================  =====================
Band       GI       PBs passed   Payload EVM (dB)        Payload samples at
                                                         the ADC's rails
=========  =======  ===========  ======================  =====================
30 MHz     556      0            -27.9 to -26.0          38
30 MHz     756      30           -39.7 to -32.7          40
30 MHz     4,712    29           -39.1 to -32.6          76
50 MHz     556      0            -25.4 to -23.2          282
50 MHz     756      0            -24.0 to -22.8          292
50 MHz     4,712    0            -27.9 to -25.4          566
=========  =======  ===========  ======================  =====================

The preamble, which sets the gain, is sent at -15.2 dBFS on both bands. The
payload is sent at -15.0 dBFS on the 30 MHz band and at -12.5 to -12.7 dBFS
on the 50 MHz band, because the preamble has no carriers above 30 MHz, so
the ADC clips the 50 MHz payload about seven times as often. Three taps
pass 26 PBs on the 30 MHz band at GI 756 and 4,712 and none elsewhere. At
+150 and -150 ppm no PB passes on either band: the FC symbol's EVM is
already -12.3 to -12.8 dB, which is the inter-carrier interference of the
sample-clock offset itself (a carrier at index ``k`` is shifted by
``k * 150e-6`` carrier spacings). On the 50 MHz band the carriers above
1,228, whose estimate comes from the FC symbol alone, read -0.6 to -1.8 dB
there.

Channel and AFE models
----------------------

The loopback harness puts ``nks_top`` instances together through
``dv/top/channel_model`` and ``dv/top/afe_model``. Both are plain C++ classes
with fixed seeds.

The channel works at 100 MSa/s, one output sample per input sample. It
applies multipath taps at whole-sample delays, then a sample-clock offset
(the receiver's sample ``n`` is taken at transmitter time
``n (1 + ppm 10^-6)`` minus a fixed latency, by a Kaiser-windowed sinc
that reaches ``resampler_reach`` samples to each side, 128 by default), then
adds Gaussian noise through a short FIR, narrowband tones, and impulse bursts
placed at random inside a window of the mains phase. It also gives
``mains_zc`` for the same mains phase. A positive offset makes the receiver's
sample period longer, so later symbols lie earlier in the receive stream and
the synchronizer's estimate ``q`` comes out negative. Without an offset the
samples pass unfiltered.

A real signal next to half the sample rate has its mirror image a few bins
away, so no short resampler can move it. With the default reach the
resampler is within -79 dB of the exact band-limited signal up to carrier
1,983 (48.4 MHz) at 150 ppm, and within -48 dB at carrier 2,015. A reach of
6,144 holds -68 dB at carrier 2,047. The latency must exceed the reach, and
a positive offset uses up the margin between them at ``ppm 10^-6`` samples a
sample, so a long run at a positive offset needs a longer latency. Each step
costs two products per tap, 512 at the default reach. ``make
test-test_channel`` checks the figures above with single tones at +150 and
-150 ppm.

The AFE model raises ``afe_tick`` one cycle in four, converts DAC codes to
full-scale units and back, applies ``afe_gain`` at 1 dB a step after a
latency of two conversions (inside the synchronizer's 16-sample
``AGC_SETTLE``), and saturates the ADC at -2,048 and 2,047. Code
32 is 0 dB. Both converters read 0 while their enable is low.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``test_channel``
     - Noise RMS within 2% (white) and 3% (coloured) of the set value, and
       the colour follows the filter's response to within 30% between two
       bands. The strongest tone is found within one bin at its set
       frequency, at its set amplitude. The impulse response is the taps.
       Clock offsets of 40, -25 and 0 ppm are measured from a tone's phase
       slope to within 0.2 ppm, and the resampled tone is within 10^-3 of
       exact. Impulse samples occur only inside the mains window, including
       a window that wraps across the crossing. The zero-cross output is high
       for half the period. One seed gives one output.
   * - ``test_channel_afe``
     - ``afe_tick`` spacing at each phase, DAC full-scale codes, ADC
       saturation exactly at the converter limits, six 1 dB steps doubling
       the level, the gain latency, and a flat channel at 0 dB returning
       every DAC code.
   * - ``test_channel_frames``
     - A model QPSK frame through DAC, channel and ADC. With three taps and
       noise, the error per carrier is within 0.5 dB of ``16 sigma^2 / |H|^2``
       (sigma in full-scale units) and no point leaves its quadrant. At
       +40 ppm with the window on nominal timing, the phase slope across
       carriers is within 2% of ``2 pi delta / 4096`` for the window's mean
       drift ``delta`` and grows from symbol to symbol, which fixes the sign
       convention the receive synchronizer sees.

Unit tests
----------

Each unit's testbench drives its ports with random and directed traffic,
random ``ready`` backpressure, and reset in mid-traffic, and compares every
output item with the model. The table gives what each unit's tests must
check and the tests registered for it. ``make test-NAME`` runs one test and
``make test`` runs all. The testbench sources are kept apart from the model
and this plan does not vouch for their contents.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Must check
     - Registered tests
   * - ``nks_tx_bits``
     - Every beat of FC and payload items equal to ``fc_item`` and
       ``payload_item`` for every PB size, rate and ROBO mode, ``U`` from 128
       to 1,974 (odd and even), PB counts 1 to 32. Discarded frames consume
       their PBs, with every count from 33 to 63 as well. Short and long
       bodies raise ``pb_len_error`` and are completed with zeros. FC
       re-encode answers while a payload frame is in progress. Sustained rate
       at least 1.3 information bits a cycle.
     - ``tx_bits_frames``, ``tx_bits_length``, ``tx_bits_rate``,
       ``tx_bits_reset``, ``tx_bits_rejected``
   * - ``nks_mapper``
     - Every point and token equal to ``map_frame`` for every code, both
       bands, random notch masks, sound frames and ROBO. PN fill across
       symbols, padding of the last symbol, reserved codes with
       ``status_reserved``. An underrun at a deadline strobe, with the
       carrier it hit taken from the port and all else from the model.
       Random data on the tone-map and mask response buses in cycles
       without a response.
     - ``mapper_random``, ``mapper_corner``, ``mapper_underrun``,
       ``mapper_underrun_tail``, ``mapper_reset``, ``mapper_idle_data``
   * - ``nks_fft``
     - Bit-exact against ``fft`` and ``ifft``, flags and exponent included,
       with gaps and flushes. Error bounds of the chapter against NumPy, and
       the saturation flag on tones above the chapter's margin. Latency of
       4,124 cycles.
     - ``fft_model``, ``fft_numpy``
   * - ``nks_shaper``
     - DAC codes equal to ``shape_ppdu`` and ``shape_prs`` at every GI from
       556 to 4,712, with ``tx_active``, ``sym_deadline`` and bank credits
       at their stated cycles. Periods built from random masks equal to
       ``syncp_period``, with commits requested before a command, during a
       preamble or PRS and with a symbol queued, and the build and reset
       times of the chapter. PPDUs cut at a late symbol. Preamble notch
       depth against the payload's.
     - ``shaper_ppdu``, ``shaper_reset``, ``shaper_mask``, ``shaper_late``,
       ``shaper_tx_chain`` (mapper, FFT and shaper together at the top
       mode), ``shaper_notch_depth``
   * - ``nks_demapper``
     - LLR rows equal to the receive model for every code, SNR weight,
       erasure, ROBO copy and FC combining. Payload symbols of a frame whose
       information never comes are held until that frame's end, then
       dropped with no row and no ``frame_done`` and counted once, and the
       next frame is exact.
     - ``demapper_random``, ``demapper_codes``, ``demapper_robo``,
       ``demapper_rate``, ``demapper_reset``, ``demapper_orphan``
   * - ``nks_turbo_dec``
     - Hard decisions, iterations and mean LLR equal to the receive model,
       with the backlog cap and deadline judged as the decoder chapter
       states, with early stop on and off. Throughput of at least 1.3
       decoded bits a cycle at four iterations. With early stop off, blocks
       that pass at every verdict still run to their limit, and the cap and
       the deadline still end them at four iterations (the last runs of
       ``turbo_dec_throughput``, ``turbo_dec_backlog`` and
       ``turbo_dec_deadline``).
     - ``turbo_dec_random``, ``turbo_dec_noiseless``, ``turbo_dec_limits``,
       ``turbo_dec_throughput``, ``turbo_dec_backlog``,
       ``turbo_dec_deadline``, ``turbo_dec_fc_first``, ``turbo_dec_reset``,
       ``turbo_dec_short``, ``turbo_dec_overlap``, ``turbo_dec_saturated``,
       ``turbo_dec_m12``, ``turbo_dec_no_early_stop``
   * - ``nks_rx_back``
     - FC records, admission, status records and dropped bodies under host
       stalls, against the receive model.
     - ``rx_back_random``, ``rx_back_stall``, ``rx_back_missed``,
       ``rx_back_fc_queue``, ``rx_back_fc_held``, ``rx_back_latency``,
       ``rx_back_reset``
   * - ``nks_rx_sync``
     - Frame detection, boundary, AGC, preamble block, clock-offset estimate,
       window slips and shifts, interpolated windows on both rails,
       de-tapered windows below GI 744, erasures, frame drops, reference
       writes and swaps and PRS detection against the receive model, with
       one or two tones on and off the carrier grid up to 10 dB above the
       SYNCP, 30 dB bursts on the SYNCP/SYNCM boundary,
       in each averaged period and locked to the mains, late detection,
       late frame information, frames lost for an unsettled gain or a burst
       after the frozen gain in every averaged period, clock offsets, and the longest frame at
       150 ppm either way.
     - ``rx_sync_frames``, ``rx_sync_tone``, ``rx_sync_tones``,
       ``rx_sync_tone_frames``, ``rx_sync_tone_strong``,
       ``rx_sync_tone_above``, ``rx_sync_tone_miss``, ``rx_sync_offgrid``,
       ``rx_sync_impulse``, ``rx_sync_impulse_boundary``,
       ``rx_sync_impulse_periods``, ``rx_sync_impulse_mains``,
       ``rx_sync_boundary``, ``rx_sync_sco``, ``rx_sync_tone_sco`` (listed as
       failing), ``rx_sync_prs``, ``rx_sync_prs_mask``, ``rx_sync_reset``,
       ``rx_sync_fcfail``, ``rx_sync_late``, ``rx_sync_late_info``,
       ``rx_sync_lost``, ``rx_sync_lost_fc`` (listed as failing),
       ``rx_sync_reference``, ``rx_sync_level``, ``rx_sync_level_ramp``
       (listed as failing), ``rx_sync_sidelobe``, ``rx_sync_gi743``, and
       ``rx_sync_long`` outside ``make test``
   * - ``nks_rx_sync_xcorr``
     - ``X``, the strong and detection flags and the sample of every result
       against a coding of the receive chapter's correlator, over searches
       of every length, with blanked and full-scale samples, reference
       writes to both copies, swaps inside and between searches and a
       reset.
     - ``rx_sync_xcorr``
   * - ``nks_chest``
     - Every output beat, sound error, coefficient and group-noise write
       equal to the bit-true estimator model, and points and weights within
       the estimator chapter's bounds of a double-precision estimate, in both
       bands, with notches, a single carrier, erased symbols, window slips,
       sound frames, a failed FC, reset, an erased FC symbol whose FC passes,
       and preambles of two and one averaged SYNCP periods.
     - ``chest_bands``, ``chest_events``, ``chest_periods``, ``chest_rate``,
       ``chest_weights``
   * - Receive chain (demapper, decoder, back end)
     - Whole frames from equalized points to status records against the
       receive model.
     - ``rx_chain``, ``rx_chain_strong``, ``rx_chain_m12``
   * - ``nks_cae``
     - Line timer and free-running, region capture at each beacon period,
       nothing sent in stay-out (SACKs included), air-time checks at region
       ends (DR-03), oversize rejection, abort, priority resolution, back-off
       and deferral counters, TDMA and beacon regions, automatic SACK,
       region-map frames, nothing started before the preamble is ready,
       sound frames against the model's transmitter, a refused frame
       holding the medium during back-off, a lost round that a detection
       without frame information does not end, a SACK owed in a lost
       round, in back-off and while deferring, an abort in back-off, and a
       round lost after such a SACK that waits ``EIFS`` from the loss. An
       owed SACK while a TX status is held, during the response window, with
       the bit path stalled and during a final sizing, region-map frames
       that no tone-map region holds, ``fft_guard`` against the slot
       schedule, a reset with ``mains_zc`` high and rises soon after reset,
       a reload of the LFSR on a write of the seed already held, frames
       of each kind a few cycles short of their start need and meeting it,
       and frames that only a later region or overlap has room for, which
       are sized once, at the earliest cycle of that room, directed and on
       random tables, and such frames kept from that room by an owed SACK, a
       held TX status, carrier sense, a map commit or a late descriptor,
       and a back-off that ends with its CSMA region or at the period
       boundary and keeps its count. A frame that misses its room in two
       beacon periods is rejected, and one whose holds fall in one period,
       or whose back-off drew or counted down, is not.
     - ``cae_basic``, ``cae_line``, ``cae_region_end``, ``cae_oversize``,
       ``cae_abort``, ``cae_priority``, ``cae_backoff``,
       ``cae_tdma_beacon``, ``cae_sack``, ``cae_random``, ``cae_reset``,
       ``cae_region_map``, ``cae_preamble``, ``cae_sound``, ``cae_refused``,
       ``cae_sack_owed``, ``cae_lost_after_sack``, ``cae_sack_held``,
       ``cae_sack_resp``, ``cae_sack_stall``, ``cae_sack_sizing``,
       ``cae_map_fit``, ``cae_fft_guard``, ``cae_line_reset``,
       ``cae_lfsr_load``, ``cae_start_need``, ``cae_try_room``,
       ``cae_try_random``, ``cae_try_disturb``, ``cae_try_miss``,
       ``cae_backoff_boundary``, ``cae_backoff_region_end``
   * - ``nks_host``
     - Register map, ``SLVERR`` cases, staging and commits with the refusal
       below 128 used carriers (DR-11), ``MAP_INFO_A`` totals against
       ``map_totals``, ``BACKOFF_STATE`` and ``ORPHAN_COUNT`` from random
       inputs, stream pairing by PB count, reset.
     - ``host_regs``, ``host_maps``, ``host_masks``, ``host_hold``,
       ``host_streams``, ``host_busy``, ``host_reset``
   * - ``nks_host``, further tests
     - Register traffic on both AXI4-Lite channels at once
       (``host_concurrent``). The host's end of the preamble-period handshake
       (``host_preamble``). A receive frame in flight from its preamble block
       (``nks_top_rx_flight``) holding a commit requested before its
       frame-info token (``host_flight``). The tone-map estimator's registers
       at 0x0500 to 0x05BC with ``nks_tonemap`` and its model, and the region
       capture at the preamble block (``host_tme``).
     - ``host_concurrent``, ``host_preamble``, ``host_flight``, ``host_tme``
   * - ``nks_tonemap``
     - Symbols in every region, each rate choice and reads of every group.
       Random frames, regions, notches, erasures, configurations, commands
       and reads. Reset in mid-symbol, during the reset clear and during an
       evaluation. Back-to-back updates of one word and reads of the word
       being written. A read and a command accepted in one cycle, reads held
       by a command, every masked region's result watched in every cycle of
       each command, a clear of all regions that meets an open symbol before
       the carrier set changes, and symbols of the other band.
     - ``tonemap_basic``, ``tonemap_random``, ``tonemap_reset``,
       ``tonemap_hazard``, ``tonemap_race``
   * - Common library
     - FIFOs, skid slice, RAM wrappers and synchronizers. The FIFO proof's
       checker also runs in the simulator on the flop, RAM and slice builds.
     - ``fifo_flops``, ``fifo_pair``, ``fifo_ram``, ``fifo_ram_macros``,
       ``skid``, ``ram_1rw``, ``ram_1rw_tiles``, ``ram_1rw_columns``,
       ``ram_1r1w``, ``ram_1r1w_tiles``, ``rom``, ``sync``,
       ``fifo_check_flops``, ``fifo_check_ram``, ``fifo_check_slice``
   * - Interleaver checkers
     - The checkers of ``formal/interleave`` in the simulator, with their
       properties as concurrent assertions: transmit and receive rows at each
       rate, the receive FC block, the decoder's addresses for the FC,
       136-octet and 520-octet blocks, and the decoder's unit test with the
       same checks bound onto its read rotation.
     - ``interleave_tx_rows_1_2``, ``interleave_tx_rows_16_21``,
       ``interleave_tx_rows_8_9``, ``interleave_rx_rows_1_2``,
       ``interleave_rx_rows_16_21``, ``interleave_rx_rows_8_9``,
       ``interleave_rx_fc``, ``interleave_dec_fc``, ``interleave_dec_136``,
       ``interleave_dec_520``, ``interleave_dec_bind``

The sample build ``nks_common_sample`` (``rtl/lint/``) instantiates the common
library at the sizes below, so that lint, synthesis and layout take both the
flop and the macro path of every wrapper. Its ports drive the parts directly.
Reads hold their data until the next read. An address out of range breaks the
part's assertion, and the table gives what the netlist does with it.

.. list-table::
   :header-rows: 1
   :widths: 16 16 24 18 26

   * - Part
     - Depth x width
     - Storage
     - Read latency
     - Out of range
   * - ``small`` FIFO
     - 6 x 27 (``pb_tok_t``)
     - Flops, a head register and a 5-entry array
     - ``out_valid`` 1 cycle after a push into an empty FIFO
     - None, pointers wrap
   * - ``large`` FIFO
     - 512 x 16
     - ``nks_ram_1r1w``, four 128x64 register files
     - ``out_valid`` 3 cycles after a push into an empty FIFO
     - None, pointers wrap
   * - ``slice``
     - 2 x 59 (``sym_tok_t``)
     - Flops (``nks_skid``)
     - 1 cycle
     - None
   * - ``big`` RAM
     - 6,000 x 24
     - ``nks_ram_1rw``, three 2048x39 macros
     - 1 cycle after ``ram_en`` with ``ram_we`` low
     - 6,000 to 6,143 reach spare words of the third macro. Above that a
       write is lost and a read gives 0.
   * - ``small`` RAM
     - 128 x 24
     - Flops
     - 1 cycle
     - Shares the ``ram_*`` port and is enabled only below address 128.
       Other addresses leave ``small_rdata`` unchanged.
   * - Register file
     - 300 x 80
     - ``nks_ram_1r1w``, six 128x64 register files (3 deep, 2 wide)
     - 1 cycle after ``rf_ren``
     - 300 to 383 reach spare words of the last row. Above that a write is
       lost and a read gives 0. A read of the address being written is
       not allowed.
   * - ROM
     - 16 x 8
     - Logic, with a registered output
     - 1 cycle after ``rom_en``
     - None. Word n holds n squared.
   * - Reset synchronizer
     - 2 stages
     - Flops
     - ``rst_n`` falls with ``rst_n_async`` and rises on the second clock
       edge after ``rst_n_async`` rises
     - None
   * - Pin synchronizer
     - 2 stages x 2 bits
     - Flops, reset by ``rst_n`` to 2'b10
     - ``pins_sync`` follows ``pins_async`` 2 cycles later
     - None

Top-level loopback
------------------

Two ``nks_top`` instances, A and B, are joined by two channel models, one
each way, and each has its own AXI drivers and AFE model
(``dv/top/loopback.h``). The model runs beside them. A frame is checked at
the DAC against ``transmit``, at the receiver's FC record and PB packets,
and in the sender's TX status after the SACK.

Every loopback test also checks the PB status beats as each one arrives on
``m_axis_rxpb``. An FC record that was admitted and announces PBs opens its
frame, and its statuses must then come once each, in index order, with the
frame's ID. A status that repeats an index, skips one, names another frame
before the open frame is complete, or comes with no frame open fails the
run at once, and a frame still open when the test ends fails it too.

With ``+boundary=1`` the testbench top reports the receive transfers of both
stations through DPI (``dv/top/boundary.cpp``), and each receive unit is
checked against its model on the RTL's own input at that unit's boundary:

- Synchronizer (with ``+sync_model=1``): the model takes every ADC sample and
  ``prs_slot`` from the first tick after the unit's reset, and the frame
  information when the unit gets it. Every block that the unit sends to the
  FFT must equal the model's next block in token and samples.
- FFT: every receive block taken at the input, transformed by ``fft``, must
  give the output block's bins, saturation flags and exponent.
- Channel estimator: the model takes the RTL's output blocks, ``sco_q``, the
  frame-information tokens and the re-encoded FC items in the order the unit
  sees them. Every equalized symbol must match in token, point, weight and
  code on every carrier.
- Demapper: the model demaps the RTL's equalized carriers, and every LLR row
  beat must match in token fields and the four LLRs.
- Decoder: the model decodes each block from the RTL's rows with an
  iteration limit of 16 and early stop, or with the receiver's ``RX_CFG``
  where the test gives it (``top_sustained``). Every hard-decision stream must equal the model's
  decisions of the same iteration, and every done token must carry the
  number of streams sent and the model's mean LLR. A block that the RTL ends
  before the model's verdict (backlog cap or deadline) is counted, not
  failed.

The boundary check is on by default in the top-mode tests,
``top_loopback_awgn``, the impairment and impulse tests and the
``top_review_mask_*`` tests, and the synchronizer's part of it in the
top-mode and mask tests only. Under noise the synchronizer can
probe noise and fail, and the model then needs the unit's probe delay, which
only the unit testbench measures.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Checks
     - Status
   * - ``top_reset``
     - Reset behaviour of the interface chapter from the ports, as the top
       chapter describes, with ``MASK_INFO`` at 1,155.
     - Registered
   * - ``top_registers``
     - Every register of the interface chapter's table at the address that
       ``sw/nks_regs.h`` gives, on one ``nks_top``. The header holds no reset
       values or access types, so the expected table is written from the
       chapter into the test. Reset values are read from the third cycle after
       ``rst_n`` rises, the estimator's once its clear after reset has ended,
       and ``STATUS`` must read ``PREAMBLE_READY`` alone once the reset
       mask's period is built. ``VERSION`` must read 0x100 (release 1.0),
       and the header's ``VERSION`` value and mask limits must equal the
       chapter's. Read-only registers answer a write of ones with
       ``SLVERR`` and keep their value. A write of ones to a read-write
       register sets its listed fields only, a write of zeros under two byte
       enables clears only those bytes, and the reset value is written back.
       ``RX_CFG`` and ``ROBO_GI`` refuse values out of range, ``LFSR_SEED``
       loads 0xACE1 for 0, ``TX_ABORT`` of a tag not queued is ``OKAY``, and
       ``TME_READ`` and ``TME_CMD`` read back their fields once done. A
       refused mask commit (no carrier left) and a map commit set
       ``IRQ_STATUS`` bits 4 and 3, which zeros and disabled bytes keep and
       ones clear. Unmapped addresses answer ``SLVERR`` and read 0, and
       address bits 1:0 are ignored. Run 1 writes the staging area as soon as
       the refused commit reads done, run 2 waits 2,000 cycles first. Both
       runs are in ``make test``.
     - Registered, known failing (run 1)
   * - ``top_tx``
     - One frame from the host ports to ``dac_data`` (ROBO modes and random
       committed tone maps), every DAC sample against the model.
     - Registered
   * - ``top_fft``
     - The shared-FFT arbiter, the FFT and the output router under random
       traffic from both directions.
     - Registered
   * - ``top_tx_status``
     - ``nks_top_tx_status`` alone: every record word against the interface
       chapter, bit 20 only in the record of the cut frame, backpressure and
       resets between records.
     - Registered
   * - ``top_rx_flight``
     - ``nks_top_rx_flight`` alone: ``rx_in_flight`` in every cycle against
       the top chapter, with drops, late tokens and resets that must forget a
       drop.
     - Registered
   * - ``top_tx_dac``
     - A sends frames with a GI of 556, 756, 1,000 or 4,712 (by seed) and, on
       even seeds, a random notch mask, while B is held in reset. Every DAC
       burst equals the model's PPDU.
     - Registered
   * - ``top_loopback_clean``
     - QPSK at rate 1/2 with 136-octet PBs, GI 756, over a clean channel. The
       first frame has 20 PBs, later ones a random count, priority and tag.
       DAC equals the model, B's FC record equals the model's FC, every PB
       passes with its body, and A's TX status carries the SACK's results.
     - Registered
   * - ``top_loopback_awgn``
     - As above with white noise at the SNR given by ``+snr_db``, and the
       boundary check.
     - Registered
   * - ``top_loopback_reset``
     - ``rst_n`` in mid-frame for the sender and for the receiver, an access
       in the first cycle after reset, and the next frame exact (DR-08).
     - Registered
   * - ``top_random_init``
     - The clean loopback with every flop starting from random state.
     - Registered
   * - ``top_tx``
     - Registered in the unit tree.
     - Registered
   * - ``top_modes``
     - The pairwise plan of ``dv/top/mode_plan.h`` without its 4096-QAM
       frames at rate 8/9, in 14 runs, of which ``make test`` runs 2, 11 and 13
       (CI set, below). Each run
       sends its frames from A to B on its band and notch mask, commits each
       frame's map to logical map 1 at both stations, or writes ``ROBO_GI``
       at both for a ROBO frame. DAC equals the model, B's FC record equals
       the model's FC, every PB passes with its body, and A's TX status says
       sent. Each run prints its frames and the pairs it covers first.
     - Registered
   * - ``top_modes_top``
     - The two runs of the plan whose frames are 4096-QAM at rate 8/9 (a
       520-octet PB at GI 4,712 on the 50 MHz band without notches, and a
       136-octet PB at GI 756 on the 50 MHz band with many notches), checked
       as ``top_modes``. Both runs are in ``make regress`` only.
     - Registered
   * - ``top_modes_corners``
     - Run 1: a frame in each ROBO mode over a 30 MHz mask of twelve notches,
       with one at each end of the band, so the copies wrap across notched
       carriers. Run 2: on a mask of exactly 1,088 used carriers, a QPSK frame
       at rate 16/21 whose last symbol carries PN pad, then two PBs at rate
       1/2 that fill their last symbol exactly (the model's pad count is
       checked first).
     - Registered
   * - ``top_modes_csma``
     - Runs 5 and 11 of the plan, checked as ``top_modes`` but in a CSMA
       region over the whole beacon period. Frame f of run k contends at
       priority (f + k) mod 4 and asks for a SACK. Its PRS bursts must equal
       the model's PRS for the committed mask, B must send a SACK, A must
       hear the SACK's FC with the frame's ID and every PB marked, and A's TX
       status must carry the response flag and the same PB bits.
       ``RESP_WAIT`` is 150,000 cycles at both stations, because run 2 sends
       a SACK at a ``ROBO_GI`` of 4,712. 12 to 15 minutes a run, so it is
       not part of ``make test``.
     - Registered
   * - ``top_modes_single``
     - One loaded carrier at 4096-QAM, checked as ``top_modes``. Run 1 is a
       136-octet PB at rate 8/9 over 102 payload symbols at GI 756 on the
       unnotched 30 MHz band. Runs 2 to 5 are runs 1,028, 1,479, 1,270 and
       408 of ``top_modes_full``, which add rates 16/21 and 1/2, GIs 556,
       1,500 and 4,712, the 50 MHz band and both kinds of notches. 2,000,000
       to 3,700,000 cycles on air a run, so it is not part of ``make test``.
     - Registered
   * - ``top_modes_sample``
     - 48 runs of ``top_modes_full`` drawn by ``sample_runs`` in
       ``dv/top/mode_plan.h`` with seed 23. Every level of every setting is
       spread evenly over the runs and shuffled on its own: each ROBO mode
       in 4 runs, and over the 36 runs without ROBO each code rate in 12 and
       each of the nine maps in 4, with each GI in 12 of all runs, each band
       in 24 and each notch kind in 16. The map with one loaded carrier is
       left out, because its frames take 102 to about 700 payload symbols.
       ``selftest_modes_pairs`` checks these counts and the Makefile's list.
       Not part of ``make test``.
     - Registered
   * - ``top_modes_full``
     - The whole product of ``dv/top/mode_plan.h`` (1,512 frames, one a
       run), checked as ``top_modes``. Not part of ``make test``. Only the
       runs of ``top_modes_sample`` and ``top_modes_single`` were made.
     - Registered
   * - ``top_channel_impairments``
     - Three multipath taps, coloured noise at the SNR of ``+snr_db``
       (20 dB), two interferers and a clock offset of ``+ppm`` (40), several
       window slips in one 20-PB frame (DR-01). DAC equals the model, FC
       record equals the model's FC, every PB passes with its body, and its
       status carries the FC's frame ID and its index. With the boundary
       check.
     - Registered
   * - ``top_channel_impulses``
     - Impulse bursts in the first half of every mains period, over two
       frames of up to 8 PBs (run 1) and three of up to 16 (run 2, seed 2).
       PBs may fail, but each gets one status with the frame's ID and its
       index, and a PB that passes has its body. With the boundary check.
       Neither run is in ``make test``.
     - Registered
   * - ``top_channel_impulse_fail``
     - A 10-PB QPSK frame at rate 1/2 with a burst of 4,096 samples at 30
       times the payload RMS on payload symbols 3 and 4, placed from A's
       ``afe_tx_en`` and the channel latency. The FC must pass and at least
       one PB must fail and one pass. Each PB's status beat must equal the
       one the models give from B's own LLR rows (the boundary check's
       decoding at a limit of 16, cut to the ``RX_CFG`` limit of 8): result,
       iterations, mean LLR magnitude, and a body equal to the descrambled
       decisions of the last iteration. A's TX status must carry a SACK of
       exactly the passed PBs.
     - Registered
   * - ``top_review_top_mode``
     - The top mode (4096-QAM, rate 8/9, 520-octet PBs, every carrier of the
       band) with and without impulses. Every PB exact or reported failed,
       none lost or duplicated, and the last status within 28,000 cycles of
       the last sample (DR-04).
     - Registered
   * - ``top_sustained``
     - One top-mode frame of 32 PBs, the most a frame carries, on all 1,974
       carriers of the 50 MHz band at GI 556, noiseless, with early stop off
       at the receiver. Every PB passes with at least four iterations, and
       the last status comes within 28,000 cycles of the last sample at the
       ADC. Run 1 (limit 4) checks that every PB takes exactly four
       iterations and that the decoder's rate, information bits over the
       cycles in which a complete PB waited for or was in the decoder, is at
       least 1.3 bits a cycle. Run 2 (limit 16) checks that the model, run to
       the limit, gives every stream the RTL sent, that the backlog cap ends
       at least one PB, and that the deadline ends the last PB, which has
       nothing queued behind it for the cap. A cut
       that comes before the last sample's cycle plus 21,000 is counted as
       the cap's (DR-13, DR-18). Any assertion, among them the
       synchronizer's ``a_window_not_overrun``, fails the run.
     - Registered
   * - ``top_mode_channels``
     - Noiseless 32-PB top-mode frames at GI 556, 756 and 4,712 on both bands,
       through three taps and at +150 and -150 ppm. Every PB exact. Three
       fixed cases run in ``make test FULL=1``, all eighteen in
       ``make test-top_mode_channels_all``.
     - Registered, known failing
   * - ``top_review_sco``
     - Long frames at +40, +150 and -150 ppm, so the FFT window slips, every
       PB exact (DR-01).
     - Registered
   * - ``top_review_frames``
     - Frames of 1 to 20 random 136-octet PBs at QPSK rate 1/2 in sequence.
     - Registered
   * - ``top_review_tone``, ``top_review_tone_strong``
     - A steady tone 10 dB below the SYNCP, and one as strong as the SYNCP,
       on both channels while frames are sent (DR-14).
     - Registered
   * - ``top_errors_backpressure``
     - B's host takes nothing from either RX stream while a frame of 8 PBs
       arrives. The back-end model, told of no host read, keeps the bodies
       of PBs 0 to 3. A's TX status carries a SACK of exactly those. Once the
       host reads, B gives its FC record, passes with bodies for PBs 0 to 3
       and dropped records without a body for 4 to 7, and ``DROPPED_COUNT``
       reads 4. The four dropped PBs, sent again, come back exact (DR-05).
     - Registered
   * - ``top_errors_refused``
     - With B's host stalled, a frame of 20 PBs is admitted and its records
       wait, so a second frame of 20 PBs does not fit the status FIFO. Both
       stations queue a frame at priority 0 in one cycle, with seeds whose
       draws put B three slots behind A, so B's count is still running when
       A's second PPDU arrives (DR-19). ``BACKOFF_STATE[0]`` of B then reads
       BPC 1, deferral 0 and no count, and B must not raise ``afe_tx_en``
       before that PPDU and ``CIFS`` have passed at its ADC. B's frame reaches
       A exact. Once the host reads, the refused frame's FC record has the
       missed bit and not the admitted one, no PB packet of it comes,
       ``MISSED_COUNT`` reads 1, ``ORPHAN_COUNT`` reads 0, and the next frame
       is exact.
     - Registered
   * - ``top_errors_lost_round``
     - B queues a frame at priority 0 as A's 8-PB PPDU starts, so A's
       preamble reaches B in its listening slot and is taken for a PRS. With
       B's ``EIFS`` at 200,000 cycles, B must not raise ``afe_tx_en`` before
       A's PPDU has ended at its ADC, B's frame reaches A exact, and the next
       frame is exact. B must keep no record of A's frame, which shows that
       the preamble was taken for a PRS.
     - Registered
   * - ``top_errors_rejected``
     - A descriptor of 40 PBs and a frame of more than 4,095 symbols (one
       BPSK carrier, two 136-octet PBs) are rejected, and a queued frame is
       aborted with ``TX_ABORT`` while the frame ahead of it is on air. Each
       has its TX status, the TX PB stream has taken exactly the bodies of
       the descriptors so far after each one, and the next frame is exact.
     - Registered
   * - ``top_errors_stalls``
     - Both TX streams hold ``tvalid`` low for 600 cycles before each
       descriptor word, and before the first, second, middle and last word
       of each body of a 3-PB frame, one frame a point and five points a
       run. Every frame is exact at the DAC and at B, and its status says
       sent.
     - Registered
   * - ``top_errors_impulse_records``
     - A QPSK frame at rate 1/2 with a burst of 4,096 samples at 30 times the
       payload RMS on two payload symbols, placed from A's ``afe_tx_en`` and
       the channel latency. In run 1 (8 PBs, symbols 1 and 2) B's host takes
       nothing from either RX stream while the frame arrives, and in run 2
       (12 PBs, symbols 3 and 4) it reads throughout. Each PB's status beat
       and body must equal the record that the back-end model gives from the
       decoder model's streams on B's own rows, with the body buffer never
       freed in run 1 and freed at every record in run 2. A block that the
       decoder ends early must have run at least ``min(4, limit)``
       iterations, and its record then follows the streams sent. A's TX
       status and the SACK record at A must carry exactly the passed PBs,
       ``DROPPED_COUNT`` must equal the dropped records, and run 1 must give
       at least one failed record with a body and one dropped record. The
       PBs not received, sent again without bursts, must all pass. With the
       boundary check on B. Run 1 is in ``make test``.
     - Registered
   * - ``top_errors_commit_in_flight``
     - A sends 64-QAM frames at rate 8/9, and B writes ``TM_COMMIT`` 2,000
       samples after a 4-PB frame's preamble has reached its ADC. B's FFT
       must have taken the preamble block and not yet the FC block at the
       write. Polled without pause, the commit must stay pending until the
       frame's last payload row has left B's demapper and after its last
       sample at B's ADC, and must take effect before B goes on air, with
       ``IRQ_STATUS[3]``, ``MAP_INFO_A`` and ``MASK_INFO`` as the model
       gives them. The frame is received as before the commit, every PB
       exact. In run 1 B commits a QPSK map at rate 8/9 into the logical map
       of A's frames. The next frame of 8 PBs gives B fewer coded bits than
       its PBs need, so its records, checked against the models as in
       ``top_errors_impulse_records``, must hold at least one short PB. A
       then commits the same map and sends the PBs not received again, and
       all must pass. In run 2 B commits a mask with 16 carriers notched,
       and the frame in flight asks for no response, because B would answer
       on the new mask. A then commits the same mask, and the next frame of
       8 PBs must pass whole with its SACK. Run 2 also compares B's
       synchronizer with its model, whose reference is swapped for the new
       mask once the host reads the commit done. Run 1 is in ``make test``.
     - Registered
   * - ``top_errors_mask_swap``
     - A sends 2-PB QPSK frames on the 30 MHz band with the carriers from 652
       up notched (72 of 144 SYNCP carriers kept), while B holds the reset
       mask. The channel's latency is 4,096 samples, so that B's commit can
       be timed from A's first DAC sample. B commits A's mask at one moment
       of A's frame: in the preamble before B's detection (run 1 at 64
       samples in, run 4 at 1,200), in the FC symbol (run 2, 2,000 samples
       in) or in the payload (run 3, 1,000 samples in). The preamble moment
       is aimed with the latency of an idle commit, measured first. B then
       commits the same mask again at the same moment of the next frame.
       The testbench reads B's ``mask_swap``, and B's synchronizer model
       swaps its reference, kept set and target offset at exactly the
       sample at which the unit did (the first sample written in or after
       that cycle), with B's other transfers of those two cycles held
       behind the sample. The frames B establishes come from that model,
       B's FC records from the back-end model on B's checked FC decisions,
       and its PB records from the models as in
       ``top_errors_impulse_records``. Every block of B's receive units
       must equal its model. Each commit must swap once, never between a
       frame's detection and its FC token (a failed FC) or its last payload
       row, and read back done with ``IRQ_STATUS[3]`` and the new
       ``MASK_INFO``. No record of B may come without an established frame.
       Run 1 is in ``make test``.
     - Registered
   * - ``top_review_commits``
     - Map, mask and band commits requested around a queued and an in-flight
       frame. A frame never sees a change, and each commit takes effect when
       neither direction has a frame in flight (DR-02).
     - Registered
   * - ``top_review_mask_detect``
     - After a frame on the reset mask, both stations commit a notch mask
       while idle that notches the 30 MHz band from carrier 652 up (72 of
       the 144 SYNCP carriers), A sends a frame, both commit a mask that
       notches the carriers below 652 instead, and A sends another. Every
       frame is exact at the DAC, at B and in A's TX status with B's SACK,
       and after each commit ``MASK_INFO``, ``MAP_INFO_A[0]`` and
       ``PREAMBLE_READY`` read as the model gives. Both synchronizers must
       match block for block a synchronizer model whose reference is
       rewritten for the mask and swapped when the host reads the commit
       done. A second model on the same samples keeps the previous mask's
       reference. It must establish the reset-mask frame at the same start,
       and no frame after the second commit, whose preamble shares no carrier
       with the previous reference, so a reference that did not follow fails
       the run. After the first commit the reset reference still finds the
       frame, so only the followed model is checked there.
     - Registered, known failing
   * - ``top_review_mask_blocks``
     - As ``top_review_mask_detect``, with SYNCP carriers kept in alternate
       blocks of four (72 notched), then the other blocks.
     - Registered
   * - ``top_review_mask_sparse``
     - As ``top_review_mask_detect``. The harness computes ``K``, ``U``,
       ``N`` and ``D`` of every mask by the receive chapter's rules, checks
       them against the synchronizer model's, and expects a commit refused
       when a limit is not met. In run 1 the first mask keeps five pairs of
       neighbouring SYNCP carriers (``K`` = 10, ``U`` = 0), so both stations
       must refuse it with ``TM_COMMIT[30]`` and ``IRQ_STATUS[4]`` set and
       ``MASK_INFO`` and ``MAP_INFO_A[0]`` unchanged, and the next frame is
       received on the reset mask, which the lagging model must find too.
       The second mask has notches of 41 carriers over those pairs (30 SYNCP
       carriers notched) and is committed. In run 2 both stations commit a
       mask that keeps exactly ``SYNCP_MIN`` SYNCP carriers (carriers
       ``8m``, ``m`` = 60 to 77, so ``U`` = ``PROBE_FLOOR``) and every other
       carrier, first on the 50 MHz band (``D`` = 6), then on the 30 MHz
       band (``D`` = 5). Every frame must be exact and every receive unit of
       both stations equal to its model.
     - Registered
   * - ``top_review_underrun``
     - The TX PB stream runs dry inside a frame. The frame keeps its length
       with PN fill, its status says underrun, and the next frame is exact
       (DR-09).
     - Registered
   * - ``top_rxtx_underrun``
     - A TDMA frame of two PBs with one payload symbol whose second body
       comes 80,000 cycles after the frame starts, after its last sample
       (run 1), or before its end (run 2). The samples equal the model's
       with its PN fill, and the TX status says underrun with
       ``IRQ_STATUS[8]`` set.
     - Registered
   * - ``top_rxtx_gi743``
     - A third station sends four PBs at payload GI 743 at 4096-QAM 8/9
       (run 1) or 1024-QAM 16/21 (run 2) with the assertions on. Every PB
       passes in one iteration.
     - Registered
   * - ``top_rxtx_fc_held``
     - B's host holds the FC record stream while a third station sends five
       (run 1) or seven (run 2) frames, data frames for B and SACKs for
       another station. Every FC has a record or is counted in
       ``MISSED_COUNT`` with ``IRQ_STATUS[5]``, and no PB packet comes
       without its record.
     - Registered
   * - ``top_rxtx_probe_sizing``
     - A PRS under another station's mask reaches A 2,000 (run 1) or 2,250
       (run 2) samples into its listening slot 1, so its probe block asks
       for the FFT near the end of slot 1, when A's frame is sized. No probe
       block enters A's FFT in the last 2,048 cycles of slot 1 or during the
       frame, the frame equals the model's, and its TX status is result 0.
     - Registered
   * - ``top_tonemap``
     - Four tone-map regions over a line cycle of 400,000 cycles, a channel
       with four multipath taps, coloured noise, a tone at 9.765625 MHz and
       impulses locked to the mains phase in region 1. A sends a sound frame
       of two symbols into each region, and B averages two symbols a region
       with a margin of 4. B's counts, full bits, rate, band, coded bits,
       seen carriers, SNR sum and sequence numbers, and the codes, seen bits
       and SNRs of every group of four carriers, equal the tone-map model's.
       The model is fed by the channel estimator model, which takes B's own
       FFT output blocks, frame tokens and re-encode items at the boundary
       taps. A frame's region is the line-cycle region at the cycle its
       preamble block enters B's FFT, counted from B's mains crossings, and
       a measured frame whose preamble is within 8,000 cycles of a region
       edge fails the run. A's priority-0 contention windows are 0 and its
       CIFS 4,000 cycles, so every frame must go on air within 2,000 cycles
       of the time that the access chapter gives (two priority slots after
       its descriptor, or after CIFS from A's last frame), and B must count
       it in the region it was sent for. ``make test-top_tonemap_long``
       averages eight symbols, as the thresholds assume, with one sound frame
       of eight symbols in each of four regions of 54 allocation units in a
       line cycle of 884,736 cycles. Each descriptor is queued at its offset
       while the frame before may still be on air. Both pass with all four
       regions equal to the model in every word and carrier group
       (930,442 and 1,020,058 cycles).
     - Registered
   * - ``top_tonemap_loading``
     - The loading loop on the channel of ``top_tonemap``. B's estimator
       runs on the reset thresholds, offsets and margin, which the run reads
       back and compares with the interface chapter. After the sound frames
       B's result is checked against the model as in ``top_tonemap``, and the
       codes read from B are committed as logical map ``r`` at both stations
       with the region's chosen rate and GI 756, which tone-map region ``r``
       names. A then sends one region-map data frame of 136-octet PBs a
       region, without a response, as many PBs as fit (at most 32) and
       placed to end 16,000 cycles before its region ends, so that region 1's
       payload lies under the impulses. Every PB's status at B is counted,
       and a PB without a status counts as failed. Each region must have at
       most one failed PB in 100, and region 1 must get fewer coded bits a
       symbol than every other sounded region. Run 1
       sounds regions 1 and 3 with two symbols an average. Runs 2 and 3
       average eight symbols, as the thresholds assume, over the four large
       regions of ``top_tonemap_long``.
     - Registered, known failing
   * - ``top_tonemap_race``
     - B's region words read back to back while an evaluation of their
       region runs. Carrier reads of a region paired with an evaluation or
       a clear of it, in both orders, while B takes a sound frame of another
       region whose beats hold the read port and stall the evaluation. A
       mask and band commit (new notches, 30 to 50 MHz) written at both
       stations while B takes a sound frame for a half-full region. Every
       read with an even sequence number must equal the model's update of
       that number, and every region read with an odd one the update before
       or after it. A carrier read must never carry an odd number. After the
       commit all eight regions must be empty with their sequence numbers
       moved on by two, and the next averages must equal the model with no
       notched carrier seen.
     - Registered
   * - ``top_access_regions``
     - Beacon, TDMA, CSMA and stay-out regions and three tone-map regions.
       Each frame starts in a region of its kind (TDMA in its own link) and
       ends there with RIFS and its SACK, a TDMA frame of a link without a
       region is rejected, and every PB is exact (DR-03).
     - Registered
   * - ``top_access_contention``
     - Both stations contend in one CSMA round at each priority, with first
       draws two or more slots apart. The smaller draw sends first, each
       frame's slot count on ``afe_tx_en`` equals the back-off rules' count,
       and both stations' ``BACKOFF_STATE`` follows the rules state by
       state. One run writes a deferral limit of 1 at BPC 0, so the loser
       keeps its count.
     - Registered
   * - ``top_access_adjacent``
     - As above with first draws one slot apart. It passes since carrier
       sense rises at detection.
     - Registered
   * - ``top_access_prs_mask``
     - Both stations commit a mask that notches half of the 30 MHz band,
       then contend at priorities 3 and 2, or 1 and 0, with the lower
       priority's first draw the smaller. The lower priority must detect
       the PRS under the mask and send after the other frame, each frame's
       slot count on ``afe_tx_en`` equals its draw, and both stations'
       ``BACKOFF_STATE`` follows the back-off rules state by state. The
       frames ask for no response.
     - Registered
   * - ``top_access_prs_sack``
     - As ``top_access_prs_mask`` at priorities 3 and 2 with frames that ask
       for a SACK, so the station that lost the round owes one.
     - Registered
   * - ``top_access_sack_status``
     - A's host holds its TX status path after four TDMA frames, and a
       frame from B asks A for a SACK. The SACK comes ``RIFS`` and the
       switch gap after the frame's last sample, with PB bits 0 and 1 set.
     - Registered
   * - ``top_access_sack_resp``
     - A waits ``RESP_WAIT`` (400,000 cycles) for the response to a frame
       whose receiver is off, and a frame from B asks A for a SACK 2,082
       cycles after A's frame. The SACK comes ``RIFS`` after B's frame, and
       A's own TX status later carries the collision bit.
     - Registered
   * - ``top_access_reset_mains``
     - ``mains_zc`` is high when the reset ends. The first beacon period
       opens 4,098 cycles after the first rising edge, and a TDMA frame
       starts in its region of that period.
     - Registered
   * - ``top_access_region_map_reject``
     - A region-map TDMA frame on link 6 goes in tone-map region 1 of the
       second line cycle, a region-map frame on link 5 that neither
       tone-map part of its region holds is rejected, and a plain frame
       behind it is sent, with tone-map region 1 from AU 6 (run 1) or AU 9
       (run 2).
     - Registered
   * - ``top_access_lfsr_reload``
     - ``LFSR_SEED`` is written again with the value it holds, and the next
       priority-3 frame draws that seed's first count.
     - Registered
   * - ``top_access_try_adjacent``
     - Two adjacent TDMA regions of link 5, from AU 1 and AU 3, then
       stay-out from AU 21. A frame whose checked air time is 73,548 cycles
       has room only in the second region, with 135 cycles to spare. It
       starts 50 cycles into that region of the first beacon period and ends
       inside it, its TX status says sent, B decodes it against the model,
       and the frame behind it follows in the next period.
     - Registered
   * - ``top_access_try_ifs``
     - B sends A a one-PB frame in the region before A's region in every
       beacon period, and its virtual carrier sense and A's interframe space
       keep A from a frame that has 11 cycles to spare (run 1, TDMA, BIFS
       7,485) or a CSMA frame with 290 to spare and a seed whose first draw
       is 0 (run 2, CIFS 7,407). The frame gets no status in the first
       period and is rejected after its room in the second, and the frame
       behind it is sent in that region, its start counted from the end of
       B's virtual carrier sense. Runs 3 and 4 move A's region so that B's
       frame ends ``BIFS`` + 11,000 cycles before it, and both frames are
       sent, each at its region's first cycle.
     - Registered
   * - ``top_access_try_map``
     - A region-map TDMA frame in a link-5 region that spans two tone-map
       regions. Only the second tone-map region's map holds it, from that
       region's first cycle with 115 cycles to spare. It starts there and
       the frame behind it follows.
     - Registered
   * - ``top_access_mains``
     - The mains runs 5% faster or slower than ``LINE_CFG``, so crossings
       come early or late and later periods change length, while both
       stations send frames with SACKs across crossings. Each run must take
       a crossing during a frame or its response. In the first run the mains
       period steps, phase continuous, to 3% slower than ``LINE_CFG`` 45,000
       cycles into the first frame, past its FC symbol, and the run goes on until a beacon
       period opens on a line period measured after the step. Run 4, in
       ``make test-top_access_all`` only, moves the mains phase by a quarter
       period at that point instead, with the period kept, so the one short
       interval must not become the line period and ``LINE_PERIOD`` stays at
       150,000.
     - Registered

Channel access between two stations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``top_access_*`` tests (``dv/top/access_tests.cpp``) program the region
tables, ``CIFS`` and ``LFSR_SEED`` through the register port before the first
crossing, and follow every cycle with their own reference of the access
chapter. The reference takes each station's crossings from the cycle in which
the bench raises its ``mains_zc``, adds the 4,097 cycles of the synchronizer
and the glitch filter, and forms the beacon periods and their lengths by the
line-timer rule, with the regions of the table captured at each start.

The checks are:

- ``afe_tx_en`` of either station is never high in stay-out or before the
  first beacon period;
- every burst on ``afe_tx_en`` is a PRS equal to the model's, the next queued
  frame equal to the model's PPDU, or a SACK of the model's length, and a PRS
  lies in a CSMA region;
- a frame starts in a region of its kind (a TDMA frame in its own link), and
  the frame with ``RIFS`` and its SACK, when it asks for one, ends in that
  region;
- the receiver's FC records equal the model's, every PB passes with its
  body, and the sender's TX status and SACK FC records are as expected;
- a SACK rises on the responder's ``afe_tx_en`` no later than ``RIFS``
  plus the switch gap plus 4,096 cycles after the frame's last sample
  reached its ADC (256 samples of channel latency after it left the DAC),
  and in ``top_access_regions`` also no earlier than ``RIFS`` plus the
  switch gap. The last PB status comes within 28,000 cycles of that sample
  and before the SACK starts;
- in a contention round, the station whose LFSR draw is smaller sends
  first. The loser defers, passes the deferral limit of BPC 0 and draws from
  the window of BPC 1, or keeps its count under a limit of 1. The slot count
  from slot 0 of the round, which is 17 cycles before the round's first PRS,
  to the frame's start equals the count. Two PRS of one round are exactly
  one slot apart;
- every 400 cycles of a contention run the bench reads both stations'
  ``BACKOFF_STATE`` of the round's priority. The distinct values, with the
  count taken only while one is held, must equal the sequence that the
  back-off rules give: no count, the draw counting down by one a slot, the
  loser's deferral, its next draw or kept count counting down, and no count
  at BPC 0 after each success.

Region boundaries are checked to within 8 cycles, because the crossing is
placed from the bench's own drive of ``mains_zc`` and not from a port of the
design. At priority 0 no station sends a PRS, so that run checks the slot
counts through ``BACKOFF_STATE`` only. The frame start latency after a slot
boundary is printed, not checked.

A run simulates 450,000 to 750,000 cycles of two stations. ``make test``
runs the sets of ``dv/unit/top_access/test.mk`` that the CI set names, and
``make test-top_access_all`` adds priorities 0 and 2, a second adjacent pair
and the slower mains.

Mode plan
~~~~~~~~~

``dv/top/mode_plan.h`` draws the mode tests from seven settings:

- PB size of 136 or 520 octets, and code rate 1/2, 16/21 or 8/9;
- ROBO off, MINI-ROBO, ROBO or HS-ROBO (a ROBO frame takes its mode's PB
  size at rate 1/2 and has no map);
- GI of 556, 756, 4,712 or 1,500 samples;
- tone map: each of the eight codes on every carrier, codes 0 to 8 drawn at
  random on every carrier, or a single used carrier at 4096-QAM;
- the 30 or the 50 MHz band;
- no notch, three random notches in the 30 MHz band, or twelve notches over
  about a third of the band with one at each end of it.

The pairwise plan is a greedy covering array from seed 7 over every
setting but the single loaded carrier. Each step takes the setting that
covers the most uncovered pairs per cycle of its frame, where a frame costs
its planned air time plus 25,000 cycles for the records and map writes that
follow it. The plan has 48 frames for the 256 pairs, which is the least
possible, because each of the nine maps must meet each GI (36 frames
without ROBO) and each ROBO mode each GI (12 ROBO frames). Frames of one
band and mask are packed into runs of at most 120,000 planned samples,
longest first, and the two frames of the top mode get runs of their own.
``selftest_modes_pairs`` shows that the 16 mode runs hold every pair.
``make test`` runs three of them, which hold every level of every setting.

In the mode runs the frames go in one TDMA region over the whole beacon
period, so each one starts ``BIFS`` after the medium is idle, without
``CIFS``, priority slots or back-off, and the mains period is 1,000,000
samples, so no frame waits for the next beacon period. A frame then goes
on air about 1,000 cycles after it is queued, where CSMA took about
56,000. ``top_modes_csma`` sends the frames of two plan runs with CSMA
access, priority resolution, back-off and a SACK each, outside
``make test``.

The mode runs take the boundary check only when asked, with ``+boundary=1``
and ``+sync_model=1`` for the synchronizer's part. The harness then gives
the models each committed map and each ``ROBO_GI`` write.

Runs of the mode and host error tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The mode runs below were made on the shared machine, two at a time. Every
``top_modes`` and ``top_modes_top`` run, ``top_modes_corners`` 2 and
``top_channel_impulse_fail`` were made again after the reworked
cross-correlation window reached this tree, and a third time after the
channel-estimator and FFT changes that followed, with the same results each
time. The others were made only before. Each run's cycles are those the testbench printed, and
the wall time under load was 1 to 11 minutes a run (4.5 minutes for the
longest, 679,758 cycles, on the second pass). The runs of ``top_modes_csma``,
``top_modes_sample`` and ``top_modes_single`` 2 and 3 were made on the RTL
of commit ``cbfed74`` at load averages of 11 to 16, and those marked
"merged" again after the receive synchronizer's control changed on main.
The host error runs further
down were made one by one with ``make run-NAME.K``. Those marked "again" were
also made after the unit-boundary checks and the new channel-access
sequencer reached this branch, with the same result, and the others only
before. Runs not named were not made.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Runs
     - Result
   * - ``selftest_modes`` 1 and 2
     - Pass, 48 frames each.
   * - ``selftest_modes_full`` 1 and 2
     - Pass, 1,512 frames each.
   * - ``selftest_modes_pairs`` 1
     - Pass, 256 of 256 pairs in the 16 mode runs.
   * - ``top_modes`` 1 to 6, 8 to 11, 13 and 14
     - Pass. From 112,648 to 679,758 cycles a run.
   * - ``top_modes`` 7 and 12
     - Pass (539,513 and 183,156 cycles) on the impulse threshold
       of ``3 x 2^23``. At ``2^23`` B erased the FC symbol of run 7's ROBO
       frame at a ``ROBO_GI`` of 1,500 and the only payload symbol of run
       12's 256-QAM frame at GI 556, both on the 50 MHz band, and the
       synchronizer model erased the same symbols. The other ``top_modes``
       runs were not made again on the new threshold.
   * - ``top_modes_top`` 1 and 2
     - Pass (129,361 and 112,274 cycles).
   * - ``top_modes_corners`` 1 and 2
     - Pass (890,344 and 204,226 cycles).
   * - ``top_modes_single`` 1
     - Pass (2,073,121 cycles, 20 minutes of wall time under load).
   * - ``top_modes_single`` 2 and 3
     - Pass (2,368,021 and 2,437,358 cycles, 20 and 35 minutes). Run 2 was
       made as ``top_modes_full`` run 1,028, which it equals.
   * - ``top_modes_single`` 4 and 5
     - Not made. Run 4 was stopped after about 1,500,000 of its 3,500,000
       cycles to leave the time to ``top_modes_sample``.
   * - ``top_modes_csma`` 1 and 2
     - Pass (1,383,516 and 1,907,550 cycles, 12 and 15 minutes). Ten frames
       at priorities 0 to 3, each with its PRS, SACK and TX status. Run 2
       first stopped at the cycle watchdog after five frames had passed,
       before the watchdog took an allowance for each CSMA frame.
   * - ``top_modes_sample`` 1 to 48
     - 47 of 48 pass (171,911 to 603,758 cycles, 73 to 305 s a run), every
       PB exact (``make test-top_modes_sample``). Run 40 (``top_modes_full``
       run 746: a 520-octet PB at rate 8/9 on 8-QAM at GI 1,500 on the
       30 MHz band with many notches, 809 used carriers) fails. A's PPDU
       equals the model, but with the boundary check B's synchronizer sends
       no block to the FFT where its model sends two, so B records no FC.
       Run 40 fails the same way merged, also after the probe changes of
       commit ``9e06a7d``, and run 16 passes merged. On the final
       synchronizer run 40 passes (198,923 cycles, 6,144 checks,
       ``make run-top_modes_sample.40``), and the other 47 were not made
       again.
   * - ``top_modes`` 9 and ``top_modes_top`` 2
     - Pass (112,670 and 112,296 cycles) with the harness that holds the
       sample and CSMA runs, and ``top_modes`` 9 again merged.
   * - ``top_channel_impulse_fail`` 1
     - Pass (390,714 cycles on the impulse threshold of ``3 x 2^23``,
       390,439 before). Payload symbols 3 and 4 are erased, PBs 3 and 4 fail
       after 8 iterations with mean LLRs of 6 and 0, PB 5 passes after 2
       iterations, and the other seven after 1.
   * - ``top_errors_backpressure`` 1 (again)
     - Pass.
   * - ``top_errors_refused`` 1 (again)
     - Fail. B goes on air 1,008 cycles before A's refused PPDU has ended at
       its ADC, and A records no FC for B's frame.
   * - ``top_errors_refused`` 1, with B's frame in back-off when the refused
       frame arrives
     - Pass (762,532 cycles). B defers with a count of 3 left, reads BPC 1,
       and goes on air 92,058 cycles after the refused PPDU ended at its ADC.
   * - ``top_errors_lost_round`` 1
     - Pass (537,508 cycles). B receives nothing of A's frame and goes on air
       160,478 cycles after it ended at its ADC.
   * - ``top_errors_rejected`` 1 (again)
     - Fail. The 40-PB descriptor leaves 32 bodies in the stream, which the
       next frames take.
   * - ``top_errors_rejected`` 1 (after the PB loader's discard count was
       widened to the PB count field)
     - Pass (305,878 cycles).
   * - ``top_errors_stalls`` 1 to 3 (1 and 2 again)
     - Pass.
   * - ``top_channel_impulses`` 2
     - Pass (900,605 cycles, 666 s). Frames of 16 and 9 PBs, all 25 PBs
       pass under the bursts, each with one status in order, and every
       receive unit of both stations equals its model.
   * - ``top_errors_impulse_records`` 1
     - Pass (702,302 cycles, 331 s, and 523 s on a second pass with the
       same result). Payload symbols 1 and 2 are erased. PBs
       0 and 3 pass after 1 and 2 iterations, PBs 1 and 2 fail after 8 with
       bodies, and PBs 4 to 7 are dropped. The six PBs not received pass when
       sent again.
   * - ``top_errors_impulse_records`` 2
     - Pass (702,558 cycles, 471 s). Payload symbols 3 and 4 are erased, 10
       of 12 PBs pass and 2 fail, and the two pass when sent again.
   * - ``top_errors_commit_in_flight`` 1
     - Pass (841,054 cycles, 771 s at a load average near 20, and 625 s on
       a second pass with the same result). The commit is
       written 2,815 cycles after the preamble block entered B's FFT, is
       still pending at cycle 138,025 and in effect by 138,031, 514 cycles
       after the frame's last payload row. In the next frame PBs 0 to 2 fail
       (PB 0 after 8 iterations, PBs 1 and 2 ended by the decoder after 4)
       and PBs 3 to 7 are short. All 8 pass when sent again.
   * - ``top_errors_commit_in_flight`` 2
     - Pass (400,990 cycles, 422 s). The mask commit is written and takes
       effect in the same cycles as in run 1, the frame in flight passes
       whole, and after A's own commit the next frame's 8 PBs pass. All 7
       blocks of B's synchronizer equal the model's.
   * - ``top_review_mask_blocks`` 1
     - Pass (840,799 cycles) on the synchronizer that takes the peak over the
       whole period, with every block of both stations' receive units equal
       to the models' and ``D`` = 1 after each commit.
   * - ``top_review_mask_sparse`` 1 and 2
     - Pass (821,598 and 821,599 cycles). In run 1 both stations refuse the
       ten-carrier mask (``K`` = 10, ``U`` = 0) 4,113 cycles after the
       request and receive the next frame on the reset mask, and the mask of
       notches over those carriers is committed. In run 2 the mask of 18
       SYNCP carriers is committed with ``D`` = 6 on the 50 MHz band and 5 on
       the 30 MHz band, and every frame passes whole. Every block of both
       stations' receive units equals the models' in both runs.
   * - ``top_registers`` 1 and 2
     - Run 1 failed on the shaper's ``a_mask_held`` assertion at the first
       ``MASK_STAGE`` write after a refused mask commit read done, because
       the refused mask's period build still read the staged mask. A refused
       mask commit now stays pending until its build ends (host chapter), and
       run 1 passes (21,996 cycles, 460 registers, 2,972 checks). Run 2
       passes (23,480 cycles, no difference from the chapter).
   * - ``top_errors_mask_swap`` 1 to 4
     - Pass (493,023 cycles each, about 5 minutes a run). An idle commit
       swaps 4,617 cycles after its write, and the preamble runs swap at 64
       and 1,200 samples into the PPDU, 1,725 and 589 samples before B's
       detection. In runs 2 and 3, B on the reset mask passes the FC of A's
       masked frame and fails both PBs after 8 iterations, as its models
       do, and the commit takes effect 97,576 and 82,168 cycles after its
       write, 1,886 samples after the PPDU's last sample reached B. On A's
       mask every frame passes whole, with the swap 713 cycles after the
       last PB row when the commit came in the FC or payload. All 12 blocks
       of B's synchronizer equal the model's in every run. Runs 1 and 2 were
       made before the host's mask limits reached this tree, 3 and 4 after,
       and run 1 again on the synchronizer with the whole-period peak and
       target offset, with the same result.

Invariants
----------

These hold in every test that can observe them. A unit testbench asserts the
ones at its ports, and the loopback asserts all of them.

- Over a noiseless channel every PB comes back exact.
- Every encoder pass ends in its start state (model self-test, and the
  encoder assertion that the coding chapter requires).
- Every interleaver is a permutation: the turbo interleaver at each size and
  the channel interleaver at each size and rate (model self-test), and the
  address generators at reduced sizes (``make formal``, see the formal
  chapter).
- No PB is lost or duplicated between the TX PB stream and the RX status.
- ``afe_tx_en`` and ``afe_rx_en`` are never both high.
- Nothing is transmitted in a stay-out region (``make formal``, the
  channel-access proof).

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Where
   * - ROBO copies that wrap across notched carriers, and MINI-ROBO with
       more than 1,088 used carriers (rotation steps that do not fit are
       skipped)
     - ``selftest_tx_bits``, ``tx_bits_frames``, ``selftest_modes``, and at
       the top level ``top_modes_corners`` run 1 (MINI-ROBO, ROBO and HS-ROBO
       over twelve notches with one at each end of the 30 MHz band)
   * - A final symbol padded with PN fill, and a cut carrier
     - ``selftest_tx_map``, ``mapper_corner``, and at the top level
       ``top_modes_corners`` run 2 (frame 0, 748 pad bits)
   * - A final symbol with no pad carrier
     - ``top_modes_corners`` run 2 (frame 1, two PBs on 1,088 used carriers)
   * - A tone map rewritten by the host while a frame uses it
     - ``top_review_commits``
   * - Detection after a notch-mask commit that changes the correlation
       reference, on both stations
     - ``rx_sync_reference``, ``rx_sync_level``, ``rx_sync_sidelobe``, and at
       the top level ``top_review_mask_detect``, ``top_review_mask_blocks``
       and the refused and minimal masks of ``top_review_mask_sparse``
   * - An impulse over the SYNCP/SYNCM boundary
     - ``rx_sync_impulse``, ``rx_sync_impulse_boundary``, ``top_sync_burst``
   * - A 30 dB burst in an averaged SYNCP period
     - ``rx_sync_impulse_periods``, ``rx_sync_impulse_mains``,
       ``top_sync_burst``
   * - Steady tones on and off the carrier grid, up to 10 dB above the SYNCP
     - ``rx_sync_tones``, ``rx_sync_tone_above``, ``top_sync_tones``,
       ``top_sync_tone_above``, ``top_review_tone``, ``top_review_tone_strong``
   * - A steady tone off the carrier grid under a clock offset
     - ``rx_sync_tone_sco`` (listed as failing), ``top_sync_tones`` run 3
       (+40 ppm)
   * - Detection at the first sample of a search, two or three periods before
       the boundary
     - ``rx_sync_boundary``
   * - A tone map with a single loaded carrier, and a PB over many symbols
     - ``mapper_corner``, ``selftest_modes_full``, and at the top level
       ``top_modes_single`` (one PB over 102 payload symbols)
   * - A PB that fails under a heavy impulse while its FC passes, with its
       status record and SACK bit
     - ``top_channel_impulse_fail``, ``top_errors_impulse_records``
   * - Dropped and short PB records, reported as not received in the SACK
       and delivered when sent again
     - ``rx_back`` unit tests, and at the top level ``top_errors_backpressure``,
       ``top_errors_impulse_records`` run 1 (dropped) and
       ``top_errors_commit_in_flight`` (short)
   * - A commit written between a frame's preamble block and its FC
     - ``host_flight``, and at the top level ``top_errors_commit_in_flight``
       (a map commit on the receiver)
   * - A mask commit at the receiver in a preamble before detection, in the
       FC symbol and in the payload, with the synchronizer model swapped at
       the unit's sample
     - ``top_errors_mask_swap``
   * - A mask commit refused for too few kept SYNCP carriers or usable probe
       carriers, and a mask at exactly those limits with the largest AGC
       target offset
     - ``host_masks``, and at the top level ``top_review_mask_sparse``
       (runs 1 and 2) and ``top_registers`` (a mask without carriers)
   * - Reset in the middle of a received frame
     - ``top_loopback_reset`` and each unit's reset test
   * - An odd used-carrier count (two-bit last FC beat)
     - ``selftest_tx_bits``, ``tx_bits_frames``
   * - A GI between 556 and 743 (tapered FFT window)
     - ``shaper_ppdu``, ``selftest_modes``, ``top_modes``

Cover points
------------

The tests count cover points with cover properties in their testbench tops,
labelled ``c_plan_``. Only the coverage build counts them, because the
simulator counts no coverage, and ``scripts/coverage.py`` prints each one with
its count in the report of ``make coverage`` and ``make coverage-ci``. The
report fails when a testbench source in the data declares a ``c_plan_`` label
that the data does not hold.

Three testbench tops carry them:

- ``nks_tx_bits_tb_top``: the nine PB size, rate and ROBO combinations at the
  encoder.
- ``nks_turbo_dec_tb_top``: the decoder's early stop, iteration limit, backlog
  cap, deadline and FC taken ahead of a queued PB.
- ``nks_loopback_tb_top``: 81 points of the whole block, labelled
  ``c_plan_top_``, in every loopback, channel, review, mode, error, access,
  synchronizer and tone-map test.

The loopback points are sampled at the ports of both stations and at the
receive boundaries that the testbench already taps, and read no other signal
of the design. A point is hit when either station hits it, except the reset
points, which are counted per station. Register writes count at their
``OKAY`` response and reads at their ``OKAY`` data beat. A transmission longer
than one contention slot (14,336 cycles) is taken as a PPDU, because a PRS
ends inside its slot. Verilator counts a cover property inside a generate
loop once for all its instances, so each bin is a labelled property of its
own, and crosses are written out bin by bin.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Group
     - Bins
     - Sampled at
   * - PB size x rate x ROBO mode
     - the nine legal combinations
     - a frame-info token of a data or beacon frame that passed and was
       admitted
   * - Band x GI
     - 30 and 50 MHz, each with GI 556, 557 to 743, 744 to 755, 756, 757 to
       4,096, 4,097 to 4,711 (prefix wraps twice) and 4,712
     - a frame-info token that announces payload symbols
   * - Iterations and early stop
     - 1, 2, 3, 4, 5 to 8 and 9 to 16 iterations; a PB that passed under
       early stop below the limit; a PB at the limit; a failed PB
     - the decoder's done token of a payload PB, with the limit and
       early-stop bit of the last ``RX_CFG`` write
   * - PB status and frame records
     - pass, fail, dropped and short status beats; an FC record admitted,
       failed and missed; a refused frame-info token
     - ``m_axis_rxpb``, ``m_axis_rxfc``, the frame-info token
   * - Orphan payload
     - ``ORPHAN_COUNT`` read non-zero
     - register port
   * - TX status
     - sent, underrun, rejected and aborted results; response, collision and
       late-cut bits
     - the TX status records on ``m_axis_rxfc``
   * - Access kind
     - a CSMA data, TDMA, beacon and sound frame sent; a region-map data and
       sound frame sent
     - the TX status record, with the descriptor of the same tag
   * - Priority resolution
     - a CSMA win at each priority, read from the slots in which the station
       sent a PRS or listened (``prs_slot``); a loss after listening in slot
       0; a loss after both slots
     - ``afe_tx_en`` of both stations and ``prs_slot``
   * - Back-off
     - BPC 0 to 3, a deferral counter above 0 and a kept count, each read
       from ``BACKOFF_STATE``
     - register port
   * - SACK, abort and EIFS
     - a SACK FC received; ``TX_ABORT`` written while the station contends; a
       failed FC while a frame waits, followed by ``EIFS`` cycles without a
       transmission
     - frame-info token, register port, ``afe_tx_en``
   * - Commits
     - map and mask commits written while idle, while the station's own
       frame is on air, and while the other station's frame is on air
     - register port and ``afe_tx_en`` of both stations
   * - Reset
     - ``rst_n`` falling while the station sends and while the other station
       sends, for A and for B; the first PPDU after such a reset
     - ``rst_n`` and ``afe_tx_en``

A deferral in a stay-out region has no point. The region schedule is held in
the channel-access engine, and neither a port nor a tapped boundary shows
when a stay-out region is in force, so the point cannot be sampled from what
the testbench reads. ``make formal`` proves that nothing is sent in stay-out,
and ``top_access_regions`` checks it on the block.

The unit testbenches check the remaining items of the test plan at their own
ports (tone-map codes, used-carrier counts, pad carriers, underruns in the FC
and payload symbols, FFT saturation, window slips and the line timer's
free-run), without cover points so far.

Accuracy study
--------------

The fixed-point receiver must be within 0.5 dB of the double-precision model
at a PB error rate of 10^-2 in AWGN, at four iterations, for ROBO, 64-QAM at
rate 16/21 and 4096-QAM at rate 8/9. We measure it twice: through the whole
receive chain, and at the constellation only. The SNR is Es/N0 per used
carrier in both.

Whole receive chain
~~~~~~~~~~~~~~~~~~~

``dv/study/chain.cpp`` sends each PB as a data frame of its own through the
transmit model, adds white Gaussian noise to the DAC codes and converts them
with the AFE model's 12-bit ADC under the synchronizer model's gain. The
Es/N0 is set from the DAC power of a noise-free sound frame. The fixed chain
is the synchronizer, FFT, channel estimator, demapper and decoder models at
the widths of the configuration struct. The double chain
(``dv/model/float_front.cpp`` with the float demapper and decoder) takes the
same samples before the ADC's rounding and clipping, cut at the
synchronizer's windows, through a double FFT and the same channel estimate
formed in double. Both chains share the synchronizer's decisions and, by
default, the fixed estimator's window turn of every symbol (the drift
predicted from the clock-offset estimate and the tracking loop, with the
preamble delay that the estimator's preparation takes out of its preamble
estimate, which the double estimate then loses too), so the comparison is of
the arithmetic alone. Other settings:

- FC decoding is taken as correct, and the estimator gets the transmitted FC
  item for its refinement.
- One PB a frame, 520 octets (136 in MINI-ROBO), 30 MHz band without notches.
- Payload guard interval 756 outside ROBO. Below GI 744 the receive window
  takes in part of both ramps (94 samples of each at GI 556, symbol chapter),
  and 4096-QAM at rate 8/9 then has a PER floor in both chains, 13.8 % of
  80 PBs at 44 dB in the double chain
  (``make study-chain CHAIN_FLAGS="--quick --mode=4 --gi=556 --quick-snr=44"``).
  That figure predates the de-taper of the synchronizer model (receive
  chapter), and the study was not run again at GI 556.
- The AGC target is 50 (receive chapter), and the sweep counts the ADC
  samples that clip from the FC window on in its ``clipped`` column.
- A frame that the synchronizer does not deliver is a PB error in both chains
  and is counted in the ``missed`` column.
- 300 PBs a point at 0.5 dB steps, the crossing found by log-linear
  interpolation. At a PER of 10^-2, 300 PBs give a 95 % interval of 0.2 % to
  2.9 %, which is about a quarter of a decibel on the steep curves and more
  where the curve is flat.

``make study-chain`` runs the sweep and ``chain_quick`` is its short form in
``make test``. At one SNR per mode (ROBO 3.5 dB, 64-QAM 18.5 dB, 4096-QAM
37.5 dB) and a fixed seed, the fixed chain given 0.5 dB more must have no
more PB errors over 80 PBs than the double chain, and the double chain must
have some errors and some passes there. ``make study-chain-ideal`` gives the
double chain exact timing instead (only the windows' integer slips), and
``CHAIN_FLAGS`` passes further options such as ``--mode=N``, the widths,
``--double-from-adc`` (the double chain takes the ADC codes) or
``--exact-fft`` (the fixed chain's FFT is replaced by a double DFT, scaled to
the FFT model's output by least squares and rounded).

.. list-table:: SNR at a PB error rate of 10^-2 through the whole chain (``make study-chain``, 300 PBs a point)
   :header-rows: 1
   :widths: 22 17 17 14 30

   * - Mode
     - Fixed (dB)
     - Double (dB)
     - Gap (dB)
     - Result
   * - MINI-ROBO
     - 7.37
     - 7.37
     - 0.00
     - within 0.5 dB
   * - ROBO
     - 9.60
     - 9.60
     - 0.00
     - within 0.5 dB
   * - HS-ROBO
     - 9.27
     - 9.27
     - 0.00
     - within 0.5 dB
   * - 64-QAM 16/21
     - 19.25
     - 19.18
     - 0.07
     - within 0.5 dB
   * - 4096-QAM 8/9
     - 37.90
     - 37.81
     - 0.09
     - within 0.5 dB

Every mode was measured at the FFT's current receive level, 4096-QAM with
``make study-chain CHAIN_FLAGS="--mode=4"`` and the others with
``CHAIN_FLAGS="--mode=0 --mode=1 --mode=2 --mode=3"``. The three ROBO modes
were run again after the 200 ppm clock-offset limit (now the synchronizer's)
and the estimator's FC weight limit were added, with the same result at every point. 64-QAM and 4096-QAM were not
run again, because by reasoning neither limit acts on them here (the FC is
taken as decoded, and the clock-offset estimate stays within 200 ppm at
their SNRs). No ADC sample clips at the AGC target of 50. The ``clipped``
column is zero at every point of the sweep. Every ROBO point has the two chains within one
PB error of each other, so the ROBO gap is zero within the statistics. The
crossing is taken where the PER first falls below 10^-2, and MINI-ROBO's
7.37 dB is a dip to 2 errors in 300 at 7.5 dB, after which the PER rises to
3.3 % at 8.5 and 9 dB.

The ROBO crossings lie far above where the code works, although the
synchronizer now delivers every ROBO frame from 2 dB on. ROBO has a PER floor
of 1.3 to 13 % from 5 to 9.5 dB in both chains (MINI-ROBO 0.7 to 3.7 %,
HS-ROBO 0.3 to 12.3 %). The synchronizer's clock-offset
estimate is noisy at these SNRs although the channel has no offset, and the
estimator turns the payload symbols by the drift it predicts, so the high
carriers of the later symbols rotate. At 6 dB the double chain has a ROBO
PER of 6.3 % with the shared timing and no PB error in 300 with exact timing
(``make study-chain-ideal CHAIN_FLAGS="--quick --mode=1 --quick-snr=6 --quick-pbs=300"``).
The whole ROBO sweep with exact timing was not rerun on the current models.
Before the estimator's preamble preparation, at the same AGC target, it gave
a crossing of 4.25 dB with the missed frames as the only errors.

For 4096-QAM at rate 8/9 the fixed chain is 0.09 dB behind the double
chain. Before the receive FFT's schedule was changed to drop 9 bits in place
of 11 (FFT chapter), the same sweep needed 39.28 dB, 1.47 dB behind, because
the FFT's rounding was only 43 to 46 dB below the top mode's bins. With the
fixed chain's FFT replaced by a rounded double DFT at that level
(``--exact-fft``) the gap had been 0.38 dB. The FFT's rounding is now 52 to
55 dB below the bins.

Constellation level
~~~~~~~~~~~~~~~~~~~

``dv/study/study.cpp`` feeds the constellation points with noise straight into
the demapper with an ideal known channel and the exact SNR weight, so it
leaves out synchronization, the FFT and channel estimation. ``make study`` runs
the sweep and ``study_quick`` is its short form in ``make test``.

.. list-table:: Gap at a PB error rate of 10^-2 at the constellation (``make study``)
   :header-rows: 1
   :widths: 40 20 40

   * - Mode
     - Gap (dB)
     - Result
   * - MINI-ROBO
     - 0.10
     - within 0.5 dB
   * - ROBO
     - 0.08
     - within 0.5 dB
   * - HS-ROBO
     - 0.04
     - within 0.5 dB
   * - 64-QAM 16/21
     - 0.03
     - within 0.5 dB
   * - 4096-QAM 8/9
     - 0.04
     - within 0.5 dB

Tone-map thresholds
~~~~~~~~~~~~~~~~~~~

``make study-thresholds`` sets the tone-map estimator's thresholds from the
model. For each code on every carrier at each rate, it finds by bisection on a
0.25 dB grid, with 300 PBs a probe, the least SNR at which the fixed chain has
at most 1 % PB errors over the frames that the synchronizer delivers. At that
SNR it takes the estimator's mean carrier SNR ``s`` (sixteenths of an octave,
0.188 dB a unit) over six sound frames of eight symbols each, averaged as the
estimator does with ``K = 3``. The threshold of a code is its reading at rate
1/2, rounded up, and the offset of a rate is the largest amount by which a
code's reading at that rate exceeds the code's threshold.

.. list-table:: Search and readings (``make study-thresholds``)
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Code
     - 1/2 (dB)
     - ``s``
     - 16/21 (dB)
     - ``s``
     - 8/9 (dB)
     - ``s``
   * - 1 (BPSK)
     - 3.50
     - 42.5
     - 9.25
     - 60.0
     - 5.50
     - 47.2
   * - 2 (QPSK)
     - 8.00
     - 54.7
     - 10.00
     - 63.4
     - 10.75
     - 65.1
   * - 3 (8-QAM)
     - 10.25
     - 64.0
     - 12.50
     - 75.2
     - 14.75
     - 86.0
   * - 4 (16-QAM)
     - 11.25
     - 68.0
     - 14.25
     - 83.7
     - 17.00
     - 97.7
   * - 5 (64-QAM)
     - 14.75
     - 86.0
     - 19.75
     - 113.0
     - 22.25
     - 125.4
   * - 6 (256-QAM)
     - 19.75
     - 113.0
     - 24.50
     - 138.0
     - 27.75
     - 154.2
   * - 7 (1024-QAM)
     - 25.25
     - 141.4
     - 29.75
     - 163.6
     - 34.25
     - 185.2
   * - 8 (4096-QAM)
     - 30.75
     - 170.3
     - 36.25
     - 194.4
     - not found
     -

The low codes are set by the synchronizer rather than by the code. Below
about 10 dB the frames of several symbols see the PER floor of the clock-offset
estimate, which is also why BPSK at 16/21 needs more than at 8/9. 4096-QAM at
8/9 reached no SNR with 1 % PB errors up to 51.5 dB, because of the ADC floor
above, so it is left out of the 8/9 offset. The reading lies 2.3 dB above the
true SNR for QPSK at rate 1/2, 1.4 dB for 64-QAM and 1.3 dB for 4096-QAM,
which is the 2.5 dB of the log mean less the noise of the channel estimate that
the sound error also carries. These readings, and the set below, were taken on
the log mean alone, before the estimator loaded on the larger of the log mean
and the power mean (tone-map chapter). The search was not run again, and the
maps below were.

The set in the estimator's register units:

============================ ==============================================
Field                        Value
============================ ==============================================
``threshold[0..7]``          43, 55, 64, 68, 86, 113, 142, 171
``rate_offset[0..1]``        27, 44
``margin``                   0
``average_log2``             3 (the readings above assume it)
============================ ==============================================

With this set,
``make study-thresholds CHAIN_FLAGS="--set=43,55,64,68,86,113,142,171,27,44"``
builds a map and picks a rate from each of six sound frames at each SNR, as
the estimator would, and sends 300 PBs over the maps in turn.

.. list-table:: PBs on the proposed maps
   :header-rows: 1
   :widths: 14 14 18 18 36

   * - SNR (dB)
     - Rate
     - Bits a symbol
     - PB errors
     - Result
   * - 8
     - 1/2
     - 1,023
     - 0 of 300
     - met
   * - 12
     - 1/2
     - 2,794
     - 0 of 300
     - met
   * - 16
     - 1/2
     - 5,418
     - 0 of 300
     - met
   * - 20
     - 1/2
     - 7,250
     - 0 of 300
     - met
   * - 24
     - 16/21
     - 6,946
     - 0 of 300
     - met
   * - 28
     - 16/21
     - 8,666
     - 0 of 300
     - met
   * - 32
     - 8/9
     - 9,050
     - 0 of 300
     - met
   * - 36
     - 8/9
     - 10,754
     - 0 of 300
     - met
   * - 40
     - 8/9
     - 12,212
     - 0 of 300
     - met
   * - 44
     - 8/9
     - 13,726
     - 0 of 300
     - met

The rate and bits are those of the first map at each SNR. The maps come from
the estimator's larger of the log mean and the power mean (tone-map chapter),
which reads the noise higher than the log mean that the thresholds were swept
on. At 8 dB the maps are BPSK and QPSK. Zero errors in 300 PBs bounds the
PER at 1.3 % with 95 % confidence, not at 1 %.

Formal and mutants
------------------

``make formal`` runs every proof of the formal chapter: the FIFO and skid
slice, the channel-access engine's stay-out and priority properties, the
interleaver address generators, the channel estimator's group noise count and
the cross-correlation's first-sample flag. An undecided proof fails the target.

``make mutants`` applies each row of ``dv/mutants.tsv`` (deliberate test bugs)
to a copy of the tree and runs its tests in turn until one fails. A test given
as ``NAME`` runs all its runs (``make test-NAME``), and one given as
``NAME.K`` only its Kth run (``make run-NAME.K``). A build error or a
wall-clock time-out is not a kill. Survivors are waived (at most two, each with
a reason), proved equivalent, or listed in ``dv/known_failing.txt`` until a
new test kills them. ``make mutants`` then runs every proof kept in
``formal/mutants``, and ``make mutants-equiv`` runs those proofs alone.

Rows are drawn by ``scripts/mutants.py draw``, which takes lines with ``shuf``
from the files under the given paths and picks a fault from its fixed list of
operators, half of them on lines of control logic where the file has enough.
Each row names the tests of its unit. The top level's own modules run first
in a unit bench (the shared-FFT bench, the host bench, and the benches of the
TX status and frame-in-flight modules), then in runs of the whole block.

The table holds 81 rows. 69 are killed, 10 are proved equivalent and 2 are
waived (``make mutants``):

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Rows
     - Outcome
     - How
   * - 1 to 46 (41 rows)
     - 35 killed
     - by the unit tests, and rows 42 to 44 by ``shaper_mask`` and
       ``shaper_late``
   * - 47 to 86 (40 rows)
     - 34 killed
     - by the unit tests, row 48 by ``mapper_idle_data``, row 63 by
       ``cae_lost_after_sack``, row 75 by ``top_rx_flight`` and rows 79 to 81
       by ``top_tx_status``
   * - 20, 32
     - proved
     - equivalence checker, ``formal/mutants/m20.eqy`` and ``m32.eqy``
   * - 78, 82, 84, 85, 86
     - proved
     - miter by k-induction, ``formal/mutants/m<id>.sby``
   * - 34, 45, 65
     - proved
     - property of the product by k-induction (``make formal-chest``,
       ``make formal-rx_sync``, ``formal/mutants/m65.sby``)
   * - 1, 35
     - waived
     - reasons below

The rows drawn last cover the mapper, the transmit bit path, the FFT, the
receive back end, the channel-access submodules other than ``nks_cae.sv``, and
each of the top level's own modules, at least four rows each (seeds 101 to
115). Four new tests kill survivors of that draw, and each follows its own
chapter:

- ``mapper_idle_data`` drives random data on the tone-map and mask response
  buses in every cycle without a response, because a response is defined only
  with its valid. Row 48 loaded the next mask group from the bus in those
  cycles.
- ``cae_lost_after_sack`` loses the round after a SACK owed in a lost round,
  with a winner that never sends, and checks that the engine waits ``EIFS``
  from that loss. Row 63 kept the SACK's frame information for the next lost
  round.
- ``top_rx_flight`` runs ``nks_top_rx_flight`` alone against the top chapter's
  rules, with drops, late tokens and resets. After some resets the next frame
  reuses the dropped ID or ID 0 and fails its FC, so it closes only if the
  reset cleared the drop (row 75).
- ``top_tx_status`` runs ``nks_top_tx_status`` alone and checks every record
  word against the interface chapter, bit 20 only in the record of the cut
  frame, with backpressure and resets between records (rows 79 to 81). No
  test of the whole block makes a late cut.

Proofs
~~~~~~

The equivalence checker matches registers one to one, so it cannot prove a
mutant that changes a reset value. For those rows we use one of two forms of
proof, both by k-induction at depth 4 with every input free:

- A miter places the product and the mutated copy of a module side by side on
  the same inputs. Reset is asserted in the first cycle and is free after it,
  so resets in mid-run are covered. The miter asserts equal outputs, and equal
  state wherever the state is read, which lets the induction step close. The
  script renames the mutated copy's module with the suffix ``_mutant``.
- A property of the product shows that the changed register is written before
  anything reads it, as for rows 34 and 45 (formal chapter). Row 65 drops the
  reset of the sequencer's gap count, which every clock edge out of reset
  writes. The count is read only through ``gap_done``, which acts only while
  the sequencer claims the medium, and ``formal/mutants/m65.sby`` proves that
  no claim is made before the first edge.

Rows 78 and 86 drop the reset of a held frame ID that is read only while its
flag is set, and their miters prove the modules equal at every output.

Rows 82, 84 and 85 change a reset value of the sound-region capture, and their
miter proves less than full equality. After the first preamble block since
reset both copies give the same valid and, with it, the same region. Before
that block the product gives no valid. The mutant of row 84 gives a valid for
frame ID 0 until then, and the others only a different region with the valid
low. The estimator reads the region only with its valid (``nks_tonemap``,
``symbol_valid``), and a sound symbol reaches it only after its frame's
preamble block. Both facts were found by reading the RTL and are not part of
the proof.

To see that the miters can fail, we applied rows 80 and 83, which tests kill,
in place of rows 78 and 84, and both proofs failed. With its property changed
to forbid every claim, the gap count check failed, so claims are reachable
with the inputs free.

Waived rows
~~~~~~~~~~~

- Row 1 resets the average unit's write strobe high, which writes zero to
  average address 0 in the first cycle after reset. By the row's reason every
  averaging pass rewrites that address before it is read. A proof must hold
  for the whole synchronizer, because the capture and the feeder, which share
  the memory port, decide whether anything reads or writes it in that cycle.
  No proof was made.
- Row 35 resets the preamble end flag of ``nks_chest_preamble`` high. The extra
  pulse only swaps which half of the preamble store and its summaries each
  preamble uses. No proof was made, because the two designs' stores must be
  related with their halves swapped.

Running the checks
------------------

``make test`` runs every unit test and model self-test. Each run of a test
(one plusarg set) is a make target of its own, and ``TEST_JOBS`` of them go
side by side. The tests of the whole block start first, those listed in
``LONG_TESTS`` in the Makefile ahead, and then the unit tests listed there.
``make test-NAME`` runs the runs of one test in turn, and ``make run-NAME.K``
its Kth run alone.

CI set and regression
~~~~~~~~~~~~~~~~~~~~~

CI runs every run of every unit test and model self-test, and a set of the
whole-block runs that exercises every feature and corner case of the
specification once. The set is one block of lines in the ``Makefile``
(``NAME_CI := K...``, or ``none``), one line a test. A test without a line
runs all its runs in ``make test``, so a new test is in CI until a line
moves some of its runs out. A line that names a run the test does not have
stops the target, and a ``NAME_CI_COUNT`` left in a ``test.mk`` stops make.
``make test FULL=1`` runs every run of every test, as ``make test-NAME``
does for one test.

``make regress`` runs everything that is not in CI as well: every run of every
test, as ``make test FULL=1`` chooses them, the longer lists of the access
tests (``make test-top_access_all``) in place of their own, and the tests
kept out of ``make test``: ``top_modes_full`` (1,512 runs),
``top_modes_sample``, ``top_modes_single``, ``top_modes_csma``,
``top_mode_channels_all``, ``top_tonemap_long``, ``rx_sync_long`` and
``selftest_modes_full``. It prints the counts and the longest runs as
``make test`` does. ``top_modes_sample`` and runs 2 to 5 of
``top_modes_single`` repeat runs of ``top_modes_full``, and are kept so that
the regression holds every run that a test lists. The figure programs
(``make study``, ``make sync-figures`` and the others of the README) print
figures rather than a pass or fail, and ``make gls`` needs the synthesized
netlists, so neither is part of it.

The whole-block runs of CI and the corner cases they hold:

.. list-table::
   :header-rows: 1
   :widths: 30 12 10 48

   * - Test
     - CI runs
     - All runs
     - Why the other runs are in the regression only
   * - ``top_reset``
     - 1 to 3
     - 3
     -
   * - ``top_random_init``
     - 1
     - 2
     - Run 2 repeats run 1 on another seed. Run 1 is also the clean
       loopback of ``top_loopback_clean``.
   * - ``top_loopback_awgn``
     - 1
     - 2
     - Run 2 repeats run 1 on another seed, with two frames.
   * - ``top_loopback_reset``
     - 1, 2
     - 2
     - Run 2 is the reset in the middle of a received frame.
   * - ``top_channel_impairments``
     - 1
     - 2
     - Run 1 holds the multipath taps, coloured noise, two interferers and
       40 ppm with window slips. Run 2 repeats it on another seed.
   * - ``top_modes``
     - 2, 11, 13
     - 14
     - The three runs, with ``top_modes_corners`` 1 for the ROBO modes, hold
       every level of every setting of the mode plan (PB size, rate, GI,
       nine maps, band, three notch kinds). The 16 runs with
       ``top_modes_top`` hold every pair.
   * - ``top_modes_corners``
     - 1, 2
     - 2
     - Run 1 has ROBO copies that wrap across notched carriers, run 2 a final
       symbol padded with PN fill and one with no pad.
   * - ``top_review_top_mode``
     - 1
     - 3
     - Run 1 is the top mode on the 50 MHz band with the last-status latency
       target. Run 2 adds impulses, run 3 is the 30 MHz band.
   * - ``top_review_sco``
     - 2
     - 3
     - Run 2 is at +150 ppm, the specification's limit. Run 1 (+40 ppm) is
       like ``top_channel_impairments`` 1, and run 3 is at -150 ppm.
   * - ``top_review_commits``
     - 1, 2
     - 3
     - Run 1 rewrites a tone map while a frame uses it, run 2 commits a mask
       around frames. Run 3 repeats run 2 with ``+band=1``.
   * - ``top_review_underrun``
     - 1
     - 2
     - Run 2 repeats the underrun on another seed and stream pattern.
   * - ``top_review_mask_detect``
     - 1
     - 1
     -
   * - ``top_rxtx_underrun``
     - 1
     - 2
     - Run 2 brings the late body before the frame's end, as
       ``top_review_underrun`` 1 does.
   * - ``top_rxtx_gi743``
     - 1
     - 2
     - Run 2 is at 1024-QAM 16/21. GI 743 on both windows is in CI at the
       synchronizer by ``rx_sync_gi743``.
   * - ``top_rxtx_fc_held``
     - 1
     - 2
     - Run 2 sends seven frames in place of five.
   * - ``top_rxtx_probe_sizing``
     - 1
     - 2
     - Run 2 puts the PRS 250 samples later. Probe blocks at every offset
       around a sizing are in ``top_fft`` 5 and 6.
   * - ``top_access_reset_mains``, ``top_access_lfsr_reload``
     - 1
     - 1
     -
   * - ``top_access_region_map_reject``
     - 1
     - 2
     - Run 2 moves tone-map region 1 to AU 9. Both positions are in CI at
       the engine by ``cae_map_fit``.
   * - ``top_access_try_adjacent``
     - 1
     - 1
     -
   * - ``top_access_try_ifs``
     - 2
     - 4
     - About 8 minutes a run. Runs 3 and 4 send on a medium that is idle
       before the region. A start at the room's earliest cycle once no hold
       keeps the frame is checked in CI at the engine by ``cae_try_miss``.
   * - ``top_access_try_map``
     - none
     - 1
     - About 3 minutes a run. A region-map TDMA frame that only a later
       tone-map region holds is in CI at the engine by ``cae_try_room``
       run 4.
   * - ``top_sync_tones``
     - 3
     - 3
     - Run 3 holds a steady tone off the carrier grid under a clock offset.
       Runs 1 and 2 hold tones on and off the grid without one, and
       ``top_channel_impairments`` 1 two interferers.
   * - ``top_sync_burst``
     - 1
     - 5
     - Run 1 puts the burst over the SYNCP/SYNCM boundary, runs 2 to 5 in
       each averaged SYNCP period.
   * - ``top_tonemap``
     - 1
     - 1
     -
   * - ``top_access_regions``
     - 1
     - 1
     -
   * - ``top_access_contention``
     - 2
     - 2 (4)
     - Run 2 writes a deferral limit, so the loser keeps its count. Run 1
       contends at priority 1, which ``top_access_prs_mask`` 2 signals.
   * - ``top_access_mains``
     - 1
     - 1 (4)
     -
   * - ``top_access_prs_mask``
     - 2
     - 2
     - Run 2 resolves priorities 1 and 0, and ``top_access_prs_sack`` 1
       priorities 3 and 2 under a mask of the same kind.
   * - ``top_access_prs_sack``
     - 1
     - 1
     -
   * - ``top_errors_refused``, ``top_errors_lost_round``,
       ``top_errors_rejected``
     - 1
     - 1
     -
   * - ``top_errors_impulse_records``
     - 1
     - 2
     - Run 1 gives failed and dropped records, run 2 repeats the failures
       with the host reading.
   * - ``top_errors_commit_in_flight``
     - 1
     - 2
     - Run 1 commits a map under a received frame and gives short PBs. Run 2
       commits a mask there, which ``top_review_commits`` 2 does around
       frames.

These whole-block tests are in the regression only:

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Test
     - Runs
     - Reason
   * - ``top_tx``, ``top_tx_dac``
     - 5, 4
     - Every loopback run compares A's DAC samples with the model, and the
       mode runs of CI cover the ROBO modes, GIs, maps and masks of their
       seeds.
   * - ``top_loopback_clean``
     - 2
     - ``top_random_init`` 1 runs the same frames from random state.
   * - ``top_review_frames``
     - 3
     - Frames of 1 to 20 PBs in sequence, as in ``top_loopback_awgn``.
   * - ``top_channel_impulses``, ``top_channel_impulse_fail``
     - 2, 1
     - Impulses that break PBs, with their records and SACK bits, are in
       ``top_errors_impulse_records`` 1, impulses in the preamble in
       ``top_sync_burst`` 1.
   * - ``top_modes_top``
     - 2
     - The top mode is in ``top_review_top_mode`` 1.
   * - ``top_sustained``
     - 2
     - A 32-PB top-mode frame a run. The decoder's rate, backlog cap and
       deadline are checked in CI by ``turbo_dec_throughput``,
       ``turbo_dec_backlog`` and ``turbo_dec_deadline``, and the last-status
       latency on the block by ``top_review_top_mode`` 1.
   * - ``top_mode_channels``
     - 3
     - 32-PB top-mode frames, listed as failing at 150 ppm on the 50 MHz
       band. Three taps and clock offsets are in CI through
       ``top_channel_impairments`` 1 and ``top_review_sco`` 2.
   * - ``top_access_sack_status``, ``top_access_sack_resp``
     - 1, 1
     - Each simulates about 500,000 cycles of two stations. The owed SACK
       with a held TX status and in the response window is in CI at the
       engine by ``cae_sack_held`` and ``cae_sack_resp``.
   * - ``top_review_tone``, ``top_review_tone_strong``
     - 1, 1
     - Tones on and off the grid are in ``top_sync_tones`` 3 and
       ``top_channel_impairments`` 1.
   * - ``top_review_mask_blocks``
     - 1
     - ``top_review_mask_detect`` with another pair of masks. Detection
       after mask commits is in ``top_review_mask_detect`` 1.
   * - ``top_review_mask_sparse``, ``top_sync_tone_above``
     - 1 each
     - Listed as failing. Detection after mask commits is in
       ``top_review_mask_detect`` 1, tones in ``top_sync_tones`` 3.
   * - ``top_tonemap_race``
     - 1
     - The longest run of CI before (672 s). The races between region
       reads, evaluations, clears and commits are checked in CI at the
       estimator's ports by ``tonemap_race`` and ``tonemap_hazard``, and the
       estimate on the block by ``top_tonemap`` 1.
   * - ``top_tonemap_loading``
     - 3
     - Listed as failing (the loading target is missed). The estimate on the
       block is in ``top_tonemap`` 1.
   * - ``top_access_adjacent``
     - 1 (2)
     - Draws one slot apart. The back-off rules are in
       ``top_access_contention`` 2.
   * - ``top_errors_backpressure``
     - 1
     - Dropped records, their SACK bits and resending are in
       ``top_errors_impulse_records`` 1.
   * - ``top_errors_stalls``
     - 3
     - Stalled TX streams are checked at the host's ports by
       ``host_streams`` and ``host_hold``, and an underrun on the block by
       ``top_review_underrun`` 1.

Of the corner cases of the specification, CI holds ROBO copies that wrap
across notched carriers and a final symbol padded with PN fill
(``top_modes_corners`` 1 and 2), a tone map rewritten while a frame uses it
(``top_review_commits`` 1), an impulse over the SYNCP/SYNCM boundary
(``top_sync_burst`` 1, ``rx_sync_impulse_boundary``) and a reset in the
middle of a received frame (``top_loopback_reset`` 2). A tone map with a
single loaded carrier is in CI at the mapper (``mapper_corner``) and in the
model (``selftest_modes``), and on the block only in the regression
(``top_modes_single``), whose runs take 2,000,000 to 3,700,000 cycles on air,
20 to 35 minutes each. The invariants of the list above are asserted in every
loopback run or proved by ``make formal``, both in CI.

Tests whose top, file lists, harness, model flag and simulator flags are all
the same share one build, named after the first of them. The other tests run
that binary with ``+test=NAME``, and the result lines it prints under the
build's name are reported under theirs. A harness that uses ``NKS_TEST_NAME``
itself, and does not read ``+test=NAME`` first, may pick its sequence by the
name it was compiled with, so each of its tests keeps a build of its own. A
harness that takes its sequence from its plusargs is shared. The loopback,
channel and review harnesses read ``+test=NAME`` first, so the sixteen tests
on the whole block take five builds (``top_reset``, ``top_tx`` and one for
each of the three harnesses).

Each run's wall time in whole seconds is written to ``build/times/NAME.K``,
and ``make test`` ends by listing its ten longest runs.

The summary counts the ``PASS`` and ``FAIL`` lines, and a run that printed no
result line counts as a failure. ``dv/known_failing.txt`` lists failing
runs, one ``NAME.K`` and its reason a line. A failed run that is listed is
printed with its reason and does not fail the target. Every other failed run fails it, also when other runs of its test
are listed. A listed run that passes is marked ``NAME.K listed as known
failing but passed``, and the summary names it, so that its line can be
removed. That does not fail the target.

Gate level
~~~~~~~~~~

``make gls`` runs three tests on synthesized netlists in the four-state
simulator, with the cell models' timing off and every flop and macro output
starting at X: the reset test of ``dv/gls`` and ``top_tx`` on the netlist of
``nks_top``, and the receive chain of ``dv/gls`` on the netlists of
``nks_demapper``, ``nks_turbo_dec`` and ``nks_rx_back``. The receive chain is
``rx_chain`` and ``rx_chain_strong`` run through a DPI harness that calls the
reference model, so every host stream word is compared with the model and
every control output must be known in every cycle from the first edge in
reset. ``make gls-rtl`` runs the reset test and the receive chain on the RTL
in the same simulator. The runs, their times and the deliberate test bugs
that they caught are in the physical design chapter.

Coverage
~~~~~~~~

``make coverage`` builds the tests in Verilator with line and user coverage,
because the simulator counts none, and runs the runs that ``make test`` runs,
so the whole-block tests with the runs of the CI set.
``COVERAGE_TESTS`` narrows it to a list of tests, ``COVERAGE_SKIP_RUNS``
leaves out ``top_reset.3`` (below), and ``COVERAGE_DATA`` gives the folder of
the data files and report, so that two coverage targets can run at once. ``make coverage-ci`` runs only the runs
listed in ``COVERAGE_CI_RUNS`` in the Makefile, and ``make ci`` runs it. Only
the hits of passing runs are counted, and points that only failed runs reach
count as uncovered. ``scripts/coverage.py`` prints the line and branch figures
per RTL file and in total against the 90 % target, every test-plan cover
point with its count (Cover points, above), the cover points never hit, and
what is left out of the figures with the reason for each:

- ``rtl/common/sim/``, the simulation models of the platform's memory macros,
  which the netlist replaces.
- The testbench tops in ``dv/`` and the proof checkers in ``formal/``.
- Functions that the RAM wrappers and the ROM evaluate during elaboration only,
  marked ``verilator coverage_off`` in the RTL.
- Sources with no line or branch point in any build, listed in the script with
  the reason: generated tables, packages whose functions no build calls at run
  time, and modules of instances and continuous assignments only.
- Points that no build gives a counter. Verilator folds a ``case`` whose items
  only return constants into one expression and drops the items' counters
  (the mode tables of ``nks_demapper_llr`` and ``nks_chest_pkg``, for example),
  and it removes code that a build's parameters make unreachable. The script
  reads the C++ of every build and leaves out a point that none of them
  increments, with the count per file.
- Four points waived one by one in the script, each named by the text of its
  source line: the default items of three cases that name every state of
  their enum (``nks_rx_back_fc``, ``nks_rx_back_pb``, ``nks_turbo_dec_ctrl``),
  and the branch of ``nks_tx_bits_out`` taken when the next ROBO copy starts
  one row before the current copy's start. By the model's ``robo_start_bit``
  that never happens for any used-carrier count from 128 to 1,974, ROBO mode
  and PB size.

The report fails, and with it the target, when a data file cannot be read or
holds a line that is neither its header nor a point, when a source of the
design has no points and is not listed, when a listed source has points, when
a waiver's text is not found on exactly one line or its point was hit, when a
passing run left no data file, when a build's C++ holds no points, when a
point without a counter was hit, or when a testbench source in the data
declares a ``c_plan_`` point that the data does not hold. A failed run that is not listed in
``dv/known_failing.txt`` fails the target too, and so does a line or branch
figure under 90 % or a total without points.

``top_reset.3`` starts from random flop values, and Verilator sees no falling
edge of ``rst_n`` at time 0. The flops with an asynchronous reset keep their
random values until the first clock edge, and assertions in ``nks_rx_sync``
and ``nks_turbo_dec`` fire there, so the run fails in the coverage build and is
left out. The simulator passes it in ``make test``.

Three things keep the builds short. Verilator's generated files are compiled
one by one (``--output-groups 0``), because grouping them by compile job put
several megabytes of the whole block into one compile. Code that runs once at
start-up, the coverage tables among it, is compiled at ``-O0``, which an
``-O2`` in the harness flags had overridden. And ``scripts/coverage_build.sh``
keeps the compiled model in ``build/coverage/cache`` under a hash of the C++
that Verilator wrote, so the builds of the whole block that differ only in
their harness compile the model once. At load averages of 15 to 21 on the
shared machine one build of ``nks_top`` took 5 minutes of wall time against
18.7 before, and the 31 builds of the whole block took 27 minutes together.
Runs are faster than in the simulator: ``top_tx.1`` took 44 s and
``top_loopback_clean.1`` 3.4 minutes.

The figures below are one whole ``make coverage``, on the RTL of commit
``aabe08a`` with the loopback testbench of commit ``50a25b9``. It ran in
three parts on one tree, each with one run at a time and at most two parts at
once, at nice 10 on the shared machine at load averages of 11 to 25: the 334
runs of the tests not on the whole block (``COVERAGE_TESTS``, 57 minutes),
and the 31 whole-block runs of the CI set in two halves (``COVERAGE_DATA`` of their own,
61 and 42 minutes). The report was then made once over the data of all three
with ``scripts/coverage.py`` and every build of those tests, as the target
makes it. Of the 365 runs, 361 passed and 4 failed, all listed in
``dv/known_failing.txt`` (``chest_periods`` 2, both runs of
``rx_sync_tone_sco`` and ``rx_sync_lost_fc``), and only the passing runs'
points count. ``top_reset.3`` is left out (below).

=================================  ===============  ================
Points                             Covered          Share
=================================  ===============  ================
Line                               1,490 of 1,498   99.5 %
Branch                             2,161 of 2,190   98.7 %
RTL cover points                   14 of 15         93 %
Test plan, unit testbenches        14 of 14         100 %
Test plan, whole block             64 of 81         79 %
=================================  ===============  ================

143 points without a counter and the four waived points are left out. The
RTL cover point never hit is ``c_snapshot_on_copy_end`` of
``nks_tx_bits_out``, the case of the waived branch above. The 29 branch and
8 line points still uncovered are in ``nks_cae_seq`` (1 line, 8 branches),
``nks_rx_sync_ctrl`` (the control module before its split, 3 branches), ``nks_rx_sync_probe`` (2 lines, 1
branch), ``nks_chest_walk`` (1 line, 2 branches), two in each of
``nks_cae_backoff``, ``nks_cae_line``, ``nks_cae_size``, ``nks_chest_prep``,
``nks_host_maps``, ``nks_top_tx_status`` and ``nks_turbo_dec_ctrl``, and one
branch in each of ``nks_cae_medium``, ``nks_cae_region``,
``nks_robo_search``, ``nks_rx_sync_average`` and ``nks_rx_sync_front``.
``python3 scripts/coverage.py --uncovered PREFIX`` lists them.

The whole-block cover points by group, over the CI set's runs:

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Group
     - Hit
     - Holes
   * - PB size x rate x ROBO mode
     - 9 of 9
     -
   * - Band x GI
     - 8 of 14
     - GI 557 to 743, 744 to 755 and 4,097 to 4,711 on both bands. The mode
       plan's GIs are 556, 756, 1,500 and 4,712, and no other whole-block
       test of the CI set sets one in those ranges. The shaper's tests
       (``shaper_ppdu``) and the model self-tests run them.
   * - Iterations and early stop
     - 8 of 9
     - 9 to 16 iterations. No run of the CI set raises the iteration limit
       above the reset 8. ``top_sustained`` 2 (limit 16) is in the
       regression.
   * - PB status and frame records
     - 7 of 8
     - A failed FC. No run of the CI set gives one at the frame-info token.
   * - Orphan payload
     - 0 of 1
     - No whole-block test makes payload without frame information.
       ``demapper_orphan`` checks the drop and count at the demapper.
   * - TX status
     - 6 of 7
     - The late cut (bit 20). No whole-block test stalls a symbol past its
       start. ``shaper_late`` checks the cut at the shaper.
   * - Access kind
     - 4 of 6
     - Region-map data and sound frames. Only ``top_tonemap_loading``, in
       the regression, sends descriptors with bit 28 on the block.
       ``cae_region_map`` checks them at the engine.
   * - Priority resolution
     - 6 of 6
     -
   * - Back-off
     - 4 of 6
     - BPC 2 and 3. No whole-block run collides or defers often enough.
       ``cae_backoff`` checks every BPC level at the engine.
   * - SACK, abort and EIFS
     - 2 of 3
     - The EIFS hold-off. No run of the CI set gives a failed FC while a
       frame waits. ``top_errors_lost_round`` holds off for ``EIFS`` after
       a preamble taken for a PRS, which no point counts.
   * - Commits
     - 6 of 6
     -
   * - Reset
     - 4 of 6
     - A reset while A receives and while B sends. ``top_loopback_reset``
       resets A while it sends and B while it receives.

``make coverage-ci`` runs 49 runs of 19 builds, picked from the runs above
for the most points a second of build and run time, with the first run of
``top_random_init`` for the whole block. ``fft_numpy`` is left out, because its
runs write under ``build/test``, where ``make test`` runs it at the same time.
From an empty ``build/coverage`` with two slots, at a load average near 15 on
the shared machine, it took 16.9 minutes of wall time and 19 minutes of process
time on the RTL of commit ``d82ebef``, most of it in the builds. With the
loopback testbench's cover points it reports the whole-block points of
``top_random_init`` 1 per bin as well. On the RTL of commit ``aabe08a``, with
the builds of ``make coverage`` above already made, it took 166 s on two
slots, passed 49 of 49 runs and gave these figures:

=================================  ===============  ================
Points                             Covered          Share
=================================  ===============  ================
Line                               1,481 of 1,498   98.9 %
Branch                             2,145 of 2,190   97.9 %
RTL cover points                   13 of 15         87 %
Test plan, unit testbenches        13 of 14         93 %
Test plan, whole block             12 of 81         15 %
=================================  ===============  ================

The test plan's unit point missed in this subset is the decoder's backlog
cap, which ``turbo_dec_backlog`` reaches in ``make coverage``, and the RTL
cover point ``c_restart`` of ``nks_robo_search`` is reached only outside the
subset. The whole-block points come from the one whole-block run of the
subset, and ``make coverage`` gives the figures of the CI set.

Proofs
~~~~~~

``make formal`` runs the proofs of every ``formal/<unit>/formal.mk`` and every
job in ``dv/formal/``, ``TEST_JOBS`` folders at a time. The proof tool copies
only the files listed in a job's ``[files]`` section, so before the proofs of
a folder run, ``scripts/check_sby_files.py`` checks that every source named in
the job's ``[script]``, and every entry of a ``.f`` list read there with
``-F``, is listed and is the same file. A missing or stale entry fails the
target before any proof starts.

CI
~~

``.ci/run`` installs the packages it needs, checks that the tools are on the
machine, and runs ``make ci`` with ``TEST_JOBS`` and ``MUTANT_JOBS`` set to
the number of cores and two compile jobs a build. ``make ci`` runs ``make
lint``, then ``make test`` and ``make elab`` while ``make formal`` runs beside
them at nice 5 and ``make coverage-ci`` at nice 10 on two slots
(``COVERAGE_CI_JOBS``), then ``make mutants`` while the coverage subset
finishes. The proofs end with a few long bounded
tasks on one core each. At nice 5 a proof gets about a quarter of a test
run's share of a core, so the long tasks are well under way when the tests
end and finish on the cores that the last runs leave idle, while the test runs
keep most of their speed towards their wall-clock limit. The mutants start
after the tests and proofs because their runs have wall-clock limits too, and
the coverage runs at nice 10 beside them barely slow them.
Every stage runs even when an earlier one failed, and the target fails if any
of them failed. ``make ci`` takes the narrowing variables of its stages, for
example ``TEST_ORDER``, ``FORMAL_UNITS``, ``FORMAL_CHECKS``, ``MUTANT_IDS``,
``LINT_TOPS`` and ``ELAB_TOPS``. The targets are ten minutes for lint, test
and elaboration, and half an hour with the proofs, the coverage subset and
the mutants.

We timed the targets on the shared eight-core machine while other work ran on
it (load averages between 3 and 68), so the figures below are upper bounds.

- ``make lint`` took 76 s one top at a time, and takes 39 s with
  ``TEST_JOBS=2`` now that the simulated and the synthesis view of each top
  are linted as two targets. The synthesis view of ``nks_top`` takes about
  25 s and bounds it. ``make elab`` takes 5 s.
- ``make test`` with ``TEST_JOBS=2``, before the builds were shared: the 77
  tests timed spent 297 s building, 172 s of it on binaries that are now
  shared with another test, and 3,250 s running. ``top_tx`` and
  ``top_tx_dac`` ran their five and four runs in turn for 1,424 s and 1,408 s,
  and the third run of each passed the 900 s wall-clock limit of a run under
  that load. Their runs now go side by side, so the target is bounded by its
  longest run.
- ``make formal`` ran its folders in turn, about 13 minutes by the proof logs
  (5.3 for ``formal/cae``, 7.4 for ``formal/interleave``, 0.5 for
  ``dv/formal/fifo``). The folders now run side by side, bounded by the
  interleavers. Their four jobs now run side by side too.
- ``make mutants`` with ``MUTANT_JOBS=2`` took 3,161 s and, on the tree after
  the synchronizer, channel-access and host changes, 3,470 s for the 81 rows of
  the table and the proofs of ``formal/mutants``, at load averages of 15 to 21.
  Both runs passed (69 killed, the 12 survivors proved or waived as the table
  says). About
  half of that time went to rows 78 to 86, whose survivors run their
  whole-block tests to the end.
- ``make coverage`` with ``TEST_JOBS=2`` took 52 minutes for the 281 runs
  of the tests not on the whole block, at load averages of 14 to 21 and before
  the compiled-model cache, and ``make coverage-ci`` 16.9 minutes from an
  empty build folder (Coverage, above).

``.ci/run`` in a fresh clone with an empty ``HOME`` at commit ``823246e``, with
the whole block's layout, gate-level runs and routed check running beside it
throughout: lint passed, ``make test`` ran 582 runs in 3,833 s with 577 passed
and 5 failed (all listed), ``make elab`` passed, ``make formal`` passed every
task (the cover task of ``formal-cae`` took 65 minutes at low priority), and
``make coverage-ci`` passed 49 of 49 runs in 4,529 s (98.5 % of lines,
97.6 % of branches). ``make mutants`` killed 71 of 84 rows, 12 survived as
the table waives them, and row 89 ended as a build error, because
``cae_proof`` left it undecided, so the target stopped before the survivors'
proofs and the run failed (exit 2) after 81 min 47 s. Row 89 now names ``cae_try_miss`` alone and is listed as a known
survivor (known issues). ``make mutants MUTANT_IDS=89`` then passed with the
row as a listed survivor, ``make mutants-equiv`` passed the survivors'
proofs, and ``.ci/run`` was not repeated after that change.

``.ci/run`` in a fresh clone with an empty ``HOME`` at commit ``77371dd``,
on the eight-core machine with the layout's gate-level runs and routed check
running beside it for its first 18 minutes: lint passed, ``make test`` ran
536 runs in 1,700 s with 531 passed and 5 failed (all listed), ``make elab``
passed, ``make formal`` passed its 22 tasks, and ``make coverage-ci`` passed
49 of 49 runs in 1,953 s (98.5 % of lines, 97.6 % of branches). Its longest
runs were ``top_modes_corners.1`` (762 s), ``top_loopback_reset.2`` (685 s)
and ``top_tonemap.1`` (613 s). ``make mutants`` then killed 69 of the 81 rows
and its proofs passed for the survivors as the table says. The whole run took
40 min 11 s and passed (exit 0), so the half-hour target is missed (known
issues). The run before it, at commit ``19916ca`` with nothing else running,
took 33 min 59 s and passed.

Before ``make ci`` and the shared loopback builds we timed the slow parts one
by one, not the whole of CI, with load averages of 8 to 24 on the machine:

- A build of the loopback, channel or review harness took 18 to 26 s of wall
  time and 12 to 15 s of process time with two compile jobs. Sharing removes
  11 of the 16 builds of the whole block, about 2.5 minutes of process time in
  ``make test``, and 11 Verilator builds of the whole block in ``make
  coverage``.
- Runs of the whole block took 157 s (``top_tx_dac.1``, 149,044 cycles),
  470 s (``top_review_top_mode.1``), 639 s (``top_review_sco.1``, 492,916
  cycles), 625 s (``top_channel_impairments.1``, 586,633 cycles) and 318 s at
  a load of 8 and 715 s at a load of 20 (``top_loopback_clean.1``, 584,820
  cycles), 605 s (``top_loopback_reset.1``, 568,420 cycles) and 324 s
  (``top_channel_impulses.1``, 705,833 cycles). ``top_reset.1`` took 1 s. The 45 runs of the whole block are most
  of ``make test``, and the runs of about 500,000 cycles now start first.
- The four tasks of ``tx_rows`` took 275 to 705 s and those of ``rx_rows``
  220 to 660 s of wall time, two at a time. The longest task of each job is the
  rate 1/2 check, which bounds ``make formal``.

The CI set (above) replaced the first ``NAME_CI_COUNT`` runs after that run.
It keeps 32 of the 100 whole-block runs, where ``make test`` took 69 before
it, and ``make test`` now runs 411 runs in all.
We did not run ``.ci/run`` on it, so its time is an estimate, made as
follows.

- The 29 loopback runs of the CI set simulate 16.8 million cycles together,
  as their result lines print them in ``make coverage`` (table below), and
  the three ``top_reset`` runs take a second each. The
  40 runs that left CI hold about 19 million cycles, from the cycles this
  chapter gives for them or for other runs of their test, and the three that
  came in (``top_loopback_reset`` 2, ``top_review_sco`` 2 and
  ``top_access_contention`` 2) about 1.9 million.
- In the CI run at ``c533a4d`` the simulator ran ``top_tonemap.1`` (890,442
  cycles) in 527 s and ``top_modes_corners.1`` (890,344) in 494 s, about
  1,700 to 1,800 cycles a second with every core busy. At 1,750 cycles a
  second the net 17.3 million cycles that left CI took about 9,900 s of core
  time, some 20 minutes of the eight cores, and the CI set needs about
  9,600 s.
- The 379 runs of ``make test`` that are not on the whole block, with their
  builds, took 977 s with ``TEST_JOBS=2`` at nice 10 on the shared machine
  (``make test`` with ``TEST_ORDER`` set to those tests, on the RTL of commit
  ``52feb81``): 374 passed, and the 5 that failed are listed. The longest
  was ``cae_backoff.1`` (37 s), so they fill the cores around the long runs
  and take about 2,000 s of core time.
- In that run ``make coverage-ci`` ended last, after 2,540 s at nice 10,
  because the test runs held the cores, and the mutants waited for it.
  Alone from an empty build folder it took 16.9 minutes on two slots
  (Coverage, above). The mutants now start while it finishes.

From these we expect ``make test`` to end 15 to 20 minutes into ``make
ci``, bounded by its share of the cores and not by its longest run
(``top_tonemap.1``, about 9 minutes under that load), ``make coverage-ci``
a few minutes later, and ``make ci`` after 25 to 30 minutes with the
mutants. That meets the half-hour target only narrowly, and a run of
``.ci/run`` decides it. If it does not, the next runs to move into the
regression are ``top_review_commits`` 2, ``top_loopback_reset`` 1 and
``top_access_mains`` 1, whose features other runs of the set hold in part.
On two cores, the core time of the run at ``c533a4d`` (at most 8 x 2,918 s)
less the 9,900 s that left CI, with the simulator at the 2,200 cycles a
second of a run alone, gives about 90 to 110 minutes, inside the 120-minute
limit but not by much.

We timed one run of the set in the simulator: ``make run-top_loopback_reset.1``
took 683 s at nice 10 on the shared machine at a load average near 20 (834
cycles a second), against 130 s for the same run in the coverage build at a
lower load. The coverage build's times below are therefore only a ranking.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Run (CI set)
     - Cycles
     - Coverage build (s)
     - Simulator at 1,750 a second (s)
   * - ``top_loopback_reset.2``
     - 980,062
     - 246
     - 560
   * - ``top_review_mask_detect.1``
     - 899,166
     - 245
     - 514
   * - ``top_tonemap.1``
     - 890,442
     - 374
     - 509
   * - ``top_modes_corners.1``
     - 890,367
     - 311
     - 509
   * - ``top_errors_commit_in_flight.1``
     - 841,054
     - 184
     - 481
   * - ``top_errors_refused.1``
     - 762,554
     - 131
     - 436
   * - ``top_errors_impulse_records.1``
     - 702,302
     - 282
     - 401
   * - ``top_modes.11``
     - 680,035
     - 243
     - 389
   * - ``top_access_regions.1``
     - 608,671
     - 148
     - 348
   * - ``top_review_underrun.1``
     - 605,281
     - 175
     - 346
   * - ``top_modes.13``
     - 603,682
     - 195
     - 345
   * - ``top_access_mains.1``
     - 603,585
     - 183
     - 345
   * - ``top_modes.2``
     - 602,471
     - 229
     - 344
   * - ``top_channel_impairments.1``
     - 586,910
     - 101
     - 335
   * - ``top_loopback_awgn.1``
     - 585,309
     - 108
     - 334
   * - ``top_loopback_reset.1``
     - 569,422
     - 130
     - 325
   * - ``top_sync_tones.3``
     - 565,822
     - 96
     - 323
   * - ``top_errors_lost_round.1``
     - 537,530
     - 124
     - 307
   * - ``top_review_commits.2``
     - 527,708
     - 202
     - 302
   * - ``top_access_prs_sack.1``
     - 512,033
     - 94
     - 293
   * - ``top_access_contention.2``
     - 502,919
     - 123
     - 287
   * - ``top_review_commits.1``
     - 488,286
     - 168
     - 279
   * - ``top_review_sco.2``
     - 456,286
     - 130
     - 261
   * - ``top_random_init.1``
     - 371,805
     - 112
     - 212
   * - ``top_review_top_mode.1``
     - 363,357
     - 85
     - 208
   * - ``top_access_prs_mask.2``
     - 348,009
     - 100
     - 199
   * - ``top_errors_rejected.1``
     - 305,900
     - 97
     - 175
   * - ``top_sync_burst.1``
     - 251,965
     - 89
     - 144
   * - ``top_modes_corners.2``
     - 204,248
     - 67
     - 117

Regression time
~~~~~~~~~~~~~~~

``make regress`` runs 2,062 runs. We estimate its time from the cycles of each
group, at 1,750 cycles a second on eight busy cores (the speed of the CI run
at ``c533a4d``, above) and at 2,200 on two (a run alone, Simulation speed,
below). Nothing of it was run for this estimate.

.. list-table::
   :header-rows: 1
   :widths: 40 10 14 18 18

   * - Group
     - Runs
     - Million cycles
     - Core-hours at 1,750 a second
     - Core-hours at 2,200 a second
   * - ``top_modes_full``, map with one loaded carrier
     - 144
     - 1,144
     - 182
     - 144
   * - ``top_modes_full``, other maps and ROBO
     - 1,368
     - 319
     - 51
     - 40
   * - ``top_modes_sample``
     - 48
     - 13
     - 2.0
     - 1.6
   * - ``top_modes_single``
     - 5
     - 14
     - 2.3
     - 1.8
   * - ``top_modes_csma``
     - 2
     - 3.3
     - 0.5
     - 0.4
   * - ``top_mode_channels_all``
     - 18
     - 7.2
     - 1.1
     - 0.9
   * - ``top_tonemap_long``
     - 1
     - 1.0
     - 0.2
     - 0.1
   * - Whole-block runs of ``make test FULL=1`` with the longer access lists
     - 106
     - 51
     - 8.1
     - 6.5
   * - ``rx_sync_long``, the unit and model runs, builds
     - 370
     - 
     - 3.3
     - 3.3
   * - Total
     - 2,062
     - 1,553
     - 250
     - 199

The cycles of ``top_modes_full`` and ``top_modes_sample`` are the plan's own
air time (``planned_samples`` in ``dv/top/mode_plan.h``) plus 150,000 cycles
a run for the set-up, map writes and records, which is what the sample's
measured runs (171,911 to 603,758 cycles) show against their planned air
time (59,488 to 399,024). ``top_modes_single`` takes the measured cycles of
runs 1 to 3 and the planned air time of runs 4 and 5 plus 100,000, and
``top_modes_csma`` and ``top_tonemap_long`` their measured cycles. A run of
``top_mode_channels_all`` is taken as 400,000 cycles, the 363,357 of the
32-PB top-mode frame of ``top_review_top_mode`` 1. The whole-block runs of
``make test FULL=1`` take the measured cycles of the CI set, and for the
other runs the cycles this chapter gives, or those of another run of the
same test. The last row takes ``rx_sync_long`` as two runs of 76 million
cycles at the 19,000 cycles a second that ``rx_sync_frames`` ran in the
coverage build (about 2.2 hours together), the 334 unit runs at the 1,161 s
they took in ``make coverage``, ``selftest_modes_full`` at 1,512 frames from
the 2 s that ``make run-selftest_modes.1`` took for 48 (about 2 minutes),
and about 45 builds at a minute each.

On eight cores the regression takes about 31 hours, bounded by its
core time. Its longest run, the ``top_modes_full`` run with 24,491,888 cycles
on air, takes 3.9 hours at 1,750 cycles a second, and six runs of the map with
one loaded carrier pass the 14,400 s wall-clock limit that
``dv/unit/top_modes/test.mk`` gives ``top_modes_full`` at that speed, so on a
loaded machine they time out and fail. On two cores it takes about
100 hours (about four days). Three quarters of the time is the 144 runs
of ``top_modes_full`` on the map with one loaded carrier.

Simulation speed
~~~~~~~~~~~~~~~~

A whole-block run simulates about 2,100 to 2,400 cycles a second. We timed
three runs, at most two at a time, on the shared machine at load averages of
4 to 19, with the binaries that ``make test`` builds:

=================================  =======  ========  ===========  ===============
Run                                Cycles   Wall (s)  Process (s)  Cycles a second
=================================  =======  ========  ===========  ===============
``make run-top_loopback_clean.1``  585,309  240       216          2,440
``make run-top_modes.1``           637,866  292       263          2,180
``make run-top_tonemap.1``         890,442  419       350          2,130
=================================  =======  ========  ===========  ===============

Nearly all of that time is the simulator's own evaluation of the design. A
copy of the loopback harness with timers around each call (kept out of the
repository) put 98.3 % of ``top_loopback_clean.1`` in the evaluation at the
rising edge, 1.3 % at the falling edge, and under 0.5 % in the harness, the
channel and AFE models and the checks. The boundary taps took under 0.01 %,
although they are called from inside the rising-edge evaluation. By
``perf``, about 70 % of the process time goes to the simulator's run-time
library and 30 % to the code it compiles from the RTL, and the channel
model's resampler takes about 0.1 %.

The cost is spread over the whole block and does not follow activity. One
idle ``nks_top`` with the receiver searching takes about 135 µs a cycle, so
the two idle stations account for most of a loopback cycle, and with the
clock of any one unit tied low an idle block got faster by no more than
about a fifth. We tried ``-O3``, ``--x-assign fast`` and builds without
``--assert``, and the cross-correlation's sample ring written as one packed
vector. None changed the time of a run by more than the spread between
repeated runs on the shared machine (about 10 %), so the builds keep their
options and the RTL is unchanged.
