Coding and transmit bit path
============================

The transmit bit path (``nks_tx_bits``) turns the FC fields and the PB bodies of a
frame into the coded bit streams that the mapper places on carriers. A PB gets a
CRC-32, is scrambled, turbo encoded, punctured and channel interleaved, and in ROBO
modes is copied several times with cyclic shifts. The FC fields get a CRC-24, are
turbo encoded at rate 1/2 and interleaved, and the FC diversity copier spreads the
coded bits over every used carrier of the FC symbol. The same FC encoder path
re-encodes a received FC for the channel estimator.

This chapter fixes every bit of those streams. The bit-true model follows it, and
the turbo decoder and the demapper rely on the same definitions. Figures taken from
the reference chapter (IEEE 1901: Broadband over Power Line Networks, section 13.3.5
"Channel Interleaver" and section 13.3.6 "ROBO Interleaver") are the PB sizes, the
channel interleaver step sizes and row offsets, and the ROBO copy counts. Everything
else here is our own definition and claims no interoperability.

Bit order
---------

Every block is handled as a sequence of bits in on-air order. Octets go on air in
order, and within an octet bit 0 (the LSB) goes first. Bit ``k`` of a block is
therefore bit ``k mod 8`` of octet ``k div 8``. On a 32-bit stream word, octet 0 is
``tdata[7:0]``. Where a block is held in a vector (for example the 128-bit FC block
on the re-encode port), vector bit ``k`` is block bit ``k``.

Block sizes:

============ ============= ============== ============ =============
Block        Host octets   Checksum       Block bits   Symbols ``N``
============ ============= ============== ============ =============
FC           13            CRC-24         128          64
136-octet PB 132           CRC-32         1088         544
520-octet PB 516           CRC-32         4160         2080
============ ============= ============== ============ =============

Checksums
---------

Both checksums are computed bit-serially over the host octets in on-air order:

- CRC-24 (FC): polynomial 0x800063 (x^24 + x^23 + x^6 + x^5 + x + 1).
- CRC-32 (PBs): polynomial 0x04C11DB7.

The register is initialised to all ones. For each input bit, the feedback is the
register's top bit XOR the input bit. The register shifts left by one, and if the
feedback is one the polynomial (without its top term) is XORed in. After the last
host bit the register is complemented, giving the value ``c``, which is appended
highest-order bit first. Appended bit ``m`` is ``c[W-1-m]`` for a width ``W`` of 24
or 32. In octet terms, the first appended octet holds ``c[W-1]`` in its bit 0 and
``c[W-8]`` in its bit 7, so each appended octet is a bit-reversed byte of ``c``.

Scrambler
---------

Every PB, with its CRC-32, is scrambled by x^10 + x^3 + 1. The FC is never
scrambled. The register ``r[1..10]`` is set to all ones at the start of every PB.
For each bit in on-air order:

- ``f = r[10] ^ r[3]``
- the output bit is the input bit XOR ``f``
- ``r[10..2] <= r[9..1]`` and ``r[1] <= f``


Turbo encoder
-------------

The turbo code is a parallel concatenation of two identical duobinary 8-state
recursive systematic convolutional (RSC) encoders around an interleaver. The
encoder input is a block of ``N`` duobinary symbols. Symbol ``i`` is
``(A_i, B_i) = (bit 2i, bit 2i+1)`` of the scrambled PB with its CRC (of the FC
block with its CRC for the FC).

Constituent encoder
~~~~~~~~~~~~~~~~~~~

The state is ``(s1, s2, s3)``, numbered ``S = 4*s1 + 2*s2 + s3``. For an input
symbol ``(A, B)``:

- ``f = A ^ B ^ s1 ^ s3``
- ``Y = f ^ s2 ^ s3`` (the parity output)
- ``s1' = f``, ``s2' = s1 ^ B``, ``s3' = s2 ^ B``

Only the parity ``Y`` is sent. The code has no second parity output. Encoder 1
reads the symbols in natural order and produces ``Y1_j`` at step ``j``. Encoder 2
reads symbol ``pi(j)`` at step ``j``, with ``A`` and ``B`` swapped when ``j`` is
odd, and produces ``Y2_j``.

