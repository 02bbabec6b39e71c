FFT and IFFT
============

The FFT (``nks_fft``) is one 4,096-point streaming transform shared by the two
directions. On transmit it takes the mapper's frequency-domain points and runs as
an IFFT, and on receive it takes the sync unit's time-domain samples and runs as
an FFT. The medium is half-duplex, so the two directions never need it at the same
time. The direction is chosen per block by the block's token.

The transform is a radix-2\ :sup:`2` single-path delay feedback (SDF) pipeline
with decimation in frequency. It accepts one complex sample a cycle in natural
order and delivers one a cycle in bit-reversed order, with the bin index
alongside. It moves only when a sample is accepted or when it is flushing, so
gaps in the input simply stall it. Scaling is block floating point with the
exponent fixed at the input, as explained in `Block exponent and levels`_.

This chapter fixes every bit of the output. The bit-true model follows it.

Ports
-----

================== ====== ================== ==========================================
Port               Dir    Type               Function
================== ====== ================== ==========================================
``clk``            in     logic              400 MHz clock
``rst_n``          in     logic              asynchronous reset, active low
``in_valid``       in     logic              sample offered
``in_ready``       out    logic              sample taken (see `Stream rules`_)
``in_re``          in     signed [15:0]      real rail, ``CFG.fft_width`` bits
``in_im``          in     signed [15:0]      imaginary rail
``in_last``        in     logic              sample 4,095 of a block
``in_tok``         in     ``fft_tok_t``      block token, held over the block
``drain``          in     logic              flush the pipeline with zeros
``idle``           out    logic              nothing accepted is inside, position at a boundary
``out_valid``      out    logic              output sample, one-cycle strobe
``out_re``         out    signed [15:0]      real rail
``out_im``         out    signed [15:0]      imaginary rail
``out_bin``        out    logic [11:0]       bin (FFT) or time index (IFFT) of the sample
``out_last``       out    logic              last sample of a block
``out_sat``        out    logic              the sample was saturated somewhere
``out_tok``        out    ``fft_tok_t``      block token with the output exponent
================== ====== ================== ==========================================

The token type ``nks_pkg::fft_tok_t`` has these fields:

============== ================== ================================================
Field          Type               Meaning
============== ================== ================================================
``sym``        ``sym_tok_t``      symbol token, passed through unchanged
``inverse``    logic              1 for the IFFT, 0 for the FFT
``exponent``   signed [4:0]       block exponent ``E`` (``FFT_EXP_W`` bits)
============== ================== ================================================

The output sample has no ready. The consumer must take one sample in any cycle.

Number format
-------------

Input and output samples are signed two's-complement integers of 16 bits a rail
(``CFG.fft_width``). A block with exponent ``E`` and mantissas ``m[n]`` stands for
the values ``m[n] * 2^E``. The FFT never changes the exponent inside a block.

The twiddle factors are signed 16-bit integers in which 16,384 (``2^14``) stands
for 1.0, so 1.0 itself is exact.

Rounding is always round to nearest with ties to even (convergent). Dropping ``k``
bits from an integer ``v`` gives ``R(v, k) = floor(v / 2^k) + c``, where ``c`` is 1
if the remainder is above ``2^(k-1)``, or equal to it and ``floor(v / 2^k)`` is odd,
and 0 otherwise. ``R(v, 0) = v``.

Saturation clamps a value to the 16-bit range, ``S(v) = min(32767, max(-32768,
v))``. A value is said to saturate when ``S(v) != v``.

Transform
---------

We describe the arithmetic as an in-place computation on an array of 4,096
complex elements ``a[0..4095]``, each with a flag bit. The pipeline performs
exactly these operations in a different order, so a model that follows this
section matches the RTL bit for bit.

Input
~~~~~

For the FFT, ``a[n] = (in_re, in_im)`` of the n-th accepted sample of the block.
For the IFFT the rails are swapped on the way in, ``a[n] = (in_im, in_re)``. Every
flag starts at 0.

Butterfly stages
~~~~~~~~~~~~~~~~

There are twelve butterfly stages, ``s = 1`` to 12, with span ``D = 2^(12-s)``
(2,048 down to 1). Odd stages are of type BF2I and even stages of type BF2II. For
every index ``i`` with ``i mod 2D < D``, stage ``s`` combines the pair
``x = a[i]`` and ``y = a[i+D]``:

#. On a BF2II stage, if ``i mod 4D >= 2D``, ``y`` is first multiplied by ``-j``,
   which gives ``(y.im, -y.re)``. The negation is exact (17 bits), so -32,768
   becomes +32,768 here.
#. The sum and the difference are formed per rail without loss: ``u = x + y`` and
   ``w = x - y``.
