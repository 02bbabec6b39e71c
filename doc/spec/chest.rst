Channel estimation and equalization
===================================

The channel estimator (``nks_chest``) sits between the FFT and the demapper on
the receive side. It keeps the FFT output of the last two symbols in a
frequency-domain buffer, estimates the channel of each frame from the preamble
and refines it once the FC has been decoded, and equalizes every FC, payload
and sound symbol with one complex multiply per carrier. It tracks the
sample-clock phase ramp from symbol to symbol and attaches an SNR weight to
every carrier. For sound frames it also measures the error of every carrier
against the known PN fill, for the tone-map estimator.

This chapter fixes every bit of the outputs. The bit-true model follows it.

Channel and notation
--------------------

The channel ``H[k]`` of carrier ``k`` is the ratio of the receive FFT's bin
``k`` to the mapper's point on that carrier, both as real numbers (the bin as
mantissa times ``2^E``, the point with 1.0 at 8,192), after the phase ramp
below has been removed from the bin. The ramp includes the
``exp(-j * 2 * pi * k * 496 / 4096)`` of the receiver's window position from
the symbol chapter. That phase turns by almost a full turn between preamble
carriers, so it must be gone before the estimate is interpolated.

Integer operations used below:

- ``Rh(v, s)`` rounds ``v / 2^s`` to the nearest integer with halves upwards,
  ``(v + 2^(s-1)) >>> s`` for ``s >= 1``, and is ``v`` for ``s = 0``.
- ``sat(v, w)`` clamps ``v`` to ``-2^(w-1) .. 2^(w-1) - 1``.
- ``F(v)`` is the 5-bit float of an integer ``v > 0``. With
  ``p = floor(log2 v)``, its mantissa is ``f = floor(v / 2^(p-4))`` for
  ``p >= 4`` and ``v * 2^(4-p)`` otherwise, and its exponent is ``x = p - 4``,
  so ``16 <= f <= 31`` and ``v`` is about ``f * 2^x``. ``F(0)`` is a separate
  zero value.
- A quarter turn by ``q`` (0 to 3) of ``(a, b)`` gives ``(a, b)``,
  ``(b, -a)``, ``(-a, -b)`` and ``(-b, a)``, which is a multiplication by
  ``(-j)^q``. It is exact, with one more bit than its input.

``phi[k]`` is the reference phase of carrier ``k`` from the modulation
chapter, in multiples of ``pi/4``.

Widths follow from the configuration struct:

================= ========================= ======= ===============================
Quantity          Width                     Shipped Meaning
================= ========================= ======= ===============================
``Y``             ``fft_width``             16      FFT bin per rail, block exponent
``Y'``            ``fft_width + 3``         19      bin after the ramp, 2 fraction bits
``H``             ``fft_width + 2``         18      channel, two fraction bits
``c``             ``fft_width``             16      coefficient mantissa per rail
``z``             ``eq_width``              14      equalized point per rail
weight            ``snr_width``             8       SNR weight (demapper chapter)
================= ========================= ======= ===============================

``H`` values are in units of ``2^(E_H - 2)``, where ``E_H`` is the block
exponent of the frame's preamble block.

Frequency-domain buffer
-----------------------

The FFT delivers bins in bit-reversed order, one a cycle, with the bin number
on ``out_bin`` and no ready. Of every receive block (token ``inverse`` = 0) the
estimator keeps bins 0 to 2,047 and drops the rest, which only mirror them.
For FC, payload and sound symbols it writes bin ``b`` at address ``b`` of one
of two banks, each 2,048 words of two ``fft_width`` rails, together with the
block's token and exponent. Reading a bank at ascending addresses gives the
carriers in natural order, so no other reordering is needed.

The banks are used in turn. A bank is free, filling (the FFT writes it),
full, or in use (it is read). Each bank is a single-port RAM, which the FFT
writes while the other bank is read. Because the FFT cannot be stalled, the
sync unit must hold a bank before it starts a block into the FFT: the
estimator raises ``bank_ready`` while a bank is free and not yet claimed, and
the sync unit claims one with a one-cycle ``bank_take`` before the first
sample of an FC, payload or sound block. The claim is released when the
bank's symbol has been processed. Preamble blocks never take a bank.

Banks are processed strictly in arrival order, so a payload symbol can wait
in one bank while the FC symbol of its frame waits in the other for the
decoded FC. The sync unit's sample buffer absorbs that wait, as the receive
chapter requires.

Preamble estimate
-----------------

The sync unit feeds the FFT one preamble block per frame (token kind
``SYM_PREAMBLE``, ``gi = fc_gi``): the average of its SYNCP periods, 512
samples, repeated eight times and aligned with the FC window, as the receive
chapter defines it. Relative to a block that starts at a SYNCP period
boundary, bin ``8m`` is then turned by ``exp(j * 2 * pi * m * (G - 504) / 512)``,
where ``G`` is the token's ``gi``. The estimator turns it back first, with the
angle index ``a = 8 * ((m * (504 - G)) mod 512)`` of the ramp's table (see
`Phase ramp`_):

    ``Yr = Rh(yr * cs - yi * sn, 14)``, ``Yi = Rh(yr * sn + yi * cs, 14)``

