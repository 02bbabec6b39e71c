Design review
=============

The architecture was reviewed before design work started, by reviewers who
had only the requirements and the plan. Each row is a case that failed on the
plan as it stood, the fix now in the specification, and the test or run that
covers it. A test marked "not written" does not exist yet and is also listed
in the known issues.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 7 7 32 30 24

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-01
     - high
     - A 40 ppm clock offset at GI 556 makes the receiver slip its FFT window
       by one sample at payload symbol 3. The equalizer keeps the old phase
       ramp, which is 180 degrees wrong at carrier 2047, and every later PB
       fails.
     - The symbol token carries the window's integer sample offset, and the
       channel estimator subtracts it from the ramp.
     - Unit level: ``make test-rx_sync_sco`` (two or more slips with their
       offsets) and ``make test-chest_events`` (four slips at 80 ppm, no
       phase jump). Top level: ``make test-top_review_sco``, one long frame
       at GI 556 under +40, +150 and -150 ppm. Every PB comes back exact
       in all three, and the test passes.
   * - DR-02
     - high
     - A frame is sized on map 3 at 12 bits a carrier. During its back-off
       the host commits map 3 at 8 bits, because no frame counted as in
       flight. The frame then overruns its announced length. The notch mask
       had no commit at all.
     - A TX frame is in flight from sizing, and sizing captures the physical
       slot and totals. Mask and band are staged and committed like maps.
       Staging writes during a pending commit get ``SLVERR``. Totals are
       recomputed at commit.
     - ``make test-host_hold`` (a commit meeting sizing in one cycle, commits
       held while a frame is in flight) and ``make test-host_busy``. Top
       level: ``make test-top_review_commits``, map, mask and band commits
       by sender and receiver around an in-flight and a queued frame, which
       passes. A receive frame counts as in flight from its preamble block:
       ``make test-host_flight``. ``make test-top_errors_mask_swap`` commits
       a mask at the receiver in a preamble, an FC and a payload.
   * - DR-03
     - high
     - A frame ends 20 us before a CSMA region that is followed by stay-out.
       The responder's SACK would fall into stay-out, so either stay-out is
       broken or the SACK is lost and the PBs are sent twice.
     - A frame that expects a response is checked with ``RIFS`` and the SACK
       included. The responder checks its SACK against the region as well.
     - ``make test-cae_region_end``, ``make test-cae_sack`` and the stay-out
       proof in ``make formal``.
   * - DR-04
     - high
     - Top mode with iteration limit 16 and PBs that never pass: 9,920
       cycles per PB against 3,677 cycles of arrivals per PB. The backlog
       reaches the sample buffer, which never stalls, and overwrites it.
     - The iteration limit is a maximum. A PB may end at a half-iteration
       boundary once the next PB is complete and the demapper waits, after
       at least four iterations. The decoder never waits on its output.
     - ``make test-turbo_dec_backlog`` at unit level. Top level: ``make
       test-top_review_top_mode``, 32 PBs at an iteration limit of 16 on
       the 50 MHz band clean and with impulses, and on the 30 MHz band
       clean.
   * - DR-05
     - high
     - The host holds the RX PB stream for 100 us at the end of a burst.
       Dropped PBs get no record, and records carried no frame ID or PB
       index.
     - Records carry frame ID and PB index. The status FIFO holds a whole
       frame's PBs and a frame is admitted only with room. Bodies that do not
       fit are dropped with a "dropped" record.
     - ``make test-rx_back_stall`` and ``make test-rx_back_missed``.
   * - DR-06
     - high
     - The backward pass re-reads LLRs and extrinsics from the single-port
       banks that the forward pass and the interleaved reads use. That is
       two to four reads per bank per cycle and a 42,000-cycle last-PB
       status.
     - Alphas and branch inputs go through a LIFO, and only the forward pass
       reads memory. Systematic, parity and extrinsic values sit in separate
       memories with at most one read and one write a cycle.
     - ``make test-turbo_dec_throughput`` (1.93 bits a cycle), with an
       assertion on accesses per memory per cycle.
   * - DR-07
     - medium
     - The encoder needs a natural and an interleaved read every cycle from
       one single-port PB buffer, which gives one bit a cycle. With two
       buffers, loading plus pre-pass exceeds the encoding pass.
     - Three PB buffers, each written as two read copies.
     - ``make test-tx_bits_rate`` (1.59 to 1.66 information bits a cycle).
   * - DR-08
     - high
     - A TX soft reset flushes the FC re-encode job that RX waits for, and RX
       hangs. An RX soft reset lets a stale reference reach the next frame
       and withdraws ``tvalid`` mid-packet.
     - No soft resets. One reset domain, and a TX abort only for frames not
       yet sized.
     - ``make test-top_loopback_reset`` and ``make test-top_reset``, plus a
       reset test in every unit. See the known issues for the state of the
       loopback reset test.
   * - DR-09
     - high
     - The host pauses inside PB 2 of a 4-PB frame. PBs 2 and 3 become PBs 0
       and 1 of the next frame. A frame on a map with one loaded carrier needs
       33 ms, waits forever and blocks beacons.
     - The descriptor's PB count pairs the streams and that many PBs are
       always consumed. A frame longer than the longest region it could use
       is rejected with a status.
     - ``make test-cae_oversize``, ``make test-tx_bits_frames`` (a discarded
       32-PB frame), ``make test-tx_bits_rejected`` (discarded frames of 33
       to 63 PBs) and ``make test-mapper_underrun``. Top level: ``make
       test-top_review_underrun``, which passes.
   * - DR-10
     - medium
     - One half-duplex ``nks_top`` cannot receive its own transmission.
     - The loopback testbench has two stations, A and B, with a channel each
       way.
     - The loopback testbench, ``make test-top_loopback_clean``.
   * - DR-11
     - medium
     - A notch mask leaves 100 used carriers. FC bits 100 to 127 and their
       copies are never sent, so no FC decodes.
     - A mask or band that leaves fewer than 128 used carriers is refused at
       commit.
     - ``make test-host_masks`` (127 used carriers refused, 128
       accepted). Top level: ``make test-top_registers`` (a mask without
       carriers refused) and ``make test-top_review_mask_sparse`` (a mask
       refused for its kept SYNCP carriers).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 7 7 32 30 24

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-12
     - high
     - The host stalls the RX PB stream until the body buffer is full. The
       next PB passes its checksum but its body is discarded. The SACK
       reported it as received, so the sender released it and the data was
       lost.
     - A PB counts as received in the SACK only if its checksum passed and
       its whole body was stored. A dropped PB is reported as not received.
     - ``make test-rx_back_stall`` checks every SACK result under host
       stalls.
   * - DR-13
     - high
     - Top mode: PB 0 is complete at 1,170 cycles and PB 1 at 2,340, when
       the demapper already waits. The backlog cap would end PB 0 after about
       two iterations, and most PBs of every symbol the same way.
     - The backlog cap may end a PB only after min(4, limit) full
       iterations. The average load fits the symbol period and the
       two-symbol frequency-domain buffer absorbs the demapper's wait.
     - ``make test-turbo_dec_backlog`` at unit level, with early stop on
       and off. Top level: ``make test-top_sustained``, one frame of 32 PBs
       (the most a frame carries) in back-to-back top-mode symbols on the
       50 MHz band at GI 556, with the demapper's real timing and early
       stop off. Run 1 decodes every PB in exactly four iterations (1.90
       bits a cycle, last status 12,083 cycles after the last sample). In
       run 2, at limit 16, the cap ends 26 PBs (24 at four iterations, two
       at 15), the deadline ends the last at seven, no PB ends before four,
       and the last status comes 21,513 cycles after the last sample. Every
       PB passes in both runs, the synchronizer's buffer assertions held,
       and B's SACK reaches A's TX status.
   * - DR-14
     - medium
     - A steady tone at 9.765625 MHz repeats every 512 samples. Its lag-512
       autocorrelation matches a SYNCP, detection fires again and again, and
       carrier sense keeps the station off the air in CSMA regions.
     - Detection, carrier sense and the boundary use the cross-correlation
       of two SYNCP periods with the sign of the reference period, which a
       tone reaches only through the SYNCP carriers beside it. The probe
       runs only for a detection inside a PRS slot, so it no longer blinds
       the search.
     - Unit level: ``make test-rx_sync_tone``, ``rx_sync_tone_frames``,
       ``rx_sync_tone_strong``, ``rx_sync_tone_miss``, ``rx_sync_tones``
       and ``rx_sync_tone_above``, which pass. Top level: ``make
       test-top_review_tone`` and ``top_review_tone_strong``, which pass,
       and ``top_sync_tones`` and ``top_sync_tone_above``, which fail after
       detection (known issues). False detections and misses on fixed
       seeds: ``make sync-figures``.
   * - DR-15
     - high
     - The line period measured 20.00 ms. A frame sized to end 5 us before
       the period end starts, then the crossing comes 20 us early. The new
       period and its stay-out region start at once, and the frame is on air
       for 15 us in stay-out.
     - A beacon period's length and region boundaries are fixed at its
       start. Crossings adjust only later periods.
     - ``make test-cae_line`` (early and late crossings, loss of crossings)
       and the stay-out proof in ``make formal`` with a free crossing
       input.
   * - DR-16
     - high
     - Two stations hold different versions of map n. The receiver's map
       yields fewer LLRs than the frame's PBs need. The last PB never
       completes, and the decoder, the back end and the SACK all wait.
     - At the frame's last symbol the demapper ends every outstanding PB
       with a failed token. Its status says short, its buffer is freed, and
       surplus LLRs are discarded.
     - ``make test-turbo_dec_short`` and the short PBs of
       ``make test-rx_back_random``.
   * - DR-17
     - high
     - Limit 16, and the last two PBs of a full top-mode symbol fail. Nothing
       waits behind them, so the cap never acts, and the last status comes
       29,142 cycles or more after the last sample, after the SACK is due.
     - A decoding deadline counted from the frame's last sample ends the
       remaining PBs in time for the SACK, leaving each at least four
       iterations. Unfinished PBs are reported as failed.
     - ``make test-turbo_dec_deadline``.