Turbo interleaver
~~~~~~~~~~~~~~~~~

The interleaver is almost regular:

``pi(j) = (P0 * j + Q[j mod 4]) mod N``, for ``j = 0 .. N-1``

====== ==== =====================
``N``  P0   Q[0], Q[1], Q[2], Q[3]
====== ==== =====================
64     23   0, 20, 44, 12
544    45   0, 252, 136, 412
2080   53   0, 1044, 480, 1564
====== ==== =====================

Every ``Q`` is a multiple of 4 and ``P0`` is odd and coprime with ``N``. The
values ``P0 * j mod N`` for all ``j`` with ``j mod 4 = r`` then fill exactly one
residue class mod 4, and adding ``Q[r]``, a multiple of 4, shifts that class onto
itself. So ``pi`` is a permutation.

The decoder runs eight windows of ``W = N/8`` symbols (8, 68 and 260), and ``W``
is a multiple of 4 for every size. At decoder step ``j`` window ``w`` reads
``pi(j + w*W)``. Because ``w*W`` is a multiple of 4, ``Q`` takes the same value for
all eight windows, so ``pi(j + w*W) = (pi(j) + P0*w*W) mod N``. Reduced mod ``W``
all eight addresses are equal, which is the shared in-bank address. Their bank
indices ``pi div W`` are ``(pi(j) div W + P0*w) mod 8``, and with ``P0`` odd these
are eight different banks. The interleaver is therefore contention-free for eight
windows, and one address generator and an 8-way rotator serve all windows.

Tail-biting
~~~~~~~~~~~

Both encoders are tail-biting: each starts and ends its pass in the same state,
its circulation state ``Sc``. Each encoder first runs a pre-pass over the block
from state 0 and notes the end state ``S0N``. Then

``Sc = CIRC[N mod 7][S0N]``

and the encoding pass starts in ``Sc``. Encoder 2's pre-pass reads the interleaved
symbols with the same swap rule as its encoding pass. The zero-input state sequence
of the constituent code has period 7, so the table needs ``N mod 7``, which is 1 for
64 and 2080 and 5 for 544. ``N mod 7`` is never 0 for our sizes. The table solves
``G^m * Sc + S0N = Sc`` over GF(2), where ``G`` is the zero-input state-transition
matrix and ``m = N mod 7``. It is generated by ``scripts/gen_circulation.py``, which
also checks it by encoding random blocks of every size, and is committed as
``rtl/tx_bits/nks_circulation_pkg.sv``.

=========== ==============================
``N mod 7`` ``Sc`` for ``S0N`` = 0 .. 7
=========== ==============================
1           0, 6, 4, 2, 7, 1, 3, 5
2           0, 3, 7, 4, 5, 6, 2, 1
3           0, 5, 3, 6, 2, 7, 1, 4
4           0, 4, 1, 5, 6, 2, 7, 3
5           0, 2, 5, 7, 1, 3, 4, 6
6           0, 7, 6, 1, 3, 4, 5, 2
=========== ==============================

Parity order and puncturing
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before puncturing, the parity sequence has ``2N`` positions in the order
``Y1_0, Y2_0, Y1_1, Y2_1, ...``, so ``Y1_j`` is position ``2j`` and ``Y2_j`` is
position ``2j+1``. Puncturing keeps positions by their index mod 16:

=========== ====================== ============================
Rate        Kept positions mod 16  Kept parity bits ``P``
=========== ====================== ============================
1/2         all                    ``2N``
16/21       0, 3, 6, 9, 12         ``10N/16``
8/9         0, 9                   ``2N/8``
=========== ====================== ============================

The kept bits keep their order. The FC is always at rate 1/2. ROBO modes are
always at rate 1/2.

