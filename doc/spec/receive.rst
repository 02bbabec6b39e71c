Receive synchronization
=======================

The receive synchronizer (``nks_rx_sync``) writes every ADC sample into a
circular sample buffer and works on the buffer from there. It sets the
receive gain, detects the preamble, finds the frame timing from the
SYNCP/SYNCM sign change, averages the clean SYNCP periods into one block for
the channel estimator, estimates the sample-clock offset, and then cuts every
FC and payload symbol out of the buffer into the shared FFT with the window's
slip in the symbol token. It also reports priority-resolution signals, carrier
sense and the end of each frame.

This chapter defines every decision of the synchronizer in integers, so that a
bit-true model can follow it sample for sample. Every sample index below is
the index ``n`` of an ADC sample counted from reset, and ``x[n]`` is the signed
12-bit ADC code taken on that ``afe_tick``. The first ``afe_tick`` after reset
delivers sample 0.

Constants
---------

============================ =========== =============================================
Name                         Value       Use
============================ =========== =============================================
``BUFFER_DEPTH``             8,192       samples held in the sample buffer
``AGC_BLOCK``                512         samples in one gain measurement
``AGC_SETTLE``               16          samples skipped after a gain change
``AGC_TARGET``               50          ``L`` of the target block power ``2^25``
``AGC_HOLD``                 528         samples from a gain change to detection
``DETECT_FLOOR``             65,536      least ``E2`` at which detection may fire
``PROBE_PASS``               107         agreeing carriers for the reference-phase probe
``BOUNDARY_LIMIT``           4,096       samples after detection to find the boundary
``QUIET_LEVEL``              96          ``|S|`` below which the burst may have ended
``QUIET_LIMIT``              384         samples of small ``|S|`` that end a burst
``TIMING_OFFSET``            4,252       sign change to frame start, 32 samples early
``IMPULSE_THRESHOLD``        ``2^23``    16-sample power that marks an impulse
``IMPULSE_BLOCK``            64          samples per erasure flag
``INFO_LIMIT``               10,240      samples after the FC window for frame info
``TAIL_HOLD``                2,048       samples from a frame's end to the next search
============================ =========== =============================================

Sample buffer
-------------

Sample ``x[n]`` is written at address ``n mod 8192`` together with one blank
bit (see `Impulse detection`_). The buffer is never stalled and never skips a
sample. Every read of sample ``s`` happens while ``n - 8192 < s < n``, where
``n`` is the next sample to be written, and the unit asserts this for every
window it reads.

The buffer is two single-port banks of 4,096 words of 13 bits, one for even
and one for odd sample indices. The write of ``x[n]`` takes the second cycle
after its ``afe_tick``. The three correlator reads of one sample
(``x[n-512]``, ``x[n-1024]`` and ``x[n-1536]``) fall in the bank of ``x[n]``
and take the three following cycles. A window is read in pairs, an even
sample and the next one in the same cycle, one from each bank. A pair whose
odd bank is busy is read as a single sample. Outside search this gives one
sample a cycle into the FFT. ``afe_tick`` must come exactly every fourth
cycle.

The FC and payload symbols are read from the buffer into the FFT, so the FC
path (FFT, demap, decode, parse and reference re-encode) can use the buffer's
slack. It must deliver the frame-info token within ``INFO_LIMIT`` samples of
the start of the FC window, see `Frame information`_.

AGC
---

``afe_gain`` is 32 after reset. The AGC runs in search, and after detection
until it has settled (see below). It measures blocks of ``AGC_BLOCK``
consecutive samples, one SYNCP period, so that a periodic preamble reads the
same power whatever its phase and channel. The first block of a search starts
with its first sample ``n0``. Samples taken while ``prs_slot`` is high are not
measured, and a block simply goes on after them. For a block with power
``P = sum of x[n]^2`` the level is

