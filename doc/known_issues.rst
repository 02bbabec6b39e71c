Known issues
============

Each line names a failing test, a missed target or a feature not yet built,
with its reason. The failing runs of the tests named here are listed in
``dv/known_failing.txt`` as ``NAME.K``, which ``make test`` reports without
failing.

Transmit bit path
-----------------

- ROBO copier: the copies of a coded bit are kept at least U/(3C) used carriers apart (``make test-selftest_tx_robo``), not the ideal U/C, because the start search of the coding chapter tries only 64 rotation steps.
- Coded store: the eight 1R1W banks of 2,080 bits are each under the macro threshold, so the store is built from about 16,600 flip-flops.

Mapper and shaper
-----------------

- Late symbol: the cut PPDU is tested at unit level only (``make test-shaper_late``), and no test reads TX status bit 20, because no top-level test stalls the FFT.
- A late cut of a SACK is kept off the TX status records by the engine's ``tx_sack`` (top chapter). ``cae_sack`` checks that signal, but no test cuts a SACK.

Receive synchronizer
--------------------

- ``top_sync_tone_above``: under the 9.765625 MHz tone 10 dB above the SYNCP a frame fails by the weak rule when the tone's phase at the PPDU's first sample lies from 0.28 to 0.66 of a cycle, because the tone adds the same share to ``X`` at every aligned sample and the crossfade and SYNCM periods then read weak in a row (receive chapter, Correlator). Over two runs B received the 2 of 4 frames outside that range and A neither SACK, with both synchronizers equal to their models on every block, and the model finds 38 of 64 frames over 32 tone phases (``make sync-agc-figures``).
- Clock-offset estimate under tones: the estimate is off by up to 16,400 (980 ppm) under an off-grid tone as strong as the SYNCP and is then read as 0, so at 150 ppm ``make test-rx_sync_tone_sco`` fails with ``q`` 0 against 2,517, and errors under the 200 ppm limit (up to 3,886 at -10 dB, and 15% of the offset under an on-grid tone at 0 dB) reach the windows (``make sync-sco-study``, receive chapter). No rule of the chapter's form held 10 ppm in the study. Per-carrier phase turns held it without noise, but need a transform of every averaged period that the unit does not have, and no rule holds 10 ppm at 10 dB SNR.
- Preambles under a tone and a clock offset: ``make sync-sco-study`` found no frame, or ``F`` more than 16 samples off, in 97 of 7,740 preambles of the synchronizer model, 94 of them at a clock offset. Under an on-grid tone as strong as the SYNCP at 150 ppm either way 31 of 288 were lost, and in ten such losses from a rerun with other seeds the detection was followed by a 3 dB gain step and no frame. The cause was not found, and no unit or top-level test but ``rx_sync_tone_sco`` combines a tone with a clock offset.
- Correlation reference: ``make test-rx_sync_xcorr`` and ``make test-rx_sync_reference`` write and swap the reference only in the idle time before the first PPDU. At the top level the ``top_review_mask_*`` tests commit masks while idle and swap the model's reference when the host reads the commit done, some samples after the unit. Only ``top_errors_mask_swap`` swaps B's model at the unit's own sample, with commits in a preamble, an FC and a payload, and only on one mask.
- ``rx_sync_lost_fc``: with a burst after the frozen gain in every averaged period the first frame is lost for impulses, but the search that restarts within that frame's FC symbol establishes a frame there (detected at sample 13,041, ``M`` = 1), in the model and in the unit alike, so the next PPDU is not the only frame received. It was seen at this one seed and was not studied further.
- PRS probe and mask swap: ``rx_sync_prs_mask`` swaps the mask only before the priority slots and ``top_access_prs_mask`` commits it only at setup, so the rule that the probe takes the kept set active after the write of ``y[nd+512]`` is not tested with a swap near that sample, where the unit relies on the correlator's latency of 10 cycles (asserted).
- PRS probe on a tone: a tone off the SYNCP grid passes the probe alone in about 71% of probe blocks under the reset mask and 58% at 36 usable carriers (``make sync-prs-figures``), because its leakage into the SYNCP bins has a linear phase that the second difference removes. Only detection, which a tone cannot make strong, keeps a tone from the probe, and a tone plus an impulse that make a detection in a listening slot were not tried.
- Impulse threshold: a burst is marked only at 13.8 dB above the AGC target over 16 samples (receive chapter), so weaker bursts, such as most of those of ``top_channel_impulses``, reach the decoder unerased, because a lower threshold erased clean symbols on the 50 MHz band.
- Impulses over a masked preamble: the impulse threshold stays fixed while the preamble sits ``D`` levels lower, so at ``D`` = 6 (9 dB) an impulse up to about 9 dB above what a reset-mask preamble would flag enters the detection sums, the boundary test and the average (design review DR-27). Not run.
- Impulse false marks: ``make sync-impulse-clean`` erased none of 20,000 clean top-mode windows, with the highest 16-sample power 2.7 dB below the threshold, but a rate below one in 20,000 windows was not measured, and only the top mode, the ideal channel and three taps were run.
- Impulse-clean frames under the edge masks: ``make sync-impulse-clean`` exits with an error, because under the block of 18 SYNCP carriers at the high end of the band 7 of its 100 top-mode frames over the ideal channel are not found (4 on the 30 MHz band, 3 on the 50 MHz band), while none of the 8,620 windows of the frames found under the four masks is erased. The cause was not traced.
- PRS deadline: a detection later than about 1,100 samples into the slot, or an FFT grant later than 300 cycles, reports the PRS after its slot (``make test-rx_sync_prs``, receive chapter).
- Timing estimate: the peak search takes the strongest path, so a channel whose strongest path comes late moves ``F`` as late (``make test-rx_sync_frames``). By the design review's case (DR-25), an earlier path 3 dB weaker and 200 samples ahead at GI 556 leaves about 15 dB of interference in the top mode's window. Not run, and not measured over a sweep of channels.
- Narrow masks and clock offset: under an accepted mask that keeps only SYNCP carriers 136 to 153, the main lobe of ``X`` crosses zero 0.9 samples from its peak, so by the review's calculation (DR-26) the integer ``np`` can drift onto a negative sample within seven periods at 150 ppm and the boundary comes a period early. ``rx_sync_level`` runs 2 and 4 use that mask without an offset and pass; it was not run with one.
- Status latency: the last bin of a frame at GI 556 leaves the FFT about 7,000 cycles after its last sample, against 4,250 in the architecture's last-PB budget (``make test-rx_sync_sco``, receive chapter). Not measured at the top level.
- Longest frame: in the +150 ppm run of ``make test-rx_sync_long`` the clock-offset estimate is 1.9% low, which the estimator's timing loop must take up, and no test runs the estimator over a frame that long. Both runs pass on the interpolator's RTL at commit ``e60ddd1``, every one of the 4,097 blocks equal to the model's (76.3 million cycles, 2,845 and 2,890 s on the loaded machine), and the target stays outside ``make test`` for that length. The estimate is not refined from the estimator's tracked slope, because with the true offset forced into the model chain's synchronizer the 150 ppm cases did not change.
- Window interpolation, top mode on the 50 MHz band at 150 ppm: missed after the second attempt. The 8-tap complex interpolator turns the mirrors of the carriers next to half the sample rate the wrong way, and their leak leaves carriers 1,536 to 1,983 at -30 dB against -40 dB without an offset, so 28 of 32 PBs pass at either offset in the model chain with a channel exact up to carrier 2,047 (``make model-top-mode-sco``, receive chapter). An exact real interpolator at the same positions passes 32 of 32 within 5 iterations at a reach of 128 samples and within 3 at 1,000, so meeting the target takes a real interpolator of hundreds of taps, which was not built. Fits that also hold the mirrors, with 8 to 24 taps, gained a few dB at most above carrier 1,535.
- Channel model: at a clock offset the loopback tests' resampler (reach 128) is within -79 dB of exact up to carrier 1,983 but only -48 dB at carrier 2,015 and worse above, so carriers 2,016 to 2,047 of the 50 MHz band see the test channel's error as well. A reach that is exact up to 2,047 (6,144) needs a channel latency above 6,146 samples, which by reasoning pushes the sender's wait for the SACK past ``RESP_WAIT``, so it is used in the model chain only.
- Window interpolation: the interpolator's shift ``h`` takes the estimator's drift to ``W + 2048``, but the slip ``r`` is left in, so the windows' delay is off the estimator's by ``q r 2^-24`` samples, 0.43 at the end of the longest frame at 150 ppm, which the estimator's loop must follow. Found by reasoning, not measured.
- Interpolator area: ``make synth TOP=nks_rx_sync`` meets 2,500 ps with the interpolator (receive chapter), but the interpolator's own share of the 55,143 cells was not separated.
- De-taper: below GI 744 the window's ramp samples are divided by the window value, which is exact only over a flat channel with exact frame timing. Over multipath or with a timing error a ramp sample is off by up to 0.2% per sample of delay (receive chapter), and ``make model-top-mode-detaper`` measures only the noiseless channel and +150 ppm, not a sweep of channels. ``make synth TOP=nks_rx_sync`` with the stage meets 2,500 ps with 41 ps to spare before layout, and the layout with it meets 2,500 ps (physical design chapter).
- Periods left out for impulses, or ``M`` of 2 or 1, move the centre of the preamble average by up to 1,536 samples from what the estimator's drift to the FC symbol assumes (about 0.06 samples at 40 ppm). The estimator is run with ``M`` of 2 and 1 at 40 ppm (``make test-chest_periods``), but periods left out for impulses are not tested.
- A PRS outside a listening slot and a sound symbol's SYNCP carriers can each start a detection that then fails by the weak rule. The first was run once each in ``make test-top_loopback_clean`` and ``make test-top_loopback_awgn``, the second seen once in ``make test-rx_sync_impulse_mains``.
- Model: ``SyncConfig::probe_samples`` holds for every PRS probe of a run, so the testbench grants every probe block after the same delay within a run.
- Active-copy writes: a write to the active reference copy in the four cycles in which a sample's taps are read reaches only the taps read after it, where the model writes between samples. Only the reset build writes the active copy, before detection is allowed and with the signs the copy already holds after reset. Found by reasoning, not tested.
- ``rx_sync_level_ramp``: under four runs of six kept SYNCP carriers every 36 (``D`` = 4) the first frame is detected one sample before the preamble's first aligned sample, on the ramp, and a sidelobe of the next aligned sample at lag -42 (0.65 of the peak's ``X``) reads larger than every sample of the search's last ``PEAK_LEAD``, so the search does not run on to the peak and ``F`` is 42 samples early against the 24 allowed, with the unit equal to the model on every block (receive chapter, Sidelobes of a masked reference).
- Accepted masks with regular sidelobes: over the accepted masks of ``make sync-mask-edges`` 24 of 848 frames were not found without noise, 3 of 848 at 10 dB below the masked SYNCP and 54 of 848 at noise 5 dB below the reset mask's SYNCP, and 51 of 2,544 were established more than 24 samples off. The 24 mask and band pairs that lost a frame without noise or at the masked SNR, 15 of them under runs of kept carriers at a regular pitch, span ``K`` = 18 to 74, so no ``SYNCP_MIN`` removes them, and the target exits with an error (receive chapter, Masks at the commit limits).
- Masked preamble sensitivity: a mask that keeps ``K`` SYNCP carriers loses ``10 log(144 / K)`` dB of detection against noise of a fixed density, and at ``K`` = 18 the model found 45 of 64 frames with noise 5 dB below the reset mask's SYNCP (``make sync-mask-edges``). The commit limit ``SYNCP_MIN`` (18) does not bound this loss.
- Area: the cross-correlation's sample ring is 6,156 flip-flops (1,795 um²), a quarter of the 7,013 um² that ``nks_rx_sync`` has outside its memories (``make synth TOP=nks_rx_sync``), because the platform's register files read too few bits a cycle for 128 taps.

