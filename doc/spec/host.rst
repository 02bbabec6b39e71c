Host interface unit
===================

The host interface (``nks_host``) holds every register of the interface
chapter, the tone-map memory with its staging slot and remap table, the notch
mask and band, and the four stream ports. It answers the datapath's tone-map,
mask and map queries, and it raises ``irq``. The register map itself is in the
interface chapter. This chapter covers what the other units see and the
timing inside the unit.

The unit is split into the register file (``nks_host_regs``), the tone-map
memory and commits (``nks_host_maps``), the totals walk (``nks_host_walk``),
the descriptor check (``nks_host_txfc``), the record merge
(``nks_host_rxfc``) and the tone-map estimator's registers
(``nks_host_tme``).

Ports
-----

``nks_host`` has type parameters for the AXI4-Lite and AXI4-Stream structs,
the read ports and the map query, the configuration, tone-map table, status,
event and descriptor structs, all with the ``nks_pkg`` defaults, and for the
estimator's structs, with the ``nks_tonemap_pkg`` defaults.

===================== ====== ===================== ==========================================
Port                  Dir    Type                  Use
===================== ====== ===================== ==========================================
``clk``               in     logic                 400 MHz clock
``rst_n``             in     logic                 synchronized reset, active low
``s_axil_req/rsp``    in/out ``axil_req_t/rsp_t``  register port
``s_axis_txfc_*``     in/out ``axis_req_t/rsp_t``  TX descriptors from the host
``s_axis_txpb_*``     in/out ``axis_req_t/rsp_t``  TX PB bodies from the host
``m_axis_rxfc_*``     out/in ``axis_req_t/rsp_t``  FC and TX status records to the host
``m_axis_rxpb_*``     out/in ``axis_req_t/rsp_t``  RX PB bodies and status beats to the host
``irq``               out    logic                 level interrupt
``desc_valid/ready``  out/in logic                 checked descriptor to the channel-access
                                                   engine
``desc``              out    ``tx_desc_t``         its three words
``txpb_req/rsp``      out/in ``axis_req_t/rsp_t``  PB bodies to the transmit bit path
``rxpb_req/rsp``      in/out ``axis_req_t/rsp_t``  RX PB stream of the receive back end
``rxfc_req/rsp``      in/out ``axis_req_t/rsp_t``  FC records of the receive back end
``tx_status_req/rsp`` in/out ``axis_req_t/rsp_t``  TX status records of the channel-access
                                                   engine, ``tlast`` on each record's last word
``tx_tm_req/rsp``     in/out ``tm_read_req/rsp_t`` tone-map reads of the mapper
``rx_tm_req/rsp``     in/out ``tm_read_req/rsp_t`` tone-map reads of the channel estimator
``tx_nm_req/rsp``     in/out ``nm_read_req/rsp_t`` mask reads of the mapper
``rx_nm_req/rsp``     in/out ``nm_read_req/rsp_t`` mask reads of the channel estimator
``map_query_req/rsp`` in/out ``map_query_*_t``     FC-parse query of the receive back end
``cfg``               out    ``host_cfg_t``        register settings for the other units
``tm_table``          out    ``tm_table_t``        committed slot, totals, rate and GI of
                                                   every map, used carriers and band
``lfsr_load``         out    logic                 pulse in the cycle after ``LFSR_SEED`` is
                                                   written
``abort_valid``       out    logic                 pulse in the cycle after ``TX_ABORT`` is
                                                   written with byte 0
``abort_tag``         out    8 bits                its frame tag
``cae_status``        in     ``cae_status_t``      line timer and queue state for ``STATUS``,
                                                   ``TX_QUEUE`` and ``LINE_PERIOD``
``tx_in_flight``      in     logic                 a transmit frame is sized and not ended
``rx_in_flight``      in     logic                 a receive frame is detected and not ended
``events``            in     ``host_events_t``     one-cycle pulses for counters and causes
``backoff_bpc``       in     4 x 2 bits            the engine's BPC of each priority
``backoff_deferral``  in     4 x 4 bits            its deferral counters
``backoff_count``     in     4 x 8 bits            its back-off counts
``backoff_held``      in     4 bits                a count is drawn and kept, per priority
``orphan_count``      in     16 bits               the demapper's count of dropped orphan
                                                   frames
``period_build``      out    logic                 pulse, build the preamble period of
                                                   ``mask_staged``
``mask_staged``       out    2,048 bits            staged notch mask, byte ``g`` for carrier
                                                   group ``g``
