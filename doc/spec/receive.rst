Receive synchronization and channel estimation
==============================================

The receive synchronizer (``nks_rx_sync``) writes every ADC sample into a
circular sample buffer and works on the buffer from there. It sets the
receive gain, detects the preamble, finds the frame timing from the
SYNCP/SYNCM sign change, averages the clean SYNCP periods into one block for
the channel estimator, estimates the sample-clock offset, and then cuts every
FC and payload symbol out of the buffer into the shared FFT with the window's
slip in the symbol token. It also reports priority-resolution signals, carrier
sense and the end of each frame. The channel estimator (``nks_chest``) takes
the FFT output from there.

This chapter defines every decision of the synchronizer in integers, so a
bit-true model can follow it sample for sample. Every sample index below is
the index ``n`` of an ADC sample counted from reset, and ``x[n]`` is the signed
12-bit ADC code taken on that ``afe_tick``.

Constants
---------

============================ =========== =============================================
Name                         Value       Use
============================ =========== =============================================
``BUFFER_DEPTH``             8,192       samples held in the sample buffer
``AGC_BLOCK``                128         samples in one gain measurement
``AGC_SETTLE``               16          samples skipped after a gain change
``AGC_TARGET``               50          ``L`` of the target block power ``2^25``
``AGC_HOLD``                 512         samples without a gain change before detection
``DETECT_FLOOR``             65,536      least ``E2`` at which detection may fire
``PROBE_PASS``               107         agreeing carriers for the reference-phase probe
``BOUNDARY_LIMIT``           4,096       samples after detection to find the boundary
``TIMING_OFFSET``            4,238       sign change to frame start, 16 samples early
``IMPULSE_WINDOW``           16          samples in the short power window
``IMPULSE_THRESHOLD``        ``2^25``    short-window power that marks an impulse
``IMPULSE_BLOCK``            64          samples per erasure flag
``INFO_LIMIT``               10,240      samples after the FC window for frame info
============================ =========== =============================================

Sample buffer
-------------

Sample ``x[n]`` is written at address ``n mod 8192`` together with one blank
bit (see `Impulse detection`_). The buffer is never stalled and never skips a
sample. Every read of sample ``s`` happens while ``n - 8192 < s < n``, where
``n`` is the next sample to be written, and the unit asserts this on every read.

The buffer is two single-port banks of 4,096 words of 13 bits, one for even and
one for odd sample indices. The write of ``x[n]`` takes the cycle after its
``afe_tick``. The three correlator reads of one sample (``x[n-512]``,
``x[n-1024]`` and ``x[n-1536]``) all fall in the bank of ``x[n]`` and take the
three following cycles. Block reads (preamble, FC and payload windows) take any
cycle in which their bank is free, so a window is read at close to one sample a
cycle. ``afe_tick`` must come exactly every fourth cycle.

The FC and payload symbols are read from the buffer into the FFT, so the FC
path (FFT, demap, decode, parse and reference re-encode) can use the buffer's
slack. It must deliver the frame-info token within ``INFO_LIMIT`` samples of
the end of the FC window, see `Frame information`_.

AGC
---

``afe_gain`` is 32 after reset. It changes only in search (see `States`_) and
holds its value in every other state.

In search the gain is measured over blocks of ``AGC_BLOCK`` consecutive
samples. The first block starts with the first sample of search. For a block
with power ``P = sum of x[n]^2`` the level is

``L(P) = 2 * b + ((P >> (b - 1)) & 1)`` with ``b = floor(log2 P)``, and ``L(P) = 0`` for ``P < 2``.

``L`` counts in steps of about 1.5 dB. With ``d = AGC_TARGET - L(P)``:

- if ``-1 <= d <= 1`` the gain is kept and the next block starts with the next
  sample,
- otherwise the gain becomes ``min(63, max(0, gain + ((3 * d) >> 1)))`` (an
  arithmetic shift, so it rounds down) in the cycle after the block's last
  sample is written, and the next block starts ``AGC_SETTLE`` samples after
  that sample.

The target power ``2^25`` over 128 samples is an RMS of 512 codes, 12 dB below
full scale, which is the receive level of the FFT chapter. A gain change that
makes no difference after clamping still counts as a change.

When search ends (at detection), the gain is frozen. It stays frozen through
the frame and search starts again from the frozen value.

Correlator
----------