Channel estimator
-----------------

- Estimate quality: the estimator's own error in the unit tests is -38.1 to -41.4 dB at 45 dB and -29.4 dB at 80 ppm (``make test-chest_bands``, ``test-chest_events``, ``test-chest_rate``, ``test-chest_weights``), only 1.3 to 4.6 dB below the noise at which the top mode reaches a PB error rate of 10^-2, mostly the FC symbol's noise and the drift left by the slope error.
- Erased FC symbol: an erased FC symbol whose FC passes writes neither store, so the frame's payload is equalized with the previous frame's channel and noise (``make test-chest_events``, estimator chapter). By reasoning such an FC fails its check, because the demapper gives the symbol zero LLRs.
- Tracking gains (1/2 on timing, 2^-14 on slope) were chosen from the runs of ``make test-chest_events`` at 45 dB, with no sweep over SNR and clock offset, and the QPSK phase error ``psi`` carries a bias of about +1/4 LSB.
- Noise floor: a group of eight carriers with one or two used carriers is held at a floor of 2,048 units of ``H`` squared, which limits their weights (``make test-chest_weights``, estimator chapter), because one or two FC residuals can be set by rounding.
- FC weights rank carriers by preamble power, limited to 6 dB above the mean, and are not a measured SNR, because the averaged preamble carries no noise estimate. A tone on a SYNCP carrier still gives the carriers it spoils the limit's weight, and no unit test puts a tone in the preamble, so the limit is exercised only by the top-level tone tests and the model chain.
- Masked preamble: runs of up to 25 masked SYNCP carriers are tested at unit level only (``make test-chest_bands``), and with every SYNCP carrier masked the FC pass gives points and weights of 0.
- Unrefined carriers: outputs are defined only on carriers refined in the frame's own band and mask, so a mask changed between FC and payload is not exercised.
- ``chest_periods``: with one averaged SYNCP period the sync unit gives no clock-offset estimate, and at 40 ppm the first payload symbol has an EVM of -10.2 dB against the -25 dB limit (``make test-chest_periods``, run 2), because the decision-directed loop cannot take up the whole offset from a zero slope under high-order loading. With two periods the worst symbol reaches -25.9 dB and passes.