The angle is exact, because ``a`` is an integer. Bin ``8m`` then carries the
channel of carrier ``8m`` times the preamble carrier's phase and its
amplitude of ``sqrt(8)``, with no window phase.

For the 144 SYNCP carriers, ``m`` = 10 to 153, the turned bin ``(Yr, Yi)``
with ``q = floor(phi[8m] / 2)`` gives, with ``(ar, ai)`` its quarter turn by
``q``:

- ``phi[8m]`` even: ``Hp[m] = (Rh(ar * 11585, 13), Rh(ai * 11585, 13))``
- ``phi[8m]`` odd: ``Hp[m] = (ar + ai, ai - ar)``

Both are saturated to 18 bits. 11,585 is ``2^15 / sqrt(8)``, and the odd case
is the rotation by ``-pi/4`` whose ``1/sqrt(2)`` cancels against the
``sqrt(8)`` exactly. ``E_H`` is the preamble block's exponent.

The estimator also keeps the preamble power ``Sp = F(sum over m of
(Hp_r[m]^2 + Hp_i[m]^2))``, the sync unit's sample-clock slope (below) and
``E_H`` with the estimate. It has room for two preamble estimates, used in
turn, so the next frame's preamble may arrive while the previous frame's FC
still waits for its reference.

Preamble preparation
~~~~~~~~~~~~~~~~~~~~

The sync unit's frame start comes up to a few tens of samples early, and the
channel's own delay adds to that. A delay of ``d`` samples turns carrier ``k``
by ``exp(-j * 2 * pi * k * d / 4096)``, which is 0.39 rad between SYNCP carriers
at ``d`` = 32. A straight line between two such points cuts the arc, and
carriers below 80 and above 1,224, which hold the outermost estimate, are
turned against it. We therefore measure the delay from the phase step between
neighbouring SYNCP carriers, remove that slope from the estimate before it is
interpolated, and add the same delay to the ramp of every symbol of the frame,
so the bins lose the slope as well.

The preparation runs when the frame's FC symbol reaches the head of the banks,
before its pass. It reads the notch mask of the symbol token's band, and SYNCP
carrier ``8m`` is valid if the mask does not notch it. The preamble obeys the
same mask, so a notched SYNCP carrier carries no energy. The host counts a
receive frame in flight from preamble detection, so the committed mask is the
one the preamble was sent with.

#. Phase step. Over ``m`` = 10 to 152 with carriers ``8m`` and ``8m + 8``
   both valid, ``C = sum of Hp[m + 1] * conj(Hp[m])``, exact, 46 bits a rail.
#. Angle. ``z`` is the angle of ``C`` in ``2^-20`` turns from 18 vectoring
   CORDIC steps. With ``(x, y) = C``, and ``x, y, z`` replaced by
   ``-x, -y, 2^19`` first if ``x < 0`` (``z`` = 0 otherwise), step ``i`` = 0
   to 17 takes ``dx = y >>> i`` and ``dy = x >>> i`` (arithmetic shifts) and
   sets ``(x, y, z)`` to ``(x + dx, y - dy, z + A[i])`` if ``y >= 0``, else
   to ``(x - dx, y + dy, z - A[i])``, with
   ``A[i] = round(2^20 * atan(2^-i) / (2 pi))`` (131,072, 77,376, 40,884 and
   so on down to 1). ``z`` wraps to a signed 20-bit value, and is 0 if ``C``
   is zero.
#. Delay. ``n = -Rh(z, 8)``, in eighths of a sample (``d = -512 z`` turns),
   and ``D_p = n * 2^17`` in units of ``2^-20`` samples. Whole eighths make
   the turn of every SYNCP carrier an exact angle index of the ramp table.
#. Slope removal. A valid carrier's ``Hq[m]`` is ``Hp[m]`` rotated as the
   preamble bins are, ``Rh(yr * cs - yi * sn, 14)`` and
   ``Rh(yr * sn + yi * cs, 14)``, with the ramp table's angle index
   ``(m * n) mod 4096``, and saturated to 18 bits.
#. Fill. A masked carrier between valid carriers ``b < m < a`` lies on their
   line. With ``L = a - b`` and ``R[L] = round(2^24 / L)`` (2 to 144),
   ``w = Rh((m - b) * R[L], 8)`` and, per rail,
   ``Hq[m] = sat(Hq[b] + Rh((Hq[a] - Hq[b]) * w, 16), 18)``. A masked carrier
   with a valid carrier on one side only takes that carrier's value, and with
   none the value (0, 0).

We call the result the prepared estimate. Its residual delay, the
prepared delay against the delay that the same step gives on the noiseless
channel, is at most 1/16 of a sample from the rounding to eighths plus the
noise of the step. Over the unit tests' three-tap channels at 45 dB, with the
frame start 0 to 41 samples early and runs of up to 25 masked SYNCP carriers,
it was at most 0.064 samples (``make test-chest_bands``, ``test-chest_events``,
``test-chest_rate`` and ``test-chest_weights``). A slope of that size turns
neighbouring SYNCP carriers by less than 0.001 rad. The preparation takes
about 470 cycles.

