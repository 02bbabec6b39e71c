Interface
=========

Nooksack-BPL is one synchronous block, ``nks_top``, on a single 400 MHz clock.
The host sees an AXI4-Lite register port, two AXI4-Stream inputs for frames to
send and two AXI4-Stream outputs for what was received. The analog front end
sees a 100 MSa/s sample interface with a tick, a gain word and two enables.

Everything below is what can be observed at the ports. Where two requests can
meet on one address or resource, the outcome is stated in `Concurrent
requests`_.

Ports
-----

All signals are synchronous to ``clk`` except ``rst_n`` (asynchronous assert)
and ``mains_zc`` (asynchronous, synchronized inside).

.. list-table::
   :header-rows: 1
   :widths: 24 6 6 64

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - 400 MHz core clock
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, asserted asynchronously, released through a
       two-stage synchronizer
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1, 1
     - Write address handshake
   * - ``s_axil_awaddr``
     - in
     - 16
     - Byte address, bits 1:0 ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1, 1
     - Write data handshake
   * - ``s_axil_wdata``, ``s_axil_wstrb``
     - in
     - 32, 4
     - Write data and byte enables
   * - ``s_axil_bvalid``, ``s_axil_bready``, ``s_axil_bresp``
     - out, in, out
     - 1, 1, 2
     - Write response, ``OKAY`` (00) or ``SLVERR`` (10)
   * - ``s_axil_arvalid``, ``s_axil_arready``, ``s_axil_araddr``
     - in, out, in
     - 1, 1, 16
     - Read address
   * - ``s_axil_rvalid``, ``s_axil_rready``, ``s_axil_rdata``,
       ``s_axil_rresp``
     - out, in, out, out
     - 1, 1, 32, 2
     - Read data and response
   * - ``s_axis_txfc_tvalid``, ``_tready``, ``_tdata``, ``_tlast``
     - in, out, in, in
     - 1, 1, 32, 1
     - TX descriptors
   * - ``s_axis_txpb_tvalid``, ``_tready``, ``_tdata``, ``_tlast``
     - in, out, in, in
     - 1, 1, 32, 1
     - TX PB bodies
   * - ``m_axis_rxfc_tvalid``, ``_tready``, ``_tdata``, ``_tuser``,
       ``_tlast``
     - out, in, out, out, out
     - 1, 1, 32, 1, 1
     - Records: received FCs and TX status (``tuser`` is always 0)
   * - ``m_axis_rxpb_tvalid``, ``_tready``, ``_tdata``, ``_tuser``,
       ``_tlast``
     - out, in, out, out, out
     - 1, 1, 32, 1, 1
     - Received PB bodies and their status beats (``tuser`` = 1 on the
       status beat)
   * - ``afe_tick``
     - in
     - 1
     - Sample strobe, one cycle in every four
   * - ``adc_data``
     - in
     - 12
     - Signed ADC sample, valid in a cycle with ``afe_tick``
   * - ``dac_data``
     - out
     - 12
     - Signed DAC sample, updated in the cycle after ``afe_tick`` and held
       for four cycles
   * - ``afe_gain``
     - out
     - 6
     - Receive gain, 1 dB a step, 0 is the lowest gain
   * - ``afe_tx_en``, ``afe_rx_en``
     - out
     - 1, 1
     - Transmit and receive enables, never both high
   * - ``mains_zc``
     - in
     - 1
     - Mains zero-cross detector, rising edge at the positive-going crossing
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero

The stream ports follow AXI4-Stream: a beat moves in a cycle where
``tvalid`` and ``tready`` are both high, and a source holds ``tvalid`` and its
data until the beat moves. Octet 0 of a stream word is ``tdata[7:0]``, and on
air octet 0 goes first with bit 0 first.

Registers
---------