The correlator runs in search and until the boundary is found. It works on the
blanked samples ``y[k]``: ``y[k] = 0`` when sample ``k`` was written with its
blank bit set or when ``k < n0``, the first sample of the current search, and
``y[k] = x[k]`` otherwise. For every sample ``n >= n0`` it updates three running
sums, all exact:

====== ================================================ ===========================
Sum    Definition                                       Update at sample ``n``
====== ================================================ ===========================
``C``  ``sum k = n-511 .. n of y[k] y[k-512]``          ``+ y[n] y[n-512] - y[n-512] y[n-1024]``
``C2`` ``sum k = n-1023 .. n of y[k] y[k-512]``         ``+ y[n] y[n-512] - y[n-1024] y[n-1536]``
``E2`` ``sum k = n-1023 .. n of y[k]^2``                ``+ y[n]^2 - y[n-1024]^2``
====== ================================================ ===========================

All three are zero at ``n0 - 1``. ``C`` covers one SYNCP period, and ``C2`` and
``E2`` combine two successive periods. Each fits in 36 bits signed, the width
the unit keeps.

Detection and the reference-phase probe
---------------------------------------

Detection fires at the first sample ``n`` of search at which all of these hold:

- ``2 * C2[n] >= E2[n]`` (a normalized correlation of one half or more),
- ``E2[n] >= DETECT_FLOOR``,
- the gain has not changed in the last ``AGC_HOLD`` samples: the last change
  (if any in this search) came after a block that ended at sample
  ``n - AGC_HOLD`` or earlier,
- ``n >= n0 + 1535``.

We call this sample ``nd``. Search ends there, the gain is frozen, and
``fc_gi`` is captured for the frame. Let ``ng`` be the last sample of the block
after which the gain last changed in this search, or ``n0 - AGC_SETTLE`` if it
did not change.

A steady tone at a multiple of 195.3125 kHz passes this test, so the unit then
checks the reference phases of the SYNCP carriers before it reports anything.
It copies ``x[nd-511] .. x[nd]`` (the raw samples) and sends them to the FFT as
one probe block of eight repetitions, sample ``t`` being ``x[nd - 511 + (t mod
512)]`` in bits 15:4 of the real rail, with ``E_in = -4`` and token kind
``SYM_PRS``. Every other consumer of the FFT ignores blocks of kind
``SYM_PRS``.

From the probe block's output the unit takes the bins ``k = 8m`` for ``m`` = 10
to 153 (the SYNCP carriers). For each it forms the octant ``o`` of the bin
value ``(a, b)`` = (``out_re``, ``out_im``):

#. ``base = 0``. If ``b < 0``, then ``(a, b) = (-a, -b)`` and ``base = 4``.
#. If ``a <= 0``, then ``(a, b) = (b, -a)`` and ``base = base + 2``.
#. ``o = base + 1`` if ``b >= a``, else ``o = base``.

The negations are exact (17 bits). The reference-corrected octant is
``z[m] = (o - phi[8m]) mod 8`` with ``phi`` from the modulation chapter, and

- ``d1[m] = (z[m] - z[m-1]) mod 8`` for ``m`` = 11 to 153,
- ``d2[m] = (d1[m] - d1[m-1]) mod 8`` for ``m`` = 12 to 153.

Carrier ``m`` agrees when ``d2[m]`` is 7, 0 or 1. The second difference
removes any linear phase, so the probe needs no timing. The probe passes when
at least ``PROBE_PASS`` of the 142 carriers agree. Noise or a tone gives about
53 agreeing carriers with a standard deviation of about 6, and a SYNCP gives
nearly all 142. The DR-14 rule of at least a quarter of the preamble carriers
is thus met with a large margin.

If the probe fails, the unit returns to search. If it passes and ``nd`` fell
inside a PRS slot, the unit reports a PRS (see `Priority-resolution
signals`_). Otherwise the unit raises carrier sense.

Boundary and frame timing
-------------------------

From ``nd + 1`` on the unit looks for the sign change of ``C``. A candidate is a
sample ``nc`` with ``C[nc-1] >= 0`` and ``C[nc] < 0``. It is confirmed when
``C[nc+128] < 0`` and ``C[nc+256] < 0``. A candidate that is not confirmed is
dropped and the search goes on from ``nc + 257``. If no candidate is confirmed
with ``nc <= nd + BOUNDARY_LIMIT``, the unit returns to search once the probe
result is known. A steady tone never changes sign, so it ends here if the probe
did not stop it.