Review of the revisions after the first integration
---------------------------------------------------

A third review read the requirements and the plan as revised after the first
integration. Its case numbers continue those above.

.. list-table::
   :header-rows: 1
   :widths: 7 7 32 30 24

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-18
     - high
     - Top mode: PB 1 of a symbol ends at cycle 2,410 after two iterations,
       because PB 2 is complete and the demapper waits.
     - The backlog cap and the deadline end a PB only after four full
       iterations, or the programmed limit if that is lower (the case of
       DR-13, already in the decoder).
     - ``make test-turbo_dec_backlog`` and ``turbo_dec_deadline``. Top level:
       ``make test-top_sustained``, which checks four or more iterations on
       every PB with early stop off, and in which the cap and the deadline
       end PBs at four iterations or more (DR-13).
   * - DR-19
     - high
     - The host stalls the RX PB stream, a good 40-symbol FC is refused and
       no frame information goes out, so the channel-access engine's
       back-off expires inside that frame's payload.
     - Frame information goes out for every FC that passes, with the refused
       flag for a frame that is not admitted. Virtual carrier sense takes
       its length, and the demapper discards its symbols. Payload symbols
       that never find frame information are dropped at the frame end that
       the synchronizer reports, and counted.
     - ``make test-cae_refused`` (no transmission before the refused frame's
       end, RIFS, SACK and CIFS) and ``make test-demapper_orphan``. Top
       level: ``make test-top_errors_refused``, where the receiver's own
       frame is in back-off when the refused frame arrives.
   * - DR-20
     - medium
     - A mask commit during PRS0 starts rewriting the period RAM about 8,300
       cycles before the PRS must play, so the PRS mixes old and new periods
       or is held and priority is lost.
     - The shaper builds the new period by direct synthesis into a shadow
       copy under the old mask. The host swaps mask, totals, period and the
       synchronizer's reference in one cycle, only with no frame in flight
       and the shaper idle.
     - ``make test-shaper_mask`` (commits before a command, during a
       preamble or PRS, with a symbol queued), ``make test-host_preamble``
       and ``make test-shaper_notch_depth``. Top level: ``make
       test-top_review_commits`` and ``top_tx_dac`` with notched masks, and
       ``make test-top_errors_mask_swap``, which checks the receiver's swap
       against a synchronizer model swapped at the same sample.
   * - DR-21
     - high
     - A 200-sample burst 30 dB up, centred on the SYNCP/SYNCM boundary, puts
       about 12 times the SYNCP energy into the averaged period, so the FC
       fails although the burst was flagged.
     - Impulse flags reach the preamble path. A period with a flag is left
       out of the average and the clock-offset estimate, the sum is scaled
       by the periods kept, and the frame fails if none is kept.
     - ``make test-rx_sync_impulse_boundary``, ``rx_sync_impulse_periods``
       and ``rx_sync_impulse_mains``. Top level: ``make
       test-top_sync_burst``.
   * - DR-22
     - high
     - After power-up no commit need happen, so the first PRS or preamble
       plays whatever the period RAM holds.
     - The reset mask's period is built when reset ends. The channel-access
       engine starts nothing and the synchronizer does not detect until
       ``preamble_ready``, which the host shows as ``STATUS.PREAMBLE_READY``.
     - ``make test-shaper_reset``, the random-initial-state runs of
       ``shaper_ppdu`` and ``shaper_mask``, ``make test-cae_preamble`` and
       ``make test-host_preamble``. Top level: ``make test-top_random_init``
       and ``top_reset``.

