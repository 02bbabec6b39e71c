Formal proofs
=============

``make formal`` runs the proofs of every unit in ``formal/`` and the FIFO
proof in ``dv/formal/fifo``. This chapter describes the interleaver address
generators (``make formal-interleave``) and the channel estimator's group
count (``make formal-chest``). The channel-access engine's proofs (``make
formal-cae``) are described in the channel-access chapter. The proof of the
synchronizer's first-sample flag (``make formal-rx_sync``) and the
equivalence proofs of mutant rows in ``formal/mutants`` (``make
mutants-equiv``) are described in the verification plan. The FIFO proof
(``dv/formal/fifo/fifo.sby``) has its checker ``nks_fifo_check``, which the
``fifo_check_*`` tests also run in the simulator.

Interleaver address generators
------------------------------

Three address generators decide where every coded bit and every LLR goes: the
transmit read-out of the channel interleaver (``nks_tx_bits_out``), the
demapper's row sequencers (``nks_demapper_fc`` and ``nks_demapper_rows``, both
built on ``nks_demapper_rowgen``) and the decoder's half-iteration sequencer
(``nks_turbo_dec_seq``) with the read rotation of ``nks_turbo_dec``. We prove
with SymbiYosys that each one is a permutation at the smallest block the RTL
supports, and we run the same checks in the simulator.

None of the generators has its block size as a parameter. The size comes from
a PB size and rate held in the block's token, so every proof instantiates the
unit as it is and fixes that token to the smallest real block: the FC block
(``N`` = 64, ``W`` = 8) where the unit handles it, and otherwise the 136-octet
PB at each of its three rates.

Method
~~~~~~

Each proof has a checker module in ``formal/interleave`` that instantiates the
unit, watches its rows or addresses, and reduces every property to one flag
(``count_bad``, ``once_bad`` and so on). The expected values come from the
coding chapter, not from the RTL: the table sizes ``Ri``, ``Rp`` and ``T``, the
sub-bank rule and the interleaver ``pi(j) = (P0 j + Q[j mod 4]) mod N`` with
its table. The one exception is the decoder's rotation step, described below.
Internal signals are read by hierarchical reference, so no RTL file is
changed.

- For the proof, a small Verilog top drives the checker, holds the target row
  or symbol with ``anyconst`` and asserts every flag low with immediate
  assertions. The RTL and checker are read with ``read_slang
  --ignore-assertions``, because the units' own concurrent assertions use
  implication, which the formal front end does not take.
- For the simulator, the checker itself carries one concurrent assertion per
  flag, and a C++ harness drives it with random stalls and a new target for
  every window. The decoder checks are also bound into ``nks_turbo_dec`` and run
  under its unit testbench.

"Exactly once" is proved with a free target: the checker counts how often the
target row (or symbol) appears in a block, and at the block's last row the
count must be exactly one. Because the target is any row of either table, this
covers every row.

Proofs
~~~~~~

All results below are from one run of ``make formal-interleave``, which took
ten minutes. Run times are wall-clock, with up to four solver processes.

