Soft demapper
=============

The soft demapper (``nks_demapper``) turns equalized carrier points into
channel LLRs and writes them into the turbo decoder's input buffer in the
decoder's own order. It computes max-log LLRs for every constellation of the
modulation chapter, weights them by the carrier's SNR, combines the copies of
the FC symbol itself, and undoes the channel interleaver and its sub-bank
switching so that every beat to the decoder is one whole interleaver table
row. ROBO copies are combined in the decoder's buffer, which adds a row into
the stored one when the beat says so.

The unit keeps no symbol or PB in memory. A table row of the channel
interleaver is exactly four consecutive bits of the coded stream, so four
consecutive LLRs in carrier order always form one row, and only the row's
address and its column rotation have to be computed. The only storage is the
FC combiner (256 accumulators) and a small repacking buffer.

Input from the channel estimator
--------------------------------

The channel estimator sends one beat per used carrier, in ascending carrier
order, with notched carriers left out. Every symbol of a frame except the
preamble is sent, the FC symbol first. ``last`` marks the symbol's last used
carrier, and the symbol token ``nks_pkg::sym_tok_t`` is held over all beats
of the symbol.

============== ================ ==============================================
Field          Width            Meaning
============== ================ ==============================================
``point_i``    ``eq_width``     Equalized I, signed
``point_q``    ``eq_width``     Equalized Q, signed
``weight``     ``snr_width``    SNR weight of the carrier, see below
``code``       4                Tone-map code of the carrier in the frame's map
============== ================ ==============================================

The equalized point is the transmitted constellation point at the mapper's
unity average power, after the channel, the reference phase and the
sample-clock ramp have been removed. Its scale is fixed: a rail value ``y``
stands for ``y / 2^(eq_width - 3)``, so with the shipped width of 14 bits
1.0 is 2,048 and the range is just under plus or minus 4.

The SNR weight is a small floating-point number. Its low four bits are a
mantissa ``m`` and the bits above them an exponent ``e``. A weight of 0 means
the carrier carries no information (zero LLRs). Any other weight stands for
the linear SNR

    ``SNR = (16 + m) * 2^e / 2^7``

so 0x30 is 0 dB, and the shipped 8-bit weight covers about -9 dB to +39 dB.
The estimator rounds or clamps its SNR into this range.

For the FC symbol and for payload symbols of ROBO frames ``code`` is ignored
and every carrier is QPSK. For payload symbols of other frames the code
selects the constellation. Codes 0 and 9 to 15 carry no bits.

Frame information
-----------------

The receive back end broadcasts a frame-info token (``nks_pkg::frame_tok_t``)
for every FC it parses, also when the FC failed (``fc_fail``) or the frame was
not admitted (``refused``). The demapper keeps the most recent one. A payload
symbol is held at the input until a token with its frame ID has arrived. In
normal operation the token always arrives first, because the synchronizer
reads no payload window before it has the token, and the estimator can only
equalize a payload symbol after the FC has been decoded. A payload symbol of a
frame whose FC failed or that was not admitted, and every symbol of kind
``SYM_SOUND``, ``SYM_PREAMBLE`` or ``SYM_PRS``, is taken and produces nothing.
Frames with ``pb_count`` of 0 produce nothing either.

The demapper uses these fields of the token: ``frame_id``, ``pb_size``,
``rate``, ``robo``, ``pb_count``, ``used_carriers`` and ``iter_limit``. In a
ROBO frame the PB size and rate follow the mode, as in the coding chapter.

Frames without information
~~~~~~~~~~~~~~~~~~~~~~~~~~

Payload symbols whose token never comes can only follow a fault upstream, for
example an FC block lost between the demapper and the back end. Held at the
input, they would stop the receive path until reset. The demapper therefore
takes the synchronizer's end of frame (``frame_end`` with ``frame_end_id``,
receive chapter) and keeps the ID of the latest frame that ended. A payload
symbol is an orphan when its frame ID is that ID and differs from the frame
ID of the held token. An orphan symbol is taken and produces no LLR, no row
and no ``frame_done``, because no frame was opened for it. The first orphan
symbol after each ``frame_end`` adds one to ``orphan_count``, which counts
dropped frames and saturates at 65,535. A frame-info token whose
frame ID is the kept one clears it, so that a frame ID reused 256 frames later
is never taken for the ended frame.