Review of the frame-timing and mask-limit revision
--------------------------------------------------

A fourth review read the requirements, the plan and the revision that takes
the frame timing from a peak search over one period, lowers the AGC target
under a mask by ``D``, refuses masks below ``SYNCP_MIN`` and ``PROBE_FLOOR``
and defines a preamble that straddles a swap. It worked its cases by hand
and with short calculations, and ran no simulation.

.. list-table::
   :header-rows: 1
   :widths: 7 7 32 30 24

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-23
     - high
     - Nothing lines up the commits of two stations. A station on the
       reset mask receives a frame sent under a mask that keeps 18 SYNCP
       carriers with its gain set for ``D`` = 0, so the payload sits about
       8.5 dB high. A commit pending at a receiver when a frame that asks
       for a SACK ends takes effect in the ``RIFS`` gap, and the SACK goes
       out under the new mask.
     - None in this release. The host must commit one mask on every station
       while the medium is quiet (interface chapter). The SACK case is
       listed in the known issues.
     - ``make run-top_errors_mask_swap.2`` and ``.3``: B on the reset mask
       passes the FC of A's masked frame and fails its PBs, as its models
       do, with no hang. The SACK case: not written.
   * - DR-24
     - medium
     - The top-level swap run gives B's synchronizer model the sample at
       which B's RTL swapped, so a swap that came while a frame was in
       flight would be copied into the model and not caught there.
     - The swap's conditions (no frame in flight, period built, shaper
       idle) are checked against the host chapter at unit level, where the
       swap is compared with its rule in every cycle. The top-level run
       uses the RTL's sample only to place the model's swap.
     - ``make test-host_hold`` (``mask_swap`` while held fails the run) and
       ``make test-host_masks``.
   * - DR-25
     - medium
     - The peak is the strongest path. Paths at 0 (-3 dB) and +200 samples
       (0 dB) at GI 556 move the window 200 samples late, and the first
       path's next symbol then enters the window's last 200 samples, about
       15 dB of interference against the 36 dB that the top mode needs.
     - None in this release. The timing follows the strongest path, as it
       did with the span of 8 samples, and a channel with a strong early
       path is listed.
     - Not written (known issues).
   * - DR-26
     - medium
     - Under an accepted mask that keeps only SYNCP carriers 136 to 153, the
       main lobe of ``X`` crosses zero 0.9 samples from its peak. At
       150 ppm the integer ``np`` drifts off the peak by up to a sample over
       seven periods, and a SYNCP period can read negative as SYNCM.
     - None in this release (listed).
     - ``make test-rx_sync_level`` runs 2 and 4 use that block without a
       clock offset and pass. With 150 ppm: not written.
   * - DR-27
     - medium
     - The impulse threshold stays fixed while the preamble sits ``D``
       levels lower. At ``D`` = 6 (9 dB) an impulse 8 dB above the
       threshold of a reset-mask preamble is not flagged and enters the
       detection sums, the boundary test and the average.
     - None in this release (listed). The payload sits at the full target,
       so the threshold keeps its margin there.
     - ``make sync-impulse-clean`` and ``make sync-mask-edges`` show that no
       clean window is erased with ``D``. Impulses over a masked preamble:
       not written.
   * - DR-28
     - low
     - A commit of the band alone could leave ``D`` of the old band.
     - None needed. The band is committed only with the mask (kind 1), and
       every such commit walks the staged mask and band and computes ``D``.
     - ``make run-top_review_mask_sparse.2`` commits the same mask on both
       bands and checks ``D`` = 6 and 5 against the model.
   * - DR-29
     - low
     - ``U >= PROBE_FLOOR`` already forces ``K >= 18``, so the test
       ``K < SYNCP_MIN`` decides no refusal while ``SYNCP_MIN`` is 18.
     - None needed. The test is kept so that a larger ``SYNCP_MIN`` needs
       only the constant, the interface chapter and the header.
     - ``make test-host_limits`` (masks at ``K`` = 17 and 18, ``U`` = 15
       and 16).

