Physical design
===============

We take the design through layout on ASAP7 with the stock OpenROAD flow,
unit by unit and as a whole block. Every block uses one flow configuration
(``syn/config.mk``) and one set of constraints (``syn/constraints.sdc``), and
the same constraints drive synthesis. ``tools/README.rst`` names the tool that runs
each step.

Flow
----

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Make target
     - Steps
     - Output
   * - ``make synth TOP=X``
     - Synthesis at the slow corner, with the memory macros as library cells
     - ``build/synth/X/X.v``
   * - ``make pnr TOP=X``
     - Synthesis, then floorplan, macro placement, tap cells, power grid,
       placement, clock tree, global and detailed route, fill, extraction,
       timing at both corners and the GDS merge
     - ``build/pnr/X/results/asap7/X/base/6_final.*``
   * - ``make equiv TOP=X``
     - Synthesis, then the equivalence check of the synthesized netlist
       against the RTL
     - ``build/synth/X/eq/``
   * - ``make equiv-routed TOP=X``
     - The equivalence check of the routed netlist of the last
       ``make pnr TOP=X`` against the RTL
     - ``build/equiv/X/``
   * - ``make synth-paths``
     - Timing of the last synthesized ``nks_top``, and the worst paths
       between its units
     - ``build/synth/nks_top/inter_unit_paths.txt``

A layout passes when ``5_route_drc.rpt`` is empty and ``6_corners.rpt``
shows no net without wires, no negative slack and no port without a delay.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Report in ``build/pnr/X/reports/asap7/X/base/``
     - Content
   * - ``5_route_drc.rpt``
     - Violations left by the detailed router (empty when there are none)
   * - ``6_corners.rpt``
     - Nets without wires, the worst slack of every path group at each
       corner for setup (``max``) and hold (``min``), and the ports that
       lack an input or output delay
   * - ``6_finish.rpt``
     - The flow's own summary: critical paths, slew, capacitance and
       fanout checks, power

The flow runs three scripts of ours at fixed points.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Script
     - After
     - Purpose
   * - ``syn/regfile_pin_access.tcl``
     - macro placement
     - Blocks M5 over the pin edge of each register-file macro
   * - ``syn/after_clock_tree.tcl``
     - clock tree
     - Takes back the false path on ``rst_n``, so that the release of the
       reset is timed as recovery and removal, and repairs hold a second
       time with a cap of 60 % new buffers in place of the flow's 20 %
   * - ``syn/corner_report.tcl``
     - final report
     - Writes ``6_corners.rpt``

Floorplan
---------

Each block gets a square core sized from its cell area, with the platform's
power grid: M1 and M2 rails on the rows, M5 and M6 stripes, and the macros
tied in on M5 and M6. Signals route on M2 to M7, the clock on M4 and above.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Setting
     - Value
   * - Core utilization, aspect ratio
     - 40 %, 1
   * - Core margin
     - 2 um
   * - Placement density
     - 0.60
   * - Macro halo (cells keep out)
     - 2 um on each side
   * - Rows cut back around macros
     - 2 um (platform default)
   * - Port pins
     - M4 on the left and right edges, M5 on the top and bottom
   * - Hold repair margin
     - 10 ps, 20 ps in ``nks_turbo_dec`` and ``nks_top``

Register-file macros
~~~~~~~~~~~~~~~~~~~~

The ``fakeregfile`` macros have all signal pins on one edge, on M4, as
0.024 um squares at a pitch of 0.144 um. Their M4 supply straps (0.096 um
wide) start 0.024 um behind the pins, and the M4 obstruction of the abstract
starts only 0.1 um in, so the strap ends lie exposed. The ``fakeram7`` macros
cover the whole macro, pins included, with their M4 obstruction and do not
show the problem.

