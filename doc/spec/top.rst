Top level
=========

``nks_top`` holds every unit of the block, the reset synchronizer, the shared
FFT with its input arbiter and output router, and the packing of the flat port
signals of the interface chapter into the package's request and response
structs. Every unit runs on ``clk`` and on the one synchronized reset.

The top level adds four small modules of its own:

- ``nks_top_fft_arb`` grants the FFT input to the mapper or to the sync unit,
- ``nks_top_fft_route`` sends each FFT output block to the unit that owns it,
- ``nks_top_rx_flight`` derives the host unit's ``rx_in_flight`` from the
  preamble block, the frame-info token and the demapper's frame end,
- ``nks_top_sound_region`` keeps the tone-map region of each received frame
  from its preamble block for the tone-map estimator,
- ``nks_top_tx_status`` turns the channel-access engine's TX status record
  into the two stream words that the host unit merges onto ``m_axis_rxfc``.
  It takes the shaper's ``late_cut`` only while the engine's ``tx_sack`` is
  low, because a SACK has no TX status record to carry the cut.

Connections
-----------

Each row is one link between units. Signals are named as in the unit's port
table. Links to the block's ports are given as the port group of the
interface chapter.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - From
     - To
     - Signals
   * - block ports ``s_axil_*``, ``s_axis_txfc_*``, ``s_axis_txpb_*``
     - host
     - ``s_axil_req/rsp``, ``s_axis_txfc_req/rsp``, ``s_axis_txpb_req/rsp``
   * - host
     - block ports ``m_axis_rxfc_*``, ``m_axis_rxpb_*``, ``irq``
     - ``m_axis_rxfc_req/rsp``, ``m_axis_rxpb_req/rsp``, ``irq``
   * - host
     - channel-access engine
     - ``desc_valid/ready``, ``desc``, ``cfg``, ``tm_table``,
       ``abort_valid``, ``abort_tag``
   * - channel-access engine
     - ``nks_top_tx_status``, then host
     - ``tx_status_valid/ready``, ``tx_status``, then ``tx_status_req/rsp``
   * - channel-access engine
     - host
     - ``status`` to ``cae_status``, ``tx_in_flight``, ``backoff_bpc``,
       ``backoff_deferral``, ``backoff_count``, ``backoff_held``, and
       ``line_lost`` and ``tx_underrun`` into ``events``
   * - host
     - transmit bit path
     - ``txpb_req/rsp`` to ``s_axis_pb_req/rsp``
   * - channel-access engine
     - transmit bit path, mapper
     - ``bits_frame_valid/ready``, ``map_frame_valid/ready``, ``frame_tok``,
       and the FC fields on ``fc_req/rsp`` to the bit path's ``s_axis_fc``
   * - transmit bit path
     - mapper
     - ``bits_valid/ready``, ``bits_beat``
   * - mapper
     - host
     - ``tm_req/rsp`` on ``tx_tm``, ``nm_req/rsp`` on ``tx_nm``
   * - mapper
     - FFT arbiter
     - ``out_valid/ready``, ``out_re``, ``out_im``, ``out_last``,
       ``out_tok``, ``fft_drain``
   * - shaper
     - mapper
     - ``bank_ready/take``, ``sym_deadline``, ``deadline_frame_id``
   * - mapper
     - channel-access engine
     - ``status_valid``, ``status_frame_id``, ``status_underrun``
   * - channel-access engine
     - shaper
     - ``cmd_valid/ready``, ``cmd``, and ``tx_active`` back to the engine
   * - shaper
     - block port ``dac_data``
     - ``dac_data``
   * - block ports ``afe_tick``, ``adc_data``
     - sync unit, shaper
     - ``afe_tick`` to both, ``adc_data`` to the sync unit
   * - sync unit
     - block port ``afe_gain``
     - ``afe_gain``
   * - sync unit
     - FFT arbiter
     - ``fft_req/gnt``, ``fft_valid/ready``, ``fft_re``, ``fft_im``,
       ``fft_last``, ``fft_tok``, ``fft_drain``
   * - channel estimator
     - sync unit
     - ``bank_ready``, and ``bank_take`` back
   * - sync unit
     - channel estimator
     - ``sco_valid``, ``sco_q``
   * - FFT
     - FFT router, then shaper, channel estimator and sync unit
     - ``out_valid`` per destination, ``out_re``, ``out_im``, ``out_bin``,
       ``out_last``, ``out_tok`` shared
   * - channel estimator
     - host
     - ``tm_req/rsp`` on ``rx_tm``, ``nm_req/rsp`` on ``rx_nm``
   * - channel estimator
     - demapper
     - ``out_valid/ready``, ``out_data``, ``out_last``, ``out_tok``
   * - demapper
     - decoder
     - ``row_valid/ready``, ``row_data``, ``row_last``, ``row_tok``
   * - sync unit
     - demapper, decoder, channel-access engine
     - ``frame_end``, ``frame_end_id``
   * - decoder
     - back end
     - ``hd_valid``, ``hd_data``, ``hd_last``, ``hd_tok``, ``done_valid``,
       ``done_tok``, and ``verdict_valid``, ``verdict_pass`` back
   * - back end
     - host
     - ``map_query_req/rsp``, ``m_axis_rxpb`` to ``rxpb``, ``m_axis_rxfc``
       to ``rxfc``, ``sack_valid`` as ``events.pb_status``, ``missed``,
       ``dropped``, ``fc_failed`` into ``events``
   * - back end
     - sync unit, channel estimator, demapper, channel-access engine,
       ``nks_top_rx_flight``
     - ``frame_valid``, ``frame_tok``
   * - back end
     - channel-access engine
     - ``frame_fc``, ``sack_valid``, ``sack_status``
   * - back end
     - transmit bit path
     - ``reenc_valid/ready``, ``reenc_req`` to ``reenc_req_valid/ready``,
       ``reenc_req``
   * - transmit bit path
     - channel estimator
     - ``reenc_valid/ready``, ``reenc_beat``
   * - demapper
     - ``nks_top_rx_flight``, then host
     - ``frame_done``, then ``rx_in_flight``
   * - demapper
     - host
     - ``orphan_count``
   * - sync unit
     - ``nks_top_rx_flight``
     - ``frame_drop``, ``frame_drop_id``
   * - sync unit's FFT input
     - ``nks_top_rx_flight``, ``nks_top_sound_region``
     - last beat of a preamble block taken by the FFT arbiter, with its
       frame ID
   * - channel estimator
     - tone-map estimator
     - ``sound_*``
   * - channel-access engine
     - ``nks_top_sound_region``, then tone-map estimator
     - ``tm_region_valid``, ``tm_region``, kept with the frame ID at the
       preamble block
   * - host
     - tone-map estimator
     - ``tme_cfg`` to ``cfg``, ``tme_cmd_*``, ``tme_busy``, ``tme_rd_*``,
       ``tme_region_result``, and ``tme_region_enable`` to
       ``nks_top_sound_region``
   * - host
     - shaper
     - ``period_build``, ``mask_staged``, ``mask_swap``, and
       ``period_built``, ``shaper_idle``, ``preamble_ready`` back
   * - shaper
     - sync unit
     - ``period_wr_*``
   * - host
     - sync unit
     - ``mask_swap``, bit 0 of groups 10 to 153 of ``mask_staged``,
       inverted, to ``syncp_keep``, and ``syncp_level``
   * - sync unit
     - channel-access engine
     - ``cs_busy``, ``prs_detect``, and ``prs_slot`` back
   * - channel-access engine
     - FFT arbiter
     - ``fft_guard`` to ``rx_hold``
   * - host
     - channel-access engine
     - ``lfsr_load``, the write strobe of ``LFSR_SEED``
   * - block port ``mains_zc``
     - channel-access engine
     - ``mains_zc``
   * - channel-access engine
     - block ports ``afe_tx_en``, ``afe_rx_en``
     - ``afe_tx_en``, ``afe_rx_en``
   * - host
     - sync unit, demapper, back end
     - ``cfg.robo_gi`` to ``fc_gi``, ``cfg.iter_limit`` to ``fc_iter_limit``
       and ``rx_iter_limit``