Demapper
--------

- Frame information: payload without frame information is dropped and counted at the frame end (``make test-demapper_orphan``), but only the latest ended frame is kept, and no top-level test loses an FC, so ``ORPHAN_COUNT`` is read at the top level only as 0 (``top_errors_refused``).
- A frame whose frame-info token comes after ``INFO_LIMIT`` now closes at the synchronizer's ``frame_drop`` (``make test-host_flight``, ``make test-rx_sync_late``), but ``nks_top_rx_flight`` keeps only the latest dropped frame ID, and no top-level test sends a token that late, so what the demapper does with its announced payload is not tested.

Turbo decoder
-------------

- Layout (``make pnr TOP=nks_turbo_dec``) closes hold only with a 20 ps repair margin, leaving 15.75 ps at the fast corner, because the flow repairs no hold after detailed routing and an earlier run with 10 ps missed by 0.07 ps.

Host interface
--------------

- A map commit inside a frame's preamble-to-FC window is run at the top level at one moment only, 2,000 samples after the preamble at the receiver's ADC (``make test-top_errors_commit_in_flight``). Mask commits at the receiver are run in a preamble before detection, in the FC symbol and in the payload (``make test-top_errors_mask_swap``), and ``make test`` runs only the preamble run of each.
- The counters reach saturation in ``host_regs`` only from a value the testbench forces 16 below the limit.
- ``mask_swap`` still depends without a register on ``tx_in_flight``, ``rx_in_flight``, ``period_built`` and ``shaper_idle`` (one gate level), because the swap must come in the cycle in which the commit sees them low, and a registered swap would need the engine and the receive side to announce sizing and detection one cycle ahead.
- ``syncp_level`` holds the staged mask's offset from the end of the commit's walk (``W+4101``), not from ``period_build`` (``W+1``), because the walk counts the carriers. The synchronizer loads it only at ``mask_swap``, which waits for the period build to end at ``W+4615``.
- Mask commits of two stations are not lined up. A commit pending at a receiver when a frame that asks for a SACK ends takes effect in the ``RIFS`` gap, so the SACK goes out under the new mask and the sender counts a collision (design review DR-23). No test makes it, and the interface chapter asks the host to commit while the medium is quiet.