============================ ========================= ================ =============== ======= ====== =======
Job and task                 Unit                      Block            Kind            Depth   Result Time
============================ ========================= ================ =============== ======= ====== =======
``tx_rows rate_1_2``         ``nks_tx_bits_out``       136, rate 1/2    BMC             552     pass   2:16
``tx_rows rate_16_21``       ``nks_tx_bits_out``       136, rate 16/21  BMC             365     pass   1:03
``tx_rows rate_8_9``         ``nks_tx_bits_out``       136, rate 8/9    BMC             314     pass   0:46
``tx_rows induction``        ``nks_tx_bits_out``       136, rate 1/2    k-induction     4       pass   0:01
``rx_fc fc``                 ``nks_demapper_fc``       FC (T = 64)      BMC             72      pass   0:12
``rx_fc induction``          ``nks_demapper_fc``       FC               k-induction     4       pass   0:01
``rx_rows rate_1_2``         ``nks_demapper_rows``     136, rate 1/2    BMC             552     pass   3:20
``rx_rows rate_16_21``       ``nks_demapper_rows``     136, rate 16/21  BMC             365     pass   1:45
``rx_rows rate_8_9``         ``nks_demapper_rows``     136, rate 8/9    BMC             314     pass   1:24
``rx_rows induction``        ``nks_demapper_rows``     136, rate 1/2    k-induction     4       pass   0:01
``dec_addr fc``              ``nks_turbo_dec_seq``     FC (N = 64)      k-induction     16      pass   0:03
``dec_addr pb136``           ``nks_turbo_dec_seq``     136 (N = 544)    k-induction     16      pass   0:03
``dec_addr pb136_once``      ``nks_turbo_dec_seq``     136 (N = 544)    BMC             76      pass   0:16
``dec_addr pb520``           ``nks_turbo_dec_seq``     520 (N = 2080)   k-induction     16      pass   0:08
``dec_addr pb520_once``      ``nks_turbo_dec_seq``     520 (N = 2080)   BMC             268     pass   3:47
============================ ========================= ================ =============== ======= ====== =======

Transmit read-out
^^^^^^^^^^^^^^^^^

The sequence tasks keep both halves of the coded store full and take every
beat, so a row is issued every cycle from the first cycle out of reset. The
block's last row is issued at step ``T + 1``, inside the depth. Over that block
they prove:

- the read-out ends its block at exactly ``T`` rows, with exactly ``Ri``
  information and ``Rp`` parity rows;
- every row it reads lies in its table, and the target row is read exactly
  once;
- beat bit ``m`` of output row ``t`` is column ``(t + m) mod 4`` of the row
  read, so each column is used once per row.

The ``induction`` task proves, for any handshake on the beat port, that a cycle
without a row leaves the generator state unchanged, and that every block starts
from the cleared generator, with the generator's row count equal to the
checker's. The read-out therefore issues the same rows in the same order in
every block and under any backpressure as in the first block of the sequence
tasks. The coded store is never written, so the rotation is checked on whatever
the memories hold.

Demapper
^^^^^^^^

``nks_demapper_fc`` is proved on the FC block. The sequence task ends each FC
symbol at its first carrier, so the accumulators start with any values, and
takes every row beat. ``nks_demapper_rows`` is proved on one-PB frames of 136
octets with ROBO off, a group offered every cycle and every beat taken. Both
prove, on the row beats at the unit's port:

- exactly ``Ri`` information and ``Rp`` parity rows, ``last`` on the ``T``-th
  beat only, copy 0 (no ``accumulate``) and no failed PB;
- every table row written exactly once;
- column ``c`` of beat ``t`` holds stream LLR ``(c - t) mod 4`` of its group
  (for the FC, coded position ``4t + (c - t) mod 4``), so the four LLRs of a
  row sit in four different columns.

The decoder stores column ``c`` in window banks ``2c`` and ``2c + 1``, as the
decoder chapter defines. That mapping is not part of this proof.

The ``induction`` tasks prove that the row generator holds its state in every
cycle without a row and starts every block from zero, so the bounded tasks
cover every block.

Decoder
^^^^^^^

The checker drives ``nks_turbo_dec_seq`` with any sequence of starts, aborts,
decoders and first-pass flags (a start only when the sequencer is idle) and
proves at every read:

- window ``w`` reads symbol ``pi(t + w W)`` in the interleaved pass and
  ``t + w W`` in the natural pass, through one shared in-bank address;
- the eight windows read eight different banks;
- a half-iteration that ends has read each of its ``W`` positions;
- over a half-iteration, the target symbol is read exactly once.