Left alone, the router reached these pins from M6 through a via stack that
lands on the pin, and padded the M4 landing to the minimum area towards the
inside of the macro, over the strap ends. The earlier runs left 1,185 to
1,792 violations, all but a few on M4 at the pin edges (shorts, spacing,
end-of-line and corner spacing against ``VDD`` and ``VSS``). A wider halo did
not help, because the fault lies inside the macro outline.

``syn/regfile_pin_access.tcl`` finds the pin edge of each placed
register-file macro from its signal pins, whatever the orientation, and
places an M5 routing obstruction over the outer 0.1 um of the macro along
that edge. No via can then land on a pin, and the router enters every pin
along its M4 track from outside the macro, which is how it treats the
``fakeram7`` macros. The first run with this setting routed with no
violations.

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Constraint
     - Value
   * - Clock ``core_clk`` on ``clk``
     - 2,500 ps (400 MHz)
   * - Clock uncertainty, setup / hold
     - 100 ps / 30 ps
   * - Input and output delay, maximum
     - 750 ps (0.3 of the period)
   * - Input and output delay, minimum
     - 20 ps
   * - Output load
     - 2 fF
   * - Input driver
     - ``BUFx2_ASAP7_75t_R``
   * - Slow corner (``WC``)
     - SS libraries, 0.63 V, 100 C
   * - Fast corner (``BC``)
     - FF libraries, 0.77 V, 25 C

Every input, ``rst_n`` included, and every output has both a minimum and a
maximum delay. Setup and hold are both checked at both corners.

The hold uncertainty is lower than the setup figure because period jitter
does not act on a check made at a single clock edge. The 30 ps are a margin
for on-chip variation on top of the skew that the propagated clock already
shows.

A port delay counts from a register in the neighbouring block, which sits
behind a clock tree like ours. In layout the port delays therefore refer to a
virtual copy of the clock, ``core_clk_ports``, which the router keeps aligned
with the arrival of the clock at the block's own registers. With the port
delays on the ideal clock instead, every input looks about 140 ps early after
the clock tree. In two otherwise equal runs of ``nks_cae``, hold repair added
6,246 buffers with the port delays on the ideal clock and 3,092 with the
aligned copy. Synthesis has ideal clocks and keeps the port delays on
``core_clk``, so its results are unchanged (``nks_cae`` synthesizes to the
same cell count and slack as with the earlier constraints).

The reset is asserted asynchronously and released by a synchronizer. A unit
takes it from its port ``rst_n``. In ``nks_top`` and ``nks_common_sample`` the
port feeds the block's own synchronizer (``u_reset_sync``), whose output
drives the asynchronous clear or preset of every other flop that has one
(17,169 clears and 1,554 presets in ``nks_top``). Synthesis leaves that net
without buffers, and the flow buffers it for slew and load after global
placement. Until the clock tree the constraints keep the release out of
timing, with a false path from ``rst_n`` and another from the cells of
``u_reset_sync``. After the clock tree ``syn/after_clock_tree.tcl`` takes both
exceptions back, and from then on the release is repaired and reported as
recovery and removal (the ``asynchronous`` path group).

Results
-------

Each figure below comes from the reports of ``make pnr TOP=X``, run with the
settings and constraints of this chapter. Slack is the worst over the path
groups (register to register, ports, and reset recovery and removal).
Cells after layout exclude fill and tap cells, and the area is that of the
cells and macros.