Every register is 32 bits wide at a word address. Reads of unmapped addresses
return 0 with ``SLVERR``. Writes to unmapped or read-only addresses have no
effect and get ``SLVERR``. Byte enables are honoured on every writable field.
A range check (``RX_CFG``, ``ROBO_GI``) applies to the value after the enabled
bytes are merged.
Fields not listed read as 0 and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4E4B5301
     - Block identifier (``NKS`` in ASCII, then 0x01). The release is in
       ``VERSION``.
   * - 0x0004
     - ``CTRL``
     - RW
     - 0x0
     - [0] TX enable, [1] RX enable, [2] automatic SACK enable
   * - 0x0008
     - ``STATUS``
     - RO
     - 0x0
     - [0] line period locked, [1] line timer free-running, [2] TX frame in
       flight, [3] RX frame in flight, [4] commit pending, [5] a committed
       map holds a reserved code, [6] ``PREAMBLE_READY``, [13:8] TX
       descriptors queued
   * - 0x000C
     - ``IRQ_STATUS``
     - W1C
     - 0x0
     - Interrupt causes, see `Interrupts`_
   * - 0x0010
     - ``IRQ_ENABLE``
     - RW
     - 0x0
     - One enable per cause
   * - 0x0014
     - ``STATION``
     - RW
     - 0x0
     - [7:0] own station number, placed in the FC of every frame sent
   * - 0x0018
     - ``RX_CFG``
     - RW
     - 0x108
     - [4:0] decoder iteration limit, 1 to 16. Other values get ``SLVERR``
       and the register is not written. [8] early stop: when set, a payload
       PB ends at its first passing verdict. When clear, it runs to the
       limit unless the backlog cap or the deadline ends it. FC blocks
       always stop at their first pass.
   * - 0x001C
     - ``ROBO_GI``
     - RW
     - 756
     - [12:0] guard interval in samples of the FC symbol and of ROBO
       payload symbols. Values below 556 or above 4,712 get ``SLVERR``.
   * - 0x0020
     - ``TX_ABORT``
     - WO
     - n/a
     - [7:0] frame tag of a queued frame to abort
   * - 0x0024
     - ``TX_QUEUE``
     - RO
     - 0x0
     - [5:0] descriptors queued, [15:8] tag of the frame at the head
   * - 0x0030
     - ``MISSED_COUNT``
     - RO
     - 0x0
     - Frames missed at FC parse for lack of status or FC record room,
       saturating
   * - 0x0034
     - ``DROPPED_COUNT``
     - RO
     - 0x0
     - PB bodies discarded for lack of body buffer space, saturating
   * - 0x0038
     - ``FC_FAIL_COUNT``
     - RO
     - 0x0
     - FC blocks that failed their checksum, saturating
   * - 0x003C
     - ``PB_LEN_ERR_COUNT``
     - RO
     - 0x0
     - TX PB bodies of the wrong length, saturating
   * - 0x0040
     - ``ORPHAN_COUNT``
     - RO
     - 0x0
     - [15:0] received frames whose payload symbols were dropped at the
       frame end because their frame information never came, saturating
   * - 0x0044
     - ``VERSION``
     - RO
     - 0x100
     - Release of the block: [15:8] major, [7:0] minor. This release is 1.0.
   * - 0x0100
     - ``RIFS``
     - RW
     - 36000
     - [19:0] response interframe space in cycles
   * - 0x0104
     - ``CIFS``
     - RW
     - 40000
     - [19:0] contention interframe space in cycles
   * - 0x0108
     - ``EIFS``
     - RW
     - 1168256
     - [23:0] extended interframe space in cycles, used after a failed FC
   * - 0x010C
     - ``BIFS``
     - RW
     - 8000
     - [19:0] burst interframe space in cycles
   * - 0x0110
     - ``RESP_WAIT``
     - RW
     - 100000
     - [19:0] response window in cycles, counted from the end of the
       frame's last sample
   * - 0x0114
     - ``LFSR_SEED``
     - RW
     - 0x0000ACE1
     - [15:0] back-off draw LFSR seed, loaded on write. A write of 0 loads
       0xACE1.
   * - 0x0118
     - ``LINE_CFG``
     - RW
     - 8000000
     - [23:0] nominal line period in cycles, used until the first two
       crossings have been measured
   * - 0x011C
     - ``LINE_PERIOD``
     - RO
     - 0x0
     - [23:0] line period in force for the current beacon period, in cycles
   * - 0x0140 + 16p + 4b
     - ``BACKOFF[p][b]``
     - RW
     - see `Back-off defaults`_
     - Priority p (0 to 3), BPC level b (0 to 3): [7:0] contention window
       in slots, [11:8] deferral counter limit
   * - 0x0180 + 4p
     - ``BACKOFF_STATE[p]``
     - RO
     - 0x0
     - Priority p (0 to 3): [1:0] BPC, [7:4] deferral counter, [15:8]
       back-off count in slots, [16] a count is drawn and kept for the next
       attempt or running
   * - 0x0200 + 4n
     - ``ACCESS_REGION[n]``
     - RW
     - 0x0
     - n = 0 to 15: [11:0] start in allocation units from the beacon period
       start, [13:12] kind (0 beacon, 1 CSMA, 2 TDMA, 3 stay-out),
       [23:16] TDMA link, [31] valid
   * - 0x0280 + 4n
     - ``TM_REGION[n]``
     - RW
     - 0x0
     - n = 0 to 7: [11:0] start in allocation units from the line-cycle
       start, [19:16] logical tone map, [31] valid
   * - 0x0300
     - ``TM_COMMIT``
     - RW
     - 0x0
     - Write: [3:0] logical map, [8] kind (0 tone map, 1 notch mask and
       band) requests a commit. Read: [3:0] and [8] of the last request,
       [30] last commit refused, [31] commit pending.
   * - 0x0304
     - ``TM_STAGE_CFG``
     - RW
     - 0x0
     - Staged map: [1:0] code rate (0 1/2, 1 16/21, 2 8/9), [28:16] GI in
       samples
   * - 0x0308
     - ``BAND_STAGE``
     - RW
     - 0x0
     - Staged band: [0] 0 for 1.8 to 30 MHz, 1 for 1.8 to 50 MHz
   * - 0x030C
     - ``MASK_INFO``
     - RO
     - 1155
     - Committed mask and band: [10:0] used carriers, [16] band
   * - 0x0400 + 8n
     - ``MAP_INFO_A[n]``
     - RO
     - 0x0
     - Logical map n: [14:0] coded bits per payload symbol, [15] holds a
       reserved code, [26:16] loaded carriers
   * - 0x0404 + 8n
     - ``MAP_INFO_B[n]``
     - RO
     - 0x0
     - Logical map n: [1:0] code rate, [28:16] GI, [31] committed at least
       once
   * - 0x0500
     - ``TME_CTRL``
     - RW
     - 0x00FF0730
     - Tone-map estimator: [0] accumulate sound symbols, [6:4] symbols per
       average as a power of two (``K``, 0 to 7), [10:8] rates the choice
       may pick (bit 0 for 1/2, 1 for 16/21, 2 for 8/9), [23:16] one
       enable per tone-map region
   * - 0x0504
     - ``TME_MARGIN``
     - RW
     - 0x002C1B00
     - [7:0] margin subtracted from every carrier SNR, [15:8] threshold
       offset at 16/21, [23:16] threshold offset at 8/9
   * - 0x0508 + 4i
     - ``TME_THRESH[i]``
     - RW
     - see `Tone-map estimator`_
     - i = 0 to 3: [8:0] SNR needed for code 2i+1, [24:16] SNR needed for
       code 2i+2
   * - 0x0518
     - ``TME_CMD``
     - RW
     - 0x0
     - Write: [0] kind (0 clear, 1 evaluate), [15:8] regions. Read: [0] and
       [15:8] of the last command, [31] estimator busy.
   * - 0x051C
     - ``TME_STATUS``
     - RO
     - 0x0
     - [0] busy, [1] carrier read pending, [15:8] region full, [23:16]
       region evaluated
   * - 0x0520
     - ``TME_READ``
     - RW
     - 0x0
     - Write: [2:0] region, [24:16] group of four carriers, starts a carrier
       read. Read: the same fields, [31] read pending.
   * - 0x0524
     - ``TME_CODES``
     - RO
     - 0x0
     - Last carrier read: [15:0] codes of carriers 4g to 4g+3, carrier 4g+k
       in bits 4k+3 to 4k, [19:16] seen bit of each carrier, [21:20] the
       region's rate, [31:24] the region's sequence number
   * - 0x0528, 0x052C
     - ``TME_SNR0``, ``TME_SNR1``
     - RO
     - 0x0
     - Last carrier read: SNR of carriers 4g and 4g+1 (``TME_SNR0``), 4g+2
       and 4g+3 (``TME_SNR1``), in bits [8:0] and [24:16]
   * - 0x0580 + 16r
     - ``TME_REGION_A[r]``
     - RO
     - 0x00020000
     - Region r = 0 to 7: [7:0] symbols averaged, [8] full, [9] evaluated,
       [11:10] chosen rate, [12] band of the symbols averaged, [13] a sound
       symbol of the other band was refused, [23:16] sequence number. A read
       also takes a snapshot of the region's B and C words.
   * - 0x0584 + 16r
     - ``TME_REGION_B[r]``
     - RO
     - 0x0
     - [14:0] coded bits a symbol at the chosen rate, [27:16] seen carriers
   * - 0x0588 + 16r
     - ``TME_REGION_C[r]``
     - RO
     - 0x02000000
     - [19:0] sum of the carrier SNRs, [31:24] sequence number
   * - 0x1000 to 0x13FC
     - ``TM_STAGE``
     - RW
     - 0x0
     - Staged tone-map codes. Word w holds carriers 8w to 8w+7, carrier
       8w+k in bits 4k+3 to 4k.
   * - 0x1400 to 0x14FC
     - ``MASK_STAGE``
     - RW
     - 0x0
     - Staged notch mask. Word w holds carriers 32w to 32w+31, bit k for
       carrier 32w+k, 1 means notched.