Review of the missed-room rule
------------------------------

A fifth review read the requirements, the plan and the access chapter's rule
that rejects a frame whose room passes unused in two beacon periods ("Missing
a room"), in an earlier form that rejected a frame at its second miss in any
period. It worked its cases by hand and ran no simulation.

.. list-table::
   :header-rows: 1
   :widths: 7 7 32 30 24

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-30
     - high
     - A CSMA frame of 58,000 cycles' checked air time in one CSMA region of
       22 AU a period, on an idle medium, draws 6. Its back-off runs out with
       the region and keeps 2, and in the next period the count of 2 reaches
       0 without room. Both counted as misses, so the frame was rejected
       although the next period starts it on the kept 0.
     - A back-off that drew its count or counted down an idle slot before
       its room ran out misses no room, because the count it keeps is
       smaller. A freshly drawn 0 that misses by one cycle is no miss
       either.
     - ``make test-cae_try_miss`` (the draw of 6 and the fresh 0), and
       ``cae_try_disturb`` run 47.
   * - DR-31
     - high
     - One received frame holds the medium across two adjacent rooms in one
       period, such as two tone-map overlaps of a region-map CSMA frame.
       Both counted as misses, and the frame was rejected although the next
       period is quiet.
     - Misses are counted per beacon period. A frame is rejected at its
       first miss in a second period, and further misses in the period of
       its first miss are allowed for.
     - ``make test-cae_try_miss`` (two overlaps held in one period), and
       ``cae_try_disturb`` run 22.
   * - DR-32
     - medium
     - A rejection for a missed room has the status rejected, as one that
       no region can hold, so the host cannot tell the two apart.
     - None in this release. The result field has no free code, and a new
       field would change the host's record. Listed in the known issues.
     - None.
   * - DR-33
     - low
     - The chapter did not say what ``CTRL[0]`` does to a try in progress,
       nor that a miss recorded before transmission was disabled survives
       it, so a frame could be rejected by one hold after a long pause.
     - A try begins only while ``CTRL[0]`` is set, a back-off ends when it
       is cleared, a final sizing that has begun runs on, and clearing the
       bit clears the record and the misses.
     - ``make test-cae_try_miss`` (transmission disabled through a room,
       and cleared between two misses).
   * - DR-34
     - low
     - A ``TX_ABORT`` that meets the rejecting miss could give either
       status.
     - An abort that marks the head in the cycle of the rejecting miss or
       later leaves the status rejected.
     - ``make test-cae_try_miss`` (abort at the miss).
   * - DR-35
     - low
     - A back-off that ends with its CSMA region in the cycle before an
       adjacent CSMA region begins was said to miss its room, but the check
       in the idle state that follows sees the new region's room.
     - The chapter says the miss is taken in the idle state that follows
       unless the next region gives the frame room at once. With DR-30 such
       a back-off has counted down and misses nothing.
     - By reasoning. Not run.