Tone-map estimator
------------------

- Loading with fewer symbols an average than the thresholds' eight misses 10^-2 in the model loop: region 1 lost 12 of 512 PBs (2.3%) at four symbols and 45 of 512 (8.8%) at two (``make model-tonemap-loading``, one seed), because so few sound symbols often miss the bursts that a data frame meets.
- At eight symbols the model loop meets 10^-2 over its three seeds (10 of 1,536 PBs in region 1, 0.65%), but its first seed alone lost 6 of 512 (1.2%), so the margin over the target is small.
- ``top_tonemap_loading``: runs 1 and 3 lose 3 of 8 PBs of region 1's data frame, whose payload lies under the bursts, and run 2 loses 1 of 8 (also on the RTL of commit ``c6668eb``). B's estimate equals the model and region 1 loads 8,423 to 8,978 coded bits a symbol against 11,040 to 11,079 in region 0, but the power mean of four sound symbols, only some of them hit, lies below the burst noise that every payload symbol meets. This is the second attempt at the target, so the miss stays listed with these figures.
- The ``top_tonemap_loading`` runs average four symbols, not the thresholds' eight, to stay near 450 s a run (eight would take about 900,000 cycles).
- The estimator has no statistic of the symbols that bursts hit. A data frame that lies wholly under the bursts needs its load set by those symbols, which the power mean of a region's average gives only when most of the sound symbols are hit.
- The PB error rate at the top level rests on one data frame of eight PBs a region a run, not on the 100 or more PBs a region that a rate of 10^-2 needs, because the two-station bench runs at about 1,100 to 1,700 cycles a second on the shared machine. The rate is measured by ``make model-tonemap-loading`` only.
- The reset thresholds were swept on the log mean. On Gaussian noise the power mean reads 1.3 dB (two symbols) to 2.2 dB (eight) noisier, so the quiet regions keep that much margin beyond the sweep's, and the thresholds were not swept again on the power mean.
- The power sums take the store from 32 to 64 register files (``make synth TOP=nks_tonemap``, 18,936 against 9,914 um² before them), and 28 of the 128 bits a word are unused.
- A sender that changes its band is tested at unit level only (``tonemap_race``), not at the top level.
- Layout of ``nks_tonemap``: the layout figures of the physical design chapter and the README come from the store before it was split into eight banks with their own read addresses. ``make synth TOP=nks_tonemap`` meets 2,500 ps with the banks (23 ps to spare, 9,807 cells), but the unit was not laid out again.