``L(P) = 2 * b + ((P >> (b - 1)) & 1)`` with ``b = floor(log2 P)``, and ``L(P) = 0`` for ``P < 2``.

``L`` counts in steps of about 1.5 dB. With ``d = AGC_TARGET - L(P)`` and the
block's last sample ``l``:

- if ``-1 <= d <= 1`` the gain is kept and the next block starts with sample
  ``l + 1``,
- otherwise the gain becomes ``min(63, max(0, gain + s))`` with ``s = 3 * d``
  when ``d < -4`` and ``s = (3 * d) >> 1`` (an arithmetic shift) otherwise,
  and the next block starts with sample ``l + 17``. A block far above the
  target is likely clipped and reads low, which is why its step is doubled.

The new gain is on ``afe_gain`` from the ``afe_tick`` of sample ``l + 2``. A
change that makes no difference after clamping still counts as a change.

The target power ``2^25`` over 512 samples is an RMS of 256 codes, 18 dB below
full scale. A block is kept anywhere from ``L`` = 49 to 51, so the gain settles
with the SYNCP between about -19.3 and -15 dBFS. The payload has the SYNCP's
power spectral density, which puts it about 0.4 dB below the SYNCP on the
30 MHz band and 2 dB above it on the 50 MHz band. We chose the target so that
the top mode's payload stays near -15 dBFS, where an OFDM signal with a crest
factor of about 13 dB seldom clips. The figures below come from the AGC part of
``make test-selftest_sync``, which sends a frame of 32 PBs of 520 octets at
4096-QAM, rate 8/9 and GI 556 through the model's synchronizer at 41 input
levels 0.5 dB apart. The ADC error is the code against the unrounded,
unclipped input.

================ ==================== ======================== =======================
Band             Payload RMS          Clipped samples          ADC error below payload
================ ==================== ======================== =======================
1.8 to 30 MHz    -19.4 to -15.8 dBFS  0 of 2,098,052 per seed  57.7 dB or more
1.8 to 50 MHz    -17.1 to -14.0 dBFS  0 of 1,335,124 per seed  60.0 dB or more
================ ==================== ======================== =======================

The ADC error is spread over all 2,048 bins and the payload over its loaded
carriers only, so per carrier it is further below the points than the table
shows, and far below the SNR that 4096-QAM at rate 8/9 needs. The FFT's own
rounding noise does not scale with the input, so at this level it is about
43 to 46 dB below the top mode's bins (FFT chapter).

After detection at ``nd`` the AGC runs on until the first block that ends at
sample ``nd + 2`` or later keeps the gain. The gain is then frozen, and
samples after that block's last sample carry blank bits. It stays frozen
through the frame and search starts again from the frozen value. ``ng``
denotes the last sample of the block after which the gain last changed in
the current search, or ``n0 - 16`` if it did not change.

Correlator
----------

The correlator runs in search and until the boundary is found. It works on the
blanked samples ``y[k]``: ``y[k] = 0`` when sample ``k`` was written with its
blank bit set or when ``k < n0``, and ``y[k] = x[k]`` otherwise. With
``sgn(v)`` = 1, 0 or -1 for positive, zero and negative ``v``, it keeps three
running sums, all zero at ``n0 - 1``:

====== ==================================================== ============================================
Sum    Definition                                           Update at sample ``n``
====== ==================================================== ============================================
``S``  ``sum k = n-511 .. n of sgn(y[k]) sgn(y[k-512])``    ``+ sgn(y[n]) sgn(y[n-512]) - sgn(y[n-512]) sgn(y[n-1024])``
``C2`` ``sum k = n-1023 .. n of y[k] y[k-512]``             ``+ y[n] y[n-512] - y[n-1024] y[n-1536]``
``E2`` ``sum k = n-1023 .. n of y[k]^2``                    ``+ y[n]^2 - y[n-1024]^2``
``C1`` ``sum k = n-511 .. n of y[k] y[k-512]``              ``+ y[n] y[n-512] - y[n-512] y[n-1024]``
``E1`` ``sum k = n-511 .. n of y[k]^2``                     ``+ y[n]^2 - y[n-512]^2``
====== ==================================================== ============================================