Interpolation
~~~~~~~~~~~~~

The preamble estimate of carrier ``k``, ``Hi(k)``, is built from the
prepared estimate:

- ``Hq[10]`` for ``k`` < 80,
- ``Hq[m]`` for ``k = 8m``, and
  ``Rh((8 - r) * Hq[m] + r * Hq[m + 1], 3)`` per rail for ``k = 8m + r``,
  ``r`` = 1 to 7, up to carrier 1,224,
- ``Hq[153]`` for 1,225 to 1,228 in the 30 MHz band.

In the 50 MHz band, carriers 1,225 to 2,047 have no preamble estimate. We call
them FC-only carriers.

Phase ramp
----------

The estimator keeps a timing drift ``D`` (signed 32 bits, in units of
``2^-20`` samples) and a slope ``eps`` (signed 24 bits, in ``2^-32`` samples a
sample). ``D`` is the delay of the true symbol timing against the nominal
timing, and it grows when the transmitter's sample clock is slower than ours.
The sync unit gives the starting slope as ``q`` on ``sco_q``, in ``2^-24``
samples a sample with the same sign, and pulses ``sco_valid`` before the
preamble block leaves the FFT. The estimator keeps ``q * 2^8`` from the last
pulse and stores it with the preamble estimate at the block's last sample.
The sync unit gives 0 for an estimate beyond 200 ppm and for a preamble of
one SYNCP period (receive chapter), and the tracking loop then starts from a
zero slope.

At the start of each symbol's processing, ``D`` advances by the time from the
previous window:

- FC symbol: ``eps`` is loaded from the preamble's slope and
  ``D = D_p + Rh(eps * (4360 + G), 12)``, where ``G`` is the token's ``gi``
  and ``D_p`` the delay of the preamble preparation. 4,360
  samples separate the centre of four averaged SYNCP periods (frame sample
  2,560) from the centre of the FC window at a zero guard interval. With two
  or one averaged periods the centre is 512 or 768 samples later, which is
  left to the refinement and the tracking loop. With two periods at 40 ppm
  they take it out (``make test-chest_periods``). With one period the sync
  unit gives no slope, and the loop does not take up 40 ppm (known issues).
- Payload and sound symbols: ``D = D + Rh(eps * (4096 + G), 12)``.

The ramp of the symbol is ``tau = D - o * 2^20 + 496 * 2^20`` (32 bits,
wrapping), where ``o`` is the token's ``sample_offset`` (signed, 13 bits). Subtracting the
integer offset means a window slip changes ``tau`` by exactly one sample and
the phase of every carrier stays continuous. The constant 496 removes the
window position. For carrier ``k`` the phase word is
``ph = k * tau mod 2^32`` (turns times ``2^32``), the angle index is
``a = ((ph + 2^19) >> 20) mod 4096``, and the rotated bin is

    ``Y'r = Rh(yr * cs - yi * sn, 12)``, ``Y'i = Rh(yr * sn + yi * cs, 12)``

with ``cs = round(16384 * cos(2 pi a / 4096))`` and
``sn = round(16384 * sin(2 pi a / 4096))``, rounding halves away from zero.
The table is built by symmetry from a quarter-wave sine table of 1,025 entries,
generated by ``scripts/gen_chest_tables.py`` into
``rtl/chest/nks_chest_tables_pkg.sv``. The generator checks the symmetric
construction against the formula for every ``a``.

Estimate and coefficients
-------------------------

FC symbol
~~~~~~~~~

The FC symbol is equalized as soon as it arrives, from the preamble estimate
alone: ``H = Hi(k)``. An FC-only carrier gets the point (0, 0) and weight 0,
which the demapper treats as no information. The FC diversity copier puts
every FC bit on the first 128 used carriers, all of which lie below 30 MHz
unless the mask leaves fewer than 128 there.

FC refinement
~~~~~~~~~~~~~

When the FC has been decoded, the transmit bit path re-encodes it and sends
the ``2U`` bits of its FC item, ``U`` being the frame's used carriers. The
bits of a beat above its ``count`` are not defined and must be ignored. When
``U`` is odd the bit path's last beat carries two such bits, and keeping them
would spoil the reference of the next frame's first carrier. The
estimator then walks the FC symbol a second time, in the band of the
frame-info token with the FC's frame ID, and for used carrier ``i`` (counted
from 0) takes bits ``bI = 2i`` and ``bQ = 2i + 1`` of the item. The QPSK point
sits at angle ``a_X`` times ``pi/4``, with ``a_X`` = 1, 3, 5 and 7 for
``(bI, bQ)`` = (1, 1), (0, 1), (0, 0) and (1, 0), and the transmitted point is
at ``n = (phi[k] + a_X) mod 8``.

With ``(gr, gi)`` the quarter turn of ``Y'`` by ``floor(n / 2)``:

- ``n`` even: ``Hf = (gr, gi)``
- ``n`` odd: ``Hf = (Rh((gr + gi) * 23170, 15), Rh((gi - gr) * 23170, 15))``