An allocation unit is 4,096 cycles (10.24 us). Tone-map codes are those of the
modulation chapter: 0 unloaded, 1 BPSK, 2 QPSK, 3 8-QAM, 4 16-QAM, 5 64-QAM,
6 256-QAM, 7 1024-QAM, 8 4096-QAM. Codes 9 to 15 are reserved. They load as
unloaded carriers and set ``MAP_INFO_A[n][15]`` and ``STATUS[5]``.

Back-off defaults
~~~~~~~~~~~~~~~~~

Priorities 0 and 1 take the contention windows and deferral limits of the
reference chapter (IEEE 1901: Broadband over Power Line Networks, section
"CSMA Channel Access"). The chapter gives no table for priorities 2 and 3, so
we set our own.

.. list-table::
   :header-rows: 1

   * - BPC level
     - Window, priorities 0 and 1
     - Deferral limit, 0 and 1
     - Window, priorities 2 and 3
     - Deferral limit, 2 and 3
   * - 0
     - 7
     - 0
     - 7
     - 0
   * - 1
     - 15
     - 1
     - 15
     - 1
   * - 2
     - 31
     - 3
     - 15
     - 3
   * - 3
     - 63
     - 15
     - 31
     - 15

Tone maps, mask and commits
---------------------------

The block holds 16 logical tone maps in 17 physical slots and a remap table.
The host writes a map into ``TM_STAGE`` and ``TM_STAGE_CFG`` and then writes
``TM_COMMIT`` with the map number and kind 0. The notch mask and band are
written into ``MASK_STAGE`` and ``BAND_STAGE`` and committed with kind 1.