.. list-table::
   :header-rows: 1
   :widths: 16 14 16 9 9 9 9 6 12

   * - Unit
     - Cells, synthesis / layout
     - Area, die
     - Setup, slow (ps)
     - Hold, slow (ps)
     - Setup, fast (ps)
     - Hold, fast (ps)
     - DRC
     - Make target
   * - ``nks_cae``
     - 17,017 / 22,738
     - 3,021 um², 83.5 um square
     - 82.3
     - 17.6
     - 475.2
     - 9.5
     - 0
     - ``make pnr TOP=nks_cae`` at ``cece517``
   * - ``nks_common_sample``
     - 12,550 / 19,661 (13 macros)
     - 15,619 um² (12,970 in macros), 196.6 um square
     - 428.2
     - 4.1
     - 976.4
     - 11.4
     - 0
     - ``make pnr TOP=nks_common_sample`` at ``aabe08a``
   * - ``nks_mapper``
     - 4,091 / 4,951
     - 642 um², 41.9 um square
     - 682.7
     - 15.7
     - 821.9
     - 10.2
     - 0
     - ``make pnr TOP=nks_mapper`` at ``0639dc5``
   * - ``nks_shaper``
     - 10,175 / 13,232 (12 macros)
     - 17,580 um² (15,795 in macros), 210.8 um square
     - 436.5
     - 36.3
     - 713.3
     - 7.3
     - 0
     - ``make pnr TOP=nks_shaper``
   * - ``nks_rx_back``
     - 9,881 / 12,967 (5 macros)
     - 3,157 um² (1,404 in macros), 89.1 um square
     - 925.7
     - 23.8
     - 1,262.2
     - 10.7
     - 0
     - ``make pnr TOP=nks_rx_back`` at ``0639dc5``
   * - ``nks_rx_sync``
     - 56,949 / 74,285 (10 macros)
     - 26,027 um² (15,374 in macros), 252.2 um square
     - 173.7
     - 1.7
     - 661.0
     - 8.8
     - 0
     - ``make pnr TOP=nks_rx_sync`` at ``0639dc5``
   * - ``nks_demapper``
     - 27,686 / 30,314
     - 4,163 um², 103.0 um square
     - 137.2
     - 24.2
     - 542.3
     - 8.1
     - 0
     - ``make pnr TOP=nks_demapper``
   * - ``nks_host``
     - 37,908 / 79,113 (34 macros)
     - 21,332 um² (11,938 in macros), 215.5 um square
     - 239.2
     - 31.3
     - 495.8
     - 10.2
     - 0
     - ``make pnr TOP=nks_host`` at ``b90a7a4``
   * - ``nks_fft``
     - 51,146 / 55,359 (16 macros)
     - 13,719 um² (5,973 in macros), 185.8 um square
     - 327.2
     - 22.6
     - 1,059.4
     - 8.1
     - 0
     - ``make pnr TOP=nks_fft``
   * - ``nks_tx_bits``
     - 94,287 / 99,775 (6 macros)
     - 15,075 um² (2,107 in macros), 194.6 um square
     - 468.6
     - 13.9
     - 982.9
     - 8.9
     - 0
     - ``make pnr TOP=nks_tx_bits``
   * - ``nks_tonemap``
     - 8,895 / 23,144 (64 macros)
     - 20,596 um² (17,977 in macros), 223.2 um square
     - 54.1
     - 49.3
     - 426.0
     - 10.3
     - 0
     - ``make pnr TOP=nks_tonemap``
   * - ``nks_chest``
     - 67,695 / 76,119 (10 macros)
     - 25,662 um² (15,233 in macros), 252.3 um square
     - 239.8
     - 13.1
     - 896.7
     - 8.2
     - 0
     - ``make pnr TOP=nks_chest``
   * - ``nks_turbo_dec``
     - 109,721 / 138,857 (67 macros)
     - 32,791 um² (14,470 in macros), 280.1 um square
     - 382.1
     - 52.1
     - 898.4
     - 15.8
     - 0
     - ``make pnr TOP=nks_turbo_dec``
   * - ``nks_top``
     - 490,979 / 613,472 (224 macros)
     - 183,013 um² (100,272 in macros), 659.1 um square
     - 260.1
     - 24.5
     - 761.6
     - 12.4
     - 0
     - ``make pnr TOP=nks_top`` at ``cece517``

Every net of these blocks is routed, and every port has a minimum and a
maximum delay (``6_corners.rpt``). ``nks_chest``, ``nks_fft``,
``nks_tx_bits``, ``nks_turbo_dec`` and the whole block ``nks_top`` are past
40,000 cells in synthesis but were taken through whole.