These are unbounded proofs. To make them inductive, the checker also asserts
how the sequencer's state hangs together: the running sum equals ``P0 t mod
N`` in bank and offset form, the checker's position trails the generator's by
the read stage, the backward pass trails the forward pass so that the last
write-back comes after the last read, and a read in flight implies a running
half-iteration of the proof's block size. These helpers are properties of the
design like the others and are proved with them.

The exactly-once check is inductive only when a whole half-iteration fits in
the induction depth, which holds for the FC block only. For 136 and 520 octets
it is proved by BMC over one half-iteration started in the first cycle out of
reset, without an abort (its last reads are at steps 72 and 264). For every
later half-iteration it follows from the unbounded address property, because
the coding chapter shows that ``pi`` is a permutation.

The read rotation is written inline in ``nks_turbo_dec`` (``g_steer``). The
proof applies the same rule (bank ``s1_bank + step * w`` with ``step`` from
``bank_step``) in the checker, so the decoder's own rotation is checked only in
simulation, by the bound checker.

Simulation
~~~~~~~~~~

The same checkers run in the simulator as unit tests, with their properties as
concurrent assertions:

================================ ==================================== ==========================================
Test                             Top                                  Stimulus
================================ ==================================== ==========================================
``interleave_tx_rows_1_2``,      ``nks_tx_rows_check``                beat port ready 60% and 100% of cycles,
``_16_21``, ``_8_9``                                                  40 windows of ``3T`` cycles
``interleave_rx_rows_1_2``,      ``nks_rx_rows_check``                random groups, frame ends and stalls,
``_16_21``, ``_8_9``                                                  30 windows
``interleave_rx_fc``             ``nks_rx_fc_check``                  FC symbols of 128 to 400 used carriers,
                                                                      60 windows
``interleave_dec_fc``,           ``nks_dec_addr_check``               random half-iterations of both decoders,
``_136``, ``_520``                                                    about 1 in 2,000 busy cycles aborted
``interleave_dec_bind``          decoder unit testbench               the ``turbo_dec_random`` and
                                                                      ``turbo_dec_noiseless`` runs with the
                                                                      checks bound onto ``g_steer``
================================ ==================================== ==========================================

Running
~~~~~~~

``formal/interleave/formal.mk`` defines ``make formal-interleave``, which
``make formal`` runs with the other proofs. It runs every task of the four jobs
with up to four solver processes and writes ``build/formal/JOB.log``. A task
that fails or ends without a result fails the target. The simulation tests
run with ``make test`` or one by one, for example ``make
test-interleave_tx_rows_1_2``.

Checks of the checkers
~~~~~~~~~~~~~~~~~~~~~~

To see that the checks can fail, these deliberate test bugs were applied by
hand to copies of the RTL outside the tree and run against the named task.
They are not part of any make target.

============================ ============================================== ========================= ===============
Copy of                      Deliberate test bug                            Task                      Failed check
============================ ============================================== ========================= ===============
``nks_tx_bits_out``          rotation for ``t mod 4 = 1`` turned the        ``tx_rows rate_8_9``      rotation, step 4
                             wrong way
``nks_tx_bits_out``          parity sequence restarts at ``parity_start``   ``tx_rows rate_8_9``      once, step 46
                             instead of ``parity_start + 1``
``nks_demapper_rowgen``      ``>=`` turned into ``>`` in the parity offset  ``rx_fc fc``              once, step 12
``nks_demapper_fc``          column index ``c + t`` instead of ``c - t``    ``rx_fc fc``              columns, step 4
``nks_demapper_rows``        column index ``c + t`` instead of ``c - t``    ``rx_rows rate_8_9``      columns, step 4
``nks_turbo_dec_pkg``        FC ``Q[1]`` one window off                     ``dec_addr fc``           helper, step 5
``nks_turbo_dec_pkg``        FC bank step 6 instead of 7                    ``dec_addr fc``           banks, step 5
``nks_turbo_dec_pkg``        136-octet bank step 3 instead of 5             ``dec_addr pb136``        addresses, step 5
``nks_turbo_dec_pkg``        136-octet ``Q[1]`` off by 4                    ``dec_addr pb136_once``   helper, step 5
``nks_turbo_dec``            window 7 one bank higher in the interleaved    ``interleave_dec_bind``   addresses and
                             pass                                           (simulator)               banks, cycle 122