A commit is pending from the write of ``TM_COMMIT`` until it takes effect. It
takes effect at the first cycle in which neither direction has a frame in
flight. A transmit frame is in flight from the moment the channel-access
engine sizes it until its last sample has left ``dac_data``. A receive frame is
in flight from the detection of its preamble (the synchronizer hands the
preamble block to the FFT) until its last payload symbol has been demapped,
its FC has failed, its FC has announced no payload, or the receiver has
dropped it because its frame information did not come in time. A frame therefore
never sees a map, mask or band change, and the channel estimator reads the
mask and map of the FC symbol under the same commit as the rest of the frame.

The preamble and the PRS are built for the committed notch mask. A mask
commit therefore also waits until the preamble period of the staged mask
has been built and the transmitter plays nothing, and the new period and
the new mask take effect in the same cycle. While ``STATUS[6]``
(``PREAMBLE_READY``) is low, after reset and until the period of the reset
mask has been built, the block starts no transmission and detects no
frame.

When a map commit takes effect, the staging slot becomes the physical slot of
logical map n, and the slot that held map n becomes the staging slot. The
staging area then reads back the previous contents of map n, and the host
must write every word of it before the next commit. A mask commit copies the
staged mask and band into the committed ones. Each commit recomputes the
totals in ``MAP_INFO_A`` for every map it changes (a mask commit changes all
16). The commit then sets ``IRQ_STATUS[3]``.