``period_built``      in     logic                 the shaper's shadow period holds the last
                                                   build
``shaper_idle``       in     logic                 the shaper plays and holds nothing
``mask_swap``         out    logic                 pulse, a mask commit takes effect
``syncp_level``       out    4 bits                AGC target offset ``D`` of the staged mask,
                                                   still from the walk's end to ``mask_swap``
``preamble_ready``    in     logic                 the period of the reset mask is built
``tme_cfg``           out    ``tonemap_cfg_t``     estimator settings
``tme_region_enable`` out    8 bits                regions whose sound frames count
``tme_cmd_*``         out/in ``tonemap_cmd_t``     estimator commands, valid and ready
``tme_busy``          in     logic                 an estimator command runs
``tme_rd_*``          out/in ``tonemap_rd_*_t``    carrier reads, request, ready and
                                                   response
``tme_region_result`` in     ``tonemap_region_t``  the eight region results
===================== ====== ===================== ==========================================

``tx_in_flight`` must be high in the cycle in which the channel-access engine
sizes a frame, and it is read in that same cycle. The engine sizes with
``tm_table``, which changes only in the cycle after a commit takes effect, so
a frame sized in a cycle where a commit was due sees the old maps and then
holds the commit off. ``rx_in_flight`` must rise for every frame that was
queried, which the receive side does for refused and sound frames too,
because the demapper reports their end as well.

At the top level ``nks_top_rx_flight`` raises ``rx_in_flight`` in the cycle
in which the last sample of a preamble block enters the FFT and holds it
until the frame ends, at its frame-info token, the synchronizer's drop or the
demapper's ``frame_done`` (top-level chapter). The channel estimator reads
the mask and map for the FC symbol long after the preamble block, so a commit
cannot come between the two.

Register port
-------------

The port holds one write and one read. AW and W are each taken in any cycle in
which their holding register is empty. A register write is performed in the
first cycle in which both are held and the B channel is free, and ``bvalid``
rises in the next cycle. A read is performed in the first cycle after its AR
handshake in which the R channel is free, and ``rvalid`` rises in the next
cycle. A read and a write taken in one cycle are performed in one cycle, so the read returns the value before the
write.

Accesses to ``TM_STAGE`` go to the staging slot's RAM and take longer:

=========================== ==================================================
Access                      ``bvalid`` or ``rvalid``, cycles after the handshake
=========================== ==================================================
Other registers             2
``TM_STAGE`` read           5
``TM_STAGE`` write, all     4
bytes enabled
``TM_STAGE`` write, some    6 (the macros have no write mask, so the word is
bytes enabled               read, merged and written back)
=========================== ==================================================

These figures hold while no datapath reader and no reset clear uses the
staging slot, and ``make test-host_regs`` checks each of them. A read waiting
together with a write reaches the slot first.

Tone-map memory
---------------

Each of the 17 physical slots is its own ``nks_ram_1rw`` of 256 words of 32
bits, word ``g`` holding the codes of carriers ``8g`` to ``8g+7``. The remap
table gives the slot of every logical map and the staging slot. After reset
map ``n`` is in slot ``n`` and slot 16 is the staging slot.

RAM contents are not reset. For the first 256 cycles after reset the unit
writes zeros into every slot, one word a cycle into all 17 at once. Datapath
reads in those cycles answer zero, and a ``TM_STAGE`` access waits for the
clear to finish.

The committed notch mask and the staged mask are flip-flops (2,048 bits each),
so both mask read ports and the walk read them in any cycle. Byte ``k`` of
``MASK_STAGE`` word ``w`` is mask group ``4w+k``.

Read ports and arbitration
--------------------------

Every tone-map and mask read answers in the cycle after the request and is
never refused. A tone-map response carries the RAM output of the requested
slot. A mask response comes from a register loaded from the committed mask.
The map query answers in the cycle after ``map_query_req.valid``. A request
still held in the cycle of its answer gets no second answer, which suits the
back end, whose request drops in the cycle after the answer.

The group field of a read request is 9 bits wide, so a request can name
groups 256 to 511, which hold no carrier. Such a read takes no slot port and
answers in the next cycle like any other, with all codes 0 and all eight mask
bits set (notched). The channel estimator reads the group after the one it
walks, so on the 50 MHz band its read ahead of group 255 names group 256. ``make
test-host_maps`` and ``make test-host_masks`` check these answers, and that a
``TM_STAGE`` read keeps its five cycles while such a read names the staging
slot.