#. Each rail of both results is rounded by the stage's shift ``k_s`` (0 or 1) and
   saturated: ``a[i] = S(R(u, k_s))`` and ``a[i+D] = S(R(w, k_s))``.
#. The flag of ``a[i]`` becomes the OR of the two input flags and of a saturation
   on either rail of ``a[i]``. The flag of ``a[i+D]`` likewise, with its own
   rails.

Shift schedule, a 1 meaning the stage drops one bit:

=========== === === === === === === === === === === === === ========
Stage ``s``  1   2   3   4   5   6   7   8   9  10  11  12  Sum ``K``
=========== === === === === === === === === === === === === ========
FFT          1   1   1   1   1   1   1   0   1   0   1   0    9
IFFT         1   0   1   0   1   0   1   0   1   0   1   0    6
=========== === === === === === === === === === === === === ========

Twiddle multiplications
~~~~~~~~~~~~~~~~~~~~~~~

After the even stages 2, 4, 6, 8 and 10 (``s = 2p + 2`` for ``p = 0`` to 4), every
element is multiplied by a twiddle factor. Let ``M = 4096 / 4^p`` (4,096, 1,024,
256, 64, 16), ``m = i mod M``, ``q = m div (M/4)`` and ``r = m mod (M/4)``. Element
``i`` is multiplied by ``T[t]`` with

    ``t = r * e(q) * 4^p``, where ``e(0) = 0``, ``e(1) = 2``, ``e(2) = 1``,
    ``e(3) = 3``.

``t`` is always below 3,072. With ``T[t] = (c, d)`` and the element ``(xr, xi)``,
the products are formed without loss and then rounded by 14 bits and saturated::

    pr = xr * c - xi * d
    pi = xr * d + xi * c
    a[i] = ( S(R(pr, 14)), S(R(pi, 14)) )

The flag of ``a[i]`` is its old flag OR a saturation on either rail. Stage 12 is
not followed by a multiplication.

Twiddle table
~~~~~~~~~~~~~

``T[t] = (c, d)`` with ``c = round(16384 * cos(2 pi t / 4096))`` and
``d = round(-16384 * sin(2 pi t / 4096))``, rounding half away from zero. The table
is committed as ``rtl/fft/nks_fft_twiddle_pkg.sv``, generated by
``scripts/gen_twiddle.py``. It holds ``C[k]`` and ``S[k]`` (cosine and sine
magnitudes) for ``k = 0`` to 512 only, and the hardware builds the rest by
symmetry. The generator checks that the symmetric construction equals the formula
for every ``t`` below 4,096, so a model may use the formula directly. Some values
for checking a model:

======= ========== ==========
``t``   ``c``      ``d``
======= ========== ==========
0       16,384     0
1       16,384     -25
100     16,192     -2,503
512     11,585     -11,585
513     11,567     -11,603
1,000   603        -16,373
1,024   0          -16,384
1,500   -10,928    -12,207
2,048   -16,384    0
3,071   -25        16,384
======= ========== ==========

Output
~~~~~~

For the FFT the output element is ``a[j]``, and for the IFFT its rails are swapped
back, ``(a[j].im, a[j].re)``. The ``j``-th output sample of a block carries element
``j``, which holds bin ``k = bitrev12(j)`` (the 12 bits of ``j`` in reverse order),
and ``out_bin = k``. ``out_sat`` is the flag of element ``j``. Samples leave in the
order ``j = 0, 1, ..., 4095``, and ``out_last`` marks ``j = 4095``.

With ``K`` from the schedule, the output approximates

* FFT: ``X[k] = sum_n x[n] exp(-2 pi j n k / 4096) / 2^9``,
* IFFT: ``x[n] = sum_k X[k] exp(+2 pi j n k / 4096) / 2^6``,

and the output token equals the input token except ``exponent``, which becomes
``E_out = E_in + K``. The producer must keep ``E_in`` within -16 to ``15 - K``, so
the sum fits the field (checked by an assertion).

Block exponent and levels
-------------------------

In an SDF pipeline a stage sees a block's samples one at a time, so it cannot find
the block's maximum before it has to scale the first sample. A data-dependent
shift would need a full block of buffering. We therefore keep the exponent fixed at
the input: the producer scales the block into the 16-bit range and states that
scale as ``E_in``, and the FFT applies a fixed shift schedule per direction, with
saturation, and adds the schedule's sum to the exponent. The consumer reads the
true scale from ``E_out``. The schedules leave a wide margin to saturation at the
levels below, which the producers use, and ``out_sat`` reports any sample that
saturated anyway.

Transmit
~~~~~~~~