The flow repairs hold for the last time before detailed routing, and the
routed wires then take a few picoseconds from the early paths. With the usual
10 ps margin, ``nks_turbo_dec`` missed hold at the fast corner by 0.07 ps on
one path, from ``u_seq.wb_entry_pipe[7][9]`` through one inverter to
``waddr_in[6]`` of the register file ``u_extrinsic.u_main`` (row 0). The
decoder is therefore repaired with 20 ps to spare. The earlier run with that
margin met hold at the fast corner by 2.16 ps on a path of the same kind, from
``u_seq.wb_entry_pipe[7][5]`` through a hold buffer and one inverter to
``waddr_in[2]`` of row 1, column 1, where the inverter drives three register
files and the routed wire to the pin adds 20.5 ps. The run in the table, on the
RTL with the early-stop input, meets it by 15.75 ps with 17,589 hold buffers.
A hold repair on the routed design was not tried, because the flow does not
run one.

Most of the growth from synthesis to layout is hold buffers, from 432 in
``nks_mapper`` to 3,316 in ``nks_cae``, 4,729 in ``nks_common_sample``,
17,589 in ``nks_turbo_dec`` and 30,772 in ``nks_host``. The platform's RAM
and register-file macros ask 50 ps of hold on every input pin, and every path
between registers must cover the 30 ps hold uncertainty. The virtual port
clock also has a single latency across both corners, so at each corner the
ports are checked partly against the tree of the other corner and read worse
than they are.

Setup slack after layout is well above the synthesis estimate for some units
(``nks_rx_back`` shows 917 ps where synthesis estimated 9 ps). We have not
looked into the difference, and the synthesis estimate stays the figure for
units without a layout.

Equivalence
~~~~~~~~~~~

``make equiv TOP=X`` proves the synthesized netlist equal to the RTL, and it
did for ``nks_cae``, ``nks_mapper``, ``nks_shaper``, ``nks_rx_back``,
``nks_rx_sync``, ``nks_demapper``, ``nks_host``, ``nks_fft``,
``nks_tx_bits``, ``nks_tonemap``, ``nks_chest`` and ``nks_turbo_dec``.

``make equiv-routed TOP=X`` runs the same check on the routed netlist
(``6_final.v``, without fill and tap cells) of the last ``make pnr TOP=X``,
against the RTL as it is at the time of the check. Its hints are the stages
of the synthesis in ``build/synth/X``, which match the routed netlist only
until that unit is synthesized again from changed RTL. It fails when the routed netlist is missing or the verdict
is not equivalent. ``make equiv-routed TOP=X`` ended equivalent for the
routed netlists of the table. A copy of the routed ``nks_cae`` netlist with
one inverter changed into a buffer ended not equivalent.

Every flop of ``nks_common_sample`` is cleared by the output of its own
reset synchronizer (``u_reset_sync``). Checked whole, the netlist stops
inconclusive on a control hazard, because the synchronizer's last flop drives
every clear and has no one-to-one partner in the word-level reference. We
therefore prove it in two parts, which together cover the whole netlist:

- ``syn/split_reset_sync.py`` takes the synchronizer's flops, and the
  buffers and inverters between its stages, out of the netlist into a module
  of its own with the ports of ``nks_reset_sync``. That module is proved
  against the RTL of ``nks_reset_sync``, with the checker's guard against
  pulses on clears in force, since its clears come from its input.
- The rest of the netlist keeps an instance of that module and an inverter
  from its output to the net that the last flop drove. It is proved against
  the RTL of ``nks_common_sample`` with ``nks_reset_sync`` a black box on both
  sides, compared at its pins.