A commit is refused, and nothing changes, when:

- a mask commit would leave fewer than 128 used carriers, because every coded
  FC bit must be on air;
- a mask commit would keep fewer than 18 SYNCP carriers (``SYNCP_MIN``) or
  fewer than 16 usable probe carriers (``PROBE_FLOOR``), because the receiver
  needs them to time frames and to probe the channel (receive chapter);
- a map commit has a code rate of 3 or a GI outside the limits of
  ``ROBO_GI``.

A refused commit sets ``TM_COMMIT[30]`` and ``IRQ_STATUS[4]``. A refused mask
commit stays pending until the preamble period of the refused mask has been
built, because the build reads the staged mask, so staging writes get
``SLVERR`` until then.

The SYNCP carriers are carriers ``8m`` for ``m`` = 10 to 153, and a SYNCP
carrier is kept when the staged mask does not notch it (every one lies inside
both bands). Probe carrier ``m`` (``m`` = 12 to 153) is usable when SYNCP
carriers ``m``, ``m - 1`` and ``m - 2`` are all kept. A single run of kept
SYNCP carriers therefore needs 18 of them to give 16 usable probe carriers.

The preamble keeps the payload's power spectral density, so a mask that
notches a larger share of the SYNCP carriers than of the payload carriers
makes the payload louder than the preamble. The receiver lowers its gain
target by that excess for the committed mask (receive chapter), which assumes
that both stations have committed the same mask.

Nothing lines up the commits of two stations. A frame is received only
when both stations hold the same committed mask, so the host must commit a
new mask on every station while the medium is quiet, with no frame that
asks for a SACK on air. A frame sent under another mask fails its PBs (or
its FC) and is reported like any failed frame.

While a commit is pending, writes to ``TM_STAGE``, ``TM_STAGE_CFG``,
``MASK_STAGE``, ``BAND_STAGE`` and ``TM_COMMIT`` get ``SLVERR`` and are not
written. Reads of the staging area are always allowed.

Tone-map estimator
------------------

The block measures the channel from received sound frames and proposes a
tone map for each of the eight tone-map regions of the line cycle (tone-map
estimator chapter). A sound frame counts for the region in force when its
preamble is detected. The host enables the estimator and the regions in
``TME_CTRL``, waits for a region to be full (``TME_STATUS[8+r]`` or
``IRQ_STATUS[10]``), writes an evaluate command to ``TME_CMD`` and, when
``IRQ_STATUS[9]`` is set, reads the region's result and its carriers. The
block never writes a tone map itself.

SNRs, thresholds and the margin are in sixteenths of an octave of SNR
(0.188 dB). The reset values are the threshold set of the verification plan
(``make study-thresholds``), which assumes eight symbols an average:

====== ========== ========== ==========
Code   Threshold  Code       Threshold
====== ========== ========== ==========
1      43         5          86
2      55         6          113
3      64         7          142
4      68         8          171
====== ========== ========== ==========

The offsets are 27 at rate 16/21 and 44 at rate 8/9, and the margin is 0.

A carrier read is a write of ``TME_READ``. It is answered within a few
cycles once the estimator is not busy, and ``TME_STATUS[1]`` is low when
``TME_CODES``, ``TME_SNR0`` and ``TME_SNR1`` hold its result. The codes are
those of the region's last chosen rate under the settings in force at the
read.

Every region has an 8-bit sequence number. It moves on by one when a
command on the region is taken and by one when the command ends, so it is
odd while the region's results may change. The clear that follows reset
runs until the store's 4,096 words are written. Until then ``TME_STATUS[0]``
and ``TME_CMD[31]`` read 1, every region's sequence number reads 1, and writes
of ``TME_CMD``, ``TME_CTRL``, ``TME_MARGIN`` and ``TME_THRESH`` get ``SLVERR``.
It then leaves every sequence number at 2. A read of ``TME_REGION_A[r]`` takes the region's B and C
words in the same cycle, and later reads of ``TME_REGION_B[r]`` and
``TME_REGION_C[r]`` return that snapshot until the next read of an A word.
The three words therefore always belong to one update of the region. The
host reads A first and compares the sequence numbers in A and C with the one
in ``TME_CODES`` to match carrier reads to a result.