Channel-access engine
---------------------

- The automatic SACK counts ``RIFS`` from 128 cycles after ``frame_end``, the receiver's lead in a clean channel. In ``top_access_regions`` it rises 36,026 cycles after the last sample, 10 cycles above ``RIFS`` and the switch gap, and only that test checks the lower bound.
- A frame whose preamble reaches a station in one of its listening slots is taken for a PRS, so that station receives nothing of it and holds off for ``EIFS`` only (``top_errors_lost_round``). A frame longer than ``EIFS`` can then meet the station's transmission.
- Bursts are not built, because the TX descriptor has no burst field.
- The first cycle of each beacon period is outside every region, so a priority round or back-off that reaches it ends there.
- An early mains crossing is corrected over two beacon periods with an overshoot (``cae_line``).
- The line timer never measures a mains period more than 1.25 times the period in force, because every such interval ends in a loss and the crossing after a loss measures nothing, so it free-runs at the old period. This follows from the access chapter's rule and was not run.
- Each probe of a waiting frame raises ``tx_in_flight`` for 26 cycles, and the first sizing of a region-map frame in a beacon period for 223 cycles, and delays a pending commit by that long.
- The PRS starts 17 cycles into its slot, after the receive-off gap (access chapter).
- The ``RESP_WAIT`` reset value of 100,000 cycles leaves little margin over ``RIFS``, the SACK's air time and the FC decoding: an answered frame's TX status is taken 87,037 to 87,058 cycles after its last sample in ``top_access_regions`` and ``top_access_contention``, with 256 samples of channel latency each way and no multipath. A ``ROBO_GI`` above 3,900 samples needs a longer ``RESP_WAIT`` (access chapter).
- ``cae_random`` does not check the cause of each rejection when the region tables change during the run.
- The queue head repeats the sequencer's start cycle counts (sizing, entry into the switch gap, the gap and the first back-off cycle) in its start need and in the gates that let the sequencer try a frame (access chapter). Only the simulations of ``cae_start_need`` and ``cae_try_room`` tie the two, so a change to the start path needs the same change in ``nks_cae_head``.
- Under the proofs the queue head judges a frame by its checked air time alone, because the proofs allow any sizing time, so the start need is checked in simulation only (``make test-cae_start_need``).
- A try can still fail after it has begun, when a commit changes the frame's map between its probe and its final sizing, or when the bit path, the mapper or the shaper is not ready as the switch gap ends. Such a try costs an interframe space of idle medium, so the frame can miss its room, and a miss in a second beacon period rejects it (access chapter, "Missing a room"). ``cae_try_disturb`` runs the commit, with a slower and a faster map, but no test holds off the bit path, the mapper or the shaper at the end of the switch gap.
- A frame that misses its room in two beacon periods is rejected also when the two holds had unrelated one-off causes, because the engine counts periods with a miss and keeps no record of the cause (access chapter, "Missing a room").
- A frame rejected for missing its room has the same TX status, rejected, as one that no region can hold, so the host cannot tell a frame that the next period might carry from one that never fits. The status result has no free code, and a new field would change the host's record (access chapter, "Missing a room").
- The channel-access testbench reckons missed rooms from its own view of the medium, without the engine's idle state or back-off, so on random traffic it accepts a rejection after two periods of passed rooms but never flags a start after them. Only the exact outcomes that ``cae_try_miss`` and ``cae_try_disturb`` compute check those cases.
- A back-off that ends with its CSMA region in the cycle before an adjacent CSMA region begins misses no room when that region gives the frame room at once or when the back-off counted down (design review DR-35). This follows from the access chapter's rule and was not run.
- A draw in the last cycle of a back-off that ends with its region is not counted as progress, and a draw step whose value the window refuses is counted as one. Both need a back-off that begins at its region's end, which the room to open a round excludes in the whole engine. Found in the proof build and by reasoning, not simulated.
- The proofs' shadow of the missed-room record reuses the sequencer's definitions of room, progress and the draw step, so ``make formal-cae`` checks the record-keeping (clears, counts per period, the spent back-off), not those definitions, which the simulations check.
- A room that passes while the engine is away from its idle state across a beacon period start (a lost round that runs on into the next period) is taken as a miss of the next period, so with a miss already in the earlier period it rejects the frame there. Found by reasoning, not tested.
- A SACK owed while the block's own frame is on air waits for that frame to end and is dropped if it can then no longer start within 4,096 cycles of its time (access chapter), because the block cannot send while it transmits.
- No test closes a response window during the block's own SACK, or writes a held TX record in the cycle in which a SACK is prepared, so those two paths of the owed SACK are read in the RTL only.
- The walk of a region-map frame's first sizing reads the tone-map table of the current line cycle for both line cycles, so a host rewrite of the tables during the walk gives it mixed tables, and in a second line cycle whose tone-map table was rewritten the frame is tried with the air times that the walk found for the old entries.
- ``fft_guard`` guards contention sizings only. Beacon, TDMA, SACK and sound starts rely on an interframe space of at least about 850 cycles after a received frame for its last windows to drain (top chapter), which is derived and not run, and a SACK that met a held FFT would go out with PN fill and no report, because a SACK has no TX status.
- The proofs replace the sizing divider with free results, so the divider is checked in simulation only.