``make equiv TOP=nks_common_sample`` and ``make equiv-routed
TOP=nks_common_sample`` ended equivalent in both parts, the routed check on
the layout of the table (commit ``aabe08a``, with the synchronizer's output
kept out of timing until the clock tree). Two copies of an earlier routed
netlist, on the RTL of commit ``cbfed74``, deliberate test bugs made outside
the repository, ended not equivalent: one with the
tie cell of the synchronizer's first stage made a tie to 0 (the synchronizer
part failed), and one with an inverter outside the synchronizer made a buffer
(the main part failed). The split does not check the synchronizer's
output for glitches beyond what the checker's guard against pulses on clears
sees inside each part.

A routed netlist older than its RTL is not proved (the check of the first
layout of ``nks_rx_sync`` against later RTL gave no verdict in seven
minutes), so a unit needs a new ``make pnr`` whenever its RTL changes.

``nks_mapper``, ``nks_rx_back`` and ``nks_rx_sync`` were laid out again on
the RTL of commit ``0639dc5``, and each routed netlist ended equivalent to
that RTL. ``nks_cae`` was laid out again on the RTL of commit ``cece517``. In
that RTL the engine tries a frame only where the region in force still has
room for it, probes a region-map frame at the period start, ends a back-off
in the last cycle of its CSMA region, and rejects a frame that misses its
room in a second beacon period. The routed netlist ended equivalent to that
RTL.
``nks_chest`` was laid out again on its current RTL, with the preamble
preparation, and its routed netlist ended equivalent to it. ``nks_tonemap`` was laid out again with the
power sums, which double its store to 64 register files, and its routed
netlist ended equivalent to that RTL. ``nks_demapper`` and ``nks_tx_bits`` were
laid out again on their current RTL, with the ROBO start search in
``nks_robo_search``, and both routed netlists ended equivalent to it. So were
``nks_host`` and ``nks_turbo_dec``, with the early-stop bit of ``RX_CFG``.
``nks_host`` was then laid out again on the RTL of commit ``b90a7a4``, with
its registered tone-map reads and commit paths, and its routed netlist ended
equivalent to it.

The synthesis estimate of the whole block at the slow corner, on the RTL of
commit ``cece517``, is below.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Build
     - Setup, slow (ps)
     - Make target
   * - ``nks_top``, 490,979 cells, 101,404 registers, 169,698 um²
     - 46
     - ``make synth TOP=nks_top``

The latest path of ``nks_top`` in that estimate runs in the channel
estimator, from ``group_sum[0]`` to ``group_sum[40]`` in ``u_chest``.

Paths between units
~~~~~~~~~~~~~~~~~~~

``make synth-paths`` reads the netlist of ``make synth TOP=nks_top`` and
times, for each unit instance of the top, every path that starts in it, at the
constraints' period and uncertainty. It lists the worst paths whose endpoint
lies in another unit, one a pair of register buses. The reset synchronizer is
left out, because it drives every clear of the block.

This timing is not the estimate behind the 46 ps above. It takes wire loads
from the fan-out and the block's area, with no buffer on a wide or long net,
which the estimate does count. On the netlist of commit ``b90a7a4`` it reads
783 endpoints below zero on paths that start in a unit, inside units as well
as between them, and a worst slack of -1,205 ps over the whole netlist. Its
figures therefore rank the paths and show where a net is wide or long, but
they are not the slack of a layout. The paths between units are timed after
routing in the layout of the whole block below.