A mask or band commit ends every average. When it takes effect the block
clears all eight regions (their sequence numbers move on by two), so no
average mixes carriers of two masks. The sender's band is that of its FC, so
an average also holds symbols of one band only. The first symbol after a
clear sets the band (``TME_REGION_A[r][12]``), and a symbol of the other band
is refused and sets ``TME_REGION_A[r][13]`` until the host clears the region.

Transmit streams
----------------

A frame is a descriptor on ``s_axis_txfc`` and its PB bodies on
``s_axis_txpb``. Descriptors and bodies are paired by count: the block always
takes exactly the descriptor's PB count of bodies from ``s_axis_txpb`` for
each descriptor, in descriptor order, whether the frame goes on air, is
rejected or is aborted. This holds for every value of the PB count field, so a
descriptor rejected for asking more than 32 PBs still takes all of its bodies,
up to 63.

The descriptor is three words, with ``tlast`` on the third. A descriptor of
another length is discarded up to its ``tlast`` and counted in
``PB_LEN_ERR_COUNT``.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Word
     - Bits
     - Field
   * - 0
     - [7:0]
     - Frame tag, returned in the TX status and carried as the FC's frame ID
   * - 0
     - [9:8]
     - Frame type: 0 data, 2 sound, 3 beacon. Type 1 (SACK) is sent only by
       the block itself, and a descriptor with it is rejected.
   * - 0
     - [11:10]
     - PB size: 1 for 136 octets, 2 for 520 octets
   * - 0
     - [13:12]
     - ROBO mode: 0 off, 1 MINI-ROBO, 2 ROBO, 3 HS-ROBO
   * - 0
     - [17:14]
     - Logical tone map, used when ROBO is off
   * - 0
     - [23:18]
     - PB count, 1 to 32. For a sound frame, the number of payload
       symbols, 1 to 32, and no bodies follow.
   * - 0
     - [25:24]
     - Channel-access priority, 0 to 3
   * - 0
     - [26]
     - Response expected (a SACK). Only data frames are answered, so a
       sound frame or beacon with this bit is rejected.
   * - 0
     - [27]
     - TDMA: send only in a TDMA region of the link in word 1
   * - 0
     - [28]
     - Region map: ignore [17:14] and use the map of the tone-map region in
       which the frame starts. The frame must then end within that region.
   * - 1
     - [7:0]
     - Destination station
   * - 1
     - [15:8]
     - TDMA link
   * - 2
     - [31:0]
     - Host field, carried in the FC unchanged

A PB body is 33 words for a 136-octet PB and 129 words for a 520-octet PB,
with ``tlast`` on the last word. The host sends the 132 or 516 octets without
the checksum, and the block appends it. A body that ends early is completed
with zero octets. Words after the expected length are discarded up to
``tlast``. Either case counts in ``PB_LEN_ERR_COUNT`` and sets
``IRQ_STATUS[7]``.

ROBO frames use the PB size of their mode (136 octets for MINI-ROBO, 520 for
ROBO and HS-ROBO). A descriptor whose PB size does not match its ROBO mode is
rejected. Its bodies are taken at the mode's PB size, so a body of the
descriptor's size counts in ``PB_LEN_ERR_COUNT``.

If the PB stream runs dry while a frame is on air, the remaining symbols are
filled with PN and the frame keeps its announced length. The late bodies are
still taken for that frame when they come, even after its last sample, and the
TX status says underrun.

Receive streams
---------------

``m_axis_rxfc`` carries records of one to five words, with ``tlast`` on the
last word. Word 0 says what the record is.