A failure (a failed probe, no boundary, no ``M``) returns the unit to search
at the first sample at which the failure is established and the probe result
is known.

An impulse on the boundary is kept out of the correlation by the blank bits.
Samples written after the gain froze carry the impulse detector's decision as
their blank bit, and their ``y`` is zero.

The frame start is ``F = nc - TIMING_OFFSET``. In a clean channel the sign
change of ``C`` falls 4,222 samples after the first sample of the PPDU (the
crossfade of the two preamble segments, see the symbol chapter), so ``F`` lies 16
samples early. Those 16 samples take the window into the clean part of the
guard interval and absorb the delay spread of the channel.

A frame needs both the passed probe and the confirmed boundary. The unit gives
each frame a frame ID, counting from 0 after reset and by one per frame (8
bits, wrapping), and keeps it for every block of the frame.

Preamble block
--------------

The preamble block averages ``M`` SYNCP periods that end at ``F + 3583``, all
taken at the final gain:

- ``M = 4`` if ``ng + AGC_SETTLE <= F + 1536``,
- ``M = 2`` if not and ``ng + AGC_SETTLE <= F + 2560``,
- ``M = 1`` if not and ``ng + AGC_SETTLE <= F + 3072``,
- otherwise the frame is dropped and the unit returns to search.

With ``S = F + 3584 - 512 M`` the average is

``A[i] = sum for p = 0 .. M-1 of x[S + 512 p + i]`` for ``i`` = 0 to 511,

which stands for frame sample ``F + i`` modulo 512. The block goes to the FFT
aligned with the FC window, so that the estimator sees both through the same
frame timing. FFT input sample ``t`` (0 to 4,095) is

``A[(t + fc_gi + 264) mod 512] * 2^(4 - log2 M)`` on the real rail,

with the imaginary rail zero and ``E_in = -4``. The FC window starts at
``F + 4872 + fc_gi``, and ``4872 mod 512 = 264``. The sum never exceeds 16 bits
(4 x -2,048 x 4 is -32,768). The token has kind ``SYM_PREAMBLE``, ``sym_idx``
0, ``gi = fc_gi``, ``sample_offset`` 0 and ``erased`` 0. Because the SYNCP has
period 512, the FFT output holds the channel on every eighth carrier.

Sample-clock offset
-------------------

The offset is estimated over the same periods, from the slope that a clock
offset gives between successive periods. With ``x(i, p) = x[S + 512 p + i]`` and
``g(i, p) = x(i+1, p) - x(i-1, p)``,

``Num = sum for i = 1 .. 510, p = 1 .. M-1 of (x(i, p) - x(i, p-1)) * g(i, p-1)``

``Den = sum for i = 1 .. 510, p = 1 .. M-1 of g(i, p-1)^2``

and the estimate in units of ``2^-24`` samples per sample is

``q = -sign(Num) * min(32767, floor(2^16 * |Num| / Den))``,

or 0 when ``M = 1`` or ``Den = 0``. A positive ``q`` means that the receiver
takes more samples per transmitted period than nominal, so later symbols lie
later in the stream. ``q`` is signed 16 bits, and 40 ppm is about 671. The
division is done by a sequential divider (16 quotient bits, one a cycle).
``q`` is given to the channel estimator on ``sco_q`` with the preamble
block, as the start of its phase-ramp tracking.

FFT windows
-----------

The FC symbol's window nominally starts at ``W_fc = F + 5120 + fc_gi - 248``,
where the symbol chapter puts the receiver's window, and payload symbol ``i``
at

``W_i = F + 5120 + 4096 + fc_gi + i * (4096 + gi) + gi - 248``.

The predicted drift of a window is ``D = q * (W - F)``, formed exactly by
accumulation (``D_fc = q * (4872 + fc_gi)``, ``D_0 = D_fc + q * (4096 + gi)``,
``D_(i+1) = D_i + q * (4096 + gi)``). The window's slip is

``sample_offset = sat8((D + 2^23) >> 24)``,

a signed 8-bit value, so the window moves by one sample each time the drift
passes half a sample. The window actually read is the 4,096 samples from
``W + sample_offset``, and the token carries ``sample_offset``. The channel
estimator removes the fractional drift, and subtracts the integer slip from
its ramp.