The mapper sends unity-power points at 8,192 (``2^13``) per rail, with
``E_in = -13`` (see the modulation chapter). The IFFT drops 6 bits, one every
second stage, which scales the transform by ``1/sqrt(4096)``. Every BF2I stage
shifts and every BF2II stage does not, so the unshifted sums are followed by a
shift before they can grow twice in a row. For unity-power points on ``n``
carriers and zeros elsewhere, the output has an RMS magnitude of
``8192 * sqrt(n) / 64``:

=================== =============== ================ ==========================
Loaded carriers     Complex RMS     RMS per rail     32,767 over rail RMS
=================== =============== ================ ==========================
1,974               5,687           4,021            8.1
1,155               4,350           3,076            10.7
=================== =============== ================ ==========================

The shaper takes twice the real part, which has an RMS of 8,043 for 1,974
carriers, and scales it to the 12-bit DAC. The output exponent is -7.

Receive
~~~~~~~

The sync unit places each 12-bit ADC code in bits 15:4 of the real rail (code
times 16), with the imaginary rail zero and ``E_in = -4``. The FFT drops 9
bits, one in each of the first seven stages and then one in every BF2I stage,
and the output exponent is 5.

The schedule is set by the rounding noise. A stage that drops a bit halves the
power of a noise-like signal, while the rounding it adds stays the same, so
each early shift costs the payload 3 dB against the rounding of every later
stage. Shifting in every stage but the last, as a schedule without any
growth would, leaves the top mode's bins only about 43 dB above the FFT's own
noise, which costs 4096-QAM at rate 8/9 about 1 dB. The schedule above puts
them 52 to 55 dB above it.

Because the input is real and every one of the first seven stages halves the
sum of two samples, no sample grows beyond the input's peak magnitude plus
rounding before stage 8. From there on a sample can grow by 2 in every BF2II
stage. A sine at carrier ``k`` gives bins of 4 times its peak magnitude, and
DC or a sine at the Nyquist bin 8 times. We therefore state the margin as
follows:

- A sine whose peak is below 8,192 (code 512, -12 dBFS) never saturates.
  The AGC of the receive chapter holds the whole input near an RMS of -18 to
  -15 dBFS, so a tone that takes all of that power stays within this margin.
- A sine with a peak of 8,192 to 16,383 saturates its own bin in the last
  stage. For the few carriers whose two components share an element past
  stage 7 (multiples of 64), a saturation in stages 8 to 11 can also reach
  bins a multiple of 256 away.
- DC above 4,095 saturates bin 0, and a full-scale DC block saturates in
  stage 8 and spoils the bins that are multiples of 256.

``out_sat`` marks every sample that saturated or was built from one.

For a real input of RMS ``sigma`` (in 16-bit units) spread evenly over ``n``
carriers, the loaded bins have an RMS magnitude of ``4 * sigma * sqrt(2 / n)``.
With the ADC at -12 dBFS (``sigma`` = 8,192), 1,974 carriers give bins of
about 1,043. The AGC holds the top mode's payload at about -17 to -14 dBFS,
where the bins are about 590 to 830.

Accuracy
--------

The error of a block is ``e[k] = out[k] - X[k]``, where ``X[k]`` is the
double-precision DFT of the input mantissas, scaled by ``2^-K`` as in `Output`_.
For every block whose ``out_sat`` is 0 on all samples, the unit test requires:

=========== ======================= ===================
Direction   RMS of ``|e[k]|``       Largest ``|e[k]|``
=========== ======================= ===================
FFT         2.0 LSB                 12 LSB
IFFT        3.0 LSB                 12 LSB
=========== ======================= ===================

These bounds hold for any input level at which nothing saturates. The RMS is
set by the rounding of the last few stages and not by the signal. The
twiddle quantization adds a relative error of up to about ``2.5 * 10^-4``,
which sets the largest error of a bin near full scale (about 8 LSB for a tone
with a peak of 8,000). The FFT's own noise is about 1.5 LSB RMS, which is about
57 dB below the loaded bins at -12 dBFS and 52 to 55 dB below them at the top
mode's receive level.

Stream rules
------------

A block is 4,096 accepted samples, the last one with ``in_last``. ``in_tok`` is
held over the block. A transfer happens in a cycle with ``in_valid`` and
``in_ready`` high. Inside a block ``in_ready`` is always high, so the producer may
pause at any sample but is never stalled. Between blocks ``in_ready`` is low only
while a flush has not yet reached a block boundary, and in the first cycle after
reset.

