Modulation and mapping
======================

The mapper (``nks_mapper``) turns the coded bit stream of a frame into the
frequency-domain points of its OFDM symbols. For every symbol it walks the 4,096
bins of the IFFT in natural order and emits one complex point a bin. Bins that
carry a used carrier get a constellation point, rotated by the carrier's reference
phase and scaled to unity average power. Every other bin is zero.

Each carrier is loaded by its tone-map code. Unloaded carriers, and carriers left
over when the data runs out, carry BPSK of a pseudo-noise (PN) sequence, so every
used carrier of every symbol is on air and the receiver can measure it. The
reference chapter (IEEE 1901: Broadband over Power Line Networks, section 13.3.7
"Mapper") gives the constellations, the PN polynomial and the idea of a reference
phase. The bit labelling, 8-QAM, the scaling, the phase table and the behaviour at
the end of the data are our own definitions and claim no interoperability.

Symbols of a frame
------------------

A frame token (``nks_pkg::frame_tok_t``) starts every frame. A token with
``discard`` set produces no symbols. Otherwise the mapper emits, in order:

1. The FC symbol. Every used carrier is QPSK and takes its two bits from the FC
   item of the bit stream.
2. ``sym_count`` payload symbols. In a data or beacon frame they take their bits
   from the payload item. In a sound frame every used carrier is PN-filled and no
   payload item is read.

The mapper reads a payload item only when the frame token has ``pb_count`` > 0,
which matches the coding chapter: a frame with no PBs has an FC item only.

Carrier walk
------------

Bin ``k`` of a symbol (0 to 2,047) is carrier ``k``, at ``k`` x 24.414 kHz. The
carriers in the band are 74 to 1,228 for ``band`` = 0 (1.8 to 30 MHz) and 74 to
2,047 for ``band`` = 1 (1.8 to 50 MHz). A carrier in the band is used unless the
notch mask marks it. Used carriers are taken in ascending order, and the ``i``-th
used carrier of a symbol (from 0) is "used carrier ``i``" in the coding chapter.

The notch mask and the band are those committed at the time the frame was sized,
and they hold for the whole frame. The tone map is the one in the frame token's
``map_slot``.

Loading
~~~~~~~

Each used carrier takes ``n`` bits from the bit stream, where ``n`` depends on the
symbol:

================================ ====================================
Symbol                           Bits of used carrier ``i``
================================ ====================================
FC symbol                        2 (QPSK)
Payload symbol, ROBO mode        2 (QPSK), tone map ignored
Payload symbol, ROBO off         by the carrier's tone-map code
Sound symbol                     0 (PN fill on every used carrier)
================================ ====================================

The tone-map codes are:

====== ============ ======== =====================
Code   Modulation   Bits     Rail levels (I x Q)
====== ============ ======== =====================
0      unloaded     0        PN fill
1      BPSK         1        2 x 1
2      QPSK         2        2 x 2
3      8-QAM        3        4 x 2
4      16-QAM       4        4 x 4
5      64-QAM       6        8 x 8
6      256-QAM      8        16 x 16
7      1024-QAM     10       32 x 32
8      4096-QAM     12       64 x 64
9..15  reserved     0        PN fill, error flag
====== ============ ======== =====================

A carrier takes the next ``n`` bits of the stream, in stream order. We call them
``c[0]`` (the first on air) to ``c[n-1]``. The carrier's point is complete only
when all ``n`` bits are there. The coded bits per payload symbol are the sum of
``n`` over the used carriers, which is the frame token's ``bits_per_sym``.

Constellations
--------------

Bits to rails
~~~~~~~~~~~~~

Each rail carries an amplitude level ``L``, an odd integer. The bits are split
between the rails as follows:

============= =========================== ===========================
Modulation    I rail bits                 Q rail bits
============= =========================== ===========================
BPSK          ``c[0]``                    none, ``L_Q`` = 0
QPSK          ``c[0]``                    ``c[1]``
8-QAM         ``c[0], c[1]``              ``c[2]``
Square QAM    ``c[0] .. c[m-1]``          ``c[m] .. c[2m-1]``
============= =========================== ===========================

Here ``n = 2m`` for square QAM (16-QAM to 4096-QAM). So the I rail takes the
first half of the carrier's bits and the Q rail the second half, and QPSK puts the
even bits of the FC item on I and the odd bits on Q, as the FC diversity copier
expects.

Gray rule
~~~~~~~~~

A rail with ``p`` bits ``g[0] .. g[p-1]`` (in the order taken from the carrier,
``g[0]`` first) has ``M = 2^p`` levels. The bits are a Gray code, most
significant first. They are converted to a binary number ``V``:

