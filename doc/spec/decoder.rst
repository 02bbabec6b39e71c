Turbo decoder
=============

The turbo decoder (``nks_turbo_dec``) decodes the duobinary tail-biting turbo
code of the coding chapter for all three block sizes (64, 544 and 2,080 symbols)
and all three rates. It owns two input LLR buffers, which the demapper fills in
turn, and decodes one block at a time with eight max-log-MAP engines. Each engine
owns one window of ``W = N/8`` symbols (8, 68 or 260) and processes one duobinary
symbol a cycle. After every natural-order half-iteration the hard decisions
stream to the back end, which checks the block checksum and returns a verdict. With early
stop, a pass ends the block. Otherwise the block ends at its iteration limit, or
earlier when the backlog cap or the decoding deadline applies.

This chapter fixes every value that reaches the ports: the hard decisions, the
iteration count and the mean LLR magnitude. A bit-true model built from it gives
the same results as the RTL. The cycle schedule is described for the reader and
for the throughput figures, but only the rules marked as timing-dependent in
`Reproducing the results`_ depend on it.

Notation used below:

- ``N`` symbols, ``W = N/8``, ``K = 2N`` information bits.
- ``C = CFG.llr_acc_width`` (8), ``E = CFG.ext_width`` (7),
  ``M = CFG.metric_width``.
- ``LMAX = 2^(C-1) - 1`` (127) and ``EMAX = 2^(E-1) - 1`` (63).
- ``sat(x, m)`` clamps ``x`` to ``[-m, m]``.
- ``wrap(x)`` is ``x mod 2^M`` in ``0 .. 2^M - 1``, and ``signed(x)`` reads an
  ``M``-bit value as two's complement.
- ``floor`` rounds towards minus infinity, and ``>>`` on a signed value is an
  arithmetic shift, so ``x >> 2 = floor(x/4)``.
- A symbol is written ``ab`` with ``a`` the ``A`` bit and ``b`` the ``B`` bit.
  Its index is ``2a + b``, so the order 00, 01, 10, 11 is the index order.

Input buffer
------------

LLR format
~~~~~~~~~~

Channel LLRs are signed two's complement values of ``C`` bits. A positive LLR
favours bit value 0 and a negative LLR favours 1. Zero carries no information.

The demapper writes the buffer one table row a beat through the LLR row interface.
A beat carries four LLRs in table column order 0 to 3, the row kind (information or
parity), the row index ``r`` and the ``accumulate`` flag. Every stored value is
saturated:

- ``accumulate = 0``: ``stored = sat(llr, LMAX)``
- ``accumulate = 1``: ``stored = sat(stored + llr, LMAX)``

The buffer is never cleared. The demapper must therefore write every information
row and every parity row of a block at least once with ``accumulate = 0`` before
any accumulating write to it. Rows may come in any order and a row may be written
any number of times.

Row mapping
~~~~~~~~~~~

Information row ``r``, column ``c`` holds information bit ``c*N/2 + r``. That is
symbol ``i = c*N/4 + (r >> 1)``, the ``A`` bit when ``r`` is even and the ``B`` bit
when ``r`` is odd. All four columns of a row therefore fall at the same offset
``r >> 1`` in four different quarters of the block.

Parity row ``r``, column ``c`` holds kept parity bit ``c*Rp + r`` with
``Rp = P/4``. Because every quarter of the parity sequence holds exactly ``Rp``
kept bits, the bit lies at position ``c*N/2 + p`` of the parity sequence, where
``p`` is found from ``r`` by the puncturing pattern:

=========== ===========================================
Rate        Position ``p`` within the quarter
=========== ===========================================
1/2         ``p = r``
16/21       ``p = 16*(r div 5) + 3*(r mod 5)``
8/9         ``p = 16*(r div 2) + 9*(r mod 2)``
=========== ===========================================