.. list-table::
   :header-rows: 1
   :widths: 14 10 14 62

   * - Record
     - Word
     - Bits
     - Field
   * - all
     - 0
     - [3:0]
     - Record kind: 1 received FC, 2 TX status
   * - FC
     - 0
     - [4]
     - FC checksum passed
   * - FC
     - 0
     - [5]
     - Frame admitted (its PBs will have status records)
   * - FC
     - 0
     - [6]
     - Frame missed for lack of status room
   * - FC
     - 1 to 4
     - all
     - The 104 FC field bits as 13 octets, octet 0 in word 1 bits 7:0. The
       upper three octets of word 4 are 0. Present only when the checksum
       passed, otherwise the record is one word.
   * - TX status
     - 0
     - [15:8]
     - Frame tag
   * - TX status
     - 0
     - [17:16]
     - Result: 0 sent, 1 underrun, 2 rejected, 3 aborted
   * - TX status
     - 0
     - [18]
     - A response was expected and its FC arrived in the response window
   * - TX status
     - 0
     - [19]
     - A response was expected and none came (collision)
   * - TX status
     - 0
     - [20]
     - The PPDU was cut short at a symbol that was not ready in time
       (symbol chapter)
   * - TX status
     - 1
     - [31:0]
     - PB results from the SACK, bit i for PB i, 1 means received. 0 when
       no SACK arrived.

The block queues at least 16 words of FC records for the host, so a host that
leaves ``m_axis_rxfc`` waiting can fill the queue. Every received FC gives one
record unless its record no longer fits. Such an FC is missed: it gets no
record, its frame is not admitted and gives no PB packet, and it counts in
``MISSED_COUNT`` and sets ``IRQ_STATUS[5]``. A frame missed for lack of status
room still has its record, with bit 6 set, so the FCs received are the FC
records plus ``MISSED_COUNT`` less the records with bit 6 set.

``m_axis_rxpb`` carries one packet for every PB of every admitted frame. A
PB that passed or failed its checksum sends its body (33 or 129 words,
``tuser`` = 0), then one status beat with ``tuser`` = 1 and ``tlast`` = 1. A PB
that was dropped or cut short sends the status beat alone. The body of a
failed PB is the decoder's last output after descrambling.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Status bits
     - Field
   * - [7:0]
     - Frame ID from the FC
   * - [12:8]
     - PB index within the frame
   * - [14:13]
     - Result: 0 pass, 1 fail, 2 dropped (no body space), 3 short (the frame
       ended before the PB was complete)
   * - [19:15]
     - Decoder iterations used, 0 for dropped and short PBs
   * - [27:20]
     - Mean LLR magnitude of the PB's channel LLRs, saturated at 255

Packets on ``m_axis_rxpb`` come in frame order and PB index order. Every
admitted PB gets exactly one status beat. The FC record of a frame comes on
``m_axis_rxfc`` before any of its PB packets can complete, but the two streams
are independent and the host must not rely on their relative order beyond
that.

Interrupts
----------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Bit
     - Cause
   * - 0
     - TX status record written
   * - 1
     - FC record written
   * - 2
     - PB status beat written
   * - 3
     - Commit took effect
   * - 4
     - Commit refused
   * - 5
     - Frame missed for lack of status or FC record room
   * - 6
     - Line timer lost the mains crossings and free-runs
   * - 7
     - TX PB or descriptor length error
   * - 8
     - TX underrun
   * - 9
     - Tone-map estimator command complete (not for the clear after reset)
   * - 10
     - An enabled tone-map region became full

A cause is set by its event and cleared by writing 1 to its bit. If an event
and a clearing write meet in one cycle, the event wins and the bit stays set.

Reset
-----

``rst_n`` resets the whole block. There is one reset domain and no soft reset.

While ``rst_n`` is low, every ``tready``, ``tvalid``, ``awready``,
``wready``, ``arready``, ``bvalid`` and ``rvalid`` output is low, ``irq``,
``afe_tx_en`` and ``afe_rx_en`` are low, ``dac_data`` is 0 and ``afe_gain`` is
its reset value of 32. No port accepts a transfer while the logic behind it is
in reset.

The internal reset is released two cycles after ``rst_n`` rises. From the
third cycle after ``rst_n`` rises, the register port accepts requests and every
register reads its reset value, except the tone-map estimator's during the
clear that follows reset. The TX streams accept beats, the RX streams are
empty, the tone maps read as unloaded with ``MAP_INFO_B[n][31]`` = 0, the
committed notch mask is empty on the 1.8 to 30 MHz band (``MASK_INFO`` reads
1,155 used carriers), and the
line timer runs from ``LINE_CFG`` until it has measured two crossings. A frame
that was on air or being received when reset came is lost, with no record. The
host must resend its descriptors.