- ``b[0] = g[0]``
- ``b[j] = b[j-1] XOR g[j]`` for ``j = 1 .. p-1``
- ``V = b[0] * 2^(p-1) + b[1] * 2^(p-2) + ... + b[p-1]``

and the level is ``L = 2V - (M - 1)``. With one bit, 0 gives -1 and 1 gives +1.
With two bits, 00, 01, 11, 10 give -3, -1, +1, +3. Neighbouring levels always
differ in one bit, on each rail, so every constellation, 8-QAM included, is Gray
coded.

8-QAM is the rectangular 4 x 2 constellation with I levels -3, -1, +1, +3 and Q
levels -1, +1.

Unity power and fixed point
---------------------------

Points are signed integers of ``CFG.fft_width`` (16) bits a rail, which is the
format of the FFT's input. The mean power of every constellation, taken over its
points with equal probability, is ``2^26``, so a unity-power point has an RMS
magnitude of 8,192 (``2^13``). In other words, 8,192 stands for 1.0 on each rail.
BPSK and PN points are +/-8,192 before rotation.

The mean power of the levels themselves is ``P`` = 1, 2, 6, 10, 42, 170, 682 and
2,730 for BPSK to 4096-QAM. Scaling uses two integer constants a modulation,
``A = round(2^21 / sqrt(P))`` and ``B = round(2^21 / sqrt(2P))``, which are
unity-power scales with 8 extra fraction bits (unsigned, 22 bits):

============ ======= =========== ===========
Modulation   ``P``   ``A``       ``B``
============ ======= =========== ===========
BPSK, PN     1       2,097,152   1,482,910
QPSK         2       1,482,910   1,048,576
8-QAM        6       856,159     605,396
16-QAM       10      663,178     468,937
64-QAM       42      323,598     228,818
256-QAM      170     160,844     113,734
1024-QAM     682     80,304      56,784
4096-QAM     2,730   40,137      28,381
============ ======= =========== ===========

Reference phase and rotation
----------------------------

Every carrier ``k`` (0 to 2,047) has a reference phase ``phi[k]`` x pi/4, with
``phi[k]`` in 0 .. 7, from a quadratic law:

``phi[k] = floor(((k - 80)^2 + 1152) / 2304) mod 8``

This is a chirp with its vertex at carrier 80, rounded to the nearest multiple of
pi/4. On every eighth carrier, the preamble's carriers, it is the chirp
``pi * m^2 / 144`` in the preamble carrier number ``m``, which keeps the
preamble's peak-to-average ratio low (6.4 dB). The table is generated by
``scripts/gen_ref_phase.py`` and committed as ``rtl/common/nks_ref_phase_pkg.sv``.

The point of a carrier with levels ``(L_I, L_Q)`` and constants ``A``, ``B`` is
computed exactly in integers:

1. If ``phi[k]`` is even, ``u = L_I * A`` and ``v = L_Q * A``. If it is odd,
   ``u = (L_I - L_Q) * B`` and ``v = (L_I + L_Q) * B``. This is the rotation by
   0 or pi/4.
2. ``I0 = (u + 128) >> 8`` and ``Q0 = (v + 128) >> 8``, where ``>>`` is an
   arithmetic shift (rounding to the nearest integer, halves upwards).
3. The point is ``(I0, Q0)`` turned by ``q = floor(phi[k] / 2)`` quarter turns:
   ``(I0, Q0)`` for ``q`` = 0, ``(-Q0, I0)`` for 1, ``(-I0, -Q0)`` for 2 and
   ``(Q0, -I0)`` for 3.

The largest rail value is 13,969 (4096-QAM, odd ``phi``), well inside 16 bits, so
the point needs no saturation. A QPSK point is (+/-5,793, +/-5,793) before the
quarter turns when ``phi`` is even and (0, +/-8,192) or (+/-8,192, 0) when it is
odd.

PN fill
-------

The PN generator is the scrambler's: x^10 + x^3 + 1 on a register ``r[1..10]``.
It is advanced by

- ``f = r[10] ^ r[3]``
- ``r[10..2] <= r[9..1]`` and ``r[1] <= f``

A PN carrier is BPSK of the bit ``r[1]`` (``L_I`` = -1 for 0 and +1 for 1,
``L_Q`` = 0), taken before the generator is advanced once for that carrier. The
BPSK constants apply, and the carrier is rotated by its reference phase like any
other.