Top level
---------

- ``top_mode_channels``: runs 1 (50 MHz band, three taps, no offset) and 2 (30 MHz band, GI 756, +150 ppm) pass 32 of 32 PBs. On the 50 MHz band run 3 (GI 4712, -150 ppm) passes 15 of 32, as it did through the earlier channel model, because of the window interpolator's leak above carrier 1,500 (receive chapter, ``make model-top-mode-sco``).
- ``top_mode_channels_all``: on the 30 MHz band runs 1 to 3 (GI 556) pass 32 of 32 PBs with the de-taper, and runs 4 to 9 (GI 756 and 4,712, three taps and +150 and -150 ppm) passed 32 of 32 each on the RTL of commit ``e60ddd1`` (``make test-top_mode_channels_all``, 221 to 421 s a run). On the 50 MHz band run 10 has the settings of run 1 of ``top_mode_channels`` and was not run on its own, and runs 11 and 12 (GI 556, +150 and -150 ppm) pass 23 and 22 of 32 PBs (one PB of each after 8 and 11 iterations), for the reason of ``top_mode_channels``. At commit ``5463b63`` runs 13 and 16 (three taps at GI 756 and 4,712) passed 32 of 32 and runs 14, 15, 17 and 18 (+150 and -150 ppm at GI 756, then at 4,712) 19, 23, 20 and 21 of 32, with every receive unit equal to its model. In all six B sent no SACK, because they were made before the review harness wrote both stations' regions ahead of their setup.
- The loopback, error and sync harnesses set the two stations up one after the other, and the first mains crossing is taken about 7,100 cycles after reset. A longer setup of station A, such as a mask commit, would leave B's first beacon period without regions, as the review harness did before it wrote both stations' regions first.
- ``top_modes_full`` (1,512 runs) was not run whole on the RTL, only its 48 runs in ``make test-top_modes_sample`` (every level of every setting but the single loaded carrier) and three single-carrier runs. Of the 48, only run 40 was made again on the final synchronizer, and it passes. Of the 14 pairs of the map with one loaded carrier, ``top_modes_single`` runs 1 to 3 pass 11 on the RTL and ``make test`` none. Runs 4 (rate 1/2) and 5 (GI 4,712), about 3,500,000 cycles each, were not completed for time, and no run has a 520-octet PB on that map, whose frames take 7,300,000 cycles on air or more.
- The mode runs of ``make test`` send in a TDMA region. CSMA access with priority slots, back-off and a SACK is checked on mode frames only by the two runs of ``make test-top_modes_csma`` (10 frames, both runs pass), which take 12 to 15 minutes each and so stay out of ``make test``.
- ``selftest_modes`` feeds the receive models from an ideal receiver, so it does not cover the synchronizer and channel-estimator models.
- The impairment and impulse tests run one or two seeds each, and ``make test`` runs one of the two ``top_channel_impulses`` runs and one of the two ``top_errors_impulse_records`` runs. Failed and dropped PB records under bursts are checked against the models in ``make test-top_errors_impulse_records`` (2 failed and 4 dropped of 8 PBs with the host stalled, 2 failed of 12 with it reading), but only on erased symbols of QPSK frames at rate 1/2.
- Short PB records come at the top level only from a receiver whose map gives fewer coded bits than the sender's (``make test-top_errors_commit_in_flight``, 5 short of 8 PBs), not from a frame that ends early at the receiver. The record check accepts a block that the decoder ended early from ``min(4, limit)`` iterations on without checking that the backlog cap or the deadline could apply.
- The last-PB status target is met only over the noiseless channel (``make test-top_review_top_mode``, ``make test-top_sustained``), not with multipath or clock offset.
- Sustained decoding at the top level is measured with early stop off over the noiseless channel (``make test-top_sustained``), not at an SNR near threshold, so the PBs' verdicts there say nothing about decoding near threshold.
- ``top_sustained`` tells the backlog cap's cuts from the deadline's by time alone, taking the last sample at the ADC as the earliest frame end, because the bench has no probe on the decoder's cut cause.