Position ``2j`` is ``Y1_j`` and position ``2j+1`` is ``Y2_j``, as in the coding
chapter. The RTL computes ``r div 5`` as ``(r*205) >> 10``, which is exact for
every ``r`` below 1,024.

Depuncturing
~~~~~~~~~~~~

Parity positions removed by puncturing enter the decoder as LLR 0. The decoder
tests the position against the pattern when it reads, so the stored value of a
punctured position is never used. With the kept positions mod 16 of the coding
chapter:

=========== ============================ ============================
Rate        ``Y1_j`` kept when           ``Y2_j`` kept when
=========== ============================ ============================
1/2         always                       always
16/21       ``j mod 8`` is 0, 3 or 6     ``j mod 8`` is 1 or 4
8/9         ``j mod 8 = 0``              ``j mod 8 = 4``
=========== ============================ ============================

The result is, for every symbol ``i`` and step ``j``, the systematic LLRs
``LA[i]`` and ``LB[i]``, the parity LLR ``L1[j]`` of decoder 1 and the parity LLR
``L2[j]`` of decoder 2, all in ``[-LMAX, LMAX]``.

Decoding
--------

Half-iterations
~~~~~~~~~~~~~~~

Iteration ``n`` (from 1) is a natural-order half-iteration by decoder 1 followed
by an interleaved half-iteration by decoder 2. Both decoders work on the same
trellis, the constituent encoder of the coding chapter, and both are tail-biting.

One extrinsic memory holds three values ``X[i][ab]`` for ``ab`` = 01, 10, 11 and
every symbol ``i`` in natural order, each in ``[-EMAX, EMAX]``. ``X[i][00]`` is 0 by
definition. Each half-iteration reads its a-priori values from this memory and
overwrites them with its own extrinsic values. The first half-iteration of a
block ignores the memory and uses a-priori values of 0.

The inputs of step ``j`` are:

- Decoder 1: ``lA = LA[j]``, ``lB = LB[j]``, ``lY = L1[j]``, and
  ``apr(ab) = X[j][ab]`` (0 in the first half-iteration).
- Decoder 2, ``j`` even: with ``s = pi(j)``, ``lA = LA[s]``, ``lB = LB[s]``,
  ``lY = L2[j]`` and ``apr(ab) = X[s][ab]``.
- Decoder 2, ``j`` odd: the same with ``A`` and ``B`` swapped, so ``lA = LB[s]``,
  ``lB = LA[s]``, ``apr(01) = X[s][10]``, ``apr(10) = X[s][01]`` and
  ``apr(11) = X[s][11]``.

The extrinsic values ``e(ab)`` that step ``j`` produces are written back to
``X[j]`` by decoder 1 and to ``X[pi(j)]`` by decoder 2, swapped back in the same
way for odd ``j``. Every symbol is read once and written once in a half-iteration,
and the write of a half-iteration never reaches a read of the same
half-iteration, so the order of the steps does not change the result.

Branch metrics
~~~~~~~~~~~~~~

The transition from state ``S'`` on input ``ab`` goes to state ``S`` and emits
parity ``y``, as in the coding chapter. Each state has exactly one predecessor
for each of the four inputs. The branch metric is

``g(ab, y) = apr(ab) - a*lA - b*lB - y*lY``

computed exactly. It lies within ``[-(3*LMAX + EMAX), 3*LMAX + EMAX]``.

State metric recursions
~~~~~~~~~~~~~~~~~~~~~~~

State metrics are ``M``-bit unsigned values in modulo arithmetic. They are never
normalized, and every add wraps. Two metrics are compared by their difference:
``x`` counts as at least ``y`` when bit ``M-1`` of ``wrap(x - y)`` is 0. This is
the true order whenever the two values differ by less than ``2^(M-1)``.

The two-way select is ``max2(x, y) = x`` if ``x`` is at least ``y``, else ``y``.
The four-way select takes its candidates in input order and is exactly