The transmit bit path's ``pb_len_error`` goes into ``events.pb_len_error``.

Some outputs have no consumer inside the block:

- the engine's ``line_start``;
- the mapper's ``status_reserved``, because the host unit flags reserved codes
  at commit;
- the shaper's ``done``, because the engine follows ``tx_active``;
- the FFT's ``out_sat``, the sync unit's ``sco_frame_id`` and the units'
  ``idle`` flags, left for observation.

Shared FFT
----------

The FFT runs inverse blocks for the mapper and forward blocks for the sync
unit, and it must be empty before the direction changes (FFT chapter). The
arbiter keeps two owner flags, one per side, and at most one is set.

- The transmit side is wanted while ``afe_tx_en`` is high or the channel-access
  engine has a transmit frame in flight. It is granted in the first cycle in
  which it is wanted, the receiver holds no grant and ``idle`` is high.
- The transmit grant is kept until the side is no longer wanted, the mapper
  has no block open or offered, and ``idle`` is high again, so the last
  symbol has drained.
- The receive side is granted in a cycle with ``fft_req`` high, no transmit
  grant, the transmit side not wanted and the engine's ``fft_guard`` low.
  Because the transmit grant always ends on an empty FFT, the FFT then holds
  receive blocks or nothing. The grant is held until ``fft_req`` falls, which
  the sync unit does after the drain pulse of its block. A block granted
  before ``fft_guard`` rises runs to its end.