``N/2`` is a multiple of 16 for every size (32, 272 and 1040), so every quarter of
the parity sequence (``N/2`` positions, the parity of ``N/4`` symbols) holds exactly
``P/4`` kept bits. The kept bits of quarter ``q`` come from symbols
``q*N/4 .. (q+1)*N/4 - 1``, which are decoder windows ``2q`` and ``2q+1``. Parity
column ``q`` of the channel interleaver (below) is exactly that quarter, so the four
entries of a parity row always belong to four different pairs of windows, as the
four entries of an information row do.

Coded block
~~~~~~~~~~~

The coded block is the ``K = 2N`` information bits (the encoder input bits in
on-air order) followed by the ``P`` kept parity bits. Its length is ``L = K + P``.

========= ======= ======= ====== ====== ======= ======= ====== ====== ======
Block     Rate    ``N``   ``K``  ``P``  ``L``   ``Ri``  ``Rp`` Step   Offset
========= ======= ======= ====== ====== ======= ======= ====== ====== ======
FC        1/2     64      128    128    256     32      32     4      16
136       1/2     544     1088   1088   2176    272     272    16     136
136       16/21   544     1088   340    1428    272     85     8      40
136       8/9     544     1088   136    1224    272     34     11     16
520       1/2     2080    4160   4160   8320    1040    1040   16     520
520       16/21   2080    4160   1300   5460    1040    325    16     170
520       8/9     2080    4160   520    4680    1040    130    11     60
========= ======= ======= ====== ====== ======= ======= ====== ====== ======

Channel interleaver
-------------------

Information and parity bits are written column by column into separate tables of
four columns and read out row by row. The information table has ``Ri = K/4`` rows,
and information bit ``i`` is in column ``i div Ri``, row ``i mod Ri``. The parity
table has ``Rp = P/4`` rows, and kept parity bit ``k`` is in column ``k div Rp``,
row ``k mod Rp``. Step sizes and parity row offsets are those of the reference
chapter, section 13.3.5, listed in the table above.

Row order
~~~~~~~~~

With step ``s``, the information rows are read in the order ``0, s, 2s, ...`` up to
the last value below ``Ri``, then ``1, 1+s, 1+2s, ...``, then ``2, 2+s, ...``, and
so on until every row has been read once. The parity rows use the same sequence
``q_0, q_1, ...`` built with ``Rp`` in place of ``Ri``, and read row
``(offset + q_n) mod Rp``.

Interlacing
~~~~~~~~~~~

The two row sequences are merged into ``T = Ri + Rp`` output rows. A counter
``acc`` starts at 0. For each output row, ``acc`` is increased by ``Rp``. If it is
then at least ``T``, the next parity row is emitted and ``T`` is subtracted from
``acc``. Otherwise the next information row is emitted. This gives exactly ``Ri``
information rows and ``Rp`` parity rows. At rate 1/2 it alternates, starting with
an information row.

Sub-bank switching
~~~~~~~~~~~~~~~~~~

Output row ``t`` (counted from 0 over the merged sequence) emits its four bits in
the column order ``t mod 4``, ``(t+1) mod 4``, ``(t+2) mod 4``, ``(t+3) mod 4``.
The interleaved block ``c`` is therefore ``c[4t + m] = column ((t+m) mod 4)`` of
output row ``t``, for ``m = 0 .. 3``. Bit ``c[0]`` goes on air first.

FC diversity copier
-------------------

The FC symbol is QPSK on every used carrier. With ``c`` the 256-bit interleaved FC
block and ``U`` the frame's used-carrier count, used carrier ``i`` (counted from 0
in ascending carrier order, notched carriers skipped) carries ``c[i mod 256]`` on
the I rail and ``c[(i + 128) mod 256]`` on the Q rail. The host commit refuses a
band and notch mask with fewer than 128 used carriers, so every coded FC bit is on
air at least once.

ROBO copier
-----------

ROBO modes are QPSK at rate 1/2 on every used carrier, so a payload symbol carries
``B = 2U`` bits. The copier reads the interleaved block of each PB ``C`` times,
each time from a different starting bit, and emits the ``C`` copies back to back.
Each copy is the whole block of ``L`` bits, so no copy is ever cut. The mapper
completes the last symbol of the frame with PN fill.