``max4(c00, c01, c10, c11) = max2(max2(c00, c01), max2(c10, c11))``

A model must use this tree and this tie rule, because modulo comparison is not
transitive once values are more than ``2^(M-1)`` apart.

With ``alpha_t`` the metrics before step ``t`` of a window and ``beta_(t+1)`` the
metrics after it:

- Forward: ``alpha_(t+1)(S) = max4`` over the four inputs ``ab`` of
  ``wrap(alpha_t(S'_ab) + g(ab, y))``, where ``S'_ab`` is the predecessor of
  ``S`` on input ``ab``.
- Backward: ``beta_t(S') = max4`` over the four inputs ``ab`` of
  ``wrap(beta_(t+1)(S_ab) + g(ab, y))``, where ``S_ab`` is the successor of
  ``S'`` on input ``ab``.

In both, ``y`` is the parity of that transition.

Extrinsic values and hard decisions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For step ``t`` the metrics are first made relative to state 0, which gives true
signed values:

``a(S) = signed(wrap(alpha_t(S) - alpha_t(0)))`` and
``b(S) = signed(wrap(beta_(t+1)(S) - beta_(t+1)(0)))``

All further arithmetic is exact integer arithmetic. For each input ``ab`` the
decoder takes the best of its eight transitions, without the terms that are the
same for all of them:

``T(ab) = max over S' of ( a(S') - y*lY + b(S) )``

where ``S`` and ``y`` are the successor and parity of ``S'`` on input ``ab``. Then

- ``u(ab) = T(ab) - T(00)``, the raw extrinsic value, so ``u(00) = 0``
- ``e(ab) = sat((3*u(ab)) >> 2, EMAX)``, the stored extrinsic value
- ``d(ab) = u(ab) + apr(ab) - a*lA - b*lB``, the a-posteriori value

The factor 3/4 is applied as ``(u + 2u) >> 2`` before saturation.

Hard decisions are taken only in decoder 1 (natural order). The decision for
symbol ``j`` is the input ``ab`` with the largest ``d(ab)``, the lowest index
winning a tie, so ``00`` wins when all four are equal. Its ``a`` is information
bit ``2j`` and its ``b`` is bit ``2j+1``.

Windows and sub-windows
~~~~~~~~~~~~~~~~~~~~~~~

Each half-iteration splits its ``N`` steps into eight windows. Window ``w``
(``w = 0 .. 7``) holds steps ``w*W .. w*W + W - 1`` and has its own engine. Within
a window, position ``t = 0 .. W-1`` is step ``w*W + t``.

The forward recursion runs once through the whole window from ``alpha_0``. The
backward recursion runs in sub-windows of 32 positions. Sub-window ``m`` covers
positions ``32m`` up to ``min(32m + 32, W) - 1``, so there are ``ceil(W/32)``
sub-windows (1, 3 and 9), and only the last one can be shorter (8, 4 and 4
positions). Each sub-window's backward recursion starts from its own initial
metrics at its end position and runs down to its start.

Boundary metrics
~~~~~~~~~~~~~~~~

Each decoder keeps its own boundary metrics from its previous half-iteration of
the same block:

- ``FA[w]``, the forward metrics ``alpha_W`` at the end of window ``w``.
- ``FB[w][m]``, the backward metrics ``beta_(32m)`` at the start of sub-window
  ``m`` of window ``w``.

A half-iteration starts its recursions from them:

- ``alpha_0`` of window ``w`` is ``FA[(w+7) mod 8]``, the end of the window
  before it.
- The backward recursion of sub-window ``m`` that is not the last starts from
  ``FB[w][m+1]``.
- The backward recursion of the last sub-window starts from
  ``FB[(w+1) mod 8][0]``, the start of the window after it.

The modulo-8 window index closes the tail-biting circle. Window 0 starts from the
end of window 7, and window 7 ends on the start of window 0. In the first
half-iteration of each decoder in a block all these metrics are 0. When a
half-iteration ends it replaces ``FA`` and ``FB`` of its decoder with the values
it computed. The stored values are the raw ``M``-bit metrics, without any
normalization.

Iteration control
-----------------

Verdicts
~~~~~~~~

The hard decisions of the natural half-iteration of iteration ``n`` stream to the
back end, which descrambles them (payload blocks only), checks the checksum and
returns one verdict. The decoder decides the fate of the block at that verdict,
in this order:

1. The verdict passes and the block stops early (see `Early stop`_). The block
   ends as decoded, with ``n`` iterations.
2. ``n`` equals the iteration limit. The block ends with ``n`` iterations.
3. ``n`` is at least ``min(4, limit)``, and the backlog cap or the deadline
   applies at that moment. The block ends with ``n`` iterations.
4. Otherwise decoding continues with iteration ``n+1``.

In every case the last stream sent for the block is its output, and the done
token follows it. The interleaved half-iteration of iteration ``n`` runs while the
verdict is awaited and is abandoned when the block ends. The natural half of
iteration ``n+1`` starts only after the verdict of ``n``. At the limit no
interleaved half-iteration runs, and the next block may start before the verdict
comes.

The iteration limit comes from the block's token (``iter_limit``). Values 1 to 16
are used as given, 0 counts as 1, and values above 16 count as 16.

Early stop
~~~~~~~~~~

Every FC block stops early, and a payload block does when the ``early_stop``
input is high in the cycle in which the block is chosen for decoding. The input
carries bit 8 of ``RX_CFG``, which is set at reset. Because it is sampled only
then, a write to the bit applies from the next block and never to a block
already in decode.

A payload block without early stop runs to its iteration limit whatever its
verdicts say, unless the backlog cap or the deadline ends it at or after
iteration ``min(4, limit)`` under rule 3. Its result is the verdict of its last
stream, which may differ from an earlier one. Every PB then gets the same
effort, which is how the sustained rate at four iterations is measured. The FC
block keeps early stop because the frame's payload waits on its frame
information.

Backlog cap
~~~~~~~~~~~

The cap applies when the other input buffer holds a complete block and the
demapper is waiting for a free buffer, that is, it presents a row beat that the
decoder cannot accept. Under the cap a block ends at its first verdict at or
after iteration ``min(4, limit)``. At the top mode (520-octet PBs at rate 8/9 on
1,974 carriers of 4096-QAM, 556-sample guard interval) a PB arrives every 3,677
cycles on average, while four iterations take at most 3,200, so the cap keeps the
decoder at most one block behind and never costs iterations below four.

Decoding deadline
~~~~~~~~~~~~~~~~~

The deadline protects the last-PB status target of 28,000 cycles from the
frame's last payload sample. The receive synchronizer marks that sample on the
``frame_end`` input with the frame's ID. ``DEADLINE = 21,000`` cycles later the
deadline applies to every payload block of that frame still in the decoder or
still to come. The FC block is never subject to it.

The value follows from the worst case once it applies. The block in decode has at
most four iterations left (at most 3,200 cycles), the other buffer holds at most
one more block, which runs at most four iterations (3,200 cycles), and the back
end adds at most 300 cycles. 21,000 + 6,700 = 27,700 cycles, under 28,000. In the
top mode the frame's last row reaches the decoder by about 19,400 cycles after
the last sample (FFT 4,250, first PB 1,200 and four blocks of at most 3,200
cycles each, plus 1,170 cycles of rows for the last PB), so by the deadline
every PB of the frame is in a buffer. A block that still arrives later runs
``min(4, limit)`` iterations unless it passes earlier, so it can only finish
sooner than the budget assumes.

A new ``frame_end`` replaces the frame ID and restarts the count. Without a
``frame_end`` the deadline never applies.

FC priority and order
~~~~~~~~~~~~~~~~~~~~~

Blocks are decoded whole, in arrival order, with one exception. When the decoder
is free and one buffer holds a complete payload block while the other holds an FC
block (complete or still filling), or is free while the demapper offers the first
row of an FC block, the FC block is decoded first. The FC of the
next frame can therefore overtake at most one queued payload block, and its done
token then comes before that block's.

Short blocks
~~~~~~~~~~~~

A row beat with ``pb.fail = 1`` ends a block that the frame could not fill. It
must carry ``last``, and its LLRs are not written. The block is not decoded. In
its turn it gives a done token with ``iterations = 0`` and ``mean_llr = 0``, and
no hard-decision stream.

Mean LLR magnitude
~~~~~~~~~~~~~~~~~~

The done token carries ``mean_llr``, the mean magnitude of the block's ``K``
systematic LLRs as stored after combining:

``mean_llr = min(255, (Z * R + 2^19) >> 20)`` with ``Z`` the sum of
``|LA[i]| + |LB[i]|`` over all symbols and ``R`` = 8,192, 964 and 252 for
``N`` = 64, 544 and 2,080.

``R`` is ``2^20/K`` rounded to the nearest integer, so the figure is the rounded
mean to within one unit and no divider is needed.

Ports
-----

The decoder has the package token types as type parameters and ``CFG`` as its
configuration parameter.

.. list-table::
   :header-rows: 1
   :widths: 22 6 16 56

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and active-low asynchronous reset
   * - ``row_valid``, ``row_ready``
     - in, out
     - 1, 1
     - LLR row handshake from the demapper
   * - ``row_tok``
     - in
     - ``llr_row_tok_t``
     - Block token, row kind, row index and ``accumulate``
   * - ``row_data``
     - in
     - 4 x ``C``
     - LLRs of columns 0 to 3, column 0 in the low bits
   * - ``row_last``
     - in
     - 1
     - Last beat of the block
   * - ``frame_end``, ``frame_end_id``
     - in
     - 1, 8
     - One-cycle pulse at the frame's last payload sample, and its frame ID
   * - ``early_stop``
     - in
     - 1
     - Early stop of payload blocks (``RX_CFG[8]``), read as each block starts
   * - ``hd_valid``, ``hd_last``
     - out
     - 1, 1
     - Hard-decision word valid (never stalled), last word of the stream
   * - ``hd_data``
     - out
     - 32
     - Information bits ``32k`` to ``32k+31`` in word ``k``, bit 0 first
   * - ``hd_tok``
     - out
     - ``hd_tok_t``
     - Block token, and in ``half_iter`` the iteration ``n`` (1 to 16)
   * - ``verdict_valid``, ``verdict_pass``
     - in
     - 1, 1
     - One verdict per stream, at most 16 cycles after its ``hd_last``
   * - ``done_valid``
     - out
     - 1
     - Done token valid (never stalled)
   * - ``done_tok``
     - out
     - ``dec_tok_t``
     - Block token, iterations used and ``mean_llr``

The decoder owns the two input buffers. A block takes a free buffer with its first
beat, and ``row_ready`` stays low while no buffer is free. The row pipeline never
stalls. The token is held constant over all beats of a block. A
hard-decision stream is ``N/16`` words (4, 34 or 130) with the token held over all
of them, and every word is full because ``K`` is a multiple of 32.

``rst_n`` ends every block in the decoder without a result. No row is accepted
while it is asserted or in the first cycle after it, and the first block after it
decodes as from a fresh start, because no result depends on memory contents left
from before.

Microarchitecture
-----------------

Memories
~~~~~~~~

Each input buffer has four RAMs: systematic ``A``, systematic ``B``, parity 1
(by natural step) and parity 2 (by interleaved step). Symbol ``i`` sits in window
bank ``i div W`` at address ``i mod W``, and a RAM word holds the eight banks of
one address, so the forward pass reads all eight windows of a RAM with one
access. The extrinsic RAM is arranged the same way, with ``3E`` bits a bank.
Every RAM has one read and one write port and sees at most one of each a cycle:

- The buffer being filled gets the read and the write of the row pipeline.
- The buffer being decoded gets only the forward pass's reads.
- The extrinsic RAM gets the forward pass's reads and the backward pass's
  writes.

A row beat changes four banks of one word, ``2c + h`` for column ``c``, where
``h`` says whether the offset falls in the first or second window of the quarter.
The macros have no write mask, so the row pipeline reads the word of every beat,
replaces the four values (saturated, and added to the stored values for
``accumulate``) and writes the whole word back in the next cycle. When the next
beat falls in the same word, it takes the word being written instead of reading
the RAM. Information rows ``r`` and ``r + N/4`` share a word in this way.

The read of one beat and the write of the beat before it fall in the same cycle,
so the buffers stay on 1R1W memories rather than pairs of single-port banks.
Consecutive beats often hit one RAM at addresses of equal parity (at rate 16/21
information rows ``r`` and ``r + 16`` can follow each other), and rows may come in
any order, so an even/odd split would still collide. On this platform the
128 x 64 register file is also smaller than the single-port macro of that shape.

Every memory goes through the 1R1W RAM wrapper, which maps anything over 4,096
bits onto the platform's register files. A 260-entry RAM keeps its last four
entries in flip-flops beside a 256-entry macro part (``nks_turbo_dec_ram``),
because a third row of macros for them would be almost empty. With ``M`` the
metric width:

================== ========= ======================= ======================================
Memory             Instances Entries x bits          Contents
================== ========= ======================= ======================================
Input buffer       8         260 x ``8C``            2 buffers x 4 RAMs, one bank a window
Extrinsic          1         260 x ``24E``           a-priori in, extrinsic out
Metric LIFO        8         64 x (8M + 3C + 3E)     two sub-windows per engine
Address LIFO       1         64 x 12                 interleaved write-back addresses
Boundary metrics   1         16 x ``64M``            sub-window starts 1 to 8, per decoder
Decisions          1         34 x 256                two halves of every window's decisions
================== ========= ======================= ======================================

With the default widths all of these except the address LIFO are on macros. The
synthesis of ``nks_turbo_dec`` alone (``make synth TOP=nks_turbo_dec``) gives:

================================ =============
Item                             Value
================================ =============
Cells                            109,721
Registers                        24,941
Area                             29,899 um2
Register files 128 x 64          22
Register files 64 x 64           28
Register files 32 x 46           17
Slack at 2,500 ps (slow corner)  0 ps
================================ =============

The window-start and window-end metrics (``FB[w][0]`` and ``FA[w]``, per decoder)
are registers in each engine, because neighbouring engines read them.

Interleaver and rotator
~~~~~~~~~~~~~~~~~~~~~~~

In decoder 2 all eight engines take position ``t`` in the same cycle. Their
symbols ``pi(w*W + t)`` share the in-bank address ``pi(t) mod W`` and lie in banks
``(pi(t) div W + P0*w) mod 8``, which are all different because ``P0`` is odd.
One address generator produces ``pi(t)`` in bank/address form by adding ``P0`` and
``Q`` in that form with a conditional subtract, and a fixed 8-way permutation
followed by a rotation connects banks to engines. Decoder 1 and the parity 2
memory need no rotation.

Engines
~~~~~~~

An engine runs one position a cycle. The forward pass reads the memories and runs
the forward recursion, and pushes ``alpha_t`` with the step's inputs (``lA``,
``lB``, ``lY``, ``apr``) into a LIFO of two sub-windows. The backward pass runs
one sub-window behind, pops the LIFO in reverse, recomputes the branch metrics and
runs the backward recursion and the extrinsic and decision logic. The recursion
loop holds one add and a two-level compare-select, and the extrinsic and decision
logic is pipelined outside it. Only the forward pass reads the memories.

