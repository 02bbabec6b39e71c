Known issues
============

Each line names a failing test, a missed target or a feature not yet built, with its reason.


- Transmit bit path and demapper, ROBO copier: the start-bit search of the coding chapter keeps the copies of every coded bit at least U/(3C) used carriers apart (``make test-selftest_tx_robo``), not at the ideal U/C. The search takes about 1,030 cycles at the start of a MINI-ROBO frame, before the first copy is sent and before the receiver demaps the first payload symbol. Both units run the search in ``nks_robo_search``, and 400 MHz was checked for it only with the synthesis estimate of the module alone at the slow corner (701 ps to spare, 3,731 cells, from ``make synth TOP=nks_robo_search nks_robo_search_FILES=rtl/common/common.f``). The layouts of ``nks_tx_bits`` and ``nks_demapper`` and their ``make equiv-routed`` proofs were made before the search moved into that module, and have not been run again. The transmit row proofs of ``make formal-interleave`` elaborate the idle search inside ``nks_tx_bits_out``, which makes the ``tx_rows`` tasks about 2.3 times slower (``rate_8_9`` took 90 s of process time against 39 s without the search).
- Transmit bit path, area: the coded store is eight 1R1W banks of 2,080 bits, each under the macro threshold, so it is built from about 16,600 flip-flops.
- Top-level loopback: the tests of the top-mode throughput and of channel access between the two stations (regions, stay-out, TDMA allocations, both stations contending at each priority) are not written, and no cover point is collected yet.
- Top-level modes: the pairwise plan (``make test-top_modes``, 25 runs, and ``top_modes_top``, 2 runs) was not run whole on the RTL, and ``top_modes_full`` (1,512 runs) and ``top_modes_single`` were not run. Runs 13 to 21, 23 and 25 of ``top_modes`` were never made. The runs that were made, and on which RTL, are in the verification chapter. ``make run-top_modes.2`` (a 1024-QAM PB at rate 8/9 and GI 556 failing after 8 iterations, mean LLR 27) and ``make run-top_modes_top.2`` (4096-QAM at rate 8/9, GI 4,712, 50 MHz band, failing after 8 iterations, mean LLR 13) failed until the channel-estimator and receive changes of main reached the branch, and passed once after them. Both tests stay listed until every run has been made on the current RTL.
- Model mode product: ``selftest_modes`` feeds the receive models from an ideal receiver (the symbol chapter's window, one real gain fitted on the FC symbol's known points, one weight for the frame), not from the synchronizer and channel-estimator models, so it does not cover their part of any mode.
- Top-level refusal at admission: with its status FIFO full, station B refuses A's frame (FC record with the missed bit) but raises ``afe_tx_en`` for its own queued frame 1,008 cycles before A's PPDU has ended at its ADC, 16 cycles after A's ``afe_tx_en`` fell, and A then records no FC for B's frame (``make run-top_errors_refused.1``). Virtual carrier sense for a refused frame was not measured apart from physical carrier sense.
- Top-level loopback, impairments: ``make test-top_channel_impairments`` (three taps, coloured noise at 20 dB, two tones and +40 ppm, one run of a 20-PB frame and one of two frames of up to 6 PBs) and ``make test-top_channel_impulses`` (bursts four times the payload RMS, twice a line cycle, two frames of up to 8 PBs) pass with every status beat carrying the FC's frame ID. Each setting runs one or two seeds, and in the one impulse run no PB failed, so the record rules for failed PBs under impulses are not exercised at the top level.
- Shaper, preamble under the notch mask at the top level: ``nks_top`` wires the host's ``period_build``, ``mask_staged`` and ``mask_swap`` to the shaper, so the preamble and PRS follow every mask commit, and the top-level harness models each frame's preamble with the mask in force. The synchronizer's correlation reference is not in this block yet, so the shaper's ``period_wr`` port has no consumer and the receiver still correlates with the full-band period. The synchronizer takes the shaper's ``period_wr`` port, ``preamble_ready`` and the host's ``mask_swap``.
- Shaper, short guard intervals: at guard intervals from 556 to 743 samples the receiver's FFT window includes up to 94 samples of each ramp, an inter-carrier interference floor of about -41.6 dB at 556 (symbol chapter). Found by calculation, not measured in a loopback.
- Shaper, late symbol: the cut PPDU and the drop of its remaining symbols are tested at the unit only (``make test-shaper_late``). No top-level test stalls the FFT, and no test reads bit 20 of the TX status record. A cut SACK has no TX status record, so its cut stays held until a record with the same frame tag comes or a later cut replaces it.
- Mapper and shaper, timing: ``make pnr TOP=nks_mapper`` and ``make pnr TOP=nks_shaper`` meet 400 MHz after layout for each unit alone, with 668.6 ps and 436.5 ps of setup slack at the slow corner and 9.5 ps and 7.3 ps of hold slack at the fast corner.
- FFT, accuracy: the FFT's own rounding noise is about 48 dB below the loaded bins with the ADC at -12 dBFS, and about 43 to 46 dB below them at the top mode's receive level (payload at -17 to -14 dBFS, from the AGC target of the receive chapter). The fixed-point accuracy study feeds points straight into the demapper, so this noise is not yet part of the 0.5 dB comparison for 4096-QAM at rate 8/9. Found by calculation and the unit test's error figures.
- FFT, timing: ``make pnr TOP=nks_fft`` meets 400 MHz after layout for the unit alone, with 327.2 ps of setup slack at the slow corner and 8.1 ps of hold slack at the fast corner.
- Turbo decoder, area: the LLR buffers, extrinsics, boundary metrics and decisions are on 67 register-file macros (decoder chapter, "Memories"), and the decoder's layout routes clean with them (``make pnr TOP=nks_turbo_dec``, see the physical design chapter). The last four entries of every 260-entry RAM (2,720 bits) are flip-flops.
- Turbo decoder, timing: ``make pnr TOP=nks_turbo_dec`` meets 400 MHz after layout for the unit alone, with 498.7 ps of setup slack at the slow corner, but only with a hold repair margin of 20 ps where the other units take 10 ps. Its fast-corner hold slack is 2.16 ps, on a write address of the extrinsic register files whose routed wire adds 20.5 ps, and the flow repairs no hold after detailed routing.
- Turbo decoder, deadline: the deadline and the backlog cap are tested in the unit testbench only (``make test-turbo_dec_deadline``, ``make test-turbo_dec_backlog``), not at the top mode with the demapper's real timing. The decoder takes ``frame_end`` from the receive synchronizer at the top level.
- Demapper and receive back end, timing: ``make pnr TOP=nks_demapper`` and ``make pnr TOP=nks_rx_back`` meet 400 MHz after layout for each unit alone, with 85.0 ps and 916.9 ps of setup slack at the slow corner and 9.6 ps and 10.0 ps of hold slack at the fast corner.
- Demapper, frame information: payload symbols of a frame whose information never came are dropped and counted at that frame's ``frame_end`` (``make test-demapper_orphan``), but only the latest ended frame is kept, ``orphan_count`` has no host register yet, and no top-level test loses an FC to show it.
- Receive back end, integration: the map query and the ``fc_fail`` and ``refused`` frame-info fields are connected at the top level, but only the unit tests and the loopback runs exercise them. The rule that the decoder sends a block's done token before the next block's first hard-decision word is checked by an assertion.
- Layout: all thirteen blocks close with ``make pnr`` at both corners, with every net routed and no router violation (figures in ``doc/physical.rst``). ``nks_turbo_dec`` closes hold only with a 20 ps repair margin, because routing took 10.07 ps from a path repaired with 10 ps, and the flow repairs no hold after detailed routing. Each figure is the result of one run. The whole block (``nks_top``) has no layout and no reduced-size build, so its glue logic and the paths between units have not been through layout. Hold repair adds many buffers (2,786 in ``nks_cae``, 16,993 in ``nks_turbo_dec``), and the virtual port clock has one latency for both corners, so port paths are checked against the later tree at one corner and the earlier at the other. The register-file macros route clean only with the M5 blockage over their pin edges that ``syn/regfile_pin_access.tcl`` adds.
- Equivalence: ``make equiv-routed TOP=X`` proves the routed netlist of the last layout equal to the RTL, and it did for every laid-out block but ``nks_common_sample``. There, as with ``make equiv``, the check is inconclusive under the control rule because that top resets its flops from its own reset synchronizer. A layout older than its RTL is not proved (the first layout of ``nks_rx_sync`` gave no verdict in seven minutes), so a unit needs a new ``make pnr`` whenever its RTL changes.
- Receive synchronizer, model comparison: the ``rx_sync_*`` tests run the synchronizer model over every sample the unit received and compare every gain, detection, FFT block with its token, clock-offset estimate, PRS report, carrier-sense span and frame end. Only a detection in a PRS slot is probed, and the chapter counts the return to search after its probe from the cycle in which the unit decides, which no port shows for a failed probe. The testbench therefore grants every probe block after the same delay within a run (random from run to run), reads the restart at the first sample whose ``afe_tick`` comes in or after the cycle in which ``prs_detect`` pulses, and gives the model that figure as ``probe_samples``. The testbench's own second coding of the chapter takes the same restarts and stops where a frame fails or its FC fails.
- Channel estimator, estimate quality: the preamble estimate is interpolated linearly over eight carriers once the preparation has removed its phase slope, and averaged equally with one FC symbol, and carriers above 30 MHz use the FC alone with the full noise of one symbol. In the unit tests' three-tap channels at 45 dB with the frame start up to 41 samples early, the estimator's own error (its point against the bin divided by the true channel and timing, worst symbol) is -38.1 to -41.4 dB, and -29.4 dB at 80 ppm (``make test-chest_bands``, ``test-chest_events``, ``test-chest_rate`` and ``test-chest_weights``). That is 1.3 to 4.6 dB below the noise of the 36.81 dB Es/N0 at which ``make study`` puts a PB error rate of 10^-2 for 4096-QAM at rate 8/9 with a known channel. Most of it is the FC symbol's noise in ``H`` and the drift that the testbench's 1 ppm slope error leaves, and the estimator is not part of the 0.5 dB study. Under the top mode's conditions without noise (three taps, frame start 32 samples early, 150 ppm with the slope 1 ppm off, eleven symbols at GI 556) the model's worst payload EVM, with the FFT's rounding but without the clock offset's interference within a window, is -39.8 to -40.2 dB in the 30 MHz band and only -38.1 to -38.3 dB in the 50 MHz band (``make test-selftest_chest``), mostly the drift that the slope error leaves in the first payload symbols. Updating the loop from QPSK decisions on the FC symbol itself was tried in the model, the unit and both testbenches and took most of that drift out, but in one self-test scene each it moved the model's weights (with the refinement turning the FC bins again) or its first payload points at the highest carriers (without) just past the chapter's bounds against the double-precision chapter, so it is not in the design.
- Channel estimator, layout: the layout figures of the sound-output line below are older than the preamble preparation, and ``make pnr`` and ``make equiv-routed`` were not run again for ``nks_chest``. Synthesis alone meets 2,500 ps with 62 ps to spare, with 67,438 cells against 53,841 before (``make synth TOP=nks_chest``).
- Channel estimator, masked preamble: the preparation fills masked SYNCP carriers on the line between their unmasked neighbours and holds the outermost unmasked one beyond them. Runs of up to 25 masked SYNCP carriers, at both ends of the band too, are tested against the model (``make test-chest_bands``), but no frame with the shaper's masked preamble has been received at the top level. With every SYNCP carrier masked the FC pass has no estimate and gives points and weights of 0.
- Channel estimator, top mode: with the preamble preparation the 30 MHz run of ``make test-top_review_top_mode`` receives all 32 PBs and the 50 MHz run 30 (review-cases line below). In a build that held this estimator and the synchronizer's window change before both were in this tree, run ``.2`` (50 MHz band with impulses, one of them over the FC symbol) received 17 of the 32, three of its failed PBs on clear symbols, because an FC symbol hit by an impulse refines the estimate from the hit bins (erased FC symbol line). The test reports the iterations but runs without multipath or clock offset, so the aim of every top-mode PB within four iterations over three taps at 150 ppm on both bands is not shown. At 150 ppm the clock offset's interference within a window alone (``top_mode_channels``) is far above what 4096-QAM needs, and no change to the estimator removes it.
- Channel estimator, tracking: at 80 ppm with the sync unit's slope 4 ppm off the worst payload EVM is -29.1 dB (``make test-chest_events``, ``+mode=slips``), with the slope gain at 2^-14 a sample. The gains (1/2 on timing, 2^-14 on slope) were chosen from the unit tests' runs at 45 dB, and no sweep over SNR and clock offset was run. The QPSK phase error ``psi`` is ``Rh`` of a halving, so it carries a bias of about +1/4 LSB, which each loop update turns into about 0.0004 samples of timing against the double-precision chapter (seen in the model self-test's scenes). Rounding it symmetrically removed that in the model, but the change is not in the design.
- Channel estimator, preamble timing: the drift from the preamble estimate to the FC symbol assumes four averaged SYNCP periods. With two or one the reference is 512 or 768 samples later (0.03 samples at 40 ppm), which is left to the loop and the refinement. Not tested with fewer periods.
- Channel estimator, FC weights: the FC symbol's weights rank the carriers by preamble power (5.5 dB at the mean) and are not a measured SNR, because the averaged preamble block carries no noise estimate.
- Channel estimator, sound output: the per-carrier error stream has no ready, so the tone-map estimator must take one carrier a cycle, as ``nks_tonemap`` does. ``nks_top`` connects the two. After layout ``nks_chest`` alone meets 400 MHz with 227.0 ps of setup slack at the slow corner and 8.7 ps of hold slack at the fast corner (``make pnr TOP=nks_chest``).
- Channel estimator, weights on weak bins: the 1 dB weight bound of the estimator chapter holds only for bins of at least 256 LSBs. A probe with symbols on block exponent 8 (bins near 150 LSBs) gave a weight 1.04 dB below the double-precision SNR. Repeated over 40 seeds with the noise floor in place, 37 passed, two gave weights 1.01 and 1.05 dB below SNRs near 38.5 dB and one a point just outside its bound. The sync unit always delivers exponent 7, so the test keeps its exponents at 6 and 7. At the AGC target of the receive chapter the top mode's payload bins are about 150 to 210 LSBs (by calculation from the FFT chapter), below that bound, and no test has measured the weights there.
- Host interface, integration: a receive frame is in flight from its preamble block (``nks_top_rx_flight``), and ``make test-host_flight`` runs that module with the host unit and holds a commit requested between a preamble and its frame-info token. At the top level ``top_review_commits`` makes map and mask commits between frames, but no top-level run places a commit request inside a frame's preamble-to-FC window on purpose, and the map query and merged records are exercised only by the loopback runs.
- Host interface, timing and layout: ``make pnr TOP=nks_host`` and ``make equiv TOP=nks_host`` were run on the unit with one macro a tone-map slot. The unit now has two (34 macros) and the estimator's registers, and only ``make synth TOP=nks_host`` was repeated, which meets 2,500 ps by 3 ps at the slow corner with the latest path from ``map_query_req.valid`` to ``mask_swap``, a port-to-port path through the commit decision. The counters reach saturation in ``host_regs`` only from a value the testbench forces 16 below the limit.
- Channel estimator, noise floor: a group of eight carriers with one or two used carriers is held at a noise floor of 2,048 units of ``H`` squared, because its one or two FC residuals can be small enough to be set by rounding (a weight 1.01 dB under the double-precision SNR without the floor, ``make test-chest_weights``). This limits the weight of such carriers to about 34.5 dB for a channel of 600 FFT LSBs and 27 dB at 256. With the floor, the weights stayed within 0.77 dB of the double-precision SNR over 150 seeds of the notch run and 30 seeds each of the ``30m``, ``50m``, ``single``, ``exponent``, ``sound`` and ``erased`` runs (the test binary run by hand, no make target).
- Receive synchronizer, failures: a missing boundary, a gain not frozen, no ``M`` or no averaged period without an impulse returns the model to search with the next sample, and the unit a few samples later. The chapter does not fix the cycle of that decision, so the testbench accepts the unit's return up to 16 samples after the model's, never before it, and compares nothing after it in that run. The frame dropped for an unsettled gain is not exercised by any test. A frame lost because every averaged period held an impulse was seen in ``make test-rx_sync_impulse_mains`` seed 147 before the impulse threshold moved to 2^23; with it that seed keeps two of four periods, so no test now exercises the loss, and none sends a frame after it.
- Receive synchronizer, PRS deadline: a PRS was reported 2,888 and 2,918 samples after its slot started (``make test-rx_sync_prs``, slot 3,584) with the FFT granted within 300 cycles. The probe waits for the 512 samples after detection, so a detection later than about 1,100 samples into the slot, or a longer wait for the FFT, reports it after the slot.
- Receive synchronizer, timing estimate: ``F`` was 0 or 1 sample from 32 before the true start in every ``rx_sync_*`` run, on the clean channel, one three-tap channel, under tones and with 30 dB bursts, at 30 and 10 dB SNR (``make test-rx_sync_frames`` and the tests after it). With the three taps the boundary follows the strongest tap, so a channel whose strongest path comes late puts ``F`` that much later. Not measured over a sweep of channels.
- Receive synchronizer, status latency: the last payload sample enters the FFT up to 2,886 cycles after ``frame_end`` (``make test-rx_sync_sco`` at GI 556, whose last window ends 94 samples after the frame's last sample), so the last bin leaves the FFT about 7,000 cycles after the frame's last sample, against 4,250 in the architecture's last-PB budget. Found by the unit test, not measured at the top level.
- Receive synchronizer, longest frame: ``make test-rx_sync_long`` receives 4,095 payload symbols at GI 556 and 150 ppm either way against the model, but in its +150 ppm run ``q`` was 1.9% below the true offset, so the last window lay about 55 samples from the true drift. The estimator's timing loop must take that up, and no test runs the estimator over so long a frame. The target is outside ``make test`` because a run takes 76 million cycles.
- Channel estimator, erased FC symbol: an FC symbol marked erased whose FC still decodes refines the estimate and measures the group noise from the impulse-hit bins, so the frame's coefficients and weights carry the impulse. Found by reasoning, not tested.
- Receive synchronizer, model: ``SyncConfig::probe_samples`` holds for every PRS probe of a run, so the testbench cannot vary the FFT grant delay of probe blocks within a run.
- Channel estimator, unrefined carriers: the coefficients and group noise of carriers that no refinement has written are zero in the model and unreset RAM contents in the unit. The estimator chapter defines the outputs only on carriers refined in the frame's own band and mask, and the ``chest_*`` tests compare with the model exactly there. In every test that is every used carrier, and the testbench fails a beat on a carrier its frame did not refine, so a mask changed between FC and payload is not exercised.
- Channel-access engine, bursts: the TX descriptor has no burst field, so the engine never forms bursts. ``BIFS`` serves only as the interframe space of beacons and TDMA frames.
- Channel-access engine, period boundaries: the first cycle of every beacon period is outside every region, so a priority round or back-off that reaches a boundary ends there and resumes in a later round, even when one CSMA region spans the boundary.
- Channel-access engine, phase steps: an early crossing shortens both the measured line period and the phase error, so one step of the mains phase is corrected over two beacon periods with an overshoot (``cae_line`` gives 794,000 and then 804,000 cycles for a 2,000-cycle step at a 400,000-cycle line period).
- Channel-access engine, region-map frames: a region-map frame that fits no tone-map region with that region's map is never rejected and waits at the head of the queue until the host aborts it.
- Channel-access engine, SACK: a frame that asks for a SACK while the engine waits for the response to its own frame gets none, and the owed SACK is dropped 4,096 cycles after it was due.
- Channel-access engine, commits: each probe of a waiting frame (at the head of the queue and at every beacon period start) raises ``tx_in_flight`` for about 26 cycles and delays a pending commit by that long.
- Channel-access engine, PRS timing: a PRS starts 17 cycles into its priority slot, after the receive-off gap, not at the slot's first sample as the symbol chapter says.
- Channel-access engine, proofs: the proofs replace the sizing divider with free results and the common synchronizer cell with a copy without its concurrent assertion. The divider is checked only in simulation, by its exactness assertion and the token checks of the unit tests.
- Channel-access engine, timing: ``make pnr TOP=nks_cae`` meets 400 MHz after layout for the unit alone, with 51.6 ps of setup slack at the slow corner, the least of the laid-out units, and 9.9 ps of hold slack at the fast corner.
- Channel-access engine, integration: the loopback tests (``make test-top_loopback_clean`` and the others the README lists) send data frames at priorities drawn per frame, with automatic SACKs, through both stations' engines, in one CSMA region over the whole beacon period and with only one station sending. The ``top_access_*`` tests cover contention between the two stations, TDMA, beacon and stay-out regions and a TDMA frame rejected for want of a region. No top-level test sends sound frames or frames refused at admission.
- Channel-access engine, adjacent draws: when the two stations' first back-off draws are one slot apart (``make test-top_access_adjacent``, draws 6 and 7 at priority 2), the later station's carrier sense has not risen by the end of the slot in which the other frame starts, so it sends 14,338 cycles after it and both frames collide. The receive chapter puts a passed probe about 3,200 samples after a signal's start, and the bench adds 256 samples of channel latency, against a slot of 3,584 samples. Draws two or more slots apart defer as the back-off rule says (``make test-top_access_contention``).
- Channel-access engine, RIFS: the automatic SACK rises 35,898 cycles after the frame's last sample reaches the responder's ADC (``make test-top_access_regions``, a TDMA frame of 2 PBs), 118 cycles short of ``RIFS`` and the switch gap, because ``frame_end`` comes about 30 samples before that sample, with the frame start found about 32 samples early. Only that test checks the lower bound, and the others check that the SACK starts within 4,096 cycles of ``RIFS`` and the switch gap.
- Channel-access engine, top-level back-off: no register shows BPC or the deferral counter, so ``top_access_contention`` checks the back-off table only through slot counts on ``afe_tx_en``, and at priority 0, where no PRS marks slot 0, it checks the order of the frames but no count. The bench drives ``mains_zc`` at a fixed period, so ``top_access_mains`` steps from ``LINE_CFG`` to the measured period at the first beacon period rather than within a run. In both of its runs the crossings taken during a frame or its SACK were mid-period crossings, and the early or late one fell between frames, so no phase step has yet come during a frame.
- Channel-access engine, random test: with region tables that change during the run, ``cae_random`` does not check the cause of each rejection against the reference.
- Channel-access engine, beacons: a beacon descriptor that asks for a response is sent and then waits ``RESP_WAIT`` for a SACK that never comes, because only data frames are answered, so its status reports a collision. A sound frame that asks for one is rejected instead. Found by reasoning, not tested.
- Receive synchronizer, PRS outside a listening slot: a station that does not contend takes a PRS for a preamble, raises carrier sense and returns to search by the weak rule of the receive chapter one or two periods after the PRS ends. A PPDU sent right after the priority slots is then received, which was run once over an ideal channel and once at 10 dB (the second runs of ``make test-top_loopback_clean`` and ``make test-top_loopback_awgn``). Both passed with the cross-correlation, one seed each, in a build before the loopback harness checked the units at their block boundaries. No sweep over seeds, SNR or back-off was run.
- Receive synchronizer, gain step after an early detection: at 20 dB SNR the search gain puts the noise at the AGC target, so the first AGC block over a preamble detected 254 samples in reads 8 levels above the target and the gain steps down by 24 after detection. The two aligned samples that follow then read weak and the frame fails by the weak rule, and it is received only by a second detection 3,326 samples into the same preamble, still with four averaged periods (``make run-rx_sync_impulse_boundary.2``, seed 148). How often this happens over seeds and SNR, and how close the second detection comes to losing the frame, was not measured.
- Receive synchronizer, sound payloads: a sound symbol carries the reference phases on the SYNCP carriers, so a search that starts inside a sound frame's payload can detect it. The boundary then fails by the weak rule and carrier sense drops again within a few periods. Seen once, in ``make test-rx_sync_impulse_mains`` seed 147 when that frame was lost. Not measured further.
- Receive synchronizer, preamble estimate with periods left out: a period with an impulse is left out of the preamble average, which moves the centre of the averaged periods by up to 1,536 samples against the four-period centre that the channel estimator's drift to the FC symbol assumes (about 0.06 samples at 40 ppm), as with ``M`` of 2 or 1.
- Receive synchronizer, correlation reference: ``nks_top`` connects the shaper's ``period_wr`` port, ``preamble_ready`` and the host's ``mask_swap`` to the synchronizer, so each station correlates with the period its own shaper built. No synchronizer test writes a reference or swaps the copies: the unit testbench ties the port to idle, and no top-level run was checked for detection after a mask commit.
- Receive synchronizer, timing and layout: the cross-correlation adds a 512-sample window of registers, 128 taps a cycle with an adder tree and a 512-word delay memory. It passes lint, but it has not been through ``make synth``, ``make pnr`` or ``make equiv-routed``. The last layout of ``nks_rx_sync`` (203.3 ps of setup slack at the slow corner, 9.9 ps of hold slack at the fast corner) was of the lag-512 correlator.
- Top-level tones off the carrier grid: with a tone at 21.234567 MHz as strong as the SYNCP, alone or beside the 9.765625 MHz tone, and noise 20 dB below the SYNCP (``make run-top_sync_tones.1`` and the same harness with ``+tone_hz=21234567 +second=0``), the receiving station records the frame's FC with its checksum failed. The unit finds the same frame timing exactly under such tones (``make test-rx_sync_tones``), and the on-grid tone at 27.34375 MHz passes at the top level (``make run-top_sync_tones.2``). The off-grid tone leaks into every FFT bin near it, and the channel estimator weights the FC carriers by preamble power, which the tone raises. Which of the two breaks the FC was not examined. Under the 9.765625 MHz tone 10 dB above the SYNCP (``make test-top_sync_tone_above``, one run of two frames) the receiver recorded frame 0 with its FC failed and gave no record for frame 1, so 0 of 2 frames were received, where the unit alone found both frames with their exact timing in each of two runs (``make test-rx_sync_tone_above``). The top-level runs under a tone as strong as the SYNCP on the grid pass (``make test-top_review_tone_strong``, ``make run-top_sync_tones.2``).
- Receive synchronizer, unit testbench: the testbench's own coding of the receive chapter leaves out the gain-freeze timing of the decision and stops at the first failed frame, so it agrees with the unit only up to there. The exception is a detection outside a PRS slot that finds no boundary, after which it searches again from the sample where the unit's carrier sense fell. In every ``rx_sync_*`` run that passes, the unit agrees with it and with the model.
- Coverage builds of the receive synchronizer: under Verilator itself (``make coverage``) the ``rx_sync_*`` tests fail because the unit testbench writes negative ADC codes into ``adc_data`` without masking them to 12 bits. The simulator masks the port and Verilator does not, so the unit stores the upper bits as set blank bits and its correlator and AGC part from the model (``afe_gain`` 57 against 51 at sample 8,353 of ``rx_sync_frames`` seed 1). With the code masked in a copy of the testbench, that run passes under Verilator. The probe's phase table is now indexed with an exact width and the simulator gives no VLDIFF warning on the unit. Until the testbench masks the code, the points of ``rtl/rx_sync`` count as uncovered in the coverage figures.
- Coverage, top level: the coverage figures of the verification plan leave out the seven tests on ``nks_top`` (``top_reset``, ``top_tx`` and the five loopback tests), because the Verilator builds of the whole block had not finished compiling after 13 minutes on the shared machine. ``make coverage`` includes them. Coverage is not part of CI yet.
- Formal, FIFO proof: ``make formal`` stops at the ``[files]`` check of ``dv/formal/fifo/fifo.sby``, whose list lacks ``nks_ref_phase_pkg.sv`` that ``rtl/common/common.f`` names. Run without the check, all three tasks of that proof end in ERROR because the package cannot be read.
- CI run time: ``.ci/run`` took 26 minutes on the idle eight-core machine before ``make ci`` shared the loopback builds and ran the proofs beside the tests, about 21 to 23 minutes is expected now but was not measured whole, and the 45 runs of the whole block (157 to 715 s each under load, ``doc/verification.rst``) keep lint, test and elaboration above the ten-minute aim.
- Formal, interleavers: ROBO copies are not proved. A MINI-ROBO PB is 2,720 rows, past what the bounded proofs reach, so the copy restarts from the saved generator state and the start rows of ``nks_robo_search`` rest on the units' simulation tests. The row generators are proved on the FC block and the 136-octet tables, not on the 520-octet tables.
- Formal, decoder read rotation: the rotation is written inline in ``nks_turbo_dec``, so the proof applies the same rule in its checker, and the decoder's own rotation is checked only in simulation (``make test-interleave_dec_bind``).

- Timing: every unit meets the 2,500 ps clock after layout on its own, at both corners, with its ports timed against budgets of 0.3 of the period (``make pnr TOP=X``, figures in ``doc/physical.rst``). Hold slack at the fast corner is thin, 2.16 ps in ``nks_turbo_dec`` and 7.3 to 10.3 ps in the others. The whole block has only the synthesis estimate at the slow corner (``make synth TOP=nks_top``: 970,373 cells, 37 ps to spare), so the glue of the top and the paths between units have no layout timing.
- Tone-map estimator, integration: ``nks_top`` instantiates ``nks_tonemap`` with the region of each sound frame taken at its preamble block, and ``nks_host`` maps its registers (``make test-host_tme`` runs the host unit with the estimator and its model). The region capture at the preamble block (``nks_top_sound_region``) is run in that test with the engine's region moving on after every frame start. The channel-access engine sends sound frames (``make test-cae_sound``), but no top-level test sends one through to the estimator yet, so the connections in ``nks_top`` were checked by reading and ``make lint`` only.
- Tone-map estimator, averaging: the mean is taken over the log of the error energy, which reads about 2.5 dB better than the power mean under Gaussian noise, so the thresholds must carry that offset. The register reset values in ``nks_host_pkg`` are the set of ``make study-thresholds``, which was checked against PB error rates in the model chain only (verification plan), not through the block.
- Tone-map estimator, timing: ``make pnr TOP=nks_tonemap`` meets 400 MHz after layout for the unit alone, with 149.3 ps of setup slack at the slow corner and 10.0 ps of hold slack at the fast corner.
- Host interface, preamble period: the host's end of the handshake is tested at unit level (``make test-host_preamble``) and wired to the shaper in ``nks_top``. The synchronizer's swap on ``mask_swap`` is not in this block yet.
- Receive frame in flight, late frame information: a frame whose frame-info token comes after the synchronizer has given up waiting (``INFO_LIMIT``) and announces payload stays in flight until the demapper's frame end, which does not come (demapper line above), so every later commit stays pending until reset. Found by reading ``nks_rx_sync_ctrl``, not tested.
- Last-PB status latency: the 28,000-cycle target for the last PB of a top-mode frame is met by the two noiseless runs of ``make test-top_review_top_mode`` (11,049 cycles on the 30 MHz band, 11,589 on the 50 MHz band), but not measured with multipath, clock offset or a full backlog, and the synchronizer line above puts the last FFT bin later than the architecture budget assumed.
- Top-level review cases, response window: the SACKs that the senders missed in ``top_review_frames``, ``top_review_sco``, ``top_review_underrun`` and the map run of ``top_review_commits`` were lost by the receive synchronizer (a search longer than half its index range could not detect), and these runs now pass with ``RESP_WAIT`` at its reset value of 100,000 cycles. That value still leaves little margin over ``RIFS`` (36,000), the SACK's own air time (40,880 cycles at an FC guard interval of 756) and the sender's FC decoding. The margin was not measured.
- Top-level review cases, what the failing runs show: every PB is exact under +40, +150 and -150 ppm. The late frame of ``top_review_underrun`` matches the model with PN from the first carrier of the first missing PB, reports underrun and takes its late bodies. ``irq`` shows each commit 11 to 13 cycles after the sender's ``afe_tx_en`` falls and about 7,430 cycles after the last sample reaches the receiver, and the queued frames of the map commit and of the mask commit on the 30 MHz band leave the DAC exact on the new settings. The run with the mask and the 50 MHz band stopped on the host's ``a_groups_exist`` assertion until the host defined its answer to reads past the last carrier group (line below), and all three runs of ``top_review_commits`` now pass.
- Top-level review cases, top mode: on the 30 MHz band (``make run-top_review_top_mode.3``, GI 556, 1,155 carriers, noiseless channel) all 32 PBs pass after 2 to 4 iterations, the last PB status coming 11,049 cycles after the PPDU's last sample reached the ADC, and the receive units match the models on every block and symbol. On the 50 MHz band (``.1``, 1,974 carriers) 30 of the 32 pass and PBs 20 and 25 fail at the backlog cap of 4 iterations, the passing ones taking 2 to 4, with the estimator matching its model on all 8 symbols. Run ``.2`` (50 MHz band with impulses) was not repeated on this tree. The host chapter defines the answer to the estimator's read of carrier group 256 on the 50 MHz band, which ``nks_host_maps`` checks.
- Mutants of the receive synchronizer: rows 11, 23, 24 and 25 of ``dv/mutants.tsv`` left the table with their lines, when the lag-512 correlator and its boundary search were replaced by the cross-correlation. No row has yet been drawn in ``nks_rx_sync_xcorr`` or the new boundary test, so ``make mutants`` no longer exercises the synchronizer's detection path. Rows 1 and 20 stay waived and proved equivalent as the table says.
- Mutants of the channel estimator: row 35 of ``dv/mutants.tsv`` is waived, which with row 1 uses both waivers. It resets a preamble-end flag high, and by reasoning the extra pulse only swaps the two halves of the preamble store and its summaries, over two cycles before the first SYNCP bin can be written, but no proof was made, because it needs the stores of the product and the mutated copy related with their halves swapped. Row 34 is proved by ``make formal-chest`` (formal chapter) and row 32 by ``make mutants-equiv``.
- Elaboration warning: synthesis warns that reads of ``nks_ram_1r1w`` arrays whose depth is not a power of two (1,040 entries in the transmit bit path) could pass the end of the array. The wrapper asserts every address in range, so the warning does not fail ``make elab``, but an equivalence check treats the reference's unknown value there as a don't-care.