The input mux passes the owner's sample, token and handshake, and
``drain`` comes only from the owner. The side without a grant sees its ready
low, and the sync unit's sample buffer and the mapper's bank credits absorb
the wait.

The FFT output has no ready. The router decodes the block token:

============================== ====================================
Block                          Destination
============================== ====================================
``inverse`` = 1                shaper
``inverse`` = 0, kind not PRS  channel estimator
``inverse`` = 0, kind PRS      sync unit (probe blocks)
============================== ====================================

Probe blocks are kept away from the estimator because its bank logic counts
every forward block other than a preamble as one that holds a bank.

Receive frame in flight
-----------------------

A frame opens in the cycle in which the last sample of its preamble block is
taken by the FFT arbiter (kind ``SYM_PREAMBLE``, forward). Probe blocks carry
the PRS kind and open nothing. ``rx_in_flight`` is high from that cycle until
the frame closes: in the cycle of its frame-info token when the FC failed or
announced no payload (a SACK), in the cycle of the sync unit's ``frame_drop``
when the token did not come within ``INFO_LIMIT`` (receive chapter), and
otherwise in the cycle of the demapper's ``frame_done``. Every preamble block
is followed by an FC block and so by a frame-info token or a drop. A token
that comes after its frame's drop closes nothing, whatever it announces. Only
the latest dropped frame ID is kept for this. Two frames can be open, one
still being demapped and the next one's FC on its way. Assertions check that
no token, drop or frame end comes without an open frame and that at most two
are open. ``make test-host_flight`` runs the module with the host unit,
dropped frames and late tokens included.

Reset and synchronizers
-----------------------

``rst_n`` goes through ``nks_reset_sync`` with two stages, and its output is
the asynchronous reset of every unit. It asserts with the pin and releases at
the second rising edge of ``clk`` after the pin rises. The host unit gates its
register and TX stream readies with this reset, so they are first high in the
third cycle after the pin rises, as the interface chapter states.

``mains_zc`` is the only other asynchronous input. It goes unregistered to the
channel-access engine, which holds the ``nks_sync_cell`` and the glitch filter.
``afe_tick`` and ``adc_data`` are synchronous to ``clk``.

Transmit start and receive blocks
---------------------------------

A receive block keeps the FFT for up to 8,220 cycles after its grant (4,096
samples in and the 4,123-cycle flush), and the transmitter gets it only at
the following ``idle``. The engine therefore tells the arbiter ahead of a
contention sizing to grant no new receive block, so that a block granted
earlier has drained when the mapper must place the FC symbol.