================ ========= ====== ====== ======
Mode             PB octets ``C``  ``L``  ``T``
================ ========= ====== ====== ======
MINI-ROBO        136       5      2176   544
ROBO             520       4      8320   2080
HS-ROBO          520       2      8320   2080
================ ========= ====== ====== ======

In a ROBO frame the PB size and rate follow the mode, whatever the frame token's
``pb_size`` and ``rate`` fields say.

Copy ``k`` (``k = 0 .. C-1``) starts at bit ``s_k`` of the interleaved block and
emits ``c[s_k], c[s_k + 1], ..., c[L-1], c[0], ..., c[s_k - 1]``. ``s_0`` is 0.
No bits are inserted between copies or between PBs, so a ROBO PB takes ``C*L``
bits of the payload item at every used-carrier count. The copies are not padded
to a carrier grid because padding would make a PB's length depend on ``U``, and
the spacing of the copies comes from the start bits alone.

Placement of the copies
~~~~~~~~~~~~~~~~~~~~~~~

The reference chapter gives the copy counts and says only that the copies are
read with different cyclic shifts. We choose the shifts so that the ``C`` copies
of every coded bit land on ``C`` different used carriers, spread as widely as a
search over 64 candidates allows.

With ``h = L/2`` (the carriers of one copy), ``l = h mod U`` and
``sigma_k = s_k / 2``, bit ``x`` of copy ``k`` is on used carrier
``floor(x/2) + p_k`` modulo ``U``, counted from the carrier of bit 0 of copy 0,
where

- ``p_k = (k*l - sigma_k) mod U`` when ``floor(x/2) >= sigma_k``, and
- ``p_k = (k*l - sigma_k + l) mod U`` when ``floor(x/2) < sigma_k``, for the
  bits that wrap to the end of the copy.

Every bit therefore sees one of at most ``C`` wrap stages: at stage ``j`` the
copies with ``sigma_k > sigma_j`` are wrapped and the others are not. The start
bits are chosen once per frame from ``U`` and the mode. For each rotation step
``m = 0 .. 63``:

1. ``t = (l - floor(m*U/64)) mod U``.
2. ``sigma_k`` is ``(k*t) mod U`` rounded down to an even number, for
   ``k = 0 .. C-1``. The step is skipped if any ``sigma_k`` is ``h`` or more,
   which can happen only in MINI-ROBO above 1,088 used carriers.
3. At each stage ``j = 0 .. C-1`` every copy is placed at
   ``q_k = (k*l - sigma_k + w_k) mod U``, where ``w_k`` is ``l`` if
   ``sigma_k > sigma_j`` and 0 otherwise. Every pair of copies gives the
   circular distance ``min(d, U - d)`` with ``d = (q_a - q_b) mod U``.
4. The step's gap is the smallest of these distances over all stages and pairs.

The step with the largest gap is used, the first one on a tie, and
``s_k = 2 * sigma_k``. Because ``sigma_k`` is even, every copy starts on a whole
interleaver row (``s_k / 4``), and because ``sigma_k < U``, that row is below
987.

For every ``U`` from 128 to 1,974 and every mode, the ``C`` copies of each
coded bit are then on ``C`` different used carriers and at least ``U/(3C)``
carriers apart (checked bit by bit by ``make test-selftest_tx_robo``). The ideal
spacing would be ``U/C``. The copies of a bit are also about ``L/2U`` symbols
apart in time when ``L > 2U``. Because the copier counts used carriers only, a
copy that wraps across a notch simply continues on the next used carrier.

The search needs no divider. ``floor(m*U/64)`` is a running sum of ``U``
shifted right by six bits, ``(k*t) mod U`` and ``(k*l) mod U`` are running sums
with one conditional subtraction a step, and ``h mod U`` takes six shifted
subtractions. Each step takes about ``2C + 6`` cycles, so the search of a
MINI-ROBO frame takes about 1,030 cycles.