Every slot is built from two ``nks_ram_1rw`` macros with the same contents,
the transmit copy and the receive copy. Both take every write (the reset
clear and ``TM_STAGE`` writes), so they never differ. The receive copy serves
only the channel estimator's reads, and the transmit copy serves, in this
order:

1. the reset clear,
2. the mapper's read,
3. a ``TM_STAGE`` access of the register port (staging slot only),
4. the totals walk.

A ``TM_STAGE`` write also waits while the estimator reads the staging slot.
The two readers therefore each get their own slot's word in every cycle,
also when both name one slot, which happens when a transmit frame is sized
while a receive frame is still being equalized (an interframe space shorter
than the receive pipeline). The read latency of both stays one cycle. ``make
test-host_maps`` reads both ports in the same cycles, on one slot in half of
them, and checks every answer. The last two only wait. A reader takes one
word for every group of eight carriers it walks, so the walk and the register
port always progress. A commit never
changes a slot that a frame is reading, because it waits for no frame in
flight.

Commits
-------

A ``TM_COMMIT`` write that is not refused at once makes the commit pending.
The totals walk then counts the new totals while the datapath still runs on
the old maps, and the commit waits in its last state until a cycle with
``tx_in_flight``, ``rx_in_flight`` and the query hold all low. A mask commit
also needs ``period_built`` and ``shaper_idle`` high in that cycle. It takes
effect in that cycle, and for a mask commit ``mask_swap`` is high in it, so
the shaper and the synchronizer swap their period copies at the same clock
edge that loads the new mask, band and totals. The query hold is set in
the cycle after ``map_query_req.valid`` and cleared by ``rx_in_flight``, so no
commit comes between a query and its frame. A query in the very cycle in
which a commit takes effect is answered with the slot, totals and used
carriers that the commit loads, so the frame still sees one state throughout.
The query therefore does not enter the commit decision, and ``mask_swap`` is
decoded from the commit's own wait register, the query hold and the four
inputs ``tx_in_flight``, ``rx_in_flight``, ``period_built`` and
``shaper_idle``. These four must reach ``mask_swap`` in the same cycle,
because the swap must come in the cycle in which the decision sees them
low. ``make test-host_hold`` queries in the cycle of a held commit's
release and checks the answer against the new state.

``period_build`` pulses in the cycle after a mask commit request is taken
(``W+1`` in the table below). The staged mask cannot change while the commit
is pending, so it is stable from the pulse to the commit. A mask commit that
is refused at the end of its walk leaves a built period in the shadow copy,
which the next request builds again. Map commits neither pulse
``period_build`` nor wait for the shaper. ``make test-host_preamble`` holds
a mask commit by each condition in turn, checks the single pulse and checks
that the new mask is visible in the cycle after ``mask_swap``.

For a commit written in cycle ``W``, with no frame in flight and the slots
otherwise idle:

============================= ================== ==================
Step                          Map commit         Mask commit
============================= ================== ==================
``TM_COMMIT`` write           ``W``              ``W``
Pending visible, walk starts  ``W+1``            ``W+1``
Walk reads                    ``W+2`` to         ``W+2`` to
                              ``W+257``          ``W+4097``
Totals ready                  ``W+260``          ``W+4100``
First cycle it can take       ``W+261``          ``W+4101``
effect (``A``)
New remap, totals, mask and   ``A+1``            ``A+1``
table visible, pending clear
``IRQ_STATUS[3]`` and ``irq`` ``A+2``            ``A+2``
============================= ================== ==================

The table holds with ``period_built`` and ``shaper_idle`` high. A map commit
with rate 3 or a GI outside 556 to 4,712 samples is refused at once.
``TM_COMMIT[30]`` is set in ``W+1``, ``IRQ_STATUS[4]`` in ``W+2``, and the
commit is never pending. A mask commit that leaves fewer than 128 used
carriers, fewer than ``SYNCP_MIN`` kept SYNCP carriers or fewer than
``PROBE_FLOOR`` usable probe carriers is refused when its walk ends, but it
stays pending until its period build has ended, because the build reads the
staged mask. With ``period_built`` high in ``W+4101`` (as in the table),
``TM_COMMIT[30]`` and the end of pending come in ``W+4102`` and
``IRQ_STATUS[4]`` in ``W+4103``. In the block the build ends near
``W+4615``, and pending ends in the cycle after ``period_built`` rises. A new
request clears ``TM_COMMIT[30]``, so after pending ends the bit gives the result of
the last request. The walk starts only after the reset clear, so a commit
written in the first 256 cycles after reset starts late.