Physical design
---------------

- Gate-level runs (``make gls``) have no annotated delays, and cover the reset test and ``top_tx`` on the netlist of ``nks_top`` and the receive chain on the netlists of the demapper, decoder and back end, not the routed netlists, the synchronizer, the estimator or a loopback, because the loopback bench reads nets inside ``nks_top`` that the flat netlist does not keep.
- ``nks_common_sample`` is proved equivalent in two parts split at its reset synchronizer (``make equiv-routed``), because the whole check stops on a control hazard, so a glitch on the synchronizer's output is checked only as far as the checker's guard against pulses on clears reaches within each part.
- Port paths are checked against one virtual clock latency at both corners.
- Layout of ``nks_host``: ``make pnr TOP=nks_host`` ran on the RTL of commit ``b90a7a4``, before the host's pending refused commit, which is not laid out in the unit's own layout (the whole block's layout on commit ``0639dc5`` holds it).
- Equivalence of the whole block: missed after the second attempt. ``make equiv-routed TOP=nks_top`` proves the reset synchronizer's part but gives no verdict on the rest in its 2,400 s budget (no relation found between the registers) on the layouts of commits ``b90a7a4``, ``0639dc5`` and ``51c76fe`` (on that of ``cece517`` the rest was stopped after 720 s with no verdict), because the synthesis stages that guide the check lack the synchronizer as a box, so the routed netlist of ``nks_top`` is not proved and only the units' own routed netlists are.
- Reset-gated ready ports: ``s_axis_txpb_tready`` and the other ready outputs of ``nks_host`` are ANDed with the synchronized reset, so their port paths run through the buffer tree of the reset net, and their margin moves with the layout. The layout of commit ``cece517`` meets the closest, ``s_axil_arready``, with 561.2 ps at the slow corner and ``s_axis_txpb_tready`` with 654.7 ps, but one of commit ``4273583``, which differed only in the channel-access engine, missed ``s_axis_txpb_tready`` by 12.75 ps (``make pnr TOP=nks_top``).
- Layout of ``nks_cae`` on the RTL of commit ``cece517`` meets hold at the fast corner by 9.5 ps, below the 10 ps that its hold repair aims at, because the routed wires took the rest (``make pnr TOP=nks_cae``).
- Timing at the fast corner skips the non-unate input-to-output arc of the XOR2 and XNOR2 cells of the fast library, which has no such timing group. Whether a path is hidden by it was not checked.
- Synthesis of ``nks_top`` does not repeat on the same RTL. Four runs of ``make synth TOP=nks_top`` and its callers on the RTL of commit ``f58d335`` gave three netlists (489,979 to 490,634 cells, +37 to +76 ps), so ``make gls`` simulates a synthesis of its own and not the netlist that was laid out, and each ``make pnr`` lays out a new netlist.
- Layout of ``nks_top`` does not repeat either. Of two layouts with the same settings on the RTL of commit ``f58d335``, the first left 598 router violations and unrouted nets over the tone-map store's register files, which the macro placer had packed at the die's left edge (global-route overflow 6,294, most of it on M6), and the second met every target with those macros in the middle of the die. A wider macro halo for ``nks_top`` was not tried.
- The register-file macros route clean only with the M5 blockage that ``syn/regfile_pin_access.tcl`` adds over their pin edges.
- Synthesis warns that reads of ``nks_ram_1r1w`` arrays whose depth is not a power of two can pass the array end. The wrapper asserts every address in range, but an equivalence check treats that read as a don't-care.

Accuracy, formal and mutants
----------------------------

- ROBO copies and the 520-octet row tables are not proved, because a MINI-ROBO PB of 2,720 rows is past what the bounded proofs reach.
- The decoder's read rotation is written inline, so it is checked in simulation only (``make test-interleave_dec_bind``).
- ``nks_common_sample`` asserts its output handshakes, queue levels, memory addresses and ROM values, but no testbench instantiates it, so only lint and elaboration read those assertions.
- Row 35 of ``dv/mutants.tsv`` is waived without proof, because the proof would need the product's and the mutant's preamble stores related with their halves swapped.
- Row 1 of ``dv/mutants.tsv`` is waived without proof, because whether the capture or the feeder uses the average memory in the first cycle after reset is decided outside ``nks_rx_sync_average``, so a proof needs the whole synchronizer.
- ``make mutants`` took 3,161 s and 3,470 s in two runs (verification chapter), over the half-hour aim for the whole of CI, because the five survivors on the top level's own modules run whole-block tests (``top_access_regions``, ``top_tonemap`` and ``top_errors_commit_in_flight``) that cannot kill a row proved equivalent.
- Row 89 of ``dv/mutants.tsv`` (the back-off's progress condition dropped from the missed-room record) survives ``cae_try_miss``, its listed test, because the fault only spares frames a miss and no simulation runs a back-off that runs out of room without drawing or counting down. ``cae_proof`` leaves it undecided (no counterexample to its 24 steps), which ``make mutants`` counts as a build error, and a proof to depth 34 on the mutant finds it at step 31.
- ``make formal-cae`` took 12 min 43 s with two solver slots on a loaded machine (prove 1 min 30 s, cover 12 min 42 s), against about 7 minutes before the missed-room properties, because the cover point of a CSMA start at step 40 sets its time.
- Rows 82, 84 and 85 of ``dv/mutants.tsv`` are proved at the sound-region module's outputs only while its valid is set or after the first preamble block. That the estimator reads the region only with its valid, and that no sound symbol comes before its preamble block, was found by reading the RTL, not proved.
- Coverage: 17 of the 81 whole-block cover points are not hit by the CI set's runs in ``make coverage``: GI 557 to 743, 744 to 755 and 4,097 to 4,711 on both bands, 9 to 16 iterations, a failed FC, orphan payload, the late cut, region-map data and sound frames, BPC 2 and 3, the EIFS hold-off after a failed FC, and a reset of A while it receives and of B while it sends, because no whole-block run of the CI set makes these cases (verification chapter, Coverage, where each has the unit test that checks it).
- Coverage: a deferral in a stay-out region has no cover point, because the region schedule is not visible at a port or a tapped boundary.
- Coverage: the RTL cover point ``c_snapshot_on_copy_end`` of ``nks_tx_bits_out`` is never hit, because by the model's ROBO start rows no copy starts one row before the previous one.
- Coverage: ``top_reset.3`` fails in the Verilator build, because Verilator sees no falling edge of ``rst_n`` at time 0 and the random flop values reach assertions at the first clock edge, so ``make coverage`` leaves it out.
- Coverage: for want of time on the shared machine, ``make coverage`` ran in three parts with ``COVERAGE_DATA`` and was reported once over the three, not as one invocation.
- CI: ``.ci/run`` at commit ``823246e``, beside the whole block's layout, gate-level runs and routed check, took 81 min 47 s and failed only in ``make mutants``, where row 89 ended as a build error (its proof undecided). ``make test`` ran 582 runs with 577 passed and the 5 failures listed (3,833 s), ``make coverage-ci`` took 4,529 s and the cover task of ``formal-cae`` 65 minutes. Row 89 now runs ``cae_try_miss`` alone and is a listed survivor, and ``.ci/run`` was not repeated after that change.
- CI: ``.ci/run`` at commit ``77371dd`` on the eight-core machine took 40 min 11 s and passed, over the half-hour target, with the layout's gate-level runs and routed check running beside its first 18 minutes: ``make test`` ran 536 runs (1,700 s) with ``make coverage-ci`` (1,953 s) beside it, and ``make mutants`` came after them, where rows 78 to 86 run three whole-block tests each to the end. The run at commit ``19916ca``, with nothing beside it, took 33 min 59 s.
- Regression: six runs of ``top_modes_full`` on the map with one loaded carrier need more than the 14,400 s wall-clock limit of a run at the 1,750 cycles a second of eight busy cores, so they time out on a loaded machine. ``make regress`` was estimated (about 31 hours on eight cores), not run.
- Regression: region-map frames reach the block only in ``top_tonemap_loading``, which is listed as failing and runs in the regression only, so CI checks them at the channel-access engine alone (``cae_region_map``).
- Simulation speed: a whole-block run simulates about 2,100 to 2,400 cycles a second (``make run-top_loopback_clean.1``, verification chapter), and these runs take most of ``make test``. The time is the simulator's evaluation of every unit of both stations in every cycle, and neither the build options nor the local RTL changes we tried made a run measurably faster.