The synchronizer strobes ``frame_end`` of a frame with payload only after that
frame's token, so a symbol that has its token is never dropped this way. The
frame's last payload bin leaves the FFT about 6,700 cycles after
``frame_end`` (receive chapter), and while the estimator and the decoder keep
up, its last symbol reaches the demapper long before the next frame can end,
at the earliest one preamble and one FC symbol later (over 36,000 cycles).
Only the latest ended frame is therefore kept. An orphan symbol that arrives
after another frame has ended is held until reset.

LLR computation
---------------

Bits and rails
~~~~~~~~~~~~~~

A carrier loaded with ``n`` bits takes the next ``n`` bits ``c[0] .. c[n-1]`` of
the coded stream, and the modulation chapter splits them between the rails:
``c[0]`` alone on I for BPSK, ``c[0]`` on I and ``c[1]`` on Q for QPSK,
``c[0], c[1]`` on I and ``c[2]`` on Q for 8-QAM, and the first half on I and the
second half on Q for square QAM. Each rail is a Gray-coded PAM of ``r`` bits
``g[0] .. g[r-1]``, most significant first, with level ``2V - (2^r - 1)``. The
demapper produces one LLR per carrier bit, in the order ``c[0] .. c[n-1]``.

Grid conversion
~~~~~~~~~~~~~~~

A constellation with average power ``E`` (in units where adjacent levels of a
rail are 2 apart and the levels are the odd integers) is sent scaled by
``1/sqrt(E)``. The demapper first brings each rail back onto that integer
grid with 8 fractional bits:

    ``u = (y * G + 2^11) >>> 12``

``G`` is an unsigned constant per constellation, ``round(sqrt(E) * 2^9)``.
The shift of 12 is ``(eq_width - 3) + 9 - 8`` for the shipped width.

============ ===== ===== ======= =========== ==========
Code         Bits  E     G       K mantissa  K shift
============ ===== ===== ======= =========== ==========
1 BPSK       1     1     512     128         4
2 QPSK       2     2     724     128         5
3 8-QAM      3     6     1254    171         7
4 16-QAM     4     10    1619    205         8
5 64-QAM     6     42    3318    195         10
6 256-QAM    8     170   6676    193         12
7 1024-QAM   10    682   13371   192         14
8 4096-QAM   12    2730  26752   192         16
============ ===== ===== ======= =========== ==========

8-QAM has two bits on the I rail and one on the Q rail, so its ``E`` is
5 + 1.

Bit metrics
~~~~~~~~~~~

For a rail with ``r`` bits the bit metrics are computed on the grid, in the same
format as ``u``:

- ``D_0 = -u``
- ``D_k = |D_(k-1)| - 2^(r-k) * 2^8`` for ``k = 1 .. r-1``

``D_k`` belongs to rail bit ``g[k]``. This is the max-log LLR of Gray-coded PAM
in its piecewise-linear form, in units of ``4/sigma^2`` on the grid, with the
decoder's sign: a positive value favours bit value 0. Bit ``g[0]`` is 1 on the
positive half of the rail, where ``D_0`` is negative, and bit ``g[k]`` for
``k > 0`` is 1 where ``|D_(k-1)|`` is below ``2^(r-k) * 2^8``, where ``D_k`` is
negative too. Every value fits in 18 bits signed.

Weighting, rounding and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The LLR is scaled so that one LSB is half a natural-log unit. In real terms
it is ``2 * 4 * D * SNR / E``, with ``D`` in grid units. The constant
``8/E`` is held as a mantissa ``Km`` and a shift ``Ks`` (the table above), so
that ``8/E`` is close to ``Km / 2^Ks``. With the weight's ``m`` and ``e``:

    ``F = (16 + m) * Km`` (13 bits unsigned)

    ``P = D * F`` (31 bits signed)

    ``s = 15 + Ks - e`` (from 4 to 31)

    ``L = sat((P + 2^(s-1)) >>> s)``

where ``sat`` clamps to ``-(2^(llr_width-1) - 1) .. 2^(llr_width-1) - 1``
(plus or minus 31 for the shipped 6 bits). The clamp is symmetric so that a
saturated LLR has no sign bias. A weight of 0 gives ``L = 0``.

Sign convention
~~~~~~~~~~~~~~~

A positive LLR means that the bit is more likely 0, as in the decoder chapter.
The FC combiner and the decoder's buffer add the LLRs of one bit as they are.