When a map commit for map ``n`` takes effect, the staging slot becomes map
``n``'s slot, map ``n``'s old slot becomes the staging slot, and map ``n``
takes the walk's totals and the rate and GI of ``TM_STAGE_CFG``. A mask
commit copies the staged mask and band and takes all 16 totals and the used
carrier count from its walk. ``make test-host_maps`` and ``make
test-host_masks`` check the cycles from the write to ``irq`` in every commit
they make.

Masked preamble level
---------------------

The synchronizer lowers its AGC target by ``D`` for a masked preamble
(receive chapter). With ``N`` the used carriers, ``K`` the kept SYNCP carriers
and ``L`` the AGC's level function, ``D = min(15, max(0, L(N) - L(8K) - 1))``.
The walk counts ``K`` and the usable probe carriers ``U`` in its first pass
from bit 0 of each mask group ``m`` it issues, keeping the last two SYNCP
bits for ``U``. No adder tree is needed, since each group adds at most one
to each count. When a mask walk ends, ``L(N)`` and ``L(8K)`` are two priority
encoders on the final counts, and ``syncp_level`` is loaded with ``D`` in
``W+4101``, whether the commit is refused or not.

``syncp_level`` then holds until the next mask walk ends, so it is still
from ``W+4101`` to the swap. The swap comes no earlier than ``W+4101`` and in
practice waits for the period build, which ends at ``W+4615``. Between
``period_build`` and the walk's end the output still shows the offset of the
previous mask commit, which the synchronizer ignores because it loads the
offset only at ``mask_swap``. After reset it is 0, the offset of the reset
mask on either band. ``make test-host_limits`` commits masks at ``K`` = 17
and 18 and ``U`` = 15 and 16 and checks each refusal and every accepted
offset against the testbench's own count, and ``make test-host_preamble``
checks the offset at every ``mask_swap``.

Totals walk
-----------

The walk reads one word of eight codes a cycle. A map commit walks the 256
words of the staging slot with the committed mask and band. A mask commit
walks the 256 words of each of the 16 maps in turn (logical map 0 first,
through the remap table) with the staged mask and band, and counts the used
carriers during the first pass.

The pipeline has three stages:

1. Issue: the read of word ``g`` and the eight mask bits of group ``g`` with
   the band limits (carriers 74 to 1,228, or 74 to 2,047).
2. Sum: the word arrives, and the eight carriers give their bits (0, 1, 2, 3,
   4, 6, 8, 10 or 12 by code), the count of codes 1 to 8, the count of used
   carriers and a reserved flag, each counted over used carriers only.
3. Accumulate: coded bits (15 bits), loaded carriers (11 bits), used carriers
   (11 bits) and the reserved flag.

A read that loses its slot to a higher access is issued again in the next
cycle, so a stall adds one cycle each time.

Streams
-------

The TX descriptor stream is collected into three words. A descriptor whose
``tlast`` comes on its third word is offered on ``desc_valid`` and held until
``desc_ready``. A descriptor that ends earlier is dropped, and one without
``tlast`` on its third word is dropped up to its ``tlast``. Either gives one
pulse of the length error, which counts in ``PB_LEN_ERR_COUNT`` and sets
``IRQ_STATUS[7]``. The third word is taken only when the output register is
free.

The TX PB and RX PB streams each pass through a two-entry register slice and
are otherwise unchanged. The transmit bit path checks body lengths and sends
its ``pb_len_error`` pulse through ``events``.

The record merge takes whole records from the receive back end's FC queue and
from the channel-access engine's TX status stream. Each source enters through
its own two-entry slice, so neither ``tready`` depends on a ``tvalid`` in the
same cycle. A source keeps the output from the first word of a record to its
``tlast``, and between records the sources alternate when both wait. A word offered to the output slice and not
yet taken keeps its source. ``tuser`` is always 0.

Tone-map estimator registers
----------------------------

``nks_host_tme`` holds the estimator's settings, its command and carrier
read, and the sequence numbers and snapshot of the interface chapter. The
register file hands it every access in ``0x0500`` to ``0x05FC``. Settings
go to the estimator as ``tme_cfg`` and ``tme_region_enable``, and the top
level gives a sound frame no region when its region is not enabled.