The pipeline advances once for each accepted sample and once for each cycle of a
flush, and at no other time. The n-th output sample of a block leaves on the
4,123rd advance after the one that accepted its input sample ``n``: ``out_valid``
is high in the cycle after that advance. With an unbroken input the first output
of a block therefore appears 4,124 cycles after its first input sample was
offered, and the last output 4,124 cycles after ``in_last``. Because blocks are
4,096 samples, a block's output mostly comes out while the next block goes in.

Flush
~~~~~

The outputs of a block leave 4,123 advances behind its inputs, so without a
following block they would wait for input. ``drain`` starts a flush: at a block boundary, in a cycle where ``drain`` is
high and some accepted sample is still to come out, the pipeline starts advancing
with zero input every cycle. It keeps going until nothing accepted is left inside
even if ``drain`` falls, and then returns its position to the block boundary, at
which point ``idle`` rises. A flush started right after ``in_last`` therefore
takes 4,123 cycles. The zero samples produce no output. A one-cycle pulse on
``drain`` after ``in_last`` is enough, and ``drain`` is ignored inside a block and
while ``idle`` is high.

A new block may start during a flush only at a block boundary, which is why
``in_ready`` is low between the flush's first advance and the next boundary. A
block that starts there pushes the rest of the previous block out in the normal
way.

Direction change
~~~~~~~~~~~~~~~~

The shift schedule belongs to the whole pipeline, so a block may have a different
``inverse`` from the blocks before it only when ``idle`` is high. The producer
flushes before changing direction. An assertion checks this, and the hardware does
not defend against it.

Reset
~~~~~

``rst_n`` clears the position counter, the block tracking, the token queue and the
twiddle address registers. The delay lines are not cleared. Blocks inside the
pipeline are lost without output. ``in_ready`` is low during reset and in the first
cycle after it, and high from the second cycle on. ``idle`` is high and
``out_valid`` low from reset on. The next block is transformed exactly. Whatever
the delay lines held before reset only reaches output samples that belong to no
block, and those are never valid.

Implementation
--------------

Each butterfly stage ``s`` has a feedback delay line of ``D`` words of 33 bits
(two rails and the flag). During the first half of each group of ``2D`` samples
the stage stores its input and sends on the delay line's output (the differences
of the previous group). During the second half it sends on the rounded sums and
stores the rounded differences. A BF2II stage applies the ``-j`` to its input
during the last quarter of each group of ``4D``. After stages 2, 4, 6, 8 and 10 a
twiddle multiplier of four 16 x 16 products follows, one product per pipeline
register and the sums split at bit 14.

Delay lines of 128 words or more (stages 1 to 5, 3,968 words in all) are held in
single-port RAM through ``nks_ram_1rw``, as two banks of ``D/2`` words for even and
odd addresses. In each advance one bank is written and the other is read one
address ahead, so no bank sees more than one access a cycle. The shorter lines
(stages 6 to 12, 127 words) are flop shift registers. The twiddles of each
multiplier come from the octant table through ``nks_rom``, reduced to the
entries that stage uses, with the symmetry applied in the following register.

The pipeline latency of 4,123 advances is the 4,095 delay-line words plus one
register per butterfly stage (12), three per multiplier (15) and the output
register (1).

Assertions
----------

The unit asserts that:

* ``in_last`` comes exactly with sample 4,095 of a block,
* ``in_tok`` does not change inside a block, and an offered sample that is not
  taken is still offered in the next cycle,
* the direction changes only when ``idle`` is high,
* the output exponent stays within its field,
* at most three blocks are inside, every output sample of a block finds its
  token, and no token is left when ``idle`` is high,
* every twiddle lies within +/-16,384 and no quadrant beyond the third is used.

Verification
------------

``make test-fft_numpy`` runs random traffic of FFT and IFFT blocks at the levels
above (receive noise at three levels, tones with peaks of 1,000 and 8,000, complex
noise, unity-power QAM on both bands, single bins, and saturating blocks of
full-scale DC and of tones with a peak of 30,000, which must set ``out_sat``) with gaps in
``in_valid``, back-to-back blocks, flushes with a pulse or a level on ``drain``,
blocks that start at the boundary of a flush, direction changes after a flush, and
``rst_n`` in the middle of a block followed by a block in the first cycle after
reset. Every output sample is checked for its bin index, ``out_last`` and token,
the latency is checked on every block that had no gaps, and a NumPy script
compares each block with a double-precision DFT against the bounds in
`Accuracy`_. ``make test-fft_model`` runs the same traffic and also compares every
sample and flag with the bit-true reference model. The largest errors seen over
these runs were an RMS of 1.52 LSB and a peak of 8.03 LSB for the FFT (a tone with
a peak of 8,000), and an RMS of 1.97 LSB and a peak of 6.61 LSB for the IFFT.