A station that is reset while it sends stops at once: ``afe_tx_en`` falls and
``dac_data`` is 0 from the cycle in which ``rst_n`` is low, and no TX status
is written for the frame. A station that is reset while it receives drops the
frame and its records, and its receiver searches again from the first sample
after the release. It may then detect the rest of the frame. If enough of the
preamble remains, the frame is received normally. Otherwise it gives at most
an FC record with the checksum failed, and the sender, which gets no SACK,
reports a collision.

The other station treats a frame cut short by the sender's reset like any
other frame. If its FC was received, the receiver reads every payload symbol
that the FC announced, reports one status beat for every PB of the admitted
frame (PBs that ended in the missing part fail), holds the medium busy until
the announced end, and answers with a SACK if one was asked for. If the cut
came before the FC, the receiver reports at most a failed FC and searches
again. In both cases the next frame from either station is received
normally.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - A staging write (``TM_STAGE``, ``MASK_STAGE``, ``TM_STAGE_CFG``,
       ``BAND_STAGE``) while a commit is pending
     - ``SLVERR``, nothing written
   * - A ``TM_COMMIT`` write while a commit is pending
     - ``SLVERR``, the pending commit is unchanged
   * - A commit request and a frame being sized in the same cycle
     - The frame is sized first and is in flight, so the commit waits for
       it to end
   * - A register write while a frame is in flight
     - The iteration limit of ``RX_CFG`` is captured per frame at FC parse,
       ``ROBO_GI`` at sizing or FC parse, the interframe spaces at their
       next use. The new value never changes a frame already sized or
       parsed. The early-stop bit of ``RX_CFG`` is read as each block starts
       decoding, so a write applies from the next block, even within a
       frame.
   * - A region table write during a beacon period
     - Both region tables are captured at the start of each beacon period.
       A write takes effect at the next one.
   * - A TX descriptor while a frame is being received
     - Queued. The frame is sized only when the medium is idle and the
       interframe space has passed.
   * - A SACK owed to a received frame and a queued host frame
     - The SACK goes first, RIFS after the received frame. The host frame
       contends afterwards.
   * - An FC block and payload PBs queued for the decoder
     - The FC block is decoded next, ahead of queued PBs, at PB granularity.
       A PB already being decoded finishes first.
   * - ``TX_ABORT`` for a frame and the sizing of that frame in one cycle
     - Sizing wins. The frame goes on air and its status says sent.
   * - ``TX_ABORT`` for a tag not queued or already sized
     - No effect, ``OKAY`` response
   * - A read and a write to one register in the same cycle
     - The read returns the value before the write
   * - A write to ``IRQ_STATUS`` and a new event on the same bit
     - The event wins
   * - A mains crossing earlier than predicted
     - The running beacon period keeps its length and region boundaries.
       The measured period applies from the next beacon period.
   * - Writes on AW and W in different cycles
     - Each channel is taken when offered. The write happens when both are
       held, and ``bvalid`` follows one cycle later.
   * - A commit request and a receive frame between preamble and FC parse
     - The commit waits until the frame ends
   * - A mask or band commit and a preamble period not yet built, or a
       transmitter still playing
     - The commit waits for both
   * - A ``TME_CMD``, ``TME_CTRL``, ``TME_MARGIN`` or ``TME_THRESH`` write
       while an estimator command runs or waits
     - ``SLVERR``, nothing written, so every evaluation runs on one set of
       settings
   * - A ``TME_READ`` write while the last carrier read is pending
     - ``SLVERR``, the pending read is unchanged
   * - A clear of a region and a sound symbol of that region
     - A symbol begun before the clear is taken is accumulated and then
       cleared. A symbol that begins while the clear runs is not
       accumulated. Symbols of other regions are accumulated.
   * - A read of a region's result and an evaluation of that region
     - The A, B and C words give the update before or the update after,
       never a mix, and an odd sequence number says that the command was
       running
   * - A mask or band commit and an average in progress
     - Every region is cleared when the commit takes effect. An estimator
       command that runs then finishes first, and commands written before
       the clear has ended get ``SLVERR``.