The register is set to all ones at the start of the FC symbol and again at the
start of the first payload symbol of the frame. It then runs on across payload
symbols, advanced once for every PN carrier. Notched carriers, bins outside the
band and carriers that carry data never advance it.

A used carrier is a PN carrier when:

- its tone-map code is 0, or reserved (9 to 15), in a payload symbol with ROBO
  off,
- it is in a sound symbol,
- it is a pad carrier (below), or
- it is filled after an underrun (below).

Padding of the last symbol
~~~~~~~~~~~~~~~~~~~~~~~~~~

The payload item normally ends inside the last payload symbol. The carrier that
takes the item's last bit and all carriers before it carry data. If the item ends
inside a carrier, the missing bits of that carrier are taken as 0. Every later
used carrier of the symbol is a pad carrier. If the item ends before the last
symbol, every used carrier of the later symbols is a pad carrier too.

If the item holds more bits than the symbols carry, the extra bits are read and
dropped. The same rules apply to the FC item within the FC symbol, which it
normally fills exactly.

Underrun
--------

A frame on air always keeps the length announced in its FC, so a symbol whose
bits do not arrive in time is sent anyway, with PN fill in place of the missing
data. The shaper gives the mapper one deadline strobe for each symbol of the frame
(FC symbol first), at the latest time at which the mapper can still complete the
symbol (the symbol chapter gives the timing).

A symbol is late when its deadline strobe comes before the mapper has placed
all of its bins. The mapper places bins in order, and it only ever waits at a
carrier whose bits have not all arrived. From the second cycle after the strobe,
the frame is in underrun:

- In the late symbol, carriers already placed keep their data. The carrier the
  mapper was waiting for, and every later used carrier of the symbol, are PN
  carriers. Bits already taken for that carrier are dropped.
- Every later symbol of the frame is a PN symbol: all its used carriers are PN
  carriers, as in a sound symbol, and it is emitted without waiting for bits.
- The rest of the frame's items is read and dropped up to the ``last`` of its
  final item, so the bit stream of the next frame starts in step.
- The frame's status reports the underrun at once (below).

The PN generator is not reset at the underrun. It continues from its state, and if
the FC symbol is late it is reset as usual at the first payload symbol.

The mapper gives one status for every frame it maps (none for a discarded
frame). A frame in underrun reports it in the cycle the underrun begins:
``status_valid`` is high, with ``status_underrun`` set, two cycles after the
deadline strobe that made the frame late, whether or not the rest of its items
has come. The status thus reaches the channel-access engine while the frame is
on air, before the engine writes the frame's TX status when the transmit window
closes, even when the late bits only come after the frame's last sample. No
second status follows for that frame, and its ``status_reserved`` covers the
carriers placed before the underrun. Any other frame reports with
``status_underrun`` clear, two cycles after the later of the placement of the
last bin of its last symbol and the transfer of the last beat of its final
item.

A symbol whose bins have all been placed is not late, even if its last points are
still in the pipeline. A strobe for a symbol that the mapper has not started yet
makes that symbol late from its first carrier. A strobe counts only if its
``deadline_frame_id`` is the frame the mapper is working on, because the previous
frame's PPDU can still be on air when the next frame token arrives.

Reserved codes
--------------

A reserved code (9 to 15) in the tone map loads its carrier as a PN carrier. The
mapper also sets the frame's ``status_reserved`` bit, for a frame in underrun
only if such a carrier was placed before the underrun. The host flags such a
map at commit as well, but the map can still be used.

Output to the IFFT
------------------

For every symbol the mapper emits 4,096 points, bin 0 to bin 4,095 in natural
order, one per transfer. Bins 1 to 2,047 carry the carriers as above. Bin 0 and
bins 2,048 to 4,095 are always zero, because the shaper takes twice the real part
of the IFFT output instead of building a Hermitian spectrum. The last bin of a
symbol has ``last`` set.

Each point goes with the FFT's block token (``nks_pkg::fft_tok_t``), held over
the 4,096 points of the symbol. Its ``inverse`` is 1 and its ``exponent`` is -13,
so the FFT reads 8,192 as 1.0. Its ``sym`` field is the symbol token
(``nks_pkg::sym_tok_t``):

=================== =============================================================
Field               Value
=================== =============================================================
``frame_id``        from the frame token
``kind``            ``SYM_FC``, ``SYM_PAYLOAD`` or ``SYM_SOUND``
``sym_idx``         0 for the FC symbol, then 0, 1, ... for payload symbols
``map_slot``        from the frame token
``robo``            from the frame token
``band``            from the frame token
``gi``              ``fc_gi`` of the frame token for the FC symbol, ``gi`` for
                    payload symbols