The engines store and load their sub-window boundary metrics at one address, so
they share the boundary RAM. The load is read in stage T0 into a register in each
engine and the store writes the registered metric a cycle after its step, so the
RAM's access and setup times stay out of the recursion loop. At the start of a
half-iteration each engine latches its window-end backward metrics before any
engine overwrites them, which keeps the tail-biting wrap on the previous
half-iteration's values.

Hard decisions go into one buffer of two halves, one written by the current
natural half-iteration while the other streams. A word holds 16 symbols of every
window, and the stream reads the words of one window after the other. A small gearbox joins the
eight windows' bits into 32-bit words, because ``2W`` bits are not a multiple of
32 for 544 and 2,080 symbols.

Cycle budget
~~~~~~~~~~~~

A half-iteration runs its forward reads in ``W`` consecutive cycles. Backward reads
start ``min(32, W) + 3`` cycles after the first forward read, the first cycle in
which the top of sub-window 0 is in the LIFO, and also run ``W`` cycles. Each
extrinsic value is written 9 cycles after its backward read. The next
half-iteration starts after the last write, so a half-iteration takes
``W + min(32, W) + 15`` cycles: 307, 115 and 31 for the three sizes.

The final interleaved half-iteration of a block is skipped, and the next block
starts while the final stream and verdict are still in flight. Four iterations
of a 2,080-symbol block therefore take seven half-iterations. Back to back they
were measured at 2,155 cycles a PB, or 1.93 decoded bits a cycle
(``make test-turbo_dec_throughput``), against a budget of at most 3,200 cycles
(1.3 bits a cycle) and a target of about 2,480. In the top mode at the top level,
with early stop off and every PB at exactly four iterations, the decoder gave
1.90 bits a cycle over the cycles in which a PB waited or was decoded
(``make run-top_sustained.1``). At limit 16 the backlog cap ended 26 of the 32
PBs, none before four iterations, and the deadline ended the last
(``make run-top_sustained.2``).

