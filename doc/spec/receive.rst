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
``DETECT_RATIO``             32          ``X^2 >= DETECT_RATIO * E2`` for a strong ``X``
``PEAK_SPAN``                512         least samples of the peak search from detection
``PEAK_LEAD``                8           samples by which the peak search passes its peak
``BOUNDARY_PERIODS``         10          aligned samples after the peak to find the boundary
``PROBE_FLOOR``              16          least usable carriers for the reference-phase probe to pass
``SYNCP_LEVEL_W``            4           bits of the masked preamble's target offset ``D``
``TIMING_OFFSET``            4,895       boundary sample to frame start, 32 samples early
``IMPULSE_THRESHOLD``        25,165,824  16-sample power that marks an impulse, ``3 x 2^23``
``IMPULSE_BLOCK``            64          samples per erasure flag
``INFO_LIMIT``               10,240      samples after the FC window for frame info
``TAIL_HOLD``                2,048       samples from a frame's end to the next search
``RESUME_DELAY``             8           samples from a failing sample to the next search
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
after its ``afe_tick``. A window is read in pairs, an even sample and the next
one in the same cycle, one from each bank. A pair whose bank is being written
is read as a single sample. This gives about one sample a cycle into the FFT.
``afe_tick`` must come exactly every fourth cycle.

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
change that makes no difference after clamping still counts as a change. A
steady tone counts in the block power, so under a tone 10 dB above the SYNCP the
SYNCP settles about 10 dB lower, an RMS of about 80 codes.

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
52 to 55 dB below the top mode's bins (FFT chapter).

Gain after detection
~~~~~~~~~~~~~~~~~~~~

After detection at ``nd`` the AGC runs on, also while a failed frame waits
for its next search. The correlator's result for ``nd`` comes a little over
three samples after ``nd`` is taken, so samples ``nd + 1`` and ``nd + 2`` are
taken as in search, and a block that ends there counts as a block of the
search and never freezes the gain. At sample ``nd + 3`` the block in progress
is dropped and a new block starts with that sample, unless a gain change is
settling. From then on the gain only comes down. A block with ``d >= -1``
keeps the gain, and a block with ``d < -1`` changes it by ``(3 * d) >> 1``,
never doubled. The first block that keeps the gain freezes it, and samples
after that block's last sample carry blank bits. It stays frozen
through the frame and search starts again from the frozen value. ``ng``
denotes the last sample of the block after which the gain last changed in
the current search, or ``n0 - 16`` if it did not change.

Detection often fires about 255 samples into a preamble, whose first 256
samples are the window's ramp, 12 dB weaker than the SYNCP. The block in
progress then holds mostly the idle medium and the ramp. If the gain froze on
that block, a preamble more than about 12 dB above the idle medium would stay
clipped, its 16-sample power would reach the impulse threshold, every averaged
period would be left out and the frame would be lost. This is why the block
starts again at ``nd + 3``.

The doubled step is left out after detection because on a preamble that is
high but barely clipped it overshoots by about 10 dB, and the step that
corrects it can come too late for four averaged periods. The gain is not
raised after detection, because the last block before detection kept the gain
and the preamble only adds power to the idle medium. A block after a late
detection can instead hold the SYNCP/SYNCM crossfade, whose weakest 512
samples carry 5.2 dB less power than a SYNCP period, and raising the gain on
it would leave the gain unfrozen at the boundary.

``make sync-agc-figures`` sends 1,000 sound frames at each SNR through the
channel, converter and synchronizer models, at a preamble level drawn from
-20 to +10 dB against 0 dB gain, with the noise as the idle medium before it.
A frame is found when ``F`` lies within 24 samples of 32 before its start.

======== ============ ===================== ======================
SNR      Frames lost  Found with ``M`` < 4  First detection failed
======== ============ ===================== ======================
10 dB    0            0                     0
12.5 dB  0            0                     5
15 dB    0            0                     10
17.5 dB  0            1                     3
20 dB    0            1                     1
25 dB    0            0                     0
30 dB    0            2                     0
======== ============ ===================== ======================

Every first detection that failed did so after a gain step, because ``X``
then sums periods taken at two gains and can read weak twice or take a false
boundary before the gain is frozen. A second detection later in the same
preamble found each of those frames, one of them at 17.5 dB and one at 20 dB
with ``M`` = 2. The two frames at 30 dB with ``M`` = 2 were detected 1,278
samples in, held by ``AGC_HOLD`` after the gain came down from 63, and the
block after detection lowered the gain by one step of 3. Under the earlier
rule, which let the gain freeze on the block in progress at detection, 17 of
these frames were lost at 12.5 dB and 5 at 15 dB.

Masked preamble
~~~~~~~~~~~~~~~