A ``TME_CMD`` write sets ``tme_cmd_valid``, which is held until
``tme_cmd_ready``. The command stays open until ``tme_busy`` falls after it
has risen, and ``TME_STATUS[0]`` is high meanwhile. A mask commit leaves a
clear of all regions owed, which is offered when no command is open. The
sequence number of every region of a command moves on in the cycle after
the command is taken and in the cycle after ``tme_busy`` falls. The results
are final in the cycle in which ``tme_busy`` falls, so the A word, the
snapshot and a carrier read already show the later number in that cycle. The estimator
writes the whole result of a region in one cycle, so the snapshot taken by
an A read is one update.

A ``TME_READ`` write sets ``tme_rd_req.valid``, held until ``tme_rd_ready``.
The response comes three cycles after the request is taken (estimator
chapter) and is stored with the region's sequence number as the A word shows
it in the cycle in which the request was taken, which is always even. An assertion checks each response against the
requests taken.

``IRQ_STATUS[9]`` is set in the cycle after ``tme_busy`` falls at the end of
a command that this unit offered, so not after the clear that follows reset.
``IRQ_STATUS[10]`` is set when the ``full`` bit of an enabled region rises.

``make test-host_tme`` puts ``nks_tonemap`` behind the unit's ports and runs
the estimator model on every beat, command and read: region results and
carrier reads against the model, reads of a region while its evaluation
ends, a clear while symbols of its region arrive, refused writes while a
command runs, and a mask commit that meets partial averages in every region.

Interrupt causes
----------------

=== ===================================== =====================================
Bit Cause                                 Source
=== ===================================== =====================================
0   TX status record written              first word of a TX status record taken
                                          by the merge
1   FC record written                     first word of an FC record taken by
                                          the merge
2   PB status beat written                ``events.pb_status``, the back end's
                                          ``sack_valid``
3   Commit took effect                    commit control
4   Commit refused                        commit control
5   Frame missed                          ``events.missed``
6   Line timer free-runs                  ``events.line_lost``
7   TX PB or descriptor length error      ``events.pb_len_error`` or the
                                          descriptor check
8   TX underrun                           ``events.tx_underrun``
9   Estimator command complete            ``nks_host_tme``
10  Enabled estimator region became full  ``nks_host_tme``
=== ===================================== =====================================

``BACKOFF_STATE`` and ``ORPHAN_COUNT`` hold no copy. Like ``STATUS``, they
return the inputs as they stand in the cycle in which the read is performed.
``make test-host_regs`` drives random values on them and reads every word
back.

Cause 2 comes from the status FIFO, not from the RX PB stream, because a host
that waits for it before reading the stream would otherwise never see it
behind a body. The counters are 32 bits and saturate. ``PB_LEN_ERR_COUNT``
adds two when both length errors come in one cycle.

Reset
-----

``rst_n`` is the top level's synchronized reset. While it is low every ready
and valid output of the unit is low, ``irq`` is low and no read answers. The
readies of the register port and of the host's TX streams are gated with
``rst_n`` itself, so they are high in the first cycle in which ``rst_n`` is
high. With the top level's two-stage synchronizer that is the third cycle
after the pin rises, as the interface chapter states.

Implementation
--------------

``make synth TOP=nks_host`` gives 37,953 cells, 7,667 of them registers, and
34 ``fakeram7_256x32`` macros, two for each slot. By the synthesis estimate at
the slow corner the unit meets 2,500 ps with 186 ps to spare, and the latest
path runs from the ``events`` input to ``PB_LEN_ERR_COUNT``. The only path left from
an input to an output is the one into ``mask_swap`` described under
`Commits`_. Most registers are the two notch masks, the per-map state, the
walk's 16 results and the estimator's settings. The layout in the physical
design chapter (``make pnr TOP=nks_host``) and its routed equivalence predate
the mask limits, ``syncp_level``, ``VERSION``, the registered commit, merge and
write-pulse paths, and the refused commit held to its period build.

Line and branch coverage of the unit has not been measured since
``nks_host_tme``, the period handshake, the mask limits and the registered
query and merge were added. The last figure (98.3% of lines and 98.9% of
branches over ``host_regs``, ``host_maps``, ``host_masks``, ``host_hold``,
``host_busy``, ``host_streams`` and ``host_reset``, from ``make
coverage-host_regs`` and the others summed by ``scripts/coverage.py``) is of
the unit without them.

Readings of the interface chapter
---------------------------------

The interface chapter leaves these points open, and the unit does this:

- A read of ``TX_ABORT`` returns 0 with ``OKAY``.
- A write of 0 to ``LFSR_SEED`` stores and reads back 0xACE1.
- A ``TM_COMMIT`` write with no byte enabled requests nothing.