============================ ============================================== ========================= ===============

Not covered
~~~~~~~~~~~

- ROBO copies. A MINI-ROBO PB is 2,720 rows, past the depth the bounded tasks
  reach in reasonable time, so neither the copy restarts from the saved row nor
  the start rows of ``nks_robo_search`` are proved. The 520-octet tables are
  not proved on the row generators for the same reason.
- The transmit FC interleaver is fixed wiring computed at elaboration in
  ``nks_tx_bits_fc`` and is not part of these proofs.
- The row generators' sequence properties are bounded. That later blocks and
  stalled blocks repeat the first block rests on the ``induction`` tasks
  together with the fact that the generator changes only through its next-row
  logic on an issued row.

Channel estimator group count
-----------------------------

The estimator sums the residual power of each carrier group in ``nks_chest``.
``group_count`` counts the used carriers of the group at pipeline stage 9 and
is cleared by every group end, and the last carrier of a pass is always a group
end. The count leaves this logic only at a group end of a refinement pass,
where it decides ``n10_valid`` and, through ``n10_count`` to ``n13_noise``,
the word written to the noise store. ``n10_count`` is loaded in every cycle,
but the store takes it only with ``n13_valid``.

We prove on the unmodified unit that a refinement pass never presents a group
end at stage 9 before some group end has passed stage 9 since reset. The reset
value of the count is then never read, so row 34 of ``dv/mutants.tsv``, which
drops that reset, cannot change any output.

The checker ``formal/chest/nks_chest_group_check.sv`` instantiates
``nks_chest`` and leaves every input undriven, so the proof script makes each
input free in every cycle. No assumption on the environment is made, because
the order of passes (a refinement pass only after an FC pass) is enforced by
the walker itself. The memory and table wrappers are replaced by
``formal/chest/nks_memories_free.sv``, whose read data is free in every cycle,
so the proof holds for any memory contents. The checker reads the pipeline and
the walker by hierarchical reference. The walker's states are compared by
their codes in the order of its ``state_e``, so the checker must follow any
change to that order.

Besides the property itself, the checker proves three helpers that make it
inductive:

- a refinement pass implies that a group end has passed stage 9;
- the walker waits for the reference (``ST_WAIT_REF``) only after that;
- while the walker drains a pass, either that has happened or a group end is
  valid in one of stages 1 to 9.

============================ ========================= ================ =============== ======= ====== =======
Job and task                 Unit                      Inputs           Kind            Depth   Result Time
============================ ========================= ================ =============== ======= ====== =======
``group induction``          ``nks_chest``             all free         k-induction     4       pass   0:02
============================ ========================= ================ =============== ======= ====== =======

``formal/chest/formal.mk`` defines ``make formal-chest``, which ``make formal``
runs with the other proofs and which writes ``build/formal/group.log``.

To see that the checks can fail, two deliberate test bugs were applied by hand
to copies of ``nks_chest_walk`` outside the tree. They are not part of any make
target.

=============================================== =================== =============================
Deliberate test bug                             Task                Failed check
=============================================== =================== =============================
the walker leaves ``ST_DRAIN`` without waiting  ``group induction`` wait helper, induction step
for the pipeline to empty
an FC symbol starts a refinement pass           ``group induction`` refinement helper, base case,
                                                                    step 3
=============================================== =================== =============================

Row 35 of ``dv/mutants.tsv`` (the preamble end flag of ``nks_chest_preamble``
reset high) is not proved. The extra end pulse swaps which half of the
preamble store and its summaries each later preamble uses, so a proof must
relate the store of the product to the store of the mutated copy with the
halves swapped. The row is waived.