.. list-table::
   :header-rows: 1
   :widths: 9 7 9 16 30 29

   * - Slack (ps)
     - Cells
     - Largest fan-out
     - From, to
     - Start
     - End
   * - -612.8
     - 6
     - 65
     - ``u_host`` to ``u_tonemap``
     - ``u_tme.tme_rd_req[12]``
     - ``u_store.s1_addr``
   * - -231.2
     - 6
     - 65
     - ``u_host`` to ``u_tonemap``
     - ``u_tme.tme_rd_req[12]``
     - ``raddr_in`` of the accumulator register files
   * - 103.6
     - 36
     - 32
     - ``u_host`` to ``u_cae``
     - ``u_regs.rifs``
     - ``u_medium.vcs_count``
   * - 130.2
     - 39
     - 24
     - ``u_chest`` to ``u_demapper``
     - ``u_output.u_tok_fifo.out_data``
     - ``u_llr.s1_prod_q``
   * - 133.7
     - 42
     - 24
     - ``u_chest`` to ``u_demapper``
     - ``u_output.u_tok_fifo.out_data``
     - ``u_llr.s1_prod_i``
   * - 154.3
     - 26
     - 39
     - ``u_mapper`` to ``u_host``
     - ``bin``
     - ``addr_in`` of the RAM ``u_maps.g_slot[16].u_rx_ram``
   * - 161.8
     - 27
     - 39
     - ``u_mapper`` to ``u_host``
     - ``bin``
     - ``addr_in`` of the RAM ``u_maps.g_slot[16].u_ram``
   * - 172.0
     - 42
     - 27
     - ``u_host`` to ``u_tonemap``
     - ``u_tme.average_log2``
     - ``rd_rsp``
   * - 236.1
     - 42
     - 27
     - ``u_host`` to ``u_tonemap``
     - ``u_tme.average_log2``
     - ``u_scan.carriers``
   * - 263.3
     - 28
     - 39
     - ``u_mapper`` to ``u_host``
     - ``bin``
     - ``u_maps.u_walk.group``

The two paths below zero are six cells long, and nearly all their delay lies
on one inverter that drives the tone-map store's read address to 65 pins
(349 fF, a slew of 4.9 ns in this timing). No other path between units is
below 100 ps here.

Gate-level simulation
---------------------

``make gls`` synthesizes ``nks_top``, ``nks_demapper``, ``nks_turbo_dec``
and ``nks_rx_back`` as ``make synth`` does. It runs two tests on the netlist
of ``nks_top`` and a receive test on the netlists of the three receive units,
with the kit's cell models and the macro models of ``rtl/common/sim``. The
cell models run with their timing off, so the runs check function and reset,
not timing.

The reset test (``dv/gls/nks_gls_tb.sv``, one run for each seed in
``GLS_SEEDS``, 1 to 5 by default) runs in four states. Nothing sets an
initial value, so every flop and every macro output starts at X. Before the
first clock edge the test checks that the outputs read X, which shows that the
state did start unknown and that the check below can fail. It then follows
``top_reset``:

- a power-up reset of 3 to 40 cycles with every input port offering a
  transfer, and the reset values of the interface chapter on the outputs;
- the release, with nothing taken in cycles 1 and 2 and the register port
  and both TX streams taking their offers in cycle 3;
- 100 registers read back at their reset values in random order, and four
  unmapped addresses answered with ``SLVERR``;
- 2,000 cycles of ADC noise with the RX streams empty and ``irq`` low;
- an asynchronous reset in the middle of a read, a second release, and
  ``CTRL`` and ``STATION`` back at zero.

From the first edge on, in every cycle, each control output must be known
(the AXI4-Lite and stream handshakes, ``irq``, ``afe_tx_en`` and
``afe_rx_en``), and so must ``afe_gain`` and ``dac_data``. The responses and
stream payloads must be known while their valid is high.

The transmit test is ``top_tx`` of ``make test``, built on the netlist with
its C++ harness and run in two states: run 1 of ``top_tx`` from the
simulator's default start and run 3 with a random one
(``+verilator+rand+reset+2``). Every DAC sample of the frame is compared with the
model's transmitter.