``last``            set on the last symbol of the frame
``erased``          0
``sample_offset``   0
=================== =============================================================

A PN symbol after an underrun keeps the kind of the symbol it replaces.

When the last bin of a symbol has been taken, the mapper waits for
``bank_ready``, claims a shaper bank with a one-cycle ``bank_take`` and pulses
``fft_drain`` in the next cycle, so the FFT flushes the symbol into that bank
(symbol chapter). It offers no bin of the next symbol before the cycle after the
drain, but it goes on walking and collecting bits meanwhile.

Mapper ports
------------

``nks_mapper`` has the parameter ``CFG`` (``nks_pkg::nks_cfg_t``) and the type
parameters ``frame_tok_t``, ``bits_beat_t``, ``sym_tok_t``, ``fft_tok_t``, ``tm_read_req_t``,
``tm_read_rsp_t``, ``nm_read_req_t`` and ``nm_read_rsp_t``, with the defaults of
``nks_pkg``.

======================= ====== ================= ===========================================
Port                    Dir    Type              Use
======================= ====== ================= ===========================================
``clk``                 in     logic             400 MHz clock
``rst_n``               in     logic             asynchronous reset, active low
``frame_valid``         in     logic             frame token offered
``frame_ready``         out    logic             frame token taken
``frame_tok``           in     ``frame_tok_t``   frame start from the channel-access engine
``bits_valid``          in     logic             coded beat offered
``bits_ready``          out    logic             coded beat taken
``bits_beat``           in     ``bits_beat_t``   data, count, last and token
``tm_req``              out    ``tm_read_req_t`` tone-map read: slot and group of 8 carriers
``tm_rsp``              in     ``tm_read_rsp_t`` codes, one cycle after the request
``nm_req``              out    ``nm_read_req_t`` notch-mask read: group of 8 carriers
``nm_rsp``              in     ``nm_read_rsp_t`` mask bits, one cycle after the request
``sym_deadline``        in     logic             one-cycle strobe, next symbol's deadline
``deadline_frame_id``   in     logic [7:0]       frame whose PPDU the strobe belongs to
``bank_ready``          in     logic             the shaper has a bank for a symbol
``bank_take``           out    logic             a bank is claimed for the symbol just sent
``out_valid``           out    logic             point offered
``out_ready``           in     logic             point taken
``out_re``, ``out_im``  out    signed            point, ``CFG.fft_width`` bits a rail
``out_last``            out    logic             bin 4,095 of a symbol
``out_tok``             out    ``fft_tok_t``     block token with the symbol token
``fft_drain``           out    logic             one-cycle strobe, the cycle after ``bank_take``
``status_valid``        out    logic             one-cycle strobe, once a frame (Underrun)
``status_frame_id``     out    logic [7:0]       frame of the status
``status_underrun``     out    logic             the frame went into underrun
``status_reserved``     out    logic             a carrier was loaded by a reserved code
======================= ====== ================= ===========================================

Tone-map word ``g`` holds carriers ``8g`` to ``8g+7``, carrier ``8g+j`` in
``codes[4j+3:4j]``. Notch-mask word ``g`` holds the same carriers, carrier
``8g+j`` in ``mask[j]``, 1 meaning notched. Both reads answer in the cycle after
the request and are never refused. The tone map and the mask of a frame in flight
never change (the host commits them only between frames).

Streams follow the usual rule: a transfer happens in a cycle with valid and ready
both high, and an offered item and its data stay unchanged until taken.
``status_valid`` is a strobe that cannot be refused.

While ``rst_n`` is low ``frame_ready``, ``bits_ready``, ``out_valid``,
``bank_take`` and ``status_valid`` are low and no read is requested. In the first
cycle after reset the mapper is still held, and from the second it is idle with
``frame_ready`` high. A reset in the middle of a symbol abandons the frame without
a status.

Microarchitecture
-----------------

The mapper is a pipeline that walks one bin a cycle while bits are available.
The tone-map and mask words of the next group of eight carriers are read while
the first bin of the current group is placed, so they are in a register before
they are needed. A 16-bit accumulator takes one 4-bit beat a cycle and releases a
carrier's bits when it holds them all. A 4096-QAM carrier needs three beats, so the point stream has gaps while
bits arrive. Level computation, the constant multiply (an 8-bit level or level
sum by a 22-bit constant), rounding and the quarter turn are in separate pipeline stages, and a
small skid buffer at the end takes ``out_ready``.