saturated to 18 bits (23,170 is ``2^15 / sqrt(2)``). If the FC block's
exponent ``E_F`` differs from ``E_H``, ``Hf`` is first multiplied by
``2^(E_F - E_H)``, rounded by ``Rh`` for a negative power and saturated to 18
bits for a positive one.

The refined channel and the carrier's residual ``e`` are:

============================ =============================== ================================
Carrier                      ``H``                           ``e``
============================ =============================== ================================
with a preamble estimate     ``Hi + Rh(Hf - Hi, 1)``          ``Hf - Hi``
FC-only                      ``Hf``                          ``Hf - Hf`` of the previous used
                                                             carrier
============================ =============================== ================================

The preamble estimate has the lower noise, because it is averaged over
several periods, but linear interpolation across eight carriers misses the
channel's curvature. The equal weighting halves that bias at a small cost in
noise. It also halves the timing drift between the preamble and the FC symbol
that a slightly wrong sample-clock slope leaves in ``Hf - Hi``. A quarter share
for the FC gave 0.1 to 0.9 dB more estimator error in every run of the unit
tests below, so the share stays at one half. An FC-only carrier's ``H`` carries the full noise of one symbol,
which the residual of neighbouring carriers measures (its variance is twice
the bin noise, the same as the equalized point's noise from a noisy ``H``).

Reciprocal
~~~~~~~~~~

The coefficient also removes the mapper's reference phase, so it is the
reciprocal of ``G = H * exp(j * phi[k] * pi / 4)``. With ``(tr, ti)`` the
quarter turn of ``H`` by ``(4 - floor(phi[k] / 2)) mod 4``, which multiplies
it by ``j^floor(phi[k] / 2)``:

- ``phi[k]`` even: ``G = (tr, ti)``
- ``phi[k]`` odd: ``G = (Rh((tr - ti) * 23170, 15), Rh((tr + ti) * 23170, 15))``

both saturated to 18 bits. The coefficient ``1/G = conj(G) / |G|^2`` is then computed, with
``Gr`` and ``Gi`` for ``Hr`` and ``Hi`` below:

#. ``P = Gr^2 + Gi^2`` (36 bits unsigned). If ``P`` = 0 the coefficient is
   zero with ``h`` = 0, and the carrier's weight is 0.
#. ``p = floor(log2 P)`` (0 to 35), and ``xm = P * 2^(16 - p)``, truncated, in
   65,536 to 131,071 (1.0 to 2.0 with 16 fraction bits).
#. Seed ``r0 = SEED[(xm >> 10) mod 64]``, with
   ``SEED[i] = round(2^23 / (129 + 2i))``, the reciprocal of the middle of
   its interval (65,028 for ``i`` = 0, 32,897 for ``i`` = 63).
#. One Newton-Raphson step: ``t = Rh(xm * r0, 16)``, ``u = 131072 - t``,
   ``r1 = Rh(r0 * u, 16)``.
#. With ``g = floor(p / 2)`` and ``h = p - g``:
   ``cr = sat(Rh(Gr * r1, g + 2), 16)`` and
   ``ci = sat(Rh(-Gi * r1, g + 2), 16)``.

The coefficient stands for ``(cr, ci) * 2^-(h + 14)`` per unit of ``H``. Its
magnitude lies between 11,585 and 23,170, so the saturation never acts, and
the seed's relative error of at most 2^-7 leaves at most 2^-13 after the step.
The carrier's power is kept as ``S = F(P)``.

The refinement writes ``(cr, ci, p, S)`` for every used carrier into the
coefficient store. The FC symbol's own pass computes the same quantities from
``Hi`` on the fly and stores nothing. Because ``|G| = |H|``, the weights
below do not depend on the turn.

Equalizer
---------

Every used carrier of every FC, payload and sound symbol gets one complex
multiply:

    ``wr = Y'r * cr - Y'i * ci``, ``wi = Y'r * ci + Y'i * cr``

    ``s = h + 3 - (E_Y - E_H)``

    ``z = sat(Rh(w, s), eq_width)`` for ``s >= 1``, ``sat(w * 2^-s, eq_width)``
    otherwise, per rail

``E_Y`` is the symbol's block exponent. With ``eq_width`` = 14 the result has
1.0 at 2,048, the demapper's scale. Payload and sound symbols use the
coefficients of the last refinement, and the FC symbol uses those of its own
pass. Carriers with a zero coefficient give (0, 0).

The outputs of a payload or sound symbol are defined only on carriers that
the last refinement wrote, which are the used carriers of the frame's own band
and mask. A carrier used in the symbol but not refined (the mask changed
between the FC and the payload, or the store has not been written since
reset) takes whatever the stores hold for it, and the RAMs are not reset.
The bit-true model holds zero in those entries, so the two are compared only
on refined carriers.

Accuracy
~~~~~~~~

Against the same chapter computed in double precision (no rounding, an exact
reciprocal, exact ramp phases and the real loop update), each rail of ``z``
is within ``2 + |z| / 400`` LSBs on every carrier whose channel magnitude is
at least 256 FFT LSBs. The budget is about one LSB from rounding ``Y'`` and
``z``, and 0.25% of the point from the 12-bit ramp angle, the interpolation
and combination rounding and the reciprocal. On the same carriers the
weights are within 1 dB of the double-precision SNR, which applies the noise
floor of `Group noise`_ as well. The 1 dB covers the floats, each truncated
to a 4-bit mantissa.
The bound holds only while both slicers take the same decisions. A point that
falls on a decision boundary can be decided differently, which changes the
loop update and then the ramp of later symbols by a few thousandths of a
sample.

SNR weights
-----------

Group noise
~~~~~~~~~~~

The refinement also measures the noise of every group of eight carriers
(``k div 8``). Over the used carriers of a group it sums ``|e|^2`` (41 bits)
and counts them (``c`` = 1 to 8). A group without used carriers keeps no
value. With ``(f, x) = F(sum)`` and ``NC[c] = round(4096 / c)`` (4,096, 2,048,
1,365, 1,024, 819, 683, 585, 512), the group noise is
``N = (fn, x + xn - 12)`` where ``(fn, xn) = F(f * NC[c])``. A zero sum gives a
zero noise, except in the groups below.

A group with one or two used carriers is held at the noise floor
``N_min = (16, 7)``, which is 2,048 in units of ``H`` squared. If its ``N`` is
zero or its ``x`` is below 7, the group noise is ``N_min``. Such a group
measures its noise from one or two residuals, and these can be small by
chance. A residual of a few tens of units of ``H`` is then set largely by the
rounding of ``Hf``, ``Hi`` and the ramp angle (up to about three units), so
the weight would follow the rounding rather than the channel. The floor
limits the weight of these carriers to ``S / 2048``, which is 34.5 dB for a
channel of 600 FFT LSBs and 27 dB at 256. Groups of three or more carriers
have no floor.

Weight
~~~~~~

A weight is formed from a numerator ``(f1, x1)``, a denominator ``(f2, x2)``
and a constant ``t0``:

#. ``v = f1 * INV[f2 - 16]``, with ``INV[j] = round(2^13 / (16 + j))``:
   512, 482, 455, 431, 410, 390, 372, 356, 341, 328, 315, 303, 293, 282, 273,
   264.
#. ``pv = floor(log2 v)`` (12 or 13), ``m = floor(v / 2^(pv - 4)) - 16``.
#. ``e = x1 - x2 + pv - 10 + t0``.
#. The weight is ``16 * e + m`` for ``e`` = 0 to 15, 0x01 for ``e`` < 0 and
   0xFF for ``e`` > 15.

A zero numerator gives 0x00, and a zero denominator gives 0xFF. The weight
stands for the SNR ``(16 + m) * 2^e / 2^7`` as in the demapper chapter.

======================== ==================== ===================== ======
Symbol                   Numerator            Denominator           ``t0``
======================== ==================== ===================== ======
FC symbol                ``F(P)`` of ``Hi``   ``Sp``                9
payload, sound           stored ``S``         ``N`` of the group    0
======================== ==================== ===================== ======

The preamble block averages its SYNCP periods before the FFT, so the noise of
the FC symbol cannot be measured before it is decoded. Its weights therefore
only rank the carriers: a carrier at the mean preamble power gets 512/144,
about 5.5 dB, and the turbo decoder's max-log arithmetic does not depend on
the absolute level.

The FC weight is limited to 0x6C (14, 6 dB above the weight of a carrier at
the mean preamble power). A tone on a SYNCP carrier raises the preamble
estimate there and on its interpolated neighbours far above the mean, by
about 30 dB for a tone 10 dB above the SYNCP, while the points of those
carriers are spoiled. Without the limit their weights reach 0xFF and the FC
decoder trusts them most. In the model chain under the 9.765625 MHz tone
10 dB above the SYNCP, the FC failed at three of four tone phases without
the limit and decoded in one iteration at all four with it. A limit 12 dB
above the mean still decoded, in two or three iterations. The payload weight is ``|H|^2`` over the group's FC
residual, which is the SNR of the FC symbol's equalized points. The preamble's
averaging is what keeps the residual close to the FC symbol's own noise.

Note that the weight carries to the payload only the noise that the payload
symbols share with the FC symbol. Anything that only the payload windows see
is not in it, such as the taper and overlap inside a window at a payload
guard interval below 744 while the FC symbol's window is untapered. The
weights then overstate the payload SNR, and wrong LLR signs come out strong
(figures in the known issues, top-mode line).

Sample-clock tracking
---------------------

After each payload or sound symbol that is not erased, the estimator updates
``D`` and ``eps`` from hard decisions on its equalized points.

For each used carrier, the slicer works on the demapper's grid: per rail
``u = (z * G + 2^11) >>> 12`` with ``G`` of the demapper chapter, and the
decision is the nearest odd level ``n = 2 * floor(u / 512) + 1``, clamped to
plus or minus ``2^r - 1`` for a rail of ``r`` bits. BPSK has ``n`` = 0 on Q.
The constellation is QPSK in ROBO frames, BPSK in sound symbols and on
carriers with codes 0 or 9 to 15, and the carrier's code otherwise. The
carrier's phase error is

    ``psi = sat(Rh((uq * nI - uI * nQ) * KN, 16), 16)``

with ``KN = round(2^16 / E)`` = 65,536, 32,768, 10,923, 6,554, 1,560, 386, 96
and 24 for codes 1 to 8, ``E`` being the demapper's grid energy. ``psi`` is
about 256 times the phase error in radians. Over the symbol
``A = sum of k * psi`` (40 bits), and with ``B`` = 29 for the 30 MHz band and
31 for the 50 MHz band:

    ``D = D - Rh(A * 163, B - 13)``, ``eps = sat(eps - Rh(A * 163, B - 12), 24)``

163/1024 stands for ``1/(2 pi)`` and ``2^B`` for the sum of ``k^2`` over the
band. A positive ``A`` means the points are turned ahead, so ``D`` is too
large. This is a second-order loop with a gain of 1/2 on the timing and
2^-14 on the slope per sample, which is 0.28 to 0.52 per symbol. Its poles
lie 0.71 from the origin, so it is stable with margin. Notches and loading
lower the gain, by up to a factor of two, which moves the poles out to 0.87.
The update takes effect at the next symbol's start, before ``D`` advances.
A slope gain of 2^-16 gave 0.2 to 2.4 dB more estimator error in every run
of the unit tests, because it took out the 1 to 4 ppm that the testbench's
sync unit leaves in the slope over more symbols than the frames have.

Sound symbols
-------------

In a sound symbol every used carrier carries PN fill, so the estimator knows
each point. The PN generator of the modulation chapter is set to all ones at
the sound symbol with ``sym_idx`` 0 and advanced once a used carrier. The
expected point is ``xr = +2048`` for ``r[1]`` = 1 and -2048 for 0, with
``xi = 0``. For every used carrier the estimator sends the tone-map estimator
the error energy ``Ne = (zr - xr)^2 + (zi - xi)^2`` as an 8-bit float: 0x00
when ``Ne < 16``, ``16 * x + f - 16`` with ``(f, x) = F(Ne)`` when ``x`` is 0
to 15, and 0xFF above. One LSB of ``z`` is 1/2,048, so 0x00 means an SNR above
54 dB and 0xFF one below about 6 dB. Erased sound symbols are sent with their
token's ``erased`` bit, and the estimator is expected to skip them.

Output to the demapper
----------------------

One beat per used carrier, in ascending carrier order, as the demapper's input
section defines it: ``point_i`` and ``point_q`` are ``z``, ``weight`` as
above, and ``code`` the carrier's tone-map code for payload symbols of frames
without ROBO, 2 (QPSK) for the FC symbol and ROBO payloads, and 0 for sound
symbols. The symbol token goes with every beat, and ``last`` marks the last
used carrier. Erased symbols are equalized and sent like any other, with
``erased`` set in the token, so the demapper can zero their LLRs and the
stream keeps its place.

The estimator reads the notch mask and the tone map (``map_slot`` of the
symbol's token) through the host's read ports, eight carriers a word. The band
is the symbol token's, except for the FC refinement, which uses the frame-info
token's band.

Frame sequence
--------------

For every frame:

#. The preamble block arrives and is captured as it streams out of the FFT.
#. The FC symbol fills a bank. When it reaches the head, the preamble
   preparation runs, and the symbol is equalized with ``Hi`` and sent to the
   demapper. Its bank waits.
#. If the frame-info token with the FC's frame ID has ``fc_fail`` set, the
   bank is released without a refinement. Otherwise the re-encode item
   arrives, the refinement writes the coefficients and the group noise, and
   the bank is released. An erased FC symbol is never a reference. Its
   refinement pass takes the re-encode item as usual but writes neither
   store, so the frame's payload is equalized with the stores as the last
   refinement left them and with its own preamble's ``E_H``. The demapper
   gives an erased FC symbol zero LLRs, so its FC is expected to fail, and
   the rule only keeps a spoiled symbol out of the stores.
#. Payload or sound symbols are equalized in arrival order. Each one waits
   until every earlier bank has been released.

The FC path (FFT, demap, decode, parse and re-encode) runs while the first
payload symbol waits in the other bank, so the sync unit must not start the
second payload symbol before a bank is free again. It must also hold back a
block while the demapper's backpressure keeps both banks in use, which the
``bank_ready`` credit tells it.

Ports
-----

``nks_chest`` has the parameter ``CFG`` and type parameters for the FFT,
symbol and frame tokens, the carrier beat, the bit beat and the tone-map and
notch read ports, with the ``nks_pkg`` defaults.

=================== ====== ==================== ========================================
Port                Dir    Type                 Use
=================== ====== ==================== ========================================
``clk``             in     logic                400 MHz clock
``rst_n``           in     logic                asynchronous reset, active low
``fft_valid``       in     logic                FFT output sample, no ready
``fft_re``          in     signed 16            real rail
``fft_im``          in     signed 16            imaginary rail
``fft_bin``         in     logic [11:0]         bin of the sample
``fft_last``        in     logic                last sample of the block
``fft_tok``         in     ``fft_tok_t``        block token and exponent
``bank_ready``      out    logic                a bank can be claimed
``bank_take``       in     logic                the sync unit claims a bank
``sco_valid``       in     logic                new clock-offset estimate, one cycle
``sco_q``           in     signed 16            clock offset, ``2^-24`` a sample
``frame_valid``     in     logic                frame-info token, one cycle
``frame_tok``       in     ``frame_tok_t``      frame information
``reenc_valid``     in     logic                re-encode beat offered
``reenc_ready``     out    logic                re-encode beat taken
``reenc_beat``      in     ``bits_beat_t``      FC item bits, count, last and token
``tm_req``          out    ``tm_read_req_t``    tone-map read
``tm_rsp``          in     ``tm_read_rsp_t``    codes, one cycle after the request
``nm_req``          out    ``nm_read_req_t``    notch-mask read
``nm_rsp``          in     ``nm_read_rsp_t``    mask bits, one cycle after the request
``out_valid``       out    logic                carrier beat offered
``out_ready``       in     logic                carrier beat taken
``out_data``        out    ``eq_carrier_t``     point, weight and code
``out_last``        out    logic                last used carrier of the symbol
``out_tok``         out    ``sym_tok_t``        symbol token
``sound_valid``     out    logic                sound error of one carrier, no ready
``sound_carrier``   out    logic [10:0]         its carrier
``sound_error``     out    logic [7:0]          error energy, 8-bit float
``sound_last``      out    logic                last used carrier of the symbol
``sound_tok``       out    ``sym_tok_t``        symbol token
``idle``            out    logic                no bank in use and nothing in flight
=================== ====== ==================== ========================================

Every valid/ready pair follows the usual rule: a transfer happens in a cycle
with both high, and an offered beat stays unchanged until taken.

Microarchitecture
-----------------

A walker steps through the carriers of the band, one a cycle, and sends each
into a fixed pipeline of 21 stages with one multiply per stage: the ramp
rotation, the FC rotation and combination, the reference-phase turn,
``|G|^2``, the reciprocal, the equalizer multiply and the weight. The slicer
and the tracking sums follow in seven more stages.
Notched carriers are walked too but leave the pipeline without a beat.
Every symbol uses the same pipeline and its stages pass values they do not
use, so the latency is the same for every pass. The walker issues a carrier
only when the output FIFO has room for every beat in flight, so the pipeline
never stalls and the demapper's backpressure only pauses the walker. A
refinement pass is paced by the re-encode stream instead and produces no
beats.

The ramp rotation, the preamble block's turn and the preparation's slope
removal each read the quarter-wave table through their own copy of
``nks_chest_sincos``, which maps the quadrant one cycle after the read.

The mask and codes of the next group of eight carriers are read while the
current group is walked, and the prepared estimates ``Hq[m]`` and
``Hq[m + 1]`` are held in registers for the interpolation.

The preamble preparation (``nks_chest_prep``) makes three passes over the 144
SYNCP carriers at one a cycle, with the walker holding the mask port. The
first reads the captured estimate and the mask and sums the phase step, the
CORDIC then takes one step a cycle, the second pass rotates the valid carriers
upwards and notes the nearest valid carrier below each masked one, and the
third walks downwards with the nearest valid carrier above and fills the
masked ones. The prepared estimate has a store of its own, which the FC pass
and the refinement of the same frame read. No other frame can be prepared in
between, because banks are processed in order.

Storage:

================== ============ ====================== ========================
Store              Words        Bits                   Wrapper
================== ============ ====================== ========================
FFT banks          2 x 2,048    32                     ``nks_ram_1rw`` x 2
Coefficients       2,048        43 (c, p, S)           ``nks_ram_1rw``
Group noise        256          13 (float)             ``nks_ram_1r1w``
Preamble estimate  2 x 256      36                     ``nks_ram_1r1w``
Prepared estimate  144          46                     ``nks_ram_1r1w``
================== ============ ====================== ========================

The banks hold 131 kbit, the coefficient and noise stores 91 kbit and the two
preamble stores 25 kbit.

Throughput
~~~~~~~~~~

A pass takes one cycle a walked carrier plus a few cycles of setup and the
pipeline latency: about 2,010 cycles in the 50 MHz band and 1,190 in the 30
MHz band, against the 16,384-cycle budget of a symbol. The FC pass comes
about 470 cycles later for the preamble preparation. The output runs at one
carrier a cycle while the demapper is ready. The refinement takes about the
same time once the re-encode item streams at two carriers a beat, and the
tracking update adds about 40 cycles after each payload symbol.

=============================================== ======================================= ==========================
Figure                                          Result                                  Measured by
=============================================== ======================================= ==========================
Output rate, 1,974 carriers, demapper ready     1,974 cycles from first to last beat    ``make test-chest_rate``
Synthesis at 2,500 ps, slow corner              met with 25 ps to spare (estimate)      ``make synth TOP=nks_chest``
Cells                                           67,695, of them 11,128 registers        ``make synth TOP=nks_chest``
=============================================== ======================================= ==========================

Reset
-----

``rst_n`` clears the bank states and claims, the preamble estimate's
bookkeeping, the preparation's sequencer and delay, the walker, the
pipeline's valid bits, the output FIFO, and ``D`` and ``eps``. The RAM contents are not cleared. A symbol in the banks
is lost. While ``rst_n`` is low, ``out_valid``, ``sound_valid``,
``reenc_ready`` and ``bank_ready`` are low, and they stay low in the first
cycle after it. From the second cycle both banks are free and ``bank_ready``
is high. A frame whose preamble was lost by the reset has no estimate, so the
sync unit starts again with a new preamble.

Verification
------------

The unit testbench builds frames with a three-tap channel at 45 dB SNR,
random notches and tone maps, a sample-clock offset with the sync unit's
window slips, and FFT output with random gaps. Every frame starts 0 to 41
samples early, which turns the preamble and every symbol by the same slope,
the preamble carries no energy on notched SYNCP carriers, and below a guard
interval of 744 the window sits ``floor((744 - G) / 2)`` samples later with
the token's ``sample_offset`` carrying it. The testbench gives the same
blocks, frame-info tokens and re-encode items to the unit and to the bit-true
model, and every beat on ``out_*`` and ``sound_*`` and every write to the
coefficient and group-noise stores must equal the model's exactly. The
testbench also computes this chapter in double precision, with the exact
angle of the phase step and no rounding of the delay, and checks every point
and weight against the bounds of `Accuracy`_, the payload EVM against the
sent points at -25 dB, and the prepared delay within 1/16 sample plus 0.005
of the double-precision delay and within 0.25 samples of the delay that the
phase step gives on the noiseless channel.

=================== =========================================================
Test                Runs
=================== =========================================================
``chest_bands``     30 MHz with a ROBO frame, 50 MHz, a single loaded carrier,
                    60 notches with an FC token in the 50 MHz band, block
                    exponents 4 and 5, and two runs with four notches of 40
                    to 200 carriers, one of them also masking the lowest and
                    highest SYNCP carriers in the 50 MHz band
``chest_events``    an erased symbol, ten symbols at 80 ppm with window slips,
                    a sound frame, reset in mid-frame, a failed FC, frames
                    back to back, and an erased FC symbol whose FC passes,
                    between two frames of the same mask, with a finer
                    preamble exponent (no store may be written, and its
                    payload is compared with the model only)
``chest_periods``   preambles of two and of one averaged SYNCP period at
                    40 ppm with the sync unit's slope 4 ppm off, or 0 for one
                    period, in both bands with eight payload symbols
``chest_rate``      1,974 carriers with the demapper always ready
``chest_weights``   a group with one used carrier and a small FC residual
=================== =========================================================

Every run prints its worst payload EVM against the sent points and the
estimator's own error, the point against the same bin divided by the true
channel and timing, each as the worst symbol's error power over its point
power. Over the 17 passing runs of these five make targets
(``make test-chest_bands`` and so on):

======================================== ===================================
Figure                                   Result
======================================== ===================================
Largest point error against its bound    0.74
Largest weight error                     0.96 dB
Payload EVM against the sent points      -37.1 to -39.3 dB, -29.1 dB at 80 ppm,
                                         -25.9 dB with two averaged periods at
                                         40 ppm
Estimator's own error                    -38.1 to -41.4 dB, -29.4 dB at 80 ppm,
                                         -26.0 dB with two averaged periods at
                                         40 ppm
Prepared delay against the noiseless     at most 0.064 samples
channel's
======================================== ===================================

The own error at 45 dB is mostly the noise of one FC symbol in ``H`` and the
drift that the testbench's 1 ppm error in the sync unit's slope leaves to the
tracking loop. The first run of ``chest_bands`` with the plusarg ``+snr=90``
added, which leaves only the drift, gives -41.6 dB.

``make test-selftest_chest`` checks the model against the double-precision
chapter on its own scenes, synthesized through the FFT model, among them a
frame that starts 28 to 37 samples early through three taps. Two of its scenes
take the top mode's conditions without noise, one in each band: 4096-QAM on
every carrier, three taps, the frame start 32 samples early, 150 ppm with the
sync unit's slope 1 ppm off, and eleven payload symbols at a guard interval
of 556. The worst payload symbol against the sent points, with the FFT's
rounding, must stay below -36.8 dB, where ``make study`` puts a PB error rate
of 10^-2 for 4096-QAM at rate 8/9 (36.81 dB). Over its three seeds it was
-39.8 to -40.2 dB in the 30 MHz band and -38.1 to -38.3 dB in the 50 MHz band.
Most of the rest in the 50 MHz band is the drift that the slope error leaves
in the first payload symbols before the loop takes it out, which grows with
the carrier index. The scenes hold each window's delay constant, so they leave
out the inter-carrier interference of the clock offset within a window. The
synchronizer's window interpolation removes most of it (receive chapter), and
what is left at 150 ppm on the upper carriers of the 50 MHz band is listed in
the known issues (``top_mode_channels``).