``C2`` and ``E2`` combine two successive SYNCP periods, and ``C1`` and ``E1``
cover one period. Each fits in 36 bits signed. ``S`` covers one period in 11
bits.

Detection and the reference-phase probe
---------------------------------------

Detection fires at the first sample ``n`` of search at which all of these hold:

- ``2 * C2[n] >= E2[n]``, a normalized correlation of one half or more,
- ``E2[n] >= DETECT_FLOOR``,
- ``ng <= n - AGC_HOLD``, so the last 512 samples were taken at one gain,
- ``n >= n0 + 1535``.

We call this sample ``nd``. Search ends there, ``fc_gi`` is captured for the
frame, and ``prs_slot`` as it was at the ``afe_tick`` of ``nd`` decides
whether the detection is a PRS.

A steady tone at a multiple of 195.3125 kHz passes this test, so the unit then
checks the reference phases of the SYNCP carriers before it reports anything.
During search the average memory holds the last 512 samples, so
``x[nd-511] .. x[nd]`` are at hand at detection. They go to the FFT as one probe
block of eight repetitions, sample ``t`` being ``x[nd - 511 + (t mod 512)]``
in bits 15:4 of the real rail, with ``E_in = -4``. Its token has kind
``SYM_PRS``, the frame ID that the next frame will get, ``gi = fc_gi`` and every
other field 0.
Every other consumer of the FFT ignores blocks of kind ``SYM_PRS``.

From the probe block's output the unit takes the bins ``k = 8m`` for ``m`` = 10
to 153 (the SYNCP carriers). Each bin ``(a, b)`` = (``out_re``, ``out_im``) is
first brought to six bits a rail with its phase kept: with ``v = max(|a|, |b|)``
and ``len(v)`` the number of bits of ``v`` (0 for 0), both rails are shifted
right arithmetically by ``max(0, len(v) - 5)``, giving ``Y[m]``. Then

- ``A[m] = Y[m] conj(Y[m-1])`` for ``m`` = 11 to 153,
- ``B[m] = A[m] conj(A[m-1])`` for ``m`` = 12 to 153,

both exact in integers, and with ``t = (phi[8m] - 2 phi[8m-8] + phi[8m-16])
mod 8`` (``phi`` from the modulation chapter) carrier ``m`` agrees when the real
part of ``B[m] exp(-j t pi / 4)`` is positive. Only its sign matters, so it is
taken from ``Br``, ``Br + Bi``, ``Bi``, ``Bi - Br``, ``-Br``, ``-Br - Bi``,
``-Bi`` or ``Br - Bi`` for ``t`` = 0 to 7. The second difference removes any
linear phase, so the probe needs no timing. The probe passes when at least
``PROBE_PASS`` of the 142 carriers agree. Noise or a tone gives about 71
agreeing carriers with a standard deviation of about 6, and a SYNCP gives
nearly all 142. The rule of at least a quarter of the preamble carriers is
thus met with a large margin. Note that a SYNCP fragment of a few dozen
samples also passes, so the probe relies on the correlation test to see a
whole period.

We first tried the octant of each bin instead of ``Y``. A window that turned
the carriers by exactly two octants a step, with the phases close to an
octant boundary, then failed a clean SYNCP (92 agreeing carriers, found by a
seed sweep of ``rx_sync_frames``, now its run with seed 108).

If the probe fails, the unit returns to search. If it passes and the
detection is a PRS, the unit reports a PRS (see `Priority-resolution
signals`_). Otherwise the unit raises carrier sense.

Boundary and frame timing
-------------------------