The transmit bit path and the demapper run the search in the same module,
``nks_robo_search``. A start during a search begins again with the new
inputs, and a start in a frame without ROBO stops it. The transmit bit path
starts it only while it is idle.

Streams to the mapper
---------------------

The unit hands the mapper one stream of 4-bit beats. Each item carries a token
(frame ID and an FC flag), held over all its beats, and ends with ``last``. Bit 0
of a beat goes on air first, and ``count`` gives the valid bits (1 to 4). Only the
last beat of an item can have fewer than four.

For every frame that goes on air the stream holds, in this order:

1. The FC item: ``2U`` bits. Bits ``2i`` and ``2i+1`` are the I and Q bits of used
   carrier ``i`` from the FC diversity copier. The last beat holds 2 bits when
   ``U`` is odd.
2. The payload item, when the frame has at least one PB: the interleaved blocks of
   its PBs in PB order (PB 0 first), each ``L`` bits, or in ROBO modes the ``C``
   copies of each PB before the next PB. Every beat is full, because ``L`` is a
   multiple of 4. ``last`` is set on the final beat of the last PB.

Frames follow each other in the order of their frame tokens. The mapper places the
payload bits on the payload symbols' carriers by the tone map and PN-fills the rest
of the last symbol. A frame with no PBs (sound frames and SACKs) has an FC item
only. A frame token with ``discard`` set produces no item at all.

FC re-encode
------------

When the receiver decodes an FC, the channel estimator asks for the transmitted
QPSK points of the FC symbol. The request holds the 128-bit received FC block (the
13 field octets and the CRC-24 as received, vector bit ``k`` being block bit
``k``), the frame ID and the used-carrier count ``U``. The CRC is not recomputed.
The block is encoded, interleaved and copied exactly as a transmitted FC, and the
response is one item of ``2U`` bits in the mapper stream format, with the FC flag
set and the request's frame ID.

Unit ports
----------

``nks_tx_bits`` has the parameters ``CFG`` (``nks_pkg::nks_cfg_t``) and the type
parameters ``frame_tok_t``, ``axis_req_t``, ``axis_rsp_t``, ``bits_beat_t`` and
``fc_reencode_req_t``, with the defaults of ``nks_pkg``.

======================= ====== ========================= ====================================
Port                    Dir    Type                      Use
======================= ====== ========================= ====================================
``clk``                 in     logic                     400 MHz clock
``rst_n``               in     logic                     asynchronous reset, active low
``frame_valid``         in     logic                     frame token offered
``frame_ready``         out    logic                     frame token taken
``frame_tok``           in     ``frame_tok_t``           frame start from the channel-access engine
``s_axis_fc_req``       in     ``axis_req_t``            FC fields, four words a frame
``s_axis_fc_rsp``       out    ``axis_rsp_t``            ``tready`` of the FC stream
``s_axis_pb_req``       in     ``axis_req_t``            PB bodies without checksum
``s_axis_pb_rsp``       out    ``axis_rsp_t``            ``tready`` of the PB stream
``bits_valid``          out    logic                     beat to the mapper offered
``bits_ready``          in     logic                     beat taken by the mapper
``bits_beat``           out    ``bits_beat_t``           data, count, last and token
``reenc_req_valid``     in     logic                     re-encode request offered
``reenc_req_ready``     out    logic                     re-encode request taken
``reenc_req``           in     ``fc_reencode_req_t``     block, frame ID and ``U``
``reenc_valid``         out    logic                     reference beat offered
``reenc_ready``         in     logic                     reference beat taken
``reenc_beat``          out    ``bits_beat_t``           data, count, last and token
``pb_len_error``        out    logic                     one-cycle pulse for a PB body of the wrong length
``idle``                out    logic                     nothing accepted and not yet emitted
======================= ====== ========================= ====================================

Every valid/ready pair follows the usual rule: a transfer happens in a cycle with
both high, and an offered item and its data stay unchanged until taken.