Erasures and unloaded carriers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A symbol whose token has ``erased`` set gives LLRs of 0 for every bit of
every loaded carrier. The bits still count, so the stream keeps its place.
Carriers with no bits (codes 0 and 9 to 15, which the mapper PN-fills) give no
LLRs and take no stream bits.

FC symbol
---------

The FC symbol is QPSK on every used carrier. Used carrier ``i`` (counted from
0 in the symbol) carries interleaved FC bit ``i mod 256`` on the I rail and
``(i + 128) mod 256`` on the Q rail (the coding chapter's diversity copier). The
demapper adds every copy of each bit into one of 256 accumulators of
``llr_acc_width`` bits, in carrier order:

- carrier ``i`` below 128 writes its two LLRs into accumulators ``i`` and
  ``i + 128`` (the first copy of every bit);
- every later carrier adds its I LLR into accumulator ``i mod 256`` and its Q
  LLR into accumulator ``(i + 128) mod 256``, saturating at plus or minus
  ``2^(llr_acc_width-1) - 1`` after each add.

The estimator never sends fewer than 128 used carriers, because the host
refuses such a mask. After the symbol's last carrier, the accumulators are
read out as the FC block's 64 table rows (accumulator ``4t + j`` is position
``j`` of output row ``t``) and sent like a payload PB of the FC format, with
``accumulate`` = 0. The FC's token has ``is_fc`` = 1, ``pb_idx`` = 0,
``pb_size`` = ``PB_16``, rate 1/2, ``robo`` off, ``last`` = 1, ``fail`` = 0,
the symbol's frame ID and the iteration limit from the ``fc_iter_limit``
input. An erased FC symbol gives 64 rows of zeros.

Payload deinterleaving
----------------------

Groups and rows
~~~~~~~~~~~~~~~

From the first payload symbol of a frame, the payload LLRs form one stream in
carrier order across the frame's symbols. The stream is cut into groups of
four. Because every coded block length ``L`` is a multiple of 4, group ``g``
of a PB (or of one ROBO copy) is exactly output row ``t`` of the channel
interleaver for that block, with ``t = g`` outside ROBO.

Sub-bank switching put column ``(t + j) mod 4`` of the table row at position
``j`` of output row ``t``. The demapper rotates the group back, so column
``c`` of the beat is stream LLR ``(c - t) mod 4`` of the group.

The table row comes from the same row sequence as the transmitter's:

- the information rows ``0, s, 2s, ...`` below ``Ri``, then ``1, 1+s, ...``,
  and so on;
- the parity rows in the same sequence over ``Rp``, plus the row offset,
  modulo ``Rp``;
- interlacing by the counter ``acc``, which is increased by ``Rp`` at every
  output row and emits a parity row (and is reduced by ``T``) when it reaches
  ``T``, and an information row otherwise.

The generator steps once per row with one add and one compare for each
sequence. Step sizes, offsets, ``Ri``, ``Rp`` and ``T`` are those of the coding
chapter's coded-block table.

PBs and copies
~~~~~~~~~~~~~~

PBs follow each other in the stream in PB order, each ``T`` rows long. The
row beat carries the PB's token: the frame ID, ``pb_idx``, ``is_fc`` = 0, the
PB size, rate and ROBO mode, the frame's iteration limit, ``last`` set on the
frame's last PB and ``fail`` = 0.