The receive test (``dv/gls/nks_gls_rx_tb.sv``) is ``rx_chain`` of
``make test`` on netlists: the demapper, the turbo decoder and the back end,
each the netlist of its own ``make synth``, connected as in the bench of
``rx_chain``. It
runs in four states and, like the reset test, checks that the outputs read X
before the first edge. From the first edge in reset on, the carrier
handshake, the map query, ``frame_done`` and both RX stream valids must be
known in every cycle, and the stream payloads and ``frame_done_id`` while
they are valid. The frames, the random handshakes and the expected host
streams come from the harness ``dv/gls/gls_rx_chain.cpp``, which calls the
reference model through DPI and follows ``rx_chain_tb.cpp`` call for call.
Every FC record word and every PB body and status word on the host streams is
compared with the model, as in ``rx_chain``, and a seed gives the same frames
and the same cycle count as the RTL run. ``GLS_RX_SEEDS`` (1 to 3) run eight
frames each, as ``rx_chain`` does, and ``GLS_RX_STRONG_SEEDS`` (1 and 3) the
same with full-scale weights in ROBO frames, as ``rx_chain_strong`` does.
Early stop is off and the frame-end inputs of the demapper and the decoder
are held low, which is what those tests get in two states from inputs that
their bench leaves unconnected (known issues).

The netlist runs below are on the RTL of commit ``cece517``, and the runs on
the RTL itself on that of commit ``cbfed74``. The whole ``make gls``, with the
four syntheses and the build of ``top_tx`` on the netlist, took 28 min beside
a CI run on the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Run
     - Result
     - Make target
   * - Reset test on the netlist, seeds 1 to 5
     - 5 of 5 passed, 2,587 to 2,819 cycles each, every cycle checked known,
       17 to 19 s each
     - ``make gls-sim``
   * - ``top_tx`` runs 1 and 3 on the netlist
     - 2 of 2 passed: 83,000 and 58,740 DAC samples equal to the model's,
       424,894 and 327,854 cycles
     - ``make gls-tx``
   * - Receive chain on the three netlists, seeds 1 to 3, eight frames each
     - 3 of 3 passed: 18, 13 and 16 PBs, 85,345, 128,932 and 91,042 cycles,
       every cycle checked known, 31, 37 and 27 s
     - ``make gls-rx``
   * - The same with full-scale ROBO weights, seeds 1 and 3
     - 2 of 2 passed: 18 and 16 PBs, 85,345 and 91,042 cycles, 34 and 28 s
     - ``make gls-rx``
   * - Reset test and receive chain on the RTL
     - 5 of 5 and 3 of 3 passed, the receive runs with the cycle counts of
       the netlist runs
     - ``make gls-rtl``

The receive cycle counts equal those of ``make test-rx_chain`` and
``make run-rx_chain_strong.1`` in two states. A copy of the netlist of
``nks_rx_back`` with the inverter that drives bit 10 of the RX PB stream
made a buffer, a deliberate test bug made outside the repository, failed
the receive test at cycle 24,714 with 129 body words wrong. A copy with an
inverter on the re-encode output made a buffer passed, because the chain
leaves that output open, as ``rx_chain`` does.

A copy of the netlist with the asynchronous reset of
``u_host.u_txfc.desc_valid`` tied off, a deliberate test bug made outside the
repository, failed the reset test at cycle 33 with ``m_axis_rxfc_tvalid``
unknown.

On the RTL, seeds 1 and 5 first stopped on ``a_tick_written`` of
``nks_rx_sync_front``, where an AFE tick fell on the edge at which the
synchronized reset rises. The unit's flops still see the reset at that edge
and drop the tick, while the assertion's ``disable iff`` reads the reset after
the edge. The assertion's antecedent now takes the sampled reset as well.

Not run at gate level: timing (no delays are annotated), the routed
netlists, the loopback tests, the synchronizer and the channel estimator.
The loopback bench reads the receive boundaries through nets inside
``nks_top`` (the FFT, estimator, demapper and decoder handshakes) that the
flat netlist does not keep, and its C++ harness runs in two states, so the
receiving station was not replaced by the netlist.

Whole block
-----------