The FC stream carries 13 octets a frame in four words (octets 0 to 3 in word 0,
and octet 12 in bits 7:0 of word 3). The top three octets of word 3 are ignored,
and ``tlast`` marks word 3. The PB stream carries 33 words for a 136-octet PB and
129 for a 520-octet PB, with ``tlast`` on the last one. ``tuser`` is ignored on both.
A PB body always ends at its ``tlast``. A body that ends early is completed with
zero octets before the checksum, and words past the expected length are dropped.
Either case raises ``pb_len_error`` for one cycle, in discarded frames too.

Frame sequencing
~~~~~~~~~~~~~~~~

Each accepted frame token takes, in token order, one FC block from the FC stream
and exactly ``pb_count`` PBs from the PB stream. SACK and sound frames take no PBs,
whatever ``pb_count`` holds. A token with ``discard`` set (a
frame rejected or aborted by the channel-access engine) takes no FC block, still
takes its ``pb_count`` PBs, and drops them. Such a token can hold any count of
the 6-bit field, up to 63, not only the 32 a frame can carry. PB words are
accepted only when a frame that owns them has been accepted, so a PB never moves
to another frame.
If the mapper gives up on a frame (an underrun), it drains the rest of that
frame's items, which still arrive whole.

Reset
~~~~~

``rst_n`` clears every frame, PB and request in flight. While it is asserted, and
in the first cycle after it rises, no ready output is high. No valid output is
high until new work has been accepted. From the second cycle the unit is empty
and idle: ``frame_ready`` and ``reenc_req_ready`` are high,
``s_axis_fc_rsp.tready`` rises once a frame has been taken, and
``s_axis_pb_rsp.tready`` once a frame with PBs has been taken. The re-encode
request must name at least one used carrier.

Microarchitecture
-----------------

The payload path is a four-stage pipeline with one PB in each stage:

- Load. One 32-bit word a cycle is run through the CRC-32 and the scrambler and
  written into one of three PB buffers. The checksum word follows the last body
  word. Each buffer has two single-port copies of 130 words of 16 symbols, written
  together. One is read in natural order (one word every 16 symbols) and the other
  at ``pi(j)`` every cycle, because both encoders need a symbol every cycle.
- Pre-pass. Both encoders run from state 0 over the buffer, and the table gives
  the two circulation states.
- Encode. Both encoders run again from their circulation states. The information
  bits and the kept parity bits are written column by column into a coded store of
  four information and four parity column banks (1R1W, 1,040 two-bit words each,
  one half a PB). At rate 1/2 two parity bits arrive a cycle, in one word. At the
  other rates at most one arrives a cycle, and bits are paired into words before
  writing. An encoder assertion checks that each pass ends in its start state.
  Each bank is 2,080 bits, so it is built from flip-flops. The platform's
  register-file macros are 46 to 64 bits wide and would hold two bits a word.
- Output. A row generator walks the interlaced row order, reads one word from each
  of the four column banks of the row's table, picks the row's bit and rotates the
  four bits for sub-bank switching. In ROBO modes it saves its state when it passes
  the next copy's start row, and the next copy resumes from that state. The start
  rows are searched by a small sequential unit at the first PB of each ROBO frame,
  and the first copy of that PB waits for the search.

Pre-pass and encode take ``N`` cycles each and the output ``T`` rows (``C*T`` in
ROBO modes), so a long frame approaches two information bits a cycle. The FC and
the re-encode request each have a small encoder of their own that holds its
128-bit block in registers, so a receive-side request never waits for a transmit
frame. The FC channel interleaver is fixed wiring. The diversity copier rotates
the 256-bit interleaved block by two bits a beat and takes the I bits from
positions 0 and 1 and the Q bits from positions 128 and 129.

Measured rate
~~~~~~~~~~~~~

``make test-tx_bits_rate`` sends one frame of eight 520-octet PBs with the inputs
never starved and the mapper always ready, and divides the information bits by
the cycles from the frame token to the last payload beat. The figure includes
the pipeline fill of the first PB. The target is 1.3.

=========== ===========================
Rate        Information bits a cycle
=========== ===========================
1/2         1.586
16/21       1.642
8/9         1.658
=========== ===========================