A window is read once its last sample is written and the 64-sample erasure
block that holds it is complete, see `Impulse detection`_. Its samples go to
the FFT in order, ``x`` in bits 15:4 of the real rail, imaginary rail zero,
``E_in = -4``. The unit raises ``fft_drain`` for one cycle after every block's
last sample.

Symbol tokens:

================= ========================= =====================================
Field             FC symbol                 Payload symbol ``i``
================= ========================= =====================================
``frame_id``      the frame's ID            the frame's ID
``kind``          ``SYM_FC``                ``SYM_SOUND`` in a sound frame, else
                                            ``SYM_PAYLOAD``
``sym_idx``       0                         ``i``
``map_slot``      0                         from frame info
``robo``          ``ROBO_OFF``              from frame info
``band``          ``BAND_30M``              from frame info
``gi``            ``fc_gi``                 ``gi`` from frame info
``last``          0                         ``i = sym_count - 1``
``erased``        impulse in the window     impulse in the window
``sample_offset`` the FC's slip             the symbol's slip
================= ========================= =====================================

Frame information
-----------------

After the FC block the unit waits for a frame-info token (``frame_valid``)
whose ``frame_id`` is the frame's own. Tokens of other frames are ignored.

- ``fc_fail`` = 1: the unit returns to search at once.
- ``sym_count`` = 0: the frame ends (a SACK).
- Otherwise the unit reads ``sym_count`` payload windows with the token's
  ``gi``, ``map_slot``, ``robo``, ``band`` and ``frame_type``.

A token that has not arrived by sample ``W_fc + INFO_LIMIT`` ends the frame
without payload, and the unit returns to search at that sample. The first
payload window then still lies inside the buffer for any ``gi``.

Impulse detection
-----------------

The short-window power is ``s[n] = sum k = n-15 .. n of x[k]^2`` on the raw
samples, and sample ``n`` is marked as an impulse when ``s[n] >= 2^25``, 9 dB
above the AGC target over 16 samples. The blank bit written with ``x[n]`` is
the mark, but only while the gain is frozen, so the AGC and detection always
see every sample.

The marks are also ORed into one flag per 64-sample block ``n div 64``. A
window from ``W`` is erased when any block from ``W div 64`` to
``(W + 4095) div 64`` holds a mark, which is why the window waits for its last
block to complete. An erased symbol's token has ``erased`` = 1 and the
demapper gives its carriers zero LLRs.

Priority-resolution signals
---------------------------

The channel-access engine holds ``prs_slot`` high during every priority slot
in which it listens. A detection whose ``nd`` falls in a cycle with
``prs_slot`` high (sampled with the ``afe_tick`` of sample ``nd``) is taken as
a PRS. If its probe passes, the unit strobes
``prs_detect`` for one cycle. Either way it returns to search as soon as the
probe result is known, and raises no carrier sense. A PRS ends 776 samples
before its slot, and the probe result comes about 2,200 samples after ``nd``,
so a PRS detected at ``nd`` near 1,100 is reported before the slot ends.

Carrier sense and end of frame
------------------------------

``cs_busy`` is high from the cycle after a passed probe outside a PRS slot
until the unit returns to search. The frame's last sample is

``F + 5120 + (4096 + fc_gi) + sym_count * (4096 + gi) + 247 + sample_offset``

with the slip of the last payload symbol (of the FC symbol when ``sym_count``
is 0). When that sample is written, the unit strobes ``frame_end`` with the
frame's ID and returns to search with the next sample.

States
------

============ ===============================================================
State        What the unit does
============ ===============================================================
search       AGC and correlator run, until detection
detected     probe and boundary search run, gain frozen
frame        preamble block, FC window, frame-info wait, payload windows
============ ===============================================================

The unit returns to search when the probe fails, the boundary is not found,
``M`` cannot be chosen, ``fc_fail`` arrives, the frame-info token is late, or
the frame ends. A return to search sets ``n0`` to the next sample, so nothing
before it reaches the correlator. A block that is partly in the FFT when the
unit returns to search is completed first.

FFT port
--------