``make pnr TOP=nks_top`` lays out the whole block flat, from the netlist of
``make synth TOP=nks_top``, with the settings and constraints of the units.
The only setting of its own is the hold repair margin of 20 ps, which it
shares with ``nks_turbo_dec`` because it holds the decoder. The layout in the
results table ran on the RTL of commit ``cece517`` and passed at the first
attempt. A layout of an earlier RTL (commit ``f58d335``) with the same
settings did not: its router left 598 violations and unrouted nets over the
tone-map store's register files, which the macro placer had packed at the
die's left edge, and a second run of the same commit passed (known issues).

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Value
   * - Core
     - 428,874 um², in which the cells and macros of synthesis fill 40 %,
       on a die 659.1 um square
   * - Macros
     - 70 RAMs and 154 register files, 100,272 um², placed by the flow's
       macro placer
   * - Port pins
     - 293 bits, placed by the flow on M4 and M5
   * - Timing-repair buffers and inverters after layout (``6_report.json``)
     - 91,199 and 14,904
   * - Clock buffers (``6_report.json``)
     - 4,236

The worst slack of each path group at the end of the flow
(``6_corners.rpt``) is below, in picoseconds. The ports group holds every
path from or to a port, and the asynchronous group the release of the reset
as recovery (setup) and removal (hold).

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Path group
     - Setup, slow
     - Hold, slow
     - Setup, fast
     - Hold, fast
   * - ``core_clk``
     - 260.1
     - 24.5
     - 761.6
     - 12.4
   * - ``core_clk_ports``
     - 536.6
     - 510.0
     - 1,165.5
     - 45.5
   * - ``asynchronous``
     - 610.5
     - 258.3
     - 1,140.0
     - 192.1

Every path between units is in these groups, so every path that ``make
synth-paths`` lists below zero meets the period after layout. The router left
no violation and every net has wires. Hold at the fast corner is met by
12.4 ps, 7.6 ps less than the last hold repair aimed at, which is what
detailed routing and extraction took from the closest path.

The closest port path at the slow corner ends at ``irq``, with 536.6 ps to
spare. Of the ready outputs that the host holds low in reset (such as
``rst_n && txpb_in_ready`` in ``nks_host``), the closest is
``s_axil_arready`` with 561.2 ps. ``s_axis_txpb_tready``, which one earlier
layout missed by 12.75 ps through the buffered reset net, now has its worst
path from ``u_host.u_txpb_slice.spare_valid`` through ten hold buffers to the
AND gate of the ready, then two hold buffers, the port's output buffer and
three more, and meets setup with 654.7 ps (the final database of ``make pnr TOP=nks_top``
timed again at that port).

The flow buffers the reset net in its repair for slew and load after global
placement. Once ``syn/after_clock_tree.tcl`` has taken the exceptions back,
its hold repair and the repairs after global routing work on the release as
removal and recovery, and the recovery check holds with 610.5 ps to spare at
the slow corner.

The run took 27 min 20 s with ``NUM_CORES=4``, of which about 2 min was
synthesis, beside a CI run on the shared machine. The peak memory of the
router was 7.2 GB, in detailed routing.

``make equiv-routed TOP=nks_top`` splits the routed netlist at
``u_reset_sync``, as for ``nks_common_sample``, with a wall budget of 2,400 s
a part (``nks_top_EQUIV_WALL_S``). On the layout of commit ``51c76fe`` the
synchronizer's part ended equivalent. The rest ended with no verdict after
27 min, with no relation found between the registers of the netlist and of
the RTL (5,250 registers without a partner), so the make target fails and
the routed netlist of the whole block is not proved. The layouts of commits
``b90a7a4`` and ``0639dc5`` gave the same outcome. On the layout of commit
``cece517`` the synchronizer's part ended equivalent, and the rest had no
verdict after 720 s of its budget when the job that ran it was stopped, so
that routed netlist is not proved either. The stages of synthesis
that guide the check of a unit lack the synchronizer as a box, so the check
of the whole block runs without them. The routed netlists of the units are proved on
their own layouts (equivalence above).
