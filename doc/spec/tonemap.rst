Tone-map estimator
==================

The tone-map estimator (``nks_tonemap``) measures the channel from received
sound frames and proposes a tone map for each tone-map region of the line
cycle. The receiver collects sound frames and derives a map for every region
of the line cycle, as the reference chapter describes (IEEE 1901: Broadband
over Power Line Networks, section "Channel Estimation"). The estimator takes
the channel estimator's sound error stream, accumulates two log-domain noise
figures for every carrier separately in each of the eight tone-map regions,
the sum of the log error energy and the log of the summed energy, and on
command turns their means into a 4-bit code per carrier and a code rate per
region. The host reads the results and writes the maps it wants
into the tone-map memory. The estimator never writes a map itself.

Noise figure
------------

The channel estimator sends one beat per used carrier of a sound symbol, with
the error energy ``Ne`` as the 8-bit float ``c`` of its chapter (four
exponent bits ``x = c[7:4]`` above four mantissa bits ``j = c[3:0]``, so
``Ne`` is about ``(16 + j) * 2^x``). The estimator converts it to a log2
value in sixteenths:

    ``l = 16 * x + LOG[j]``, with ``LOG[j] = round(16 * log2(1 + j / 16))``:
    0, 1, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 15

so ``log2(Ne)`` is about ``4 + l / 16`` and ``l`` is 0 to 255. The points of
a sound symbol have 1.0 at 2,048, so the signal energy is ``2^22`` and the SNR
of a carrier in sixteenths of an octave is ``288 - l``. One unit is 0.188 dB.
The range runs from 33 (6.2 dB) to 288 (54.2 dB), matching the limits of the
error float.

Accumulation
------------

Every carrier ``k`` (0 to 2,047) of every region ``r`` (0 to 7) has one
accumulator ``A[r][k]`` with a 15-bit sum ``n``, a 9-bit power sum ``p`` and
a ``seen`` bit. Each region has a symbol count ``C[r]``. An accumulated
symbol does the following for every carrier that it carries:

- ``n`` takes ``n + l``,
- ``p`` takes ``l`` if ``seen`` is clear, and ``p (+) l`` if it is set,
- ``seen`` is set.

Carriers that the symbol does not carry (notched, out of band, or below
carrier 74) are left alone.

The log addition ``p (+) l`` is ``max(p, l) + D(|p - l|)``, where ``D(d)``
is ``round(16 * log2(1 + 2^(-d/16)))``: the number of entries of

    2, 4, 6, 8, 11, 13, 16, 19, 23, 26, 31, 36, 42, 51, 63, 89

that are greater than ``d``. It runs from 16 at ``d = 0`` to 0 from
``d = 89`` on. ``p`` is then 16 times the log2 of the summed error energies
of the carrier, within the rounding of each addition. It never passes
``255 + 16 * 7`` plus half a unit for each of 127 additions, 431, so 9 bits
hold it.

The region of a symbol is the region of its frame. At the first beat of a
symbol whose ``sym_idx`` is 0, or whose frame ID differs from the frame ID
of the last region capture, the estimator captures ``tm_region`` and
``tm_region_valid``. Later symbols of the same frame keep the capture.

The first beat leaves the channel estimator about one symbol after the
symbol was on air, which can be in the next region for a frame of one sound
symbol that ends near its region's end. ``nks_top_sound_region`` in
``nks_top`` therefore takes the channel-access engine's region in the cycle
in which the frame's preamble block enters the FFT, keeps it with the frame
ID, and drives ``tm_region`` with it. ``tm_region_valid`` is high only for
beats whose frame ID is the kept one and whose region the host has enabled
in ``TME_CTRL``. A frame counts in the region of its preamble. Only a
region-map frame must end within that region, so the later symbols of a
sound frame may fall in the next one, and the sender should place sound
frames where they end within their region.

A symbol is accumulated only if all of these hold at its first beat:

- ``cfg.enable`` is set and the token's kind is ``SYM_SOUND``,
- the token's ``erased`` bit is clear,
- the captured region is valid,
- ``C[r]`` is below ``2^K``, where ``K`` is ``cfg.average_log2`` (0 to 7),
- no command on region ``r`` is running (``busy`` high with ``r`` in the
  command's region mask),
- ``C[r]`` is 0, or the token's band equals the region's band ``b[r]``.

The count ``C[r]`` is incremented at that first beat, and ``b[r]`` takes the
token's band. A symbol that meets every condition but the last is refused
and sets the region's ``band_refused`` flag. A clear sets ``b[r]`` to the
30 MHz band and clears the flag. A region with
``C[r] = 2^K`` is full and takes no more symbols, so a sum never passes
``255 * 128 = 32,640`` and needs no saturation. A symbol is one run of beats
up to the beat with ``sound_last``, and its decision holds for all of its
beats.

Averaging and bit loading
-------------------------

The average is taken over exactly ``2^K`` symbols, so it is a shift. For a
carrier with ``seen`` set:

#. ``m = min(255, (n + h) >> K)`` with ``h = 2^(K-1)`` for ``K >= 1`` and 0
   for ``K = 0``, so ``m`` is the mean of ``l``, the log mean.
#. ``w = p - 16 * K``, the log of the mean error energy on the scale of
   ``l``, the power mean. It is taken as 0 below 0 and as 255 above 255.
#. ``a = max(m, w)``. The limits of 255 matter only for sums taken with a
   larger ``K`` than the one in force.
#. ``s = 288 - a`` is the carrier's mean SNR (9 bits).
#. ``e = s - cfg.margin`` (signed).
#. For each rate ``q`` (0 for 1/2, 1 for 16/21, 2 for 8/9), the code
   ``code_q`` is the largest ``i`` of 1 to 8 with
   ``e >= cfg.threshold[i-1] + off_q``, or 0 if there is none. ``off_0`` is
   0, ``off_1`` is ``cfg.rate_offset[0]`` and ``off_2`` is
   ``cfg.rate_offset[1]``.

``cfg.threshold[i-1]`` is the SNR (in the same units) needed for code ``i``,
that is for 1, 2, 3, 4, 6, 8, 10 and 12 bits. The thresholds need not be
increasing. A carrier without ``seen`` gets code 0 at every rate and is left
out of every region figure. Codes 9 to 15 are never produced.

Impulse noise that hits only some symbols raises the log mean much less
than the power mean. One symbol of eight hit 30 dB above the rest raises the
log mean by 3.75 dB and the power mean by 21 dB. A PB placed on a hit symbol
sees the impulse at full strength, so we load on the power mean wherever it
is the larger. Erased symbols are skipped, which removes the impulses that
the synchronizer marks, and leaves those below its threshold to the power
mean.

For Gaussian noise the error energy is exponential. Its log mean lies
2.5 dB below its power, and the power mean of ``2^K`` symbols lies on
average 1.2 dB (``K = 1``) or 0.3 dB (``K = 3``) below it, so with
``K >= 1`` the power mean is nearly always the larger. The reset thresholds
were swept on the log mean (verification chapter), so on Gaussian noise
they now hold about 1.3 dB (``K = 1``) to 2.2 dB (``K = 3``) more margin than
the sweep found. With ``K = 0``, ``w`` equals ``m``.

A region that is evaluated before it is full is still divided by ``2^K``, so
its SNRs read high. The host evaluates a region once its count shows it full.

A carrier that some symbols of an average did not carry would also read
high. The carriers of a sound symbol are the used carriers of the
receiver's own notch mask in the band of the frame's FC. We keep them equal
for every symbol of an average in two ways:

- the host unit clears all eight regions when the receiver's notch mask or
  band commit takes effect (see `Races`_),
- a region's average holds symbols of one band, so a sender that changes
  its band does not mix 30 MHz and 50 MHz symbols. The host sees
  ``band_refused`` and clears the region to take the new band.

Rate choice
-----------

An evaluation walks all 2,048 carriers of a region and forms, over the seen
carriers:

- ``B_q``, the sum of ``tm_bits(code_q)`` for each rate,
- ``S``, the sum of ``s`` (20 bits),
- ``N``, the number of seen carriers.

The throughput of a rate is proportional to ``126 * R_q * B_q``, which is
``63 * B_0``, ``96 * B_1`` and ``112 * B_2``. Among the rates whose bit in
``cfg.rate_enable`` is set (bit ``q`` for rate ``q``) the estimator picks the
one with the largest throughput, and the lower rate on a tie. With no rate
enabled it picks 1/2. The region keeps the rate, ``B`` of that rate, ``S``
and ``N``. The mean SNR of the region is ``S / N``, which the host computes.

The per-carrier codes that the read port returns are those of the region's
last chosen rate (1/2 after a clear or reset), computed from the thresholds
and margin in force at the read. The host must not change ``cfg`` between an
evaluation and the reads that belong to it.

Commands
--------

The host sends commands on a valid/ready port. Each carries a kind and a mask
of regions.

============ ==============================================================
Kind         Action
============ ==============================================================
``CLEAR``    sets ``n``, ``seen`` and the count of every masked region to 0,
             and marks its results not evaluated
``EVALUATE`` computes ``B``, ``S``, ``N`` and the rate of every masked
             region, in ascending region order
============ ==============================================================

``cmd_ready`` is ``!busy``. In the cycle after a command is accepted
``busy`` rises, and it stays high until the command is complete. While it is
high, a symbol of a masked region that begins is not accumulated (as the
list above says). A command starts work only when the symbol open at its
acceptance, if that symbol belongs to a masked region, has left the
accumulation pipeline. A clear writes one word a cycle (four carriers, 512
words a region) and an evaluation reads one, in cycles that sound beats do
not need, so a command on ``m`` regions takes at least ``512 * m`` cycles.
Symbols of other regions are accumulated normally while a command runs.
The read port is closed while ``busy`` is high.

Read port
---------

A read request names a region and a group of four carriers
(``k = 4 * group`` to ``4 * group + 3``). It is accepted in a cycle with
``rd_req.valid`` and ``rd_ready`` both high, and the response is valid in
the third cycle after that, for one cycle, with no backpressure. For each of
the four carriers it returns ``seen``, the code at the region's rate and
``s``, and it returns the rate itself. A carrier without ``seen`` reads
code 0 and ``s`` 0. ``rd_ready`` is low while ``busy`` is high and in every
cycle in which a sound beat uses the store, which is the cycle after each
accumulated beat.

A read sees every sound beat offered before the cycle in which it is
accepted, and none offered in or after that cycle. Requests can be accepted
in consecutive cycles, and responses come in order.

Region results are outputs, one entry a region:

================ ===== =====================================================
Field            Bits  Meaning
================ ===== =====================================================
``count``        8     accumulated symbols ``C[r]``
``full``         1     ``C[r] = 2^K``
``evaluated``    1     an evaluation has completed since the last clear
``rate``         2     chosen rate, ``code_rate_e``
``bits``         15    ``B`` of the chosen rate, bits a symbol
``snr_sum``      20    ``S``
``carriers``     12    ``N``
``band``         1     ``b[r]``, band of the symbols averaged
``band_refused`` 1     a symbol of the other band was refused since the
                       last clear
================ ===== =====================================================

Races
-----

A read, a command and sound beats can meet in one cycle. The outcomes are:

- A read and a command accepted in the same cycle: the read returns the
  state before the command. A read offered while ``busy`` is high waits and
  returns the state after it.
- The results of a region change in exactly one cycle for each command: a
  clear changes every masked region in its last cycle, and an evaluation
  changes each region when its walk ends. ``region_result`` therefore never
  shows part of one update with part of another.
- A clear that meets an open symbol of a masked region waits until the
  symbol has left the pipeline and then clears it with the rest. Symbols of
  masked regions that begin while it runs are not accumulated.

The host unit adds the sequence numbers and the snapshot of the interface
chapter, so the host always reads one complete update: a region word or
carrier read with an even sequence number belongs to the update that left
that number. When the receiver's mask or band commit takes effect the host
unit offers a clear of all eight regions as soon as no command is open. In
``nks_top`` a commit takes effect only while no received frame is in
flight, so every sound symbol of the old mask has begun before that clear
and is cleared by it, and no average mixes carriers of two masks.

Configuration
-------------

``cfg`` is a struct input that the host unit drives from registers. The
struct types of every port are type parameters with their defaults in
``nks_tonemap_pkg``.

===================== ====== ===============================================
Field                 Bits   Meaning
===================== ====== ===============================================
``enable``            1      accumulate sound symbols
``average_log2``      3      ``K``, symbols per average ``2^K``
``margin``            8      subtracted from every SNR
``threshold[0..7]``   8 x 9  SNR for codes 1 to 8
``rate_offset[0..1]`` 2 x 8  added to the thresholds at 16/21 and 8/9
``rate_enable``       3      rates the choice may pick
===================== ====== ===============================================

Registers for the host
~~~~~~~~~~~~~~~~~~~~~~

The host unit drives ``cfg``, the commands and the reads from the ``TME_*``
registers of the interface chapter, which also gives the reset thresholds
(``nks_host_pkg``), the sequence numbers and the outcome of every request
that meets an update.

Ports
-----

===================== ====== ===================== ==============================
Port                  Dir    Type                  Meaning
===================== ====== ===================== ==============================
``clk``, ``rst_n``    in     logic                 clock, asynchronous reset
``cfg``               in     ``tonemap_cfg_t``     configuration
``sound_valid``       in     logic                 sound beat, no ready
``sound_carrier``     in     logic [10:0]          its carrier
``sound_error``       in     logic [7:0]           error float
``sound_last``        in     logic                 last beat of the symbol
``sound_tok``         in     ``sym_tok_t``         symbol token
``tm_region_valid``   in     logic                 a tone-map region is in force
``tm_region``         in     logic [2:0]           its index
``cmd_valid``         in     logic                 command offered
``cmd_ready``         out    logic                 command taken
``cmd``               in     ``tonemap_cmd_t``     kind and region mask
``busy``              out    logic                 a command is running
``rd_req``            in     ``tonemap_rd_req_t``  read request
``rd_ready``          out    logic                 read request taken
``rd_rsp``            out    ``tonemap_rd_rsp_t``  read response
``region_result``     out    ``tonemap_region_t``  eight entries, one a region
===================== ====== ===================== ==============================

The sound inputs connect to the channel estimator's ``sound_*`` outputs, and
``tm_region_valid`` and ``tm_region`` to the region that ``nks_top`` keeps
from the frame's preamble block (`Accumulation`_). ``make test-host_tme``
runs ``nks_top_sound_region`` with the estimator and moves the engine's
region on after every frame start, so every frame there is counted in the
region of its preamble. ``sound_valid`` may be
high in every cycle.

Microarchitecture
-----------------

The accumulators are one store of 4,096 words of 100 bits (four carriers of
25 bits, word ``{r, k[10:2]}``), 410 kbit, with one read and one write a
cycle. It is built as eight banks, one a region, each of 512 words behind its
own ``nks_ram_1r1w``. The read address and read enable are formed once for
each bank and once more for the pipeline, from the same requests and with the
same priority, and synthesis is told to keep the copies apart. Each copy of
the address then drives only the eight register files of its bank, where a
single address net drove all 64 register files and the pipeline. The read data
is taken from the bank that the registered read address names.

A beat is registered, reads its word, adds ``l`` to its lane's sum, log-adds
it to the lane's power sum, and writes the word back two cycles after the
read. The log addition is a compare, a subtract, sixteen constant compares
whose results are counted, and an add, in the same cycle as the sum. A read
issued in the cycle of a write to the same word, or in the cycle before it,
takes the newer word from the write stages instead of the store, so beats on
consecutive carriers of one word, and beats of back-to-back symbols on the
same carriers, always add to the latest sum. The register files give
undefined data for a read of the word being written, so that read is not
issued at all. The host reads and the evaluation walk use the same read
path and forwarding in cycles without a beat. The evaluation pipeline forms
the three codes of four carriers a cycle, sums their bits, and chooses the
rate with three constant multiplies once the region is walked.

Throughput and size
~~~~~~~~~~~~~~~~~~~

Sound beats are taken at one a cycle in every cycle, with no ready. A clear
or an evaluation of one region takes 512 cycles plus those that beats use,
and a read takes one cycle and answers three cycles later.

=============================================== ======================================= ==============================
Figure                                          Result                                  Measured by
=============================================== ======================================= ==============================
Synthesis at 2,500 ps, slow corner              met with 23 ps to spare (estimate)      ``make synth TOP=nks_tonemap``
Cells                                           9,807, of them 1,304 registers          ``make synth TOP=nks_tonemap``
Area                                            18,936 um², 17,612 of it in the store   ``make synth TOP=nks_tonemap``
Store                                           64 register files of 128 x 64 bits      ``make synth TOP=nks_tonemap``
=============================================== ======================================= ==============================

A word of 100 bits takes two register files side by side, so 28 bits of each
word are unused. The power sums double the store against the 32 register
files of the log sums alone.
The synthesis figures are of the banked store. The layout in the physical
design chapter (``make pnr TOP=nks_tonemap``) predates the banks.

Reset
-----

``rst_n`` clears the counts, the region results, the region capture and the
pipelines. The store is not reset, so leaving reset starts a clear of all
eight regions: ``busy`` is high from the first cycle after reset until the
4,096 words are written, and ``cmd_ready`` and ``rd_ready`` stay low until
then. Sound beats in that time are not accumulated. While ``rst_n`` is low,
``cmd_ready``, ``rd_ready`` and ``rd_rsp.valid`` are low.

Verification
------------

The unit testbench compares every read response and every region result
with the reference model (``dv/model/nks_model_tonemap.h``), exactly.

=================== ==========================================================
Test                Stimulus
=================== ==========================================================
``tonemap_basic``   directed symbols per region, constant errors, evaluation
                    of every rate choice, reads of every group
``tonemap_random``  random errors, regions, notches, erasures, frame changes
                    and configurations on fixed seeds, commands and reads
                    during sound traffic
``tonemap_reset``   reset in mid-symbol and during a clear, a command and a
                    read offered in the first cycle after reset
``tonemap_hazard``  one used carrier per symbol, symbols back to back, and
                    carriers of one word on consecutive cycles
``tonemap_race``    a read and a command accepted in one cycle, reads held by
                    a command, every masked region watched in every cycle of
                    each command, a clear of all regions that meets an open
                    symbol before the carrier set changes, and symbols of
                    the other band
=================== ==========================================================

``tonemap_race`` also counts, apart from the model, the symbols that hit
each carrier, and fails if a carrier of a full region reads seen after fewer
than ``2^K`` of them.

The five tests together reach every line and branch of ``rtl/tonemap`` (67
lines and 92 branches, from the ``make coverage-tonemap_*`` builds and
``scripts/coverage.py``). The functions of ``nks_tonemap_pkg``, the log
addition and the choice of mean among them, carry no coverage points.

The model's own test (``selftest_tonemap``) checks the power sum and the
choice of mean against a computation written from this chapter, with the
step ``D`` computed from its formula rather than from the list above.

Loading loop
~~~~~~~~~~~~

At the top level ``top_tonemap_loading`` runs the loop once on each of three
seeds, in a line cycle of two regions, with four symbols an average and the
bursts on region 1's sound symbols and on the payload of its data frame. B's
estimate, read through the registers and equal to the model, becomes A's
map, and one data frame of eight PBs a region must pass, and region 1 must
load fewer bits than region 0. Region 1 loads fewer bits in every run, but
runs 1 and 3 lose 3 of its 8 PBs, because the power mean of four sound
symbols, only some of them hit, lies below the burst noise that every payload
symbol meets. A PB error rate of 10^-2 needs more PBs than the two-station
bench can send, so ``make model-tonemap-loading`` runs the same loop through
the models alone (transmit model, channel and converter models, synchronizer, channel
estimator, demapper, decoder and back-end models, and this estimator's
model). The channel is that of ``top_tonemap``, with four line-cycle regions
of 24 allocation units and the bursts at mains phase 0.38 to 0.48 in
region 1. Every sound and data frame is placed at random within its region.
Each estimate takes 2-symbol sound frames until its average of ``2^K``
symbols is full, on the reset thresholds and margin, and carries four data
frames of eight 136-octet PBs. The run makes 16 estimates a region on each of
three seeds.

====== ================================ ============= ================ ==========
Region Coded bits a symbol (mean)       PBs           PBs failed       PB errors
====== ================================ ============= ================ ==========
0      10,778                           1,536         1                0.07%
1      9,020                            1,536         10               0.65%
2      10,757                           1,536         1                0.07%
3      10,792                           1,536         0                0
====== ================================ ============= ================ ==========

The quiet regions chose rate 8/9 in every estimate, region 1 chose 16/21 in
41 of its 48, and the synchronizer erased none of the symbols.
With fewer symbols an average the power mean sees too few hit symbols. On
one seed (``MODEL_CHAIN_ARGS="+average_log2=2 +seeds=1"``, and 1) region 1
lost 12 of 512 PBs (2.3%) at ``K = 2`` and 45 of 512 (8.8%) at ``K = 1``,
both above 10^-2, so the loop meets the target only at the thresholds' own
``K = 3``.