The FFT is shared with the transmitter. The unit raises ``fft_req`` while it
has a block to send or a block in progress, and drives ``fft_valid`` only while
``fft_gnt`` is high. The top level grants the FFT to the receiver only when the
FFT is idle or already running receive blocks. Once granted, the grant is held
until ``fft_req`` falls, which the unit does in the cycle after the drain
pulse of its last block. Blocks follow the FFT chapter's stream rules.

The unit reads the FFT output for blocks of kind ``SYM_PRS`` only (the probe).

Ports
-----

``nks_rx_sync`` has the parameter ``CFG`` and the type parameters
``frame_tok_t``, ``sym_tok_t`` and ``fft_tok_t``, with the defaults of
``nks_pkg``.

================= ====== ===================== ===========================================
Port              Dir    Type                  Use
================= ====== ===================== ===========================================
``clk``           in     logic                 400 MHz clock
``rst_n``         in     logic                 asynchronous reset, active low
``afe_tick``      in     logic                 sample strobe, every fourth cycle
``adc_data``      in     signed [11:0]         ADC sample, valid with ``afe_tick``
``afe_gain``      out    logic [5:0]           receive gain, 1 dB a step
``fc_gi``         in     logic [12:0]          ``ROBO_GI``, guard interval of the FC symbol
``frame_valid``   in     logic                 frame-info token (pulse)
``frame_tok``     in     ``frame_tok_t``       frame information
``fft_req``       out    logic                 the unit wants the FFT
``fft_gnt``       in     logic                 the FFT is the receiver's
``fft_valid``     out    logic                 FFT input sample offered
``fft_ready``     in     logic                 the FFT's ``in_ready``
``fft_re``        out    signed [15:0]         real rail
``fft_im``        out    signed [15:0]         imaginary rail, always 0
``fft_last``      out    logic                 sample 4,095 of a block
``fft_tok``       out    ``fft_tok_t``         block token, ``inverse`` = 0
``fft_drain``     out    logic                 one-cycle pulse after a block
``fft_out_valid`` in     logic                 FFT output sample
``fft_out_re``    in     signed [15:0]         output real rail
``fft_out_im``    in     signed [15:0]         output imaginary rail
``fft_out_bin``   in     logic [11:0]          output bin
``fft_out_last``  in     logic                 last output of a block
``fft_out_tok``   in     ``fft_tok_t``         output token
``sco_valid``     out    logic                 ``sco_q`` is new (pulse, with the frame ID)
``sco_q``         out    signed [15:0]         clock-offset estimate
``sco_frame_id``  out    logic [7:0]           frame of the estimate
``prs_slot``      in     logic                 a priority slot in which the station listens
``prs_detect``    out    logic                 a PRS was detected (pulse)
``cs_busy``       out    logic                 physical carrier sense
``frame_end``     out    logic                 the frame's last sample (pulse)
``frame_end_id``  out    logic [7:0]           its frame ID
================= ====== ===================== ===========================================

Reset
-----

``rst_n`` clears the sample counter, the state (search with ``n0 = 0``), the
four correlator sums, the AGC (``afe_gain`` = 32, a new block from sample 0),
the impulse window and flags, the frame ID counter, the probe and the FFT
port. While ``rst_n`` is low, ``fft_req``, ``fft_valid``, ``fft_drain``,
``sco_valid``, ``prs_detect``, ``cs_busy`` and ``frame_end`` are low. The
sample buffer and the average memory are not cleared, which is safe because
nothing before ``n0`` is read. A frame being received is lost, and a block
that was inside the FFT is lost with the FFT's own reset. The first
``afe_tick`` after reset writes sample 0.

Assertions
----------

The unit asserts that no buffer read reaches a sample that is not yet written
or already overwritten, that ``afe_tick`` comes every fourth cycle, that
``fft_valid`` is only raised with ``fft_gnt`` and is held with its data until
taken, that the token is constant over a block, and that ``fft_last`` comes with
the 4,096th sample.

Channel estimate
----------------

The averaged SYNCP periods give the channel on every eighth carrier, which is
interpolated in between. In the 50 MHz band the carriers above the SYNCP
carriers are estimated from the FC alone. When the FC decodes, its block is
re-encoded by the transmit bit path and the estimate is refined on every used
carrier with H = Y conj(X). Equalizer coefficients 1/H come from a
table-seeded Newton-Raphson reciprocal, once per estimate. The per-carrier SNR
weight for the demapper comes from the preamble repetitions and the FC
residual, and from the PN symbols of sound frames.