The preamble keeps the payload's power spectral density, so a notch mask that
removes a larger share of the SYNCP carriers than of the used carriers leaves
the payload louder than the preamble on which the gain was set. With few SYNCP
carriers kept the FC and payload would then clip or reach the impulse
threshold. Both stations know the committed mask, so the receiver lowers its
target by the mask's excess. With ``N`` the used carriers of the mask and band
(the count of the interface chapter's 128-carrier rule) and ``K`` the SYNCP
carriers ``8m`` (``m`` = 10 to 153) that the mask keeps,

``D = min(15, max(0, L(N) - L(8 K) - 1))``

with ``L`` the level function above. The AGC uses ``AGC_TARGET - D`` in place
of ``AGC_TARGET`` everywhere, in search and after detection. The reset mask
gives ``D`` = 0 on both bands (``L(1155) = L(1152) = 20`` and ``L(1974) = 21``).
The level taken off keeps the 50 MHz band's reset mask, whose payload is
2 dB above its SYNCP, at ``AGC_TARGET``.

The host computes ``D`` for the staged mask and band during a mask commit and
holds it on ``syncp_level`` from the build of the mask's period to the swap,
as it does ``syncp_keep``. ``mask_swap`` loads it, and it is 0 after reset.
A block is judged against the target that is active after the cycle in which
its last sample is written, the rule that gives a sample its reference copy.
The impulse threshold does not move with ``D``, because ``D`` brings the FC and
payload back to the level they have under the reset mask.

For example, a mask that keeps a single block of 18 SYNCP carriers and notches
the other 126 gives ``D`` = 5 on the 30 MHz band (``L(1029)`` = 20,
``L(144)`` = 14) and 6 on the 50 MHz band (``L(1848)`` = 21). The model's self
test (``make test-selftest_sync``) receives the top mode under that mask on the
50 MHz band at five levels from -6 to +6 dB with no clipped sample, no erased
window and the payload at most -15.3 dBFS over its three seeds.

Masks at the commit limits
~~~~~~~~~~~~~~~~~~~~~~~~~~

The interface chapter refuses a mask commit that keeps fewer than
``SYNCP_MIN`` (18) SYNCP carriers or leaves fewer than ``PROBE_FLOOR`` usable
probe carriers. 18 is the least ``K`` at which ``U`` can reach 16, and we
checked it against the model at masks on those limits. ``make sync-mask-edges``
runs masks that notch SYNCP carriers only, which gives each kept set its
largest excess and ``D``:

- one block of 18 at either end of the band,
- runs of 3, 4, 6, 10 and 18 kept carriers, spread over the band and packed
  from its low end, with ``U`` from 16 up,
- alternate blocks of four (the ``top_review_mask_blocks`` pattern),
- the five kept pairs of ``top_review_mask_sparse``, which the commit refuses,
- ten random masks from ``K`` = 18 up that keep both limits.

Each mask sends eight one-symbol sound PPDUs of each kind on each band, at a
channel gain from -20 to +10 dB: without noise over the ideal channel, with
white noise 10 dB below the masked SYNCP over the three taps of the loopback
tests, and with noise 5 dB below the reset mask's SYNCP over the same taps. The
last kind keeps the noise density of a given link, so a mask that keeps ``K``
carriers meets it ``10 log(144 / K)`` dB lower, 9 dB at 18. The same frames are
also run with ``D`` held at 0. ``s`` is the highest 16-sample power over the
erasure blocks of the FC and sound windows, against the impulse threshold.

======= ===== ===== ========== ========== ========== ========= ========= ======= =============
``K``   Masks ``D`` No noise   10 dB      Reset      Off by    Erased,   ``s``   Without ``D``
                               below mask noise      over 24   clipped
======= ===== ===== ========== ========== ========== ========= ========= ======= =============
18      8     5-6   62 of 64   63 of 64   45 of 64   3         0, 0      -3.8 dB 223, +3.0 dB
19-24   12    4-6   94 of 96   95 of 96   80 of 96   15        0, 0      -4.2 dB 232, +2.2 dB
25-36   28    3-5   221 of 224 224 of 224 209 of 224 15        0, 0      -2.8 dB 158, +1.4 dB
37-57   42    2-4   323 of 336 336 of 336 332 of 336 17        0, 0      -3.6 dB 12, +0.3 dB
58-74   16    1-3   124 of 128 127 of 128 128 of 128 1         0, 0      -3.7 dB 0, -0.5 dB
======= ===== ===== ========== ========== ========== ========= ========= ======= =============

"Masks" counts mask and band pairs. The three middle columns give the frames
found of each kind, "Off by over 24" the frames established more than 24
samples from the true timing, and the last column the erased windows and the
highest ``s`` of the same frames with ``D`` held at 0.
``make sync-impulse-clean`` also sends the
top mode (32 PBs of 4096-QAM at rate 8/9 and GI 556) under four of these masks
with their ``D``, one frame at each of its 50 channel gains, on both bands
over the ideal channel and the three taps:

======================== ===== ======= ====== =================================
Mask                     ``D`` Windows Erased Highest ``s`` against the target
======================== ===== ======= ====== =================================
block of 18, low end     5-6   2,200   0      +10.8 dB
block of 18, high end    5-6   2,120   0      +11.8 dB
4 runs of 6 every 36     4-5   2,200   0      +10.6 dB
alternate blocks of four 1-2   2,100   0      +11.0 dB
======================== ===== ======= ====== =================================

The threshold is +13.8 dB against the target over 16 samples, so the FC and
payload keep at least 2.0 dB of margin under these masks, against 2.7 dB under
the reset mask. Seven of the 800 frames, all under the block of 18 at the high
end over the ideal channel, were not found, so the target exits with an
error. The same mask loses frames in ``make sync-mask-edges`` (below), and
the cause of these seven was not traced further.

With ``D`` no accepted mask erased a window or clipped a sample. Without it
48 of the 106 accepted mask and band pairs erased windows, every one that
keeps 24 or fewer SYNCP carriers among them, with ``s`` up to 3 dB above the
threshold, so the level rule is what makes such masks usable. The gain needs
no ``K`` above 18. Against noise of a fixed density a mask loses
``10 log(144 / K)`` dB of detection, and at 18 kept carriers 45 of 64 frames
were found 5 dB below the reset mask's SYNCP, which a commit limit cannot
recover without refusing most masks.

Accepted masks still lose frames, above all those whose sidelobes follow a
regular pattern. 24 of the 106 pairs
lost a frame without noise or at the masked SNR, 15 of them under runs of
kept carriers at a regular pitch (every 4, 5, 8, 13, 14, 20, 28 or 36
carriers), 3 under a single block of 18 and 6 under random masks, at every
``K`` from 18 to 74 (`Sidelobes of a masked reference`_). A larger minimum
would not remove them, so ``SYNCP_MIN`` stays 18. ``make sync-mask-edges``
exits with an error for these pairs, and they are listed in the known issues.

Correlator
----------

The correlator runs in search and until the boundary is found. It works on the
blanked samples ``y[k]``: ``y[k] = 0`` when sample ``k`` was written with its
blank bit set or when ``k < n0``, and ``y[k] = x[k]`` otherwise.

Its reference is one SYNCP period reduced to signs, ``r[k]`` = -1 where period
sample ``k`` is negative and +1 otherwise, for ``k`` = 0 to 511. A preamble
sample ``j`` of the PPDU is SYNCP sample ``(j + 256) mod 512`` (symbol
chapter), so the reference lines up with the last 512 samples at ``n = 255
mod 512`` counted from the PPDU's first sample. The unit keeps three sums:

====== ===================================================== =========================
Sum    Definition                                            Width
====== ===================================================== =========================
``P``  ``sum k = 0 .. 511 of r[k] y[n - 511 + k]``           22 bits signed
``X``  ``P[n] + P[n-512]``, with ``P[m] = 0`` for ``m < n0`` 23 bits signed
``E2`` ``sum k = n-1023 .. n of y[k]^2``                     33 bits
====== ===================================================== =========================

``X`` is strong at ``n`` when ``X[n]^2 >= DETECT_RATIO * E2[n]`` and
``E2[n] >= DETECT_FLOOR``. For the reference's power of 1,024 over two periods
this is a normalized correlation of at least 1/sqrt(32) = 0.18 in magnitude.
A clean SYNCP at the aligned sample gives about 0.8, the loss of the sign
reference. Noise alone has a standard deviation of 1/32, so the test is 5.7
standard deviations away. A steady tone on a SYNCP carrier meets only that
carrier's share of the reference, about 0.075 whatever its power, so a tone
alone is never strong. Under a tone as strong as the SYNCP the aligned sample
still reads about 0.57, and under a tone 10 dB stronger 0.24.

A tone at 9.765625 MHz makes exactly 50 cycles in a SYNCP period, so it adds
the same share to ``X`` at every aligned sample, with a sign set by its phase
at the PPDU. Under that tone 10 dB above the SYNCP this share is, by
calculation, up to about 0.07 either way, against 0.24 for a SYNCP period and
0.18 for a strong sample. With noise 20 dB below the SYNCP, where the tone's
phase at the PPDU's first sample lies from 0.28 to 0.66 of a cycle, the
crossfade period and the first SYNCM period read weak in a row and the frame
fails by the weak rule (see `Boundary and frame timing`_).
``make sync-agc-figures`` finds 38 of 64 frames over 32 tone phases. At unit
level ``make test-rx_sync_tone_above`` receives both PPDUs of each of its two
runs, and its testbench at seeds 153 to 156, outside ``make test``, 3 of 8,
with the unit equal to the model on every block. At the top level ``make test-top_sync_tone_above``, with the tone
at 0.3 rad at sample 0, and the same run with ``+tone_phase=2300`` (2.3 rad)
give B the two of four frames at tone phases 0.17 and 0.80 and lose those at
0.49 and 0.55. A establishes neither SACK, and both synchronizers equal their
models on every block. This is a limit of the sign correlation under a tone
this strong, and the weak rule is kept.

The reference is held in two copies, active and shadow. Each sample on the
shaper's period port (``period_wr_valid``) writes the sign of
``period_wr_sample`` at ``period_wr_addr`` into the copy that
``period_wr_active`` selects, and ``mask_swap`` exchanges the copies in its
cycle. The sum of sample ``n`` uses the copy that is active after the cycle in
which ``y[n]`` is written, so a swap never splits a sum. After reset both
copies hold the signs of the SYNCP table of the symbol chapter, the preamble
of the reset mask.

The host swaps a mask only while no receive frame is in flight, which starts
at detection (interface chapter), so a swap never falls inside a frame that
has been detected. It can fall inside a preamble that has not yet been
detected. Each of its samples is then correlated with the copy active after
the cycle in which it is written, and each AGC block is judged against the
target active after the cycle of its last sample (see `Masked preamble`_). A
preamble that straddles the swap therefore sums periods of two references,
and possibly gain steps of two targets, and can be detected late or not at
all. A frame detected after the swap uses the new reference, kept set and
``D`` throughout. At the top level the synchronizer models are swapped at
exactly the sample at which the unit's ``mask_swap`` was seen, so that they
follow the unit through such a preamble.

The unit sums ``P[n]`` in the four cycles after the write of ``y[n]``, 128 taps
a cycle. It keeps the samples in a ring of 513 slots of flip-flops that moves
every sample on by 128 slots each cycle. Four moves are one slot short of the
ring, so a sample is one slot further on at the next write, and the 128 taps
are read from the same 128 slots in every cycle. The ring is neither reset nor
cleared when a search starts. Instead the taps and ``E2`` leave out the samples
before ``n0`` by a count of the samples since ``n0``. ``P[n-512]`` and the
energy of the 512 samples up to ``n - 512`` come from a delay memory of 512
words. The ring's flip-flops change in every cycle, about four times as often
as a shift register written once a sample would.

``make test-rx_sync_xcorr`` drives the correlator alone and compares ``X``,
the strong and detection flags and the sample of every result with its own
coding of the sums above. Its searches are from 1 to 5,000 samples long, with
blanked and full-scale samples. During searches it writes new periods into
the shadow copy and swaps them in at every cycle of a sample. Between
searches it also writes the active copy, and it resets the unit once in
mid-search.

Detection and the reference-phase probe
---------------------------------------

Detection fires at the first sample ``n`` of search at which all of these hold:

- ``X[n] > 0`` and ``X`` is strong,
- ``ng <= n - AGC_HOLD``, so the last 512 samples were taken at one gain,
- ``n >= n0 + 1535``,
- ``preamble_ready`` is high.

We call this sample ``nd``. Search ends there, ``fc_gi`` is captured for the
frame, and ``prs_slot`` as it was at the ``afe_tick`` of ``nd`` decides
whether the detection is a PRS. Detection can fire a few hundred samples into a
preamble, because the idle medium before it adds little to ``E2``.

A detection outside a PRS slot raises carrier sense at once (see `Carrier
sense and end of frame`_) and goes on to the boundary, which confirms the
preamble. A detection in a PRS slot is checked against the reference phases of
the SYNCP carriers over the period after detection before a PRS is reported.
The average memory keeps capturing the correlator's samples until
``y[nd+512]`` is written, so ``y[nd+1] .. y[nd+512]`` are at hand. They go to
the FFT as one probe block of eight repetitions, sample ``t`` being
``y[nd + 1 + (t mod 512)]`` in bits 15:4 of the real rail, with ``E_in = -4``.
A sample blanked for an impulse thus enters the probe as 0 once the gain is
frozen. Its token has kind ``SYM_PRS``, the frame ID that the next frame will
get, ``gi = fc_gi`` and every other field 0. Every other consumer of the FFT
ignores blocks of kind ``SYM_PRS``.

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
linear phase, so the probe needs no timing.

Carrier ``m`` is usable when SYNCP carriers ``m``, ``m - 1`` and ``m - 2`` are
all kept by the probe's mask (below), because a notched carrier carries no PRS
and would spoil every product it enters. With ``U`` the number of usable
carriers and ``G`` the number of usable carriers that agree, the probe passes
when all of these hold:

- ``U >= PROBE_FLOOR``,
- ``4 G >= 3 U``,
- ``3 G >= 2 U + 16``.

Under the reset mask ``U`` is 142 and the probe passes at 107 agreeing
carriers. The second test sets the bar from 64 usable carriers down, where three
quarters of ``U`` would pass noise too often. It asks for 30 of 36 and for all
of 16. On noise ``G`` is about ``U / 2`` with a standard deviation of about
``sqrt(U) / 2``, so the bar stays at least 4 standard deviations above noise at
every ``U``, and a SYNCP gives nearly all ``U``. Below ``PROBE_FLOOR`` a PRS is
never reported. The figures are in `Verification`_.

The probe's mask is a set of kept SYNCP carriers held beside the correlation
reference. ``mask_swap`` loads it from ``syncp_keep``, the SYNCP carriers that
the staged mask keeps, which hold still from the mask's period build to the
swap because the host refuses staging writes while a commit is pending
(interface chapter). Between swaps ``syncp_keep`` is ignored. The probe of the
detection at ``nd`` uses the set that is active after the cycle in which
``y[nd+512]`` is written, the same rule that gives that sample its reference
copy. After reset every SYNCP carrier is kept, the reset mask's set, and a
write to the active reference copy does not change it.

The unit holds three kept sets (the active one, the one before the last swap
and the probe's), so a swap between the write of ``y[nd+512]`` and its
correlator result 10 cycles later is taken back. It adds the usable and
agreeing counts to the second-difference pipeline and decides one cycle after
the last product. With the probe so built and the gain rule above,
``make synth TOP=nks_rx_sync`` meets 2,500 ps with 13 ps to spare, with 57,121
cells of which 14,491 are registers (24,452.5 um²). Its latest path is in the
averaging pass, not in the probe. The unit was not laid out again.

We first tried the octant of each bin instead of ``Y``. A window that turned
the carriers by exactly two octants a step, with the phases close to an
octant boundary, then failed a clean SYNCP (92 agreeing carriers, found by a
seed sweep of ``rx_sync_frames``, now its run with seed 108).

If the probe fails, the unit returns to search. If it passes, the unit
reports a PRS (see `Priority-resolution signals`_).

We probed every detection at first, as the guard against a tone. ``X``
cannot be made strong by a tone, and the probe fails a clean SYNCP well
above the SNR at which the boundary is still found (about 92 agreeing
carriers at a SYNCP 0 dB above the noise over 0 to 50 MHz), so it would cost
frames at low SNR. It is kept for the PRS, which has no boundary to confirm it.

Boundary and frame timing
-------------------------

``X`` peaks at the aligned sample of every SYNCP period. The peak search
starts at ``nd`` with ``np = nd``. At each later sample ``n`` of the search,
``np`` becomes ``n`` when ``X[n] > X[np]``, so a tie keeps the earlier sample.
The search ends at the first sample ``n >= nd + PEAK_SPAN - 1`` with
``n >= np + PEAK_LEAD``, after that sample's update. The unit keeps one
running maximum and its sample number and reads no memory for it.

When the largest ``X`` of ``nd`` to ``nd + 511`` lies before ``nd + 504``,
the search ends at ``nd + 511`` and holds exactly one aligned sample. When it
lies in the last ``PEAK_LEAD`` samples, it is either an aligned sample (a
detection just after the previous one), which the samples after it on its own
trailing edge leave in place, or the leading edge of the next aligned
sample's main lobe. The search then follows that edge to the lobe's peak and
ends ``PEAK_LEAD`` samples after it. Such an edge is common early in the
preamble, where ``X`` of the next aligned sample sums one more whole period,
and under a mask that keeps a narrow block of SYNCP carriers, whose main lobe
is tens of samples wide. A span that ended at ``nd + 511`` took the peak one
sample early there, and at low SNR the weak rule then failed the frame.

The peak thus falls on an aligned sample wherever that sample's ``X`` is
larger than the sidelobes in the span. Detection can fire on a sidelobe of a
masked reference (the notch masks of the mode product give sidelobes above
``DETECT_RATIO`` 21 to 55 samples from the aligned sample), and the peak then
still falls on the aligned sample. The exception is a detection on the
preamble's ramp, given in `Sidelobes of a masked reference`_. The first aligned sample tested below is
``np + 512``, after the search ends at ``max(nd + 511, np + PEAK_LEAD)``, so
the search does not delay the boundary. The unit then tests the aligned samples
``q = np + 512 i`` for ``i`` = 1 to ``BOUNDARY_PERIODS``, in order:

- ``X[q] < 0`` and strong: the boundary is found, ``nc = q``,
- ``X[q]`` strong and positive: the search goes on,
- ``X[q]`` not strong (weak): the search goes on, but a second weak sample in
  a row fails the frame.

If no boundary is found at ``i = BOUNDARY_PERIODS`` the frame fails. A steady
tone never gets here.

In a clean channel the aligned samples of the preamble read about +1 (two
SYNCP periods), +0.48 (the period over the 248-sample crossfade of the two
segments, see the symbol chapter) and then -1.52, in units of one matched
period. The boundary is thus the end of the first whole SYNCM period, 4,863
samples after the PPDU's first sample. A detection as early as the first
aligned sample leaves nine periods to the boundary, hence ``BOUNDARY_PERIODS``.
One weak sample in a row is allowed for the crossfade period, which is weak
when detection comes late or under a strong tone.

The weak rule ends a burst that stops without a SYNCM, above all a PRS heard
outside a listening slot. The aligned samples read weak one or two periods
after the PRS ends, and search starts again there. A PPDU that follows the priority slots with a zero back-off
starts 3,584 samples after the PRS, so its preamble then still has time for
detection, the boundary and four averaged periods.

An impulse is kept out of ``X`` and ``E2`` by the blank bits once the gain is
frozen.

The frame start is ``F = nc - TIMING_OFFSET``, 32 samples before the PPDU's
first sample in a clean channel. Those samples take the window into the clean
part of the guard interval and absorb the delay spread of the channel.

A frame needs the boundary and a frozen gain.
The unit gives each frame a frame ID, counting from 0 after reset and by one
per frame (8 bits, wrapping), and keeps it for every block of the frame.

A frame fails at the sample that decides it. That is the aligned sample at
which the weak rule or ``BOUNDARY_PERIODS`` ends the boundary search, or
``nc`` when the gain is not frozen by then (no block that ended from
``nd + 3`` to ``nc`` kept it), when no ``M`` applies, or when no averaged
period is kept (see `Preamble block`_). Search starts again ``RESUME_DELAY``
samples after the deciding sample. In between, the correlator's results are
not used, carrier sense stays high and the AGC runs on as after detection.
The delay is longer than the correlator's latency, so the sample of the return
does not depend on the unit's cycle timing. A PRS slot's detection returns to
search once its probe result is known, with the first sample whose
``afe_tick`` comes in or after the cycle in which the unit decides, which
depends on the FFT's timing. The States section lists the next search of
every outcome.

Sidelobes of a masked reference
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A notch mask changes the reference, and its correlation with the masked
preamble can have positive sidelobes that reach ``DETECT_RATIO``. Detection
then fires on the sidelobe, and the peak search takes the peak on the aligned
sample that follows.
``make model-mask-sidelobes MASK_SIDELOBES_ARGS=+full=1`` computes the
sidelobes of every masked run of the mode product and sends two sound PPDUs
under each mask through the synchronizer model, one without noise over the
ideal channel and one over three taps with noise 10 dB below the masked
SYNCP, at a channel gain from -20 to +10 dB:

- 50 of the 1,008 masks (42 on the 30 MHz band) have a positive sidelobe at
  or above ``DETECT_RATIO`` outside 7 samples of the aligned sample, at lags
  from -55 to -21 and from 21 to 39,
- 2,016 of the 2,016 frames are found with ``F`` within 24 samples of 32
  before the PPDU,
- 63 were detected more than 7 samples from the peak: 38 on sidelobes at lags
  from -55 to -23, two at +9 and one at +32, and 22 at or up to two samples
  after an aligned sample, with the peak on the next one.

The sample form of the target (``make model-mask-sidelobes``, 32 masked runs)
finds 64 of 64 frames.

The preamble's ``X`` is only stationary from its third period on. The first
256 samples are the window's ramp, 12 dB weaker, so when the idle medium is
quiet detection can fire at or just after the first aligned sample, 255
samples into the PPDU, where ``X`` holds little more than the ramp. The span
then ends within a few samples of the next aligned sample (767), whose ``X``
sums two whole periods. Where that sample or the leading edge of its main lobe
lies in the span's last ``PEAK_LEAD`` samples, the search runs on to the
lobe's peak. This keeps the true timing under the mask of product run 613 (a
sidelobe at lag -29, detection at sample 257) and in runs 2 and 4 of
``make test-rx_sync_level`` (the block of 18 at the high end of the band,
detection at sample 255, a main lobe about 28 samples wide). A span from
``nd - PEAK_LEAD`` to ``nd + 503`` timed these frames on a sidelobe, 29
samples early and 501 samples late.

The search does not help when a positive sidelobe of the next aligned sample
lies before the span's last ``PEAK_LEAD`` samples and reads larger than all
of them. The peak then stays on the sidelobe, and the boundary is found on the
same sidelobe of the SYNCM, so ``F`` is off by the sidelobe's lag, or the
frame fails by the weak rule. ``make test-rx_sync_level_ramp`` is of this kind.
Under four runs of six kept SYNCP carriers every 36 its first frame is
detected one sample before the first aligned sample, and the sidelobe at lag
-42, at 0.65 of the peak's ``X``, puts ``F`` 42 samples early, with the unit
equal to the model (known issues).

Masks that the commit accepts can have sidelobes above half of the peak's
``X``, above all runs of kept carriers at a regular pitch, and such masks
still lose frames. Over the accepted masks ``make sync-mask-edges`` did not
find 24 of 848 frames without noise, 3 of 848 at 10 dB below the masked SYNCP
and 54 of 848 at the reset mask's noise, and it established 51 of the 2,544
more than 24 samples off (`Masks at the commit limits`_, known issues).

Preamble block
--------------

The preamble block averages ``M`` SYNCP periods that end at ``F + 3583``, all
taken at the final gain:

- ``M = 4`` if ``ng + AGC_SETTLE <= F + 1536``,
- ``M = 2`` if not and ``ng + AGC_SETTLE <= F + 2560``,
- ``M = 1`` if not and ``ng + AGC_SETTLE <= F + 3072``,
- otherwise the frame fails.

With ``S0 = F + 3584 - 512 M``, period ``p`` (0 to ``M - 1``) covers samples
``S0 + 512 p`` to ``S0 + 512 p + 511``. It is kept unless a 64-sample block
``n div 64`` that it touches holds an impulse mark (see `Impulse detection`_),
whether or not the gain was frozen then. With ``K`` kept periods the sum is

``A[i] = sum over kept p of x[S0 + 512 p + i]`` for ``i`` = 0 to 511,

which stands for frame sample ``F + i`` modulo 512. If no period is kept the
frame fails. The mean of the kept periods in bits 15:4 is

``v[i] = (A[i] * R[K] + 2048) >> 12``

with ``R`` = 65,536, 32,768, 21,845 and 16,384 for ``K`` = 1 to 4 (16 / K in
units of 2^-12, exact but for ``K`` = 3) and an arithmetic shift. It never
exceeds 16 bits (-2,048 x 16 is -32,768).

The block goes to the FFT aligned with the FC window, so that the estimator
sees both through the same frame timing. The FC window starts at
``F + 4872 + fc_gi``, and ``4872 mod 512 = 264``, so FFT input sample ``t``
(0 to 4,095) is period sample ``j = (t + fc_gi + 264) mod 512``, interpolated
as `Interpolation`_ defines with ``d = j - 256``, reading ``v`` circularly
(``v[k mod 512]``), and with ``E_in = -4``. The token has kind
``SYM_PREAMBLE``, ``sym_idx`` 0, ``gi = fc_gi``, ``sample_offset`` 0 and
``erased`` 0. Because the SYNCP has period 512, the FFT output holds the
channel on every eighth carrier.

Sample-clock offset
-------------------

The offset is estimated over the same periods, from the shift that a clock
offset gives between successive periods. With ``x(i, p) = x[S0 + 512 p + i]``
and ``g(i, p) = x(i+1, p) - x(i-1, p)``,

``Num = sum for i = 1 .. 510, p = 1 .. M-1 of (x(i, p) - x(i, p-1)) * g(i, p-1)``

``Den = sum for i = 1 .. 510, p = 1 .. M-1 of g(i, p-1)^2``

where only the pairs ``p - 1``, ``p`` of kept periods add terms,

``Den' = Den + (Den >> 2) + (Den >> 3) + (Den >> 5)``

and the estimate in units of ``2^-24`` samples per sample is

``q = -sign(Num) * floor(2^16 * |Num| / Den')``,

or 0 when ``M = 1``, ``Den = 0`` or ``|q|`` would exceed 3,355 (200 ppm). An
estimate that large comes from an interferer, not from a clock (see `Estimate
under tones`_), and reading windows at that offset would spoil every payload
symbol. The central difference ``g`` reads low at
the upper SYNCP carriers, by a factor of 1.407 over carriers ``8m`` for ``m``
= 10 to 153, and ``Den'`` is ``Den`` times 1.40625 to correct it.

A positive ``q`` means that the receiver takes more samples per transmitted
period than nominal (the transmitter's clock is slower), so later symbols lie
later in the stream. ``q`` is signed 16 bits, and 40 ppm is about 671. The
division is done by a sequential divider, one quotient bit a cycle. ``q``
goes to the channel estimator on ``sco_q`` with a one-cycle ``sco_valid``
before the preamble block's first sample.

Estimate under tones
~~~~~~~~~~~~~~~~~~~~

A tone on the carrier grid repeats every period, so it adds nothing to
``Num``, but it adds its own slope to ``Den`` and scales ``q`` down. A tone
off the grid turns from one period to the next and adds to both the
difference and ``g``, and their product does not average out over a period.

``make sync-sco-study`` runs the synchronizer model over preambles with one
tone or two, each 0, -10 or -20 dB against the SYNCP's total power. The single
tones lie on the grid, a quarter and a half of the grid spacing above it (at
5.078125, 13.28125, 21.2890625 and 27.34375 MHz), and at 21.234567 MHz. The
two tones are at 9.87 and 21.234567 MHz. Each set is run without noise and
with white noise 20 and 10 dB below the SYNCP, over the ideal channel and the
three taps of the loopback tests (1, 0.3 and -0.12 at 0, 9 and 23 samples), at
0, +-40 and +-150 ppm, with six preambles a case. The study takes ``q`` from
the last four and the last two averaged periods, by the rule above and by
these candidates:

- Reference slope. The weight ``g(i, p-1)`` of ``Num`` is replaced by
  ``w(i) = (c[k+1] - c[k-1]) / 2``, where ``c`` is the correlation reference
  (+1 or -1 a sample) and ``k = (i + 224) mod 512`` is the reference sample
  that period sample ``i`` meets at the correlation peak, and ``Den`` becomes
  the sum of ``g(i, p-1) w(i)``. To first order the difference is the offset
  times the slope on any channel, so the ratio keeps its meaning while the
  tone no longer meets itself. The SYNCP's own central difference, or its
  sign, as the weight did no better.
- Tone regression. With four periods, the middle pair's difference less its
  least-squares fit on the second difference ``x(i,3) - 3x(i,2) + 3x(i,1) -
  x(i,0)``, which holds a tone but no SYNCP, with the reference slope as the
  weight.
- Carrier phases. A 512-point transform of each period at the SYNCP carriers,
  with or without a Hann window, the turn of each carrier between successive
  periods, the median of the offsets that the carriers give (weighted by
  ``m^2``), and a least-squares fit over the carriers within three robust
  deviations of that median.

The largest error ``|q - q_true|`` over the cases of each row, in units of
``2^-24`` (168 is 10 ppm), with four periods:

================ ====== ======= ======= ========= ========== ======== ========
Tones            Noise  Rule,   Rule    Reference Tone       Carrier  Carrier
                        no      as      slope     regression phases   phases,
                        limit   built                                 no
                                                                      window
================ ====== ======= ======= ========= ========== ======== ========
none             none        61      59        42        240        5        1
none             20 dB      194     192     1,568      1,591      222      155
none             10 dB      624     624       586        608      852      670
on grid, 0 dB    none       375     377       393        874        9        4
on grid, 0 dB    20 dB      384     383       649        580      315      244
off grid, 0 dB   none    16,398   4,353     3,995      1,303       14      882
off grid, 0 dB   20 dB   16,185   4,365     3,553        854      372      920
off grid, -10 dB none     3,885   3,886     2,012      1,392       16      245
off grid, -10 dB 20 dB    3,948   3,950     1,318        830      440      325
off grid, -20 dB none       595     594     4,446      3,593       11       79
off grid, -20 dB 20 dB      693     692     4,504      2,938      397      247
two, 0 dB        none    15,714   2,517     1,668      2,105       14    1,615
two, 0 dB        20 dB   15,639   2,517     1,544      2,377      232    1,395
two, -10 dB      none     4,095   4,097       572        671       13      266
================ ====== ======= ======= ========= ========== ======== ========

"Off grid" is the worst of the quarter-bin, half-bin and 21.234567 MHz tones.
With two periods every error is larger. The rule is off by up to 17,300 under
an off-grid tone at 0 dB, and the carrier phases by up to 27 without noise.
A preamble that the model did not find, or whose ``F`` lies more than 16
samples from 32 before the PPDU's first sample, is left out of the figures.
There were 97 such preambles of 7,740, and 94 of them had a clock offset
(known issues).

The reference slope takes the tone's square out of ``Num``, but not its
product with the weight. Every off-grid tone between 2 and 30 MHz lies within
half a grid step of a SYNCP carrier, which the weight holds. Some preambles with a weak tone
on the grid, where the tone adds nothing to the difference, also gave errors above 10,000 with
the reference weights, which was not investigated further. The tone regression
removes a single tone at 0 ppm without noise (to within 12 on both channels),
but with the offsets it is still off by up to 1,303 under one tone and 2,105
under two.
Only the carrier phases with the window stay within 168 of the true offset
under every tone set without noise, because the median leaves out the few
carriers that the tone reaches.

No rule holds 168 with the noise 10 dB below the SYNCP, with or without a
tone, and at that noise the carrier phases are worse than the rule without a
tone (852 against 624). The carrier phases also need a transform of every
period at 144 carriers before the preamble block, which the unit does not
have. We therefore keep the rule. We also keep the 200 ppm limit, because
a real offset is at most 150 ppm (2,517), while an off-grid tone as strong as
the SYNCP gives errors up to 16,400 without it. The limit does not catch every
error. As built, the estimate is off by up to 3,886 under an off-grid tone
10 dB below the SYNCP and by up to 4,353 under a half-bin tone as strong as it
(where the rule reads up to 977 at 0 ppm without noise), and such an
estimate reaches the windows. A real offset under a tone that drives the
estimate past the limit is left to the channel estimator
(``make test-rx_sync_tone_sco``, known issues).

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

The window's samples are interpolated (see `Interpolation`_), so the unit
reads the range from ``W + sample_offset - 8`` to ``W + sample_offset +
4103``. A window is read once the last sample of that range is written, the
64-sample erasure block that holds it is complete (see `Impulse detection`_),
and the channel estimator offers a bank (``bank_ready``). The unit claims the
bank with a one-cycle ``bank_take`` and then sends the interpolated samples in
order with ``E_in = -4``. It raises ``fft_drain`` for one cycle after every
block's last sample.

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

Interpolation
-------------

The clock offset stretches every window. Over the 4,096 samples of one window
the delay of the transmitted signal grows by ``4096 q 2^-24`` samples, 0.61 at
150 ppm, so carrier ``k`` lies ``k`` times the offset off the FFT's grid and
leaks into its neighbours. The estimator removes one delay per symbol, which
leaves about -13 dB of this interference in the top mode. The unit therefore
reads every window, and the preamble block, through an interpolator that gives
every sample of a block the delay of its centre. The slip, ``sample_offset``
and ``sco_q`` are those of the sections above, and the estimator's ramp then
holds for the whole window.

Sample ``t`` of a window is taken at ``t + d q 2^-24`` samples from
``W + sample_offset``, with ``d = t - 2048 + h``. The shift ``h`` is in ``d``
because the estimator places its drift at ``W + 2048``, without the shift.
Sample ``j`` of the preamble block's period is taken at ``j + (j - 256) q
2^-24``, and sample 256 of the averaged period is the centre of the averaged
periods, frame sample 2,560 when ``M = 4``.

In integers, with arithmetic shifts, a block sample with distance ``d`` has

- position ``P = (q * d + 2^15) >> 16``, in 2^-8 samples,
- whole part ``i = P >> 8`` and phase ``p = P mod 256``,

and its rails are

``re = sat16((sum n = -3 .. 4 of cr[p][n] * u(i + n) + 2^11) >> 12)``

``im = sat16((sum n = -3 .. 4 of ci[p][n] * u(i + n) + 2^11) >> 12)``

where ``u(k)`` is ``16 x`` of the buffer sample ``k`` places after the block
sample's nominal one (``x[W + sample_offset + t + k]``), or ``v[(j + k) mod
512]`` for the preamble block. The probe block is read with ``q = 0``, which
leaves it as it was. With ``|q| <= 32767`` and ``d`` from -2,048 to 2,419,
``i`` lies between -5 and 4, so a window reads from 8 samples before its first
sample to 8 after its last.

The coefficients ``c[p][n] = cr + j ci`` are complex, 14 bits a rail with 1.0
at 4,096. Phase 0 is 1.0 at ``n = 0`` and 0 elsewhere, so with ``q = 0`` the
real rail is ``16 x`` and the imaginary rail 0, as without the interpolator.
Phases 1 to 128 are stored, and phase ``p`` above 128 is
``c[p][n] = conj(c[256 - p][1 - n])``. Each stored phase is the least-squares
fit of ``exp(j 2 pi f p / 256)`` over ``f`` from 72/4096 to 1/2 of the sample
rate, rounded half away from zero. ``scripts/gen_sync_interp.py`` generates the
table into ``rtl/rx_sync/nks_rx_sync_interp_pkg.sv`` and
``dv/model/nks_sync_interp_table.h``.

The filter is complex because the 50 MHz band reaches carrier 2,047, 0.012 MHz
below half the sample rate. A real filter advances a real signal near half the
sample rate only if it is thousands of taps long, because its response there
is real. The complex filter has to be right on the positive frequencies only,
since the estimator keeps FFT bins 0 to 2,047 and drops their mirrors, and the
negative frequencies are left free. Its response is within -58.0 dB of the
ideal advance on carriers 74 to 2,047 for every phase
(``scripts/gen_sync_interp.py --check``). By calculation, the phase step of
1/256 sample adds about -47 dB at carrier 2,047 and less below it.

The negative frequencies limit the result. The input is real, so every
carrier ``k`` also appears at its mirror ``-k``, and the fit holds the
positive copy only. The filter's response is continuous around the unit
circle, and next to half the sample rate a mirror lies only a few bins from
the carrier it mirrors. There it gets about the carrier's phase turn, a
delay in the wrong direction. Across a window the delay runs through
``4096 q 2^-24`` samples (0.61 at 150 ppm), so such a mirror is moved that
many bins off its own bin instead of back onto it. Its phase then no longer
joins across the window's ends, and it leaks into the positive bins beside
it, falling off with the inverse of the distance. Eight taps cannot keep a
carrier and its mirror apart within some hundreds of carriers of half the
sample rate, and the leak reaches the carriers from about 1,500 upwards.

The delay's update inside the window and its sign are not the cause, and by
the calculation above neither is the phase step of 1/256 sample. The model
chain can read the FC and payload windows at the interpolator's positions,
unrounded, through an exact real interpolator instead
(``SyncConfig::exact_reach``), which delays each mirror with its carrier, and
then takes every PB at both offsets (results below).

We tried fits that also hold the mirrors to the delay up to 0.3 to 0.45 of
the sample rate, with 8, 16 and 24 taps, and fits that only keep the mirrors'
error real, which would join across a window centred on the delay's zero.
These were compared outside the make targets. With 8 taps none lowered the
error above carrier 1,535 noticeably, and 24 taps gained a few dB, so the
table was kept. Only a filter whose real response holds close to half the
sample rate removes the leak, and that takes hundreds of taps.

Interpolation of the preamble block reads ``v`` across the end of the
period, where the averaged periods do not join exactly. At 150 ppm the step
there is 0.08 samples and reaches the seven samples next to it.

Datapath
~~~~~~~~

The interpolator (``nks_rx_sync_interp``) sits between the feeder's sample
lanes and the de-taper (see `De-taper`_), and every block goes through both
on its way to the FFT port. The feeder reads the
whole range of a block, 4,112 samples, from the buffer or the average memory.
The interpolator drops the samples before the first tap, keeps eight in a
queue of ten, and issues one output a cycle while the queue holds eight. A
step of two samples costs one cycle, and a step of zero holds the queue. The
coefficients come from a ROM of 129 rows of 224 bits, read in the issue cycle.
One multiply per tap and rail follows, with two adder stages, rounding and
saturation, and an eight-entry output FIFO that issues only against free
space, so the FFT's ``in_ready`` never stalls the pipeline. The samples past
the last tap drain into the interpolator after the block, before the next
block may start. The sample input and the buffer writes are not affected.

=========================== ==========================================================
Resource                    Count
=========================== ==========================================================
Multipliers                 16 of 16 x 14 bits (8 taps, two rails), and one of
                            16 x 13 bits for the first position of a block
Coefficient ROM             129 x 224 bits
Pipeline                    issue, coefficient select, multiply, pair sums, sum and
                            round, then the output FIFO
Block read                  4,096 outputs in about 4,112 cycles with the FFT ready
=========================== ==========================================================

``make synth TOP=nks_rx_sync`` with the interpolator and the de-taper meets
2,500 ps with 44 ps to spare, an estimate before layout in which synthesis
trades spare time for area, with 55,143 cells of which 14,003 are registers
(24,132 um²). The unit's layout on this RTL (``make pnr TOP=nks_rx_sync``)
meets 2,500 ps at both corners with 310.3 ps of setup slack at the slow
corner, and its latest path is in the clock-offset estimate's numerator, not
in the interpolator or the de-taper (physical design chapter).

Results
~~~~~~~

``make model-top-mode-sco`` receives the top mode (32 PBs of 520 octets,
4096-QAM at rate 8/9, GI 556) through the model chain over the noiseless
channel at +150 and -150 ppm, with and without the interpolator. On the 50 MHz
band it also runs the channel resampler with a reach of 6,144, which is exact
up to carrier 2,047, with the interpolator and with exact real interpolators
of reach 128 and 1,000 in its place. The decoder's limit there is 16
iterations. EVM is that of the worst payload symbol against the sent points,
and "Most iter." gives the most iterations that a PB took.

=========== ========== ========= =========== ======= ======= ======== ========= ========= ========= ========= =========
Band        Offset     Channel   Window      PBs     Most    74 to    512 to    1,024 to  1,229 to  1,536 to  1,984 to
                       reach     reader              iter.   511      1,023     1,228     1,535     1,983     2,047
=========== ========== ========= =========== ======= ======= ======== ========= ========= ========= ========= =========
30 MHz      +150 ppm   128       8 taps      32/32   2       -40.4    -39.2     -39.1
30 MHz      -150 ppm   128       8 taps      32/32   2       -40.9    -39.8     -38.5
50 MHz      +150 ppm   128       8 taps      28/32   16      -38.5    -37.3     -37.9     -35.7     -30.5     -8.9
50 MHz      -150 ppm   128       8 taps      27/32   16      -38.2    -36.9     -37.1     -35.0     -30.0     -7.2
50 MHz      +150 ppm   6,144     8 taps      28/32   16      -38.8    -36.9     -37.9     -36.2     -30.3     -20.8
50 MHz      -150 ppm   6,144     8 taps      28/32   16      -38.0    -37.5     -36.9     -35.0     -30.3     -21.6
50 MHz      +150 ppm   6,144     exact 128   32/32   4       -39.9    -39.0     -39.1     -40.5     -39.9     -10.6
50 MHz      -150 ppm   6,144     exact 128   32/32   5       -39.9    -39.4     -39.1     -40.5     -39.2     -10.6
50 MHz      +150 ppm   6,144     exact 1,000 32/32   3       -39.9    -39.0     -39.1     -40.5     -39.5     -24.7
50 MHz      -150 ppm   6,144     exact 1,000 32/32   3       -39.9    -39.4     -39.1     -40.5     -39.0     -24.3
30 MHz      +150 ppm   128       none        0/32    16      -19.6    -11.8     -8.6
50 MHz      +150 ppm   128       none        0/32    16      -19.8    -12.1     -8.4      -3.3      0.3       2.4
=========== ========== ========= =========== ======= ======= ======== ========= ========= ========= ========= =========

EVM is in dB. The windows are de-tapered in every case (see `De-taper`_). The
noiseless channel without an offset gives -37.5 to -40.7 dB in the same
ranges, and 32 of 32 PBs on the 50 MHz band (``make model-top-mode-detaper``).
The 30 MHz band therefore loses under 1 dB to the offset. On the 50 MHz band
the 8-tap interpolator leaves carriers 1,536 to 1,983 near -30 dB whatever the
channel's reach, and 4 or 5 PBs fail. The exact interpolators at the same
positions take every PB and keep those carriers within about 1 dB of the
channel without an offset, so the interpolator's mirrors are the whole loss.
With the earlier channel model, a 64-tap windowed sinc that moved carriers
above about 1,930 wrongly at any offset, the same target gave 24 and 25 of 32
PBs, -28.1 and -27.9 dB on carriers 1,536 to 1,983 and -3.2 and -0.3 dB above
them.

The top mode's target, every PB within four iterations at 150 ppm on both
bands, is therefore missed on the 50 MHz band with this interpolator. At the
top level, GI 556 passes 23 of 32 PBs at +150 ppm and 22 of 32 at -150 ppm
(runs 11 and 12 of ``make test-top_mode_channels_all``), and GI 4,712 at
-150 ppm 15 of 32 (``make run-top_mode_channels.3``). The 30 MHz band passes
32 of 32 (``make run-top_mode_channels.2``).

De-taper
--------

Below a guard interval of 744 the window takes in the top of both ramps of its
own symbol (symbol chapter), while no other symbol reaches into it. The unit
divides every window sample that lies on a ramp by its window value. This is
done after the interpolator, which has already placed window sample ``t`` at
extended sample ``e = s + t`` of the transmitted symbol, with
``s = floor((G + 248) / 2)`` and ``G`` the window's guard interval (``fc_gi``
for the FC window, ``gi`` for a payload window). The window index of sample
``t`` is

- ``k = e`` on the rising ramp, where ``e <= 495``,
- ``k = G + 4343 - e`` on the falling ramp, where ``e >= G + 3848``,

and both of its rails become

``re = sat16((re * R[k - 402] + 2^14) >> 15)``

``im = sat16((im * R[k - 402] + 2^14) >> 15)``

with arithmetic shifts. ``R[i] = round(2^30 / W[402 + i])``, rounded half up
for ``i`` = 0 .. 93, is an unsigned 16-bit reciprocal with 1.0 at 32,768. Index
402 is the lowest that a window holds at the smallest allowed guard interval of
556, so the table serves every ``G`` from 556 to 743, and ``R[93]`` is exactly
32,768. The other samples, every window from ``G`` = 744 on, the preamble
block and the probe block pass unchanged. ``scripts/gen_detaper.py`` generates
the table from the window of ``scripts/gen_preamble.py`` into
``rtl/rx_sync/nks_rx_sync_detaper_pkg.sv`` and
``dv/model/nks_sync_detaper_table.h``, and with ``--check`` compares the
committed files with it.

The division is exact over a flat channel with exact frame timing. Over
multipath the taper acts on the sum of the delayed paths, and a timing error
moves the taper against the table. Either way a ramp sample is off by about
the window's slope times the delay, at most 0.2% of the sample per sample of
delay at index 402. Noise on the 188 de-tapered samples of a window at GI 556
grows by up to 1/0.91.

Datapath
~~~~~~~~

The de-taper (``nks_rx_sync_detaper``) sits in the feeder between the
interpolator's output FIFO and the FFT port. At a block's start it loads the
ramp bounds and table bases from the token's ``kind`` and ``gi``, and a
counter of the block's samples then selects the table row. The falling ramp
starts at ``t = G + 3848 - s``, which is 4,096 at ``G`` = 743, one past the
window's last sample, so that only sample 0 is divided there. The bound is
therefore held in 13 bits and compared with the 12-bit counter widened to 13,
so that it never wraps: over the whole range of 556 to 4,712 it lies from
4,002 to 6,080. The same bounds serve the FC window at ``fc_gi`` and a payload
or sound window at ``gi``. The rising bound ``495 - s`` (0 to 93) and the
table bases are used only below GI 744 and on a ramp. The factor and
the sample are registered, one multiply a rail follows, then rounding and
saturation. The three stages move together and hold only while the FFT holds
``in_ready`` low, and the interpolator's output FIFO takes the samples behind
them. The token is not delayed because it stays constant over the block.

=========================== ==========================================================
Resource                    Count
=========================== ==========================================================
Multipliers                 2 of 16 x 17 bits (one a rail)
Table                       94 x 16 bits, constant
Pipeline                    factor select, multiply, round and saturate (3 cycles)
=========================== ==========================================================

Results
~~~~~~~

``make model-top-mode-detaper`` receives the top mode at GI 556 through the
model chain over the noiseless channel and at +150 ppm, with and without the
de-taper. The decoder's limit there is 16 iterations. EVM is that of the
worst payload symbol against the sent points, over carriers 74 to 1,228, and
on the 50 MHz band over 1,229 to 2,047 as well.

========= ========== ========= ======= ========== ============== ==============
Band      Offset     De-taper  PBs     Mean       74 to 1,228    1,229 to
                                       iterations                2,047
========= ========== ========= ======= ========== ============== ==============
30 MHz    none       with      32/32   1.2        -39.3 dB
30 MHz    none       without   32/32   2.3        -34.7 dB
50 MHz    none       with      32/32   1.2        -39.2 dB       -37.5 dB
50 MHz    none       without   32/32   2.0        -35.4 dB       -34.8 dB
30 MHz    +150 ppm   with      32/32   1.4        -39.1 dB
30 MHz    +150 ppm   without   32/32   2.3        -34.9 dB
50 MHz    +150 ppm   with      28/32   4.5        -37.3 dB       -8.9 dB
50 MHz    +150 ppm   without   26/32   6.2        -35.5 dB       -8.9 dB
========= ========== ========= ======= ========== ============== ==============

Over the noiseless channel the de-taper gains 3 to 5 dB, and 4 dB on the 30
MHz band at +150 ppm. On the 50 MHz band at +150 ppm the clock offset limits,
and the gain is 1.8 dB below carrier 1,229 and none above. The decoder needs
about one iteration fewer on average.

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
``W_fc + INFO_LIMIT + 1``. A token in the cycle of that write, the second
after its ``afe_tick``, is still taken. No ``frame_end`` is strobed. Instead
``frame_drop`` is high for one cycle with the frame's ID on ``frame_drop_id``, so that the
top level stops counting the frame in flight. A token that comes later is
ignored. The first payload
window then still lies inside the buffer for any ``gi``.

Impulse detection
-----------------

The short-window power is ``s[n] = sum k = n-15 .. n of x[k]^2`` on the raw
samples (with ``x`` taken as 0 before reset), and sample ``n`` is marked as an
impulse when ``s[n] >= 3 x 2^23``, 13.8 dB above the AGC target over 16
samples. The threshold is set relative to the AGC target and must move with it. The
blank bit written with ``x[n]`` is the mark, but only while the gain is
frozen, so the AGC and detection always see every sample.

The threshold must clear the clean signal's own peaks. The gain settles with
the SYNCP up to 3 dB above the target (see `AGC`_), and the FC and payload
symbols on the 50 MHz band are about 2 dB above the SYNCP, because they fill
1.8 to 50 MHz at the power spectral density that the SYNCP has from 1.8 to
30 MHz. Their mean 16-sample power thus reaches 5.7 dB above the target over
three taps, and within a symbol ``s[n]`` rises up to about 5.5 dB above that
mean. The first threshold, ``2^23`` (9 dB), erased clean FC and payload symbols
on the 50 MHz band.

``make sync-impulse-clean`` sends clean top-mode frames (32 PBs of 520 octets,
4096-QAM at rate 8/9, GI 556) through the channel, converter and synchronizer
models on both bands, over the ideal channel and over three taps, at 50 channel
gains from 0 to -4.9 dB, so that the SYNCP settles across the AGC's whole
window. The highest ``s[n]`` is taken over every 64-sample block that a
window's erasure depends on:

============ =========== ======== ======== ============== ================ =============
Band         Channel     Windows  Erased   Over ``2^23``  Payload mean     Highest ``s``
============ =========== ======== ======== ============== ================ =============
1.8-30 MHz   ideal       6,000    0        2              up to +3.1 dB    +9.7 dB
1.8-50 MHz   ideal       4,000    0        154            up to +5.3 dB    +10.7 dB
1.8-30 MHz   three taps  6,000    0        19             up to +3.3 dB    +9.7 dB
1.8-50 MHz   three taps  4,000    0        331            up to +5.7 dB    +11.1 dB
============ =========== ======== ======== ============== ================ =============

Levels are against the AGC target over 16 samples, and the fifth column counts
the windows that the first threshold would have erased. No clean window of the
20,000 is erased, every one of the 2,000 frames is found, and the highest
``s[n]`` stays 2.7 dB below the threshold. A false-mark rate below one in
20,000 windows is not resolved by this run. The target's second part, under
masks at the commit limits, is given in `Masks at the commit limits`_.

A burst is marked only when its 16-sample power, with the signal under it,
reaches 13.8 dB above the target. A weaker burst reaches the decoder unerased.
By calculation this is the case for most bursts of ``top_channel_impulses``,
which start at four times the payload's RMS and decay.

The marks are also ORed into one flag per 64-sample block ``n div 64``, frozen
gain or not. The preamble block leaves out every averaged period that touches a
flagged block (see `Preamble block`_). A
window is erased when any block that its read range touches holds a mark,
which is why the window waits for its last block to complete. An erased symbol's token has ``erased`` = 1 and the
demapper gives its carriers zero LLRs.

Priority-resolution signals
---------------------------

The channel-access engine holds ``prs_slot`` high during every priority slot
in which it listens. The AGC does not measure those samples, so the gain stays
where the idle medium put it and a PRS at the start of the slot can be
detected within a few hundred samples, even if it clips. A detection whose
``prs_slot`` was high is taken as a PRS. If its probe passes, the unit strobes
``prs_detect`` for one cycle. Either way it returns to search as soon as the
probe result is known, and raises no carrier sense. The probe result comes
about 2,600 samples after ``nd`` (512 samples of capture and the FFT), so the
PRS is reported well before the 3,584-sample slot ends.

A station that does not contend holds ``prs_slot`` low, so it takes a PRS for
a preamble. Carrier sense rises, and the frame then fails by the weak rule of
`Boundary and frame timing`_ one or two periods after the PRS ends.

Carrier sense and end of frame
------------------------------

``cs_busy`` rises in the cycle after the correlator's result for a
detection outside a PRS slot, and is high at the ``afe_tick`` of sample
``nd + 4``. It stays high until the frame ends or fails. The frame's last sample is

``F + 5120 + (4096 + fc_gi) + sym_count * (4096 + gi) + 247 + sample_offset - h``

with ``sample_offset`` and ``h`` of the last payload window (of the FC window
when ``sym_count`` is 0), so only the slip moves it and the shift does not.
``frame_end`` is high for one cycle, with the frame's ID on ``frame_end_id``,
in the cycle of the ``afe_tick`` that follows that sample. Frame information
can come so late that the frame's last sample has passed. ``frame_end`` then
comes in the cycle after the last window's ``bank_take``, or for a SACK in
the second cycle after the token. Carrier sense falls with ``frame_end``.

Search starts again with sample ``frame last + 1 + TAIL_HOLD``, which lets the
last window go into the FFT before a probe block can queue behind it. The
medium is still held by the interframe spaces at that time. When the frame
information of a SACK comes after sample ``frame last + TAIL_HOLD`` has been
taken, ``n0`` is the first sample whose ``afe_tick`` comes in or after the
cycle after the token, as for ``fc_fail``. The start of the next search sets
the phase of the AGC blocks and with it ``ng``, so a sample either way can move
the next detection by one sample when it is held by ``AGC_HOLD``.

States
------

============ ===============================================================
State        What the unit does
============ ===============================================================
search       AGC and correlator run
detected     boundary search, the probe of a PRS, AGC until it settles
frame        preamble block, FC window, frame-info wait, payload windows,
             tail hold
============ ===============================================================

A return to search sets ``n0`` as the table below gives, so nothing before it
reaches the correlator or the AGC. A block that is partly in the FFT when the
unit returns to search is completed first. After a failure or a drop, carrier
sense is low from the ``afe_tick`` of ``n0``. At a frame's end it falls with
``frame_end`` (see `Carrier sense and end of frame`_), and after a failed
FC's token in the second cycle after the token.

=============================== ========================= =============================================
Outcome                         Decided at                ``n0`` of the next search
=============================== ========================= =============================================
weak rule, no boundary          aligned sample ``q``      ``q + RESUME_DELAY``
gain not frozen by ``nc``,      ``nc``                    ``nc + RESUME_DELAY``
no ``M``
no averaged period kept         ``nc``                    ``nc + RESUME_DELAY``
``fc_fail``                     frame-info token          first sample whose ``afe_tick`` comes in or
                                                          after the cycle after the token
SACK information after          frame-info token          as for ``fc_fail``
``frame last + TAIL_HOLD``
no frame information            ``W_fc + INFO_LIMIT``     ``W_fc + INFO_LIMIT + 1``
(``frame_drop``)
frame end                       frame last                ``frame last + 1 + TAIL_HOLD``
PRS slot's detection            probe result              first sample whose ``afe_tick`` comes in or
                                                          after the cycle of the decision
=============================== ========================= =============================================

FFT port
--------

The FFT is shared with the transmitter. The unit raises ``fft_req`` while it
has a block to send or a block in progress, and drives ``fft_valid`` only while
``fft_gnt`` is high. The top level grants the FFT to the receiver only when the
FFT is idle or already running receive blocks, and once granted the grant is
held until ``fft_req`` falls, which the unit does in the cycle after the
drain pulse of its block. Blocks follow the FFT chapter's stream rules.

The unit reads the FFT output for blocks of kind ``SYM_PRS`` only (the probe).

Control structure
-----------------

The unit's control is two modules. ``nks_rx_sync_detect`` holds the state of
`States`_ and everything up to the frame: the sample history (the last sample
written, ``ng`` and the first sample of the search), detection, the probe of a
PRS slot's detection, the peak and the boundary search, the freeze of the AGC,
the outcome and the choice of ``M`` and the kept periods. ``nks_rx_sync_frame``
runs a frame from the preamble block to the tail hold. It starts the averaging
pass, places the FC and payload windows from the drift, waits for the frame
information and ends or drops the frame. It is also the feeder's only client,
so the probe block is started from there.

The detection module enters the frame state with ``F``, ``M``, the kept
periods and the frame ID already in its registers, and the frame module starts
the averaging pass from the first cycle of that state. In the other direction
the frame module reports a return to search and the fall of carrier sense
combinationally, so that ``restart``, ``cs_busy`` and the state change at the
same clock edge as the frame module's own registers. The request for the probe
block crosses combinationally for the same reason.

===================== ========= ==============================================================
Signal                From      Meaning
===================== ========= ==============================================================
``written``           detect    last sample written to the buffer
``detect_index``      detect    ``nd`` of the current detection
``frame_fc_gi``       detect    ``fc_gi`` captured at detection
``next_frame_id``     detect    ID of the next frame, carried by the probe block
``probe_feed``        detect    the probe block goes to the feeder in this cycle
``in_frame``          detect    the unit is in the frame state
``frame_start``       detect    ``F``
``periods_log2``      detect    ``log2 M``
``periods_keep``      detect    kept periods, bit ``p`` for period ``p``
``frame_id``          detect    the frame's ID
``frame_exit``        frame     the frame returns to search at the end of this cycle
``frame_quiet``       frame     carrier sense falls at the end of this cycle
===================== ========= ==============================================================

Both modules read the erasure flags of the front end. The target offset ``D``
is held in the front end, next to the block decision that subtracts it from
``AGC_TARGET``.

The detection module keeps the peak search in the registers of ``np`` and
``X[np]`` and a flag that is set once the result of ``nd + 511`` has been
taken. For each correlator result of the search it compares ``X[n]`` with the
register and, beside that compare, tests ``n - np >= PEAK_LEAD`` on the
registered ``np``. A result above the register becomes the peak and cannot
end the search, so the search ends on the first result at or after
``nd + 511`` that lies ``PEAK_LEAD`` or more samples after the registered peak
and is not above it. The three tests run side by side, and the first
boundary test at ``np + 512`` is set in the same cycle. An assertion checks
that every result of the search comes before ``np + 512``, and a cover point
marks a search that runs on past ``nd + 511``.

``make synth TOP=nks_rx_sync`` on this structure meets 2,500 ps with 5 ps to
spare, with 57,100 cells of which 14,574 are registers (24,479.4 um²). Its
latest path runs from the drift distance into the drift product of the frame
module, outside the peak search. The scaling of ``Den`` in the averaging pass
takes two cycles. ``Den`` is final three cycles before the divider loads it,
so the estimate's timing does not change (asserted). With the scaling in one
cycle an earlier RTL of the unit missed the clock by 32 ps in that pass. The
unit was not laid out again.

Ports
-----

``nks_rx_sync`` has the parameter ``CFG`` and the type parameters
``frame_tok_t``, ``sym_tok_t`` and ``fft_tok_t``, with the defaults of
``nks_pkg``.

====================== ====== ===================== ===========================================
Port                   Dir    Type                  Use
====================== ====== ===================== ===========================================
``clk``                in     logic                 400 MHz clock
``rst_n``              in     logic                 asynchronous reset, active low
``afe_tick``           in     logic                 sample strobe, every fourth cycle
``adc_data``           in     signed [11:0]         ADC sample, valid with ``afe_tick``
``afe_gain``           out    logic [5:0]           receive gain, 1 dB a step
``fc_gi``              in     logic [12:0]          ``ROBO_GI``, guard interval of the FC symbol
``frame_valid``        in     logic                 frame-info token (pulse)
``frame_tok``          in     ``frame_tok_t``       frame information
``fft_req``            out    logic                 the unit wants the FFT
``fft_gnt``            in     logic                 the FFT is the receiver's
``fft_valid``          out    logic                 FFT input sample offered
``fft_ready``          in     logic                 the FFT's ``in_ready``
``fft_re``             out    signed [15:0]         real rail
``fft_im``             out    signed [15:0]         imaginary rail
``fft_last``           out    logic                 sample 4,095 of a block
``fft_tok``            out    ``fft_tok_t``         block token, ``inverse`` = 0
``fft_drain``          out    logic                 one-cycle pulse after a block
``bank_ready``         in     logic                 the channel estimator has a free bank
``bank_take``          out    logic                 a bank is claimed for the next block
``fft_out_valid``      in     logic                 FFT output sample
``fft_out_re``         in     signed [15:0]         output real rail
``fft_out_im``         in     signed [15:0]         output imaginary rail
``fft_out_bin``        in     logic [11:0]          output bin
``fft_out_last``       in     logic                 last output of a block
``fft_out_tok``        in     ``fft_tok_t``         output token
``sco_valid``          out    logic                 ``sco_q`` is new (pulse)
``sco_q``              out    signed [15:0]         clock-offset estimate
``sco_frame_id``       out    logic [7:0]           frame of the estimate
``period_wr_valid``    in     logic                 a reference sample from the shaper (pulse)
``period_wr_active``   in     logic                 1 writes the active copy, 0 the shadow
``period_wr_addr``     in     logic [8:0]           period sample
``period_wr_sample``   in     signed [15:0]         sample value, only its sign is kept
``mask_swap``          in     logic                 exchange the active and shadow copies
``syncp_keep``         in     logic [143:0]         bit ``m - 10`` set when SYNCP carrier ``8m`` is kept
``syncp_level``        in     logic [3:0]           ``D`` of the staged mask, loaded at ``mask_swap``
``preamble_ready``     in     logic                 detection is allowed
``prs_slot``           in     logic                 a priority slot in which the station listens
``prs_detect``         out    logic                 a PRS was detected (pulse)
``cs_busy``            out    logic                 physical carrier sense
``frame_end``          out    logic                 the frame's last sample has passed (pulse)
``frame_end_id``       out    logic [7:0]           its frame ID
``frame_drop``         out    logic                 no frame information by the deadline (pulse)
``frame_drop_id``      out    logic [7:0]           its frame ID
====================== ====== ===================== ===========================================

Reset
-----

``rst_n`` clears the sample counter, the state (search with ``n0 = 0``), the
correlator sums, the AGC (``afe_gain`` = 32, a new block from sample 0), the
impulse window and flags, the frame ID counter, the probe and its kept set, the target offset
``D`` (to 0), the feeder and
the FFT port. While ``rst_n`` is low, ``fft_req``, ``fft_valid``,
``fft_drain``, ``bank_take``, ``sco_valid``, ``prs_detect``, ``cs_busy``,
``frame_end`` and ``frame_drop`` are low. Both reference copies are set to the SYNCP signs. The sample buffer, the
average memory, the correlator's sample ring and its one-period delay memory
are not cleared, which is safe because nothing before ``n0`` is read. A frame being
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
that samples reach the correlator exactly four cycles apart and that no
reference write comes with ``mask_swap``. The probe asserts that two swaps
are at least 10 cycles apart and that its last captured sample was written 10
cycles before its correlator result, which its swap timing relies on. The interpolator asserts that a
block starts only when the previous one has drained, that the first whole
part lies in -5 to 4, that every step is 0, 1 or 2 samples and the queue holds
it, and that its output FIFO is never pushed full and holds a sample until the
FFT takes it.

Verification
------------

The unit testbench runs the reference model's synchronizer
(``nks::sync::Synchronizer``) over the ADC samples that the unit received, with
the frame information and the reference port's writes at the samples where
the unit got them, and compares the gain at every ``afe_tick``, every block
that enters the FFT (token and all 4,096 samples on both rails), every
``sco_q``, the cycle of every ``frame_end`` and every ``frame_drop``, every
carrier-sense span and the first sample of every search, to the end of the
run. The testbench takes the first sample of a search from the unit's sample
write, where it is marked. It also runs its own
coding of this chapter's decisions, written separately, and compares the unit
with that too. Where a PRS's probe decides, search restarts at a sample that
depends on the FFT's timing, which the testbench reads from the unit. The
results are also checked against the true timing of the channel, which does
not depend on the chapter. The testbench drives the unit with the FFT behind
it, PPDUs of sound frames from the model's transmitter, the channel and AFE
models of the loopback harness, random FFT grant delays and estimator banks
held for random times. The tone levels below are against the SYNCP's power.

============================ ===============================================================
Test                         Checks
============================ ===============================================================
``rx_sync_frames``           Two PPDUs at a random level from -20 to +10 dB, with noise 30 dB
                             (two runs 10 dB) below the SYNCP and in half the runs three
                             channel taps. Every block, gain, estimate and end against the
                             chapter, ``F`` within 24 samples of 32 before the true start
                             (40 with taps or at 10 dB), no gain change from the boundary
                             while ``cs_busy`` is high. One run has ``fc_gi`` 556, so the FC
                             window is shifted too.
``rx_sync_tone``             A steady tone at 9.765625 MHz alone for 60,000 samples: no
                             detection, no carrier sense, no PRS, no block.
``rx_sync_offgrid``          The same a fifth of a carrier spacing off the grid.
``rx_sync_tone_frames``      Two PPDUs under that tone at -10 dB (one run -5 dB): both
                             received.
``rx_sync_tone_strong``      The same at 0 dB.
``rx_sync_tone_miss``        Two seeds at -10 dB that lost a frame with the lag-512
                             detector.
``rx_sync_tones``            One or two tones at 0 dB and -3 dB, on and off the grid
                             (3.32, 5.01, 9.77, 14.65, 21.23 and 27.34 MHz), noise 15 or
                             20 dB below the SYNCP: both PPDUs received.
``rx_sync_tone_above``       The 9.765625 MHz tone at +10 dB: both PPDUs received.
``rx_sync_impulse``          Bursts 20 dB above the SYNCP on the SYNCP/SYNCM boundary and
                             inside payload symbol 0's window: ``F`` within 40 samples, only
                             symbol 0 erased, everything against the chapter.
``rx_sync_impulse_boundary`` A 200-sample burst 30 dB above the signal centred on the
                             crossfade: the frame received, no averaged period holding the
                             burst.
``rx_sync_impulse_periods``  The same burst centred in each averaged period in turn.
                             The frame received, its preamble block the mean of the periods
                             without the burst.
``rx_sync_impulse_mains``    The burst locked to the mains phase at a random place in the
                             preamble: received as above, or lost with carrier sense dropped
                             where every averaged period holds it.
``rx_sync_boundary``         Search started by a reset so that detection comes at the first
                             sample it may, two or three periods before the boundary.
``rx_sync_sco``              150 ppm either way over five payload symbols at GI 556: ``q``
                             within 20% of the true offset, every window's slip
                             (``sample_offset - h``) within the estimate's error of the
                             true drift, and at least two slips by the last symbol.
``rx_sync_long``             As ``rx_sync_sco`` over the longest frame, 4,095 payload
                             symbols at GI 556, at +150 and -150 ppm. Not in ``make test``.
``rx_sync_prs``              Two priority slots, a PRS in the first: one ``prs_detect`` before
                             the first slot ends, no carrier sense, the probe against the
                             chapter.
``rx_sync_prs_mask``         A mask and its reference swapped in before two priority slots,
                             random values on ``syncp_keep`` in every other cycle, and the
                             mask's PRS, noise or a tone in the first slot. Masks: none, 12
                             isolated notched SYNCP carriers, every fourth, alternate blocks
                             of four, the lower half of the band, five kept pairs (``U`` = 0)
                             and three random notches. One ``prs_detect`` before the slot
                             ends where the PRS has ``U >= PROBE_FLOOR``, none otherwise,
                             no carrier sense, and every block and report against the
                             chapter.
``rx_sync_reset``            Reset in the middle of the first frame's payload, then a clean
                             frame against the chapter.
``rx_sync_fcfail``           A failed FC: no payload read, carrier sense dropped, then the
                             next frame's blocks.
``rx_sync_late``             Frame information that never comes: search restarts after
                             ``W_fc + INFO_LIMIT`` with one ``frame_drop`` of the frame's ID,
                             and the next frame against the chapter.
``rx_sync_late_info``        A SACK's frame information after the ``afe_tick`` of sample
                             ``frame last + TAIL_HOLD`` less one, of that sample and of the
                             next, and once in the tick's own cycle. A data frame's after
                             the tick of ``W_fc + INFO_LIMIT`` less one, of that sample (two
                             and three cycles after it) and of the next. Its tail hold ends
                             after that deadline (1,051 samples after it at GI 556), so its
                             information cannot come later. Then a second frame, all
                             against the chapter.
``rx_sync_lost``             A frame whose level rises 3.5 to 6 dB a period from detection,
                             so no block keeps the gain by ``nc``, and one with a 30 dB burst
                             in each averaged period, each burst starting after the gain is
                             frozen. Each is lost with carrier sense and the search ending
                             ``RESUME_DELAY`` after ``nc``, and the next frame received, all
                             against the chapter.
``rx_sync_lost_fc``          The burst case of ``rx_sync_lost`` at a seed where the search
                             after the lost frame establishes a frame in that frame's FC
                             symbol (listed as known failing).
``rx_sync_reference``        A reference for a notched mask written into the shadow copy, the
                             active copy overwritten with inverted signs, ``mask_swap``, and
                             the new shadow overwritten again, all before the first PPDU:
                             both PPDUs of that mask received against the chapter.
``rx_sync_level``            As ``rx_sync_reference`` with a mask that keeps one block of 18
                             SYNCP carriers at either end of the band, its ``D`` (5) on
                             ``syncp_level`` with the swap and random values on it in every
                             other cycle, and PPDUs with that mask's preamble: both received
                             against the chapter. Two runs swap on the write of the last
                             sample of an AGC block in the idle medium and one sample after
                             it.
``rx_sync_level_ramp``       The same with four runs of six kept SYNCP carriers every 36
                             (``D`` = 4), where the first frame is detected on the ramp and
                             timed on a sidelobe (listed as known failing).
``rx_sync_sidelobe``         A mask's reference, kept set and ``D`` swapped in after a reset
                             placed so that the model detects at the first sample it may on a
                             positive sidelobe above ``DETECT_RATIO``, at lags of -32, -55
                             and -25 (masks of product runs 746, 519 and 520), -62 and +62
                             (alternate blocks of four) and +35 (run 707). The model takes the
                             peak on the aligned sample, and the frame is received on the true
                             timing with every block equal to the model.
============================ ===============================================================

No unit test sends a PRS outside a listening slot. That case, with the weak
rule deciding, is run at the top level by the second runs of
``make test-top_loopback_clean`` and ``make test-top_loopback_awgn``, whose
first frame has priority 1, so the receiving station hears the sender's PRS
without contending. A search that lasts longer than 32,768 samples, half the
range of the unit's sample index, is run by ``make test-top_loopback_reset``.
At the top level ``make test-top_sync_tones``, ``test-top_sync_tone_above``
and ``test-top_sync_burst`` send frames from one station to the other under
the same tones and bursts. The sending station must then also keep its own
carrier sense low in the CSMA region.

``make sync-figures`` runs the synchronizer model alone over 100 sound frames
at a SYNCP 7 dB below the noise over 0 to 50 MHz, and over 10^7 samples each of
noise alone, the 9.765625 MHz tone alone and the tone a fifth of a carrier
spacing off the grid. A SYNCP 7 dB below that noise is an Es/N0 of -4.5 dB on
its carriers, where MINI-ROBO reaches a PB error rate of about 10^-2 (the
quick accuracy study gives 0.14 at -5.0 dB). The unit matches the model on
every detection of the runs above.

At that SNR detection comes at the second aligned sample, 767 samples into
the PPDU, in 68 of the 100 frames, where ``X`` holds one SYNCP period and the
ramp, and one period later in 31 of the others. The next aligned sample's
``X`` sums two whole periods, so the leading edge of its main lobe at
``nd + 511`` often reads larger than ``X[nd]``. A search that stopped at
``nd + 511`` took the peak there and missed 18 of 100 frames, 17 of them by
the weak rule one sample off the aligned phase. Running on past a rising peak
takes these frames on the aligned sample, and 1 of 100 is missed.

Results of ``make test-rx_sync_frames``, the other targets above and
``make sync-figures``:

==================================== ==============================================
Figure                               Result
==================================== ==============================================
``F`` against 32 before true start   0 to +1 sample in every run, with noise, taps,
                                     tones and impulses
``q`` at 150 ppm (true 2,517)        2,468 to 2,533 in magnitude
PRS report after the slot start      2,887 and 2,917 samples, slot 3,584, and 2,887
                                     to 3,439 under masks (``rx_sync_prs_mask``)
missed frames at -7 dB               1 of 100
false detections, 10^7 samples       0 on noise, 0 on the tone on the grid, 0 on
                                     the tone off it
last payload sample into the FFT     2,229 to 2,916 cycles after ``frame_end``
longest frame, last window's slip    -2,803 at +150 ppm (``q`` -2,468), 2,851 at
                                     -150 ppm (``q`` 2,510), every one of the
                                     4,098 blocks equal to the model
                                     (``make test-rx_sync_long``, before the
                                     interpolator)
window read                          4,096 cycles from a block's first sample into
                                     the FFT to its last
==================================== ==============================================

With the FFT's latency of 4,124 cycles the last payload bin leaves the FFT at
most about 7,000 cycles after the frame's last sample. Below GI 744 the last
window ends up to ``h`` samples after the frame's last sample (94 at GI 556,
376 cycles), which the largest figures above include.