From ``nd + 1`` on the unit looks for the sign change of ``S``. A candidate is
a sample ``nc`` with ``S[nc-1] >= 0`` and ``S[nc] < 0``. It is confirmed when
``S[nc+128] < 0``, ``S[nc+256] < 0`` and ``8 C1[k] + E1[k] <= 0`` for at least
one ``k`` from ``nc`` to ``nc + 256``. A candidate that is not confirmed is
dropped and the search goes on from ``nc + 257``. If no candidate is confirmed
with ``nc <= nd + BOUNDARY_LIMIT``, the frame fails. A steady tone never
changes sign, so it ends here if the probe did not stop it.

The condition on ``C1`` asks for a last period that is the one before it
negated, with a normalized correlation of -1/8 or less. Across a SYNCP/SYNCM
boundary it reaches about -1 in a clean channel, and -0.16 was seen under the
tone 5 dB below the SYNCP of ``rx_sync_tone_frames``. In noise alone it has a
standard deviation of about 1/sqrt(512) = 0.044, so a sign change of ``S`` in
the noise after a burst is seldom confirmed.

The frame also fails at the first sample ``n`` at which
``-QUIET_LEVEL < S[k] < QUIET_LEVEL`` has held for every ``k`` from
``n - QUIET_LIMIT + 1`` to ``n``, all of them after ``nd``, unless a boundary was
confirmed before. This ends a burst that stops without a SYNCM, above all a
PRS heard outside a listening slot. Its five periods are followed by silence
or noise, and ``S`` then falls to about zero 512 samples after the burst, where
noise alone gives a standard deviation of about 23. A real boundary takes
``S`` through the band in about 290 samples at the detection limit, where
``S`` is about 170 before the boundary and -170 after it. Under the tone 5 dB
below the SYNCP of ``rx_sync_tone_frames``, ``S`` stays inside the band after
the boundary, but the boundary was confirmed about 330 samples after ``S``
entered the band, and the rule no longer applies once a boundary is confirmed.

Without this rule the unit would stay in the detected state until
``nd + BOUNDARY_LIMIT``, some 5,700 samples after the start of a PRS that was
detected late. A PPDU that follows the priority slots with a zero back-off
starts 3,584 samples after the PRS, so its preamble would be mostly gone when
search starts again. With the rule, search starts again when the probe result
is known, at most about 1,300 samples into that preamble, which still leaves
time for detection, the boundary and four averaged periods.

We use the signs rather than ``C2``'s products because the zero crossing of a
product correlation falls where half of the window's energy has changed sign,
and the SYNCP's energy is not spread evenly over the period. A channel of
taps 1, 0.4 and -0.2 at delays 0, 3 and 9 moved the crossing of the
one-period product correlation by 62 samples, and that of ``S`` by less than
20. An impulse on the boundary is kept out of ``S`` by the blank bits, which
moves the crossing early by up to half the impulse's length.

The frame start is ``F = nc - TIMING_OFFSET``. In a clean channel the sign
change of ``S`` falls about 4,220 samples after the first sample of the PPDU,
the middle of the crossfade of the two preamble segments (see the symbol
chapter), so ``F`` lies about 32 samples early. Those samples take the window
into the clean part of the guard interval and absorb the delay spread of the
channel.

A frame needs the passed probe, the confirmed boundary and a frozen gain.
The unit gives each frame a frame ID, counting from 0 after reset and by one
per frame (8 bits, wrapping), and keeps it for every block of the frame.

A failure (a failed probe, no boundary, no ``M``, a gain not frozen by the
time the boundary is confirmed) returns the unit to search once the probe
result is known. The new ``n0`` is then the first sample whose ``afe_tick``
comes in or after the cycle in which the unit decides, which depends on the
FFT's timing.

Preamble block
--------------

The preamble block averages ``M`` SYNCP periods that end at ``F + 3583``, all
taken at the final gain:

- ``M = 4`` if ``ng + AGC_SETTLE <= F + 1536``,
- ``M = 2`` if not and ``ng + AGC_SETTLE <= F + 2560``,
- ``M = 1`` if not and ``ng + AGC_SETTLE <= F + 3072``,
- otherwise the frame fails.

With ``S0 = F + 3584 - 512 M`` the average is

``A[i] = sum for p = 0 .. M-1 of x[S0 + 512 p + i]`` for ``i`` = 0 to 511,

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

The offset is estimated over the same periods, from the shift that a clock
offset gives between successive periods. With ``x(i, p) = x[S0 + 512 p + i]``
and ``g(i, p) = x(i+1, p) - x(i-1, p)``,

``Num = sum for i = 1 .. 510, p = 1 .. M-1 of (x(i, p) - x(i, p-1)) * g(i, p-1)``

``Den = sum for i = 1 .. 510, p = 1 .. M-1 of g(i, p-1)^2``

``Den' = Den + (Den >> 2) + (Den >> 3) + (Den >> 5)``

and the estimate in units of ``2^-24`` samples per sample is

``q = -sign(Num) * min(32767, floor(2^16 * |Num| / Den'))``,

or 0 when ``M = 1`` or ``Den = 0``. The central difference ``g`` reads low at
the upper SYNCP carriers, by a factor of 1.407 over carriers ``8m`` for ``m``
= 10 to 153, and ``Den'`` is ``Den`` times 1.40625 to correct it.

A positive ``q`` means that the receiver takes more samples per transmitted
period than nominal (the transmitter's clock is slower), so later symbols lie
later in the stream. ``q`` is signed 16 bits, and 40 ppm is about 671. The
division is done by a sequential divider, one quotient bit a cycle. ``q``
goes to the channel estimator on ``sco_q`` with a one-cycle ``sco_valid``
before the preamble block's first sample.

FFT windows
-----------

The FC symbol's window nominally starts at ``W_fc = F + 5120 + fc_gi - 248``,
and payload symbol ``i``
at

``W_i = F + 5120 + 4096 + fc_gi + i * (4096 + gi) + gi - 248``.

The predicted drift of a window is ``D = q * (W - F)``, formed exactly by
accumulation (``D_fc = q * (4872 + fc_gi)``, ``D_0 = D_fc + q * (4096 + gi)``,
``D_(i+1) = D_i + q * (4096 + gi)``). The window's slip is
``r = (D + 2^23) >> 24``, so the window moves by one sample each time the drift
passes half a sample.

``W`` ends the window where the falling ramp begins, which is the symbol
chapter's window for a guard interval ``G`` of 744 or more. Below 744 the
symbol chapter splits the taper evenly between the two ramps, which moves the
window later by the shift ``h = floor((744 - G) / 2)`` (94 at GI 556), with
``h = 0`` from 744 on. ``G`` is ``fc_gi`` for the FC window and ``gi`` for a
payload window. The token carries the slip and the shift together as

``sample_offset = sat13(r + h)``,

a signed 13-bit value (``SAMPLE_OFFSET_W``, saturated to -4,096 .. 4,095), and
the window actually read is the 4,096 samples from ``W + sample_offset``. The
channel estimator removes the fractional drift and subtracts ``sample_offset``
from its ramp, whose fixed turn of 496 samples then leaves the symbol
chapter's turn ``G + 248 - floor((G + 248) / 2)``, so the estimator needs no
other rule for the shift.

The longest frame has 4,095 payload symbols, the most that sizing accepts
(access chapter). At GI 556 and 150 ppm its last window drifts by
4,095 x 4,652 x 150e-6 = 2,858 samples, and with the shift of 94 this stays
well inside the 13-bit range. ``make test-rx_sync_long`` receives such a frame
at +150 and -150 ppm against the model. It is not part of ``make test`` because
a run is 76 million cycles (47 minutes on a loaded machine).

A window is read once its last sample is written, the 64-sample erasure
block that holds it is complete (see `Impulse detection`_), and the channel
estimator offers a bank (``bank_ready``). The unit claims the bank with a
one-cycle ``bank_take`` and then sends the samples in order, ``x`` in bits
15:4 of the real rail, imaginary rail zero, ``E_in = -4``. It raises
``fft_drain`` for one cycle after every block's last sample.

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
``sample_offset`` the FC window's offset    the window's offset
================= ========================= =====================================

Frame information
-----------------

After the FC block the unit waits for a frame-info token (``frame_valid``)
whose ``frame_id`` is the frame's own. Tokens of other frames are ignored.

- ``fc_fail`` = 1: the unit returns to search at once, with ``n0`` the first
  sample whose ``afe_tick`` comes in or after the cycle after the token.
- ``sym_count`` = 0: the frame ends (a SACK).
- Otherwise the unit reads ``sym_count`` payload windows with the token's
  ``gi``, ``map_slot``, ``robo``, ``band`` and ``frame_type``.

A token that has not arrived when sample ``W_fc + INFO_LIMIT`` has been
written ends the frame without payload, and search starts again with sample
``W_fc + INFO_LIMIT + 1``. No ``frame_end`` is strobed. The first payload
window then still lies inside the buffer for any ``gi``.

Impulse detection
-----------------

The short-window power is ``s[n] = sum k = n-15 .. n of x[k]^2`` on the raw
samples (with ``x`` taken as 0 before reset), and sample ``n`` is marked as an
impulse when ``s[n] >= 2^23``, 9 dB above the AGC target over 16 samples. The
threshold is set relative to the AGC target and must move with it. The
blank bit written with ``x[n]`` is the mark, but only while the gain is
frozen, so the AGC and detection always see every sample.

The marks are also ORed into one flag per 64-sample block ``n div 64``. A
window from ``W`` is erased when any block from ``W div 64`` to
``(W + 4095) div 64`` holds a mark, which is why the window waits for its last
block to complete. An erased symbol's token has ``erased`` = 1 and the
demapper gives its carriers zero LLRs.

Priority-resolution signals
---------------------------

The channel-access engine holds ``prs_slot`` high during every priority slot
in which it listens. The AGC does not measure those samples, so the gain stays
where the idle medium put it and a PRS at the start of the slot can be
detected after one correlation window, even if it clips. A detection whose
``prs_slot`` was high is taken as a PRS. If its probe passes, the unit strobes
``prs_detect`` for one cycle. Either way it returns to search as soon as the
probe result is known, and raises no carrier sense. The probe result comes
about 2,100 samples after ``nd``, so with detection about 1,100 samples into
the slot the PRS is reported some 300 samples before the slot ends.

A station that does not contend holds ``prs_slot`` low, so it takes a PRS for
a preamble. The probe passes and carrier sense rises, and the frame then
fails by the quiet rule of `Boundary and frame timing`_ about 800 samples
after the PRS ends, or when the probe result is known if that comes later.

Carrier sense and end of frame
------------------------------

``cs_busy`` is high from the cycle after a passed probe outside a PRS slot
until the frame ends or fails. The frame's last sample is

``F + 5120 + (4096 + fc_gi) + sym_count * (4096 + gi) + 247 + sample_offset - h``

with ``sample_offset`` and ``h`` of the last payload window (of the FC window
when ``sym_count`` is 0), so only the slip moves it and the shift does not.
``frame_end`` is high for one cycle, with the frame's ID on ``frame_end_id``,
in the cycle of the ``afe_tick`` that follows that sample, or as soon as the
last window has been started if frame information came so late that the last
window starts after the frame's last sample.

Search starts again with sample ``frame last + 1 + TAIL_HOLD``. The
correlator's reads would leave the buffer's banks free only for single
samples, and the hold lets the last window go into the FFT at full rate. The
medium is still held by the interframe spaces at that time.

States
------

============ ===============================================================
State        What the unit does
============ ===============================================================
search       AGC, correlator and capture of the last period run
detected     probe and boundary search, AGC until it settles
frame        preamble block, FC window, frame-info wait, payload windows,
             tail hold
============ ===============================================================

A return to search sets ``n0`` to the next sample as stated above, so nothing
before it reaches the correlator or the AGC. A block that is partly in the FFT
when the unit returns to search is completed first.

FFT port
--------

The FFT is shared with the transmitter. The unit raises ``fft_req`` while it
has a block to send or a block in progress, and drives ``fft_valid`` only while
``fft_gnt`` is high. The top level grants the FFT to the receiver only when the
FFT is idle or already running receive blocks, and once granted the grant is
held until ``fft_req`` falls, which the unit does in the cycle after the
drain pulse of its block. Blocks follow the FFT chapter's stream rules.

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
``bank_ready``    in     logic                 the channel estimator has a free bank
``bank_take``     out    logic                 a bank is claimed for the next block
``fft_out_valid`` in     logic                 FFT output sample
``fft_out_re``    in     signed [15:0]         output real rail
``fft_out_im``    in     signed [15:0]         output imaginary rail
``fft_out_bin``   in     logic [11:0]          output bin
``fft_out_last``  in     logic                 last output of a block
``fft_out_tok``   in     ``fft_tok_t``         output token
``sco_valid``     out    logic                 ``sco_q`` is new (pulse)
``sco_q``         out    signed [15:0]         clock-offset estimate
``sco_frame_id``  out    logic [7:0]           frame of the estimate
``prs_slot``      in     logic                 a priority slot in which the station listens
``prs_detect``    out    logic                 a PRS was detected (pulse)
``cs_busy``       out    logic                 physical carrier sense
``frame_end``     out    logic                 the frame's last sample has passed (pulse)
``frame_end_id``  out    logic [7:0]           its frame ID
================= ====== ===================== ===========================================

Reset
-----

``rst_n`` clears the sample counter, the state (search with ``n0 = 0``), the
correlator sums, the AGC (``afe_gain`` = 32, a new block from sample 0),
the impulse window and flags, the frame ID counter, the probe, the feeder and
the FFT port. While ``rst_n`` is low, ``fft_req``, ``fft_valid``,
``fft_drain``, ``bank_take``, ``sco_valid``, ``prs_detect``, ``cs_busy`` and
``frame_end`` are low. The sample buffer and the average memory are not
cleared, which is safe because nothing before ``n0`` is read. A frame being
received is lost, and a block that was inside the FFT is lost with the FFT's
own reset.

Assertions
----------

The unit asserts that every window is complete when its read starts and that
no window read reaches a sample already overwritten, that the averaged
periods are written and still held, that ``afe_tick`` comes every fourth
cycle, that ``fft_valid`` is only raised with ``fft_gnt`` and is held with its
data until taken, that the token is constant over a block, that ``fft_last``
comes with the 4,096th sample, that the gain does not move in the frame state,
and that the correlator's reads never meet a sample write.

Verification
------------

The unit testbench runs the reference model's synchronizer
(``nks::sync::Synchronizer``) over the ADC samples that the unit received, with
the frame information at the samples where the unit got it, and compares the
gain at every ``afe_tick``, every block that enters the FFT (token and all
4,096 samples), every ``sco_q`` and every ``frame_end``. It also runs its own
coding of this chapter's decisions, written separately, and compares the unit
with that too. Where a probe fails or a PRS is seen, search restarts at a
sample that depends on the FFT's timing, and both comparisons end there. The
results are also checked against the true timing of the channel, which does
not depend on the chapter. The testbench drives the unit with the FFT behind
it, PPDUs of sound frames from the model's transmitter, the channel and AFE
models of the loopback harness, random FFT grant delays and estimator banks
held for random times.

========================= ==================================================================
Test                      Checks
========================= ==================================================================
``rx_sync_frames``        Two PPDUs at a random level from -20 to +10 dB, with noise 30 dB
                          (two runs 10 dB) below the SYNCP and in half the runs three
                          channel taps. Every block, gain, estimate and end against the
                          chapter, ``F`` within 24 samples of 32 before the true start
                          (40 with taps or at 10 dB), no gain change while ``cs_busy``
                          is high. One run has ``fc_gi`` 556, so the FC window is
                          shifted too.
``rx_sync_tone``          A steady tone at 9.765625 MHz alone for 60,000 samples: probes
                          issued and failed, no carrier sense, no PRS, no frame block.
``rx_sync_tone_frames``   Two PPDUs under that tone 10 dB (one run 5 dB) below the
                          SYNCP's power: both received.
``rx_sync_tone_strong``   The same with the tone as strong as the SYNCP: both received.
                          Fails, see the known issues.
``rx_sync_tone_miss``     Two seeds of a sweep at 10 dB below the SYNCP that lose a frame.
                          Fails, see the known issues.
``rx_sync_impulse``       Bursts 20 dB above the SYNCP on the SYNCP/SYNCM boundary and
                          inside payload symbol 0's window: ``F`` within 40 samples, only
                          symbol 0 erased, everything against the chapter.
``rx_sync_sco``           150 ppm either way over five payload symbols at GI 556: ``q``
                          within 20% of the true offset, every window's slip
                          (``sample_offset - h``) within the estimate's error of the
                          true drift, and at least two slips by the last symbol.
``rx_sync_long``          As ``rx_sync_sco`` over the longest frame, 4,095 payload
                          symbols at GI 556, at +150 and -150 ppm. Not in ``make test``.
``rx_sync_prs``           Two priority slots, a PRS in the first: one ``prs_detect`` before
                          the first slot ends, no carrier sense, the probe against the
                          chapter.
``rx_sync_reset``         Reset in the middle of the first frame's payload, then a clean
                          frame against the chapter.
``rx_sync_fcfail``        A failed FC: no payload read, carrier sense dropped, then the
                          next frame's blocks.
``rx_sync_late``          Frame information that never comes: search restarts after
                          ``W_fc + INFO_LIMIT``, and the next frame against the chapter.
========================= ==================================================================

No unit test sends a PRS outside a listening slot. That case, with the quiet
rule and the ``C1`` condition deciding, is run at the top level by the second
runs of ``make test-top_loopback_clean`` and ``make test-top_loopback_awgn``,
whose first frame has priority 1, so the receiving station hears the sender's
PRS without contending. A search that lasts longer than 32,768 samples, half
the range of the unit's sample index, is run by ``make test-top_loopback_reset``.

Results of ``make test-rx_sync_frames`` and the other targets above:

==================================== ==============================================
Figure                               Result
==================================== ==============================================
``F`` against 32 before true start   -7 to +4 samples at 30 dB, +16 to +21 at 10 dB,
                                     -29 to -25 with impulses
``q`` at 150 ppm (true 2,517)        2,468 to 2,533 in magnitude
PRS report after the slot start      3,236 to 3,274 samples, slot 3,584
last payload sample into the FFT     2,197 to 2,886 cycles after ``frame_end``
longest frame, last window's slip    -2,803 at +150 ppm (``q`` -2,468), 2,851 at
                                     -150 ppm (``q`` 2,510), every one of the
                                     4,098 blocks equal to the model
                                     (``make test-rx_sync_long``)
window read                          4,096 cycles a block
==================================== ==============================================

With the FFT's latency of 4,124 cycles the last payload bin leaves the FFT at
most about 7,000 cycles after the frame's last sample. Below GI 744 the last
window ends up to ``h`` samples after the frame's last sample (94 at GI 556,
376 cycles), which the largest figures above include.

Channel estimate
----------------

The channel estimator is specified in the chapter "Channel estimation and equalization".