We size the guard from the transmitter's first deadline:

- the PPDU's first sample comes at least 48 cycles after the first cycle of
  sizing (26 cycles of sizing, the 16-cycle switch gap, and sample 0 in the
  cycle after the second ``afe_tick`` that follows the command),
- the FC symbol's deadline strobe comes 10,240 cycles after the first sample,
  and the mapper places its 4,096 bins at one a cycle, so it needs the FFT
  no later than 6,192 cycles after sizing starts,
- a receive block granted less than about 2,030 cycles (8,220 less 6,192)
  before sizing can hold the FFT past that point.

``fft_guard`` is high in the last 2,048 cycles of priority slot 1 and of every
back-off slot, and in back-off while the count is drawn. The remaining cycles
are margin. A contention sizing starts at the end of slot 1 or of a back-off
slot, so the guard covers the 2,048 cycles before every one of them, and it
falls in the cycle in which the sizing starts. Once the FC symbol is in time,
the payload symbols follow, because their strobes come one symbol period apart
and the mapper holds the next symbol only until the flush of the previous one
has started.

The guard loses no PRS. Probe blocks exist only in listening slots, and a
probe block requested inside the guard comes from a detection more than
2,500 samples into slot 1. Its result would come about 2,600 samples after
the detection (receive chapter), past the end of the 3,584-sample slot, when
the engine no longer listens. The refused block waits for the next receive
grant and is completed then. Outside a listening slot a detection raises
carrier sense at once, and the engine leaves the round or back-off, which
drops the guard, long before the frame's preamble block asks for the FFT.

Other sizings (beacon and TDMA frames, SACKs and sound frames) get no guard,
because only the windows of a received frame can hold the FFT then. The last
window goes into the FFT within 2,916 cycles of ``frame_end`` (receive
chapter) and has drained 4,124 cycles later, so an interframe space of at
least 850 cycles keeps it clear of the next transmit deadline. This bound is
derived here and not tested. The reset interframe spaces are far above it.

A host frame that still meets a held FFT goes out with PN from the late
symbol on, and its TX status reports the underrun. A SACK has no TX status,
so its underrun is not reported.

Verification
------------

================================= =========================================
Target                            What it checks
================================= =========================================
``make lint-nks_top``             Verilator ``-Wall`` and slang on the whole
                                  design, simulated and synthesis views
``make elab-nks_top``             synthesis front end: no latches, loops,
                                  undriven or multiply driven nets
``make test-top_reset``           the reset behaviour of the interface
                                  chapter, from the ports only
``make test-top_tx``              one frame from the host ports to
                                  ``dac_data``, against the model
``make test-top_fft``             the shared FFT, arbiter and router under
                                  random traffic from both directions, and
                                  probe blocks around a contention sizing
``make test-cae_fft_guard``       ``fft_guard`` against the slot schedule
``make test-top_rx_flight``       ``nks_top_rx_flight`` alone, with random
                                  preamble blocks, tokens, drops and frame
                                  ends and resets between frames
``make test-top_tx_status``       ``nks_top_tx_status`` alone, every record
                                  word and the late-cut bit under random
                                  backpressure and resets
``make test-top_loopback_clean``  two stations over an ideal channel, each
                                  frame exact at the DAC, in the receiver's
                                  FC record and PB packets, and in the
                                  sender's TX status after the SACK
``make test-top_loopback_awgn``   the same at 10 dB
``make test-top_loopback_reset``  the sender reset in mid-transmit and the
                                  receiver reset in mid-receive, an access on
                                  every port in the first cycle after
                                  reset, and the next frame exact
``make test-top_random_init``     a loopback frame from random initial state
``make test-top_channel_*``       loopback under multipath, coloured noise,
                                  tones and clock offset (``impairments``),
                                  and under impulses (``impulses``)
================================= =========================================