Fixed-point range
~~~~~~~~~~~~~~~~~

Modulo comparison gives the true order only while the compared values are less
than ``2^(M-1)`` apart. Every state is reachable from every state in two steps,
so the spread of the state metrics is at most ``2G`` and a comparison sees at most
``3G``, where ``G = 3*LMAX + 2*EMAX`` is the largest spread of the branch metrics
within one step (507 for ``C`` = 8 and ``E`` = 7). The relative metrics ``a(S)``
and ``b(S)`` likewise need ``2G < 2^(M-1)``. The ordering is therefore exact for
every input when ``3G < 2^(M-1)``, which needs ``M`` of at least 12 for ``C`` = 8
and ``E`` = 7. With a smaller ``M`` the arithmetic above still defines the result,
and the model reproduces it, but large LLRs wrap the comparisons. At ``M`` = 10,
noiseless blocks whose combined LLRs sit at the saturation limit (five ROBO copies
of full-scale demapper LLRs) are decoded wrongly (``make test-turbo_dec_saturated``),
and at ``M`` = 12 the same blocks decode exactly (``make test-turbo_dec_m12``).

Reproducing the results
-----------------------

A model takes the block's LLRs after combining and puncturing (``LA``, ``LB``,
``L1``, ``L2``), the iteration limit, whether the block stops early and the
verdict of each natural half-iteration, and follows `Decoding`_ and `Verdicts`_. It must then match the
RTL exactly on every hard-decision stream, on ``iterations`` and on ``mean_llr``.

The backlog cap and the deadline depend on when rows arrive, so a model cannot
predict them. A test checks them as follows. When the RTL reports fewer iterations
than the model's run up to the limit, the test accepts the result only if the
count is at least ``min(4, limit)``, no earlier verdict passed in a block that
stops early, the cap or the deadline could apply, and the model run with the RTL's count as its limit gives
the same streams. Every other block must match the model's own count.