``make sync-prs-figures`` measures the probe under notch masks in the model. It
runs the probe alone on 100,000 probe blocks each of noise, of a tone on a
SYNCP carrier and of a tone at a random frequency over the SYNCP band (noise
30 dB below the tones), and counts the blocks that pass. It then runs the whole
synchronizer over 100 priority slots per mask and content, with the mask's
reference and kept set swapped in before the slot. A slot holds the mask's PRS
at 10, 5 or 0 dB, noise alone as strong as the SYNCP or a tone alone as strong
as the SYNCP at a random frequency, and the table counts the slots with a PRS
report. The PRS's SNR is against the reset mask's SYNCP power over 0 to 50 MHz,
so a mask's notches take power from the PRS. The masks are those of the
``top_review_mask_*`` runs and of ``rx_sync_prs_mask``, every eighth, sixth or
fourth SYNCP carrier notched, and four or six runs of six kept SYNCP carriers,
which give ``U`` at and just above ``PROBE_FLOOR``.

===================== ==== === =========== ======== ========= ========= ======== ======== ========== =========
Mask                  Kept U   Probe noise Probe on Probe off PRS 10 dB PRS 5 dB PRS 0 dB Slot noise Slot tone
===================== ==== === =========== ======== ========= ========= ======== ======== ========== =========
none                  144  142 0           0        71060     100       100      39       0          0
12 isolated           132  106 0           0        70857     100       100      35       0          0
every 8th             126  90  0           0        70905     100       100      37       0          0
every 6th             120  72  1           2        71631     100       100      42       0          0
every 4th             108  36  3           2        58643     100       100      9        0          0
blocks, first kept    72   36  4           2        57690     100       100      13       0          0
blocks, first notched 72   36  5           2        57568     100       100      12       0          0
upper half kept       72   70  3           1        69433     100       100      35       0          0
lower half kept       72   70  2           1        68676     100       100      42       0          0
4 runs of six         24   16  2           1        26433     99        61       1        0          0
6 runs of six         36   24  2           3        37461     100       83       3        0          0
sparse pairs          10   0   0           0        0         0         0        0        0          0
notches over pairs    114  104 0           0        72647     100       100      43       0          0
3 random notches 1    140  134 0           0        71042     100       100      35       0          0
3 random notches 2    133  125 0           0        72035     100       100      39       0          0
3 random notches 3    141  135 0           0        70565     100       100      36       0          0
===================== ==== === =========== ======== ========= ========= ======== ======== ========== =========

A PRS with at least 36 usable carriers was found in every slot at 10 and 5 dB,
and at 16 and 24 usable carriers in 99 and 100 of 100 at 10 dB. On noise the
probe alone passes at most 5 blocks in 100,000 at any mask with a usable
carrier, and none with 104 or more. No slot of noise or of a tone reported a
PRS. A tone off the SYNCP grid passes the probe
alone in 57% to 73% of blocks above 24 usable carriers, because its leakage
into the SYNCP bins has a linear phase that the second difference removes.
Only detection keeps a tone from the probe.

Channel estimate
----------------

The channel estimator is specified in the chapter "Channel estimation and equalization".