``top_reset`` holds ``rst_n`` low for a random number of cycles with a
transfer offered on every input port, and checks in every cycle that each
ready and valid output, ``irq``, ``afe_tx_en`` and ``afe_rx_en`` are low,
``dac_data`` is 0 and ``afe_gain`` is 32. After the release it requires that
no port takes a transfer in cycles 1 and 2 and that the register port and
both TX streams take their offers in cycle 3. It then reads 100 registers in
random order against the reset values of the interface chapter, reads four
unmapped addresses for ``SLVERR``, runs 2,000 cycles on ADC noise with the RX
streams empty, and resets again asynchronously in the middle of a read. The
``afe_tx_en`` and ``afe_rx_en`` rule is checked in every cycle. Cycle ``n``
after the release is the cycle that ends with the ``n``-th rising edge at
which ``rst_n`` is high.

``top_tx`` writes one CSMA access region, ``IRQ_ENABLE[0]`` and ``CTRL[0]``,
gives the line timer one mains crossing, and sends one data frame on the TX
streams. Three runs use a ROBO mode (MINI-ROBO, ROBO and HS-ROBO, two PBs
each). Two runs first commit a random tone map of codes 0 to 8 with a random
rate and GI through ``TM_STAGE``, ``TM_STAGE_CFG`` and ``TM_COMMIT``, and send
two or three PBs on it. The model builds the frame from the same descriptor
and bodies (``frame_from_descriptor``, then ``transmit``). The test requires
every DAC sample of the PPDU to equal the model's, one ``afe_tx_en`` interval
of exactly the PPDU's length, ``dac_data`` 0 whenever ``afe_tx_en`` is low,
the two-word TX status record (kind 2, the tag, result sent, no response bits,
no PB results), ``irq`` and ``IRQ_STATUS[0]`` set, and ``PB_LEN_ERR_COUNT`` 0.
The ADC input is 0, so the sync unit never asks for the FFT.

``top_fft`` runs the arbiter, the FFT and the router alone. A mapper-like
source offers blocks only while the transmit side is wanted and drains two to
six cycles after each block, and the engine lets go up to 6,000 cycles after
the last drain. A sync-like source requests, sends only with the grant, drains
in the cycle after its last sample and drops the request in the cycle after
that, with blocks of every receive kind. Episodes of both directions are
started at random, often while the other runs. Every output block must have
4,096 samples, keep its token, reach the unit its token names, and come out in
order within its direction, and no block may be lost. Each of runs 1 to 4 must
hand the FFT over at least twice and make one side wait for the other. A copy
of the arbiter that releases the transmit grant without waiting for ``idle``,
run by hand on a copy of the tree, fails all four runs.

Runs 5 and 6 of ``top_fft`` hold ``rx_hold`` high for the 2,048 cycles before
a sizing and want the FFT from the sizing on. The mapper-like source offers
the FC symbol from the shaper command, 42 cycles after the sizing starts, and
the first payload symbol after it. One probe block asks for the FFT at each
offset from 9,000 cycles before the sizing to 64 after it, in steps of 16
cycles over the two runs, and at every cycle from 2,072 to 2,040 before it.
The FC symbol's last sample must be taken before its deadline strobe, the
first payload symbol's within one symbol period of 16,384 cycles after that,
and no probe block may be granted inside the guard. On the arbiter without the
guard, run 5 fails at a request 2,024 cycles before the sizing (the FC symbol
5 cycles late) and run 6 at a grant inside the guard. ``cae_fft_guard`` sends
one frame of each priority and requires ``fft_guard`` to be high in exactly
the cycles given above and each sizing to start in the cycle after it falls.

Assertions in ``nks_top`` and the glue modules check the half-duplex enables,
the quiet outputs during reset, single ownership of the FFT, direction changes
only on an empty FFT, the sync unit's grant rule and the router's single
destination per sample. The receive path at the top level is left to the
verification plan's two-station loopback, whose AFE model applies
``afe_gain``. The sync unit freezes its gain only when the level reaches its
target, so a run that feeds the model's PPDU straight into ``adc_data`` with
no gain model receives no frame (tried once, not kept as a test).