In a ROBO frame each PB is sent ``C`` times. Copy ``k`` starts at output row
``s_k / 4``, with ``s_k`` as in the coding chapter, and walks the rows
cyclically, ``T`` rows in all. The demapper runs the coding chapter's search for
``s_1 .. s_(C-1)`` from ``U`` (the token's ``used_carriers``) when the frame's
token arrives, which takes about 1,030 cycles for MINI-ROBO. Payload symbols of
the frame wait at the input until the search is done. A frame token that
arrives during a search restarts it for the new frame. The row generator's
state at row ``s_k / 4`` is captured while copy ``k - 1`` passes that row, and
copy ``k`` starts from the captured state. Copy 0 starts from row 0. The rows
of copy 0 have ``accumulate`` = 0 and the rows of later copies
``accumulate`` = 1.

A PB ends with the beat that carries its last row (of its last copy in ROBO),
and that beat has the stream's ``last`` set.

End of a frame
~~~~~~~~~~~~~~

The frame ends at the last carrier of the payload symbol whose token has
``last`` set. Then:

- any LLRs left over after the frame's ``pb_count`` PBs are complete
  (the PN fill of the last symbol, and up to three LLRs of an incomplete
  group) are discarded;
- every PB that is not complete is ended with one beat that has ``last`` set
  and ``fail`` = 1 in its token, in PB order. The beat's row, kind and data
  are 0. This covers a PB that had received some rows and every PB that had
  received none, so the decoder sees exactly ``pb_count`` PBs a frame.

When the frame's last beat has left the unit, the demapper pulses
``frame_done`` with the frame ID, which ends the frame's time in flight for the
host's commits. A frame that produces no rows (its FC failed, it was refused,
or it is a sound frame) pulses ``frame_done`` when its last payload symbol is
taken. Orphan symbols never pulse ``frame_done``. The next FC symbol is held at the input until ``frame_done`` of the
previous frame, so the rows of two frames never mix.

Output to the decoder
---------------------

The output is a valid/ready stream with the token ``nks_pkg::llr_row_tok_t``.

==================== ======================= ================================
Field                Width                   Meaning
==================== ======================= ================================
``data``             4 x ``llr_acc_width``   columns 0 to 3, column 0 in the
                                             low bits, signed
``tok.pb``           ``pb_tok_t``            the block's token
``tok.kind``         1                       ``ROW_INFO`` or ``ROW_PARITY``
``tok.row``          11                      table row
``tok.accumulate``   1                       add into the stored row
``last``             1                       the PB's last beat
==================== ======================= ================================

Channel LLRs are sign-extended from ``llr_width`` to ``llr_acc_width``.

Ports
-----

The module has the parameter ``CFG`` and type parameters for the symbol,
frame and row tokens and the carrier beat, with the ``nks_pkg`` defaults.

=================== ====== ====================== ==============================
Port                Dir    Type                   Use
=================== ====== ====================== ==============================
``clk``             in     logic                  400 MHz clock
``rst_n``           in     logic                  asynchronous reset, active low
``in_valid``        in     logic                  carrier beat offered
``in_ready``        out    logic                  carrier beat taken
``in_data``         in     ``eq_carrier_t``       point, weight and code
``in_last``         in     logic                  last used carrier of a symbol
``in_tok``          in     ``sym_tok_t``          symbol token
``frame_valid``     in     logic                  frame-info token (broadcast)
``frame_tok``       in     ``frame_tok_t``        frame information
``fc_iter_limit``   in     5 bits                 iteration limit for FC blocks
``frame_end``       in     logic                  pulse, the synchronizer ended a
                                                  frame
``frame_end_id``    in     8 bits                 its frame ID
``row_valid``       out    logic                  row beat offered
``row_ready``       in     logic                  row beat taken
``row_data``        out    4 x ``llr_acc_width``  LLRs in column order
``row_last``        out    logic                  last beat of a block
``row_tok``         out    ``llr_row_tok_t``      row token
``frame_done``      out    logic                  pulse, frame fully demapped
``frame_done_id``   out    8 bits                 its frame ID
``orphan_count``    out    16 bits                frames whose payload was
                                                  dropped without information,
                                                  saturating
=================== ====== ====================== ==============================

Throughput and latency
----------------------

A carrier is taken every cycle while the repacking buffer holds at most seven
LLRs, and the row output runs at one row (four LLRs) a cycle. A symbol
therefore takes about ``max(U, n_total / 4)`` cycles, where ``n_total`` is its
LLR count, plus a pipeline latency of about ten cycles. At 4096-QAM on 1,974
carriers that is 5,922 cycles, well inside the 16,384-cycle symbol budget, and
``make test-demapper_rate`` took the whole symbol in 5,909 cycles. The FC
readout adds 64 cycles after the FC symbol.

Reset
-----

``rst_n`` clears the frame information, the ended frame ID,
``orphan_count``, the row generator, the repacking buffer and the FC
combiner's control. ``row_valid`` and ``frame_done`` are low
while it is asserted. ``in_ready`` is low while it is asserted and in the first
cycle after it, and from the second cycle the unit takes carrier beats and
holds payload symbols until a frame-info token arrives. The FC
accumulators themselves are not reset, because the first 128 carriers of
every FC symbol write them before any read.
