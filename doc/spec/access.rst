Channel access
==============

The channel-access engine (``nks_cae``) owns the medium. It keeps the line
cycle and beacon period, decides when a queued frame may start, sizes it,
sequences the preamble, FC and payload, answers frames that expect a response,
and drives ``afe_tx_en`` and ``afe_rx_en``. The station is half-duplex, so
``afe_rx_en`` is low while ``afe_tx_en`` is high and for 16 cycles on either
side of it.

All times here are in 400 MHz cycles unless a unit is given. An allocation
unit (AU) is 4,096 cycles (10.24 us). A contention slot is 14,336 cycles
(35.84 us), as the reference chapter (IEEE 1901: Broadband over Power Line
Networks, section "CSMA Channel Access") gives it.

The engine has three parts below ``nks_cae``, which connects them and builds
the host status:

- ``nks_cae_timing`` keeps the time base. It holds the line timer
  (``nks_cae_line``) and two region trackers (``nks_cae_region``), one for
  access regions in the beacon period and one for tone-map regions in the line
  cycle.
- ``nks_cae_head`` holds the head frame. It contains the descriptor queue
  (``nks_cae_queue``), decodes the head descriptor, picks the map, and runs
  the sizing divider (``nks_cae_size``) beside the walk over the access table
  for the longest usable region (``nks_cae_longest``), or, for a region-map
  frame, for the longest overlap of each tone-map region with a usable access
  region. It keeps the sizing results until the next sizing starts.
- The access decisions sit beside these two: the medium state with the SACK
  owed (``nks_cae_medium``), the back-off counter (``nks_cae_backoff``), the
  sequencer (``nks_cae_seq``), which holds the transmit window and the TX
  status, and the frame token and FC fields (``nks_cae_frame``).

The signals between the parts are listed below. All are in the clock domain
of the engine, and none is registered at the boundary, so the split adds no
cycle.

==================================== ============ ============================================
Signal                               From         Use
==================================== ============ ============================================
``line_running``                     timing       the first beacon period has started
``bp_pos``, ``bp_len``, ``bp_start`` timing       position and length of the beacon period
``acc_kind``, ``acc_link``           timing       access region in force (stay-out outside)
``acc_left``                         timing       cycles to the end of that region
``acc_eff``, ``acc_table_*``         timing       access table captured for this period
``tm_in_region``, ``tm_index``       timing       tone-map region in force
``tm_map``, ``tm_left``              timing       its map and cycles to its end
``tone_eff``, ``tone_table_*``       timing       tone-map table captured for this line cycle
``line_locked``, ``line_free``       timing       line timer state for ``STATUS``
``line_lost``, ``line_period``       timing       free-run pulse, and the period in force
``queue_count``, ``head_desc``       head         descriptors queued, and the head descriptor
``head_valid``, ``head_aborted``     head         a descriptor waits, and was aborted
``head_bad``, ``head_tag``           head         the descriptor is invalid, and its tag
``head_kind``, ``head_link``         head         region kind and link the frame needs
``head_prio``, ``head_resp``         head         priority and whether a SACK is expected
``head_region_map``                  head         the map comes from the tone-map region
``pick_ok``                          head         the head frame can be sized now
``room_size``, ``room_round``        head         room to size it, or to open a round, now
``size_busy``, ``walk_busy``         head         sizing and the walk are running
``sized_fail``                       head         the frame fits no region or no token
``sized_check``, ``sized_window``    head         air time to fit, and the AFE window
``sized_*`` (map, slot, rate, GI)    head         fields of the frame token
``size_start``                       sequencer    start sizing the head frame
``head_pop``, ``head_locked``        sequencer    remove the head, and keep it from an abort
==================================== ============ ============================================

Line cycle and beacon period
----------------------------

``mains_zc`` passes through a synchronizer cell and a glitch filter that
accepts a new level only after it has been stable for 4,096 cycles. A rising
edge of the filtered signal is a crossing. With the two synchronizer stages, a
crossing is taken 4,097 cycles after the rising edge of ``mains_zc``. The
interval between two successive crossings is measured with a 24-bit counter.
It becomes the line period if it lies within 1/8 (rounded down) of the line
period in force, which is ``LINE_CFG`` until a period is taken, or within 1/8
of the interval measured just before it. A single step of the mains phase
gives one short or long interval, which is not taken, so the line period stays
at the mains period. A mains frequency more than 1/8 away from the period in
force is taken one crossing later, and a closer one at once.

The filter takes its starting level from the first sample of ``mains_zc``
after reset, which the synchronizer takes at the first clock edge with reset
released, and that level is never a crossing. A ``mains_zc`` that is high
through reset gives its first crossing 4,097 cycles after its next rising
edge, and a rise in any later cycle, however soon after reset, is a crossing
as usual.

The beacon period is two line cycles. Its length and its region boundaries
are fixed when it starts and never move while it runs. The first beacon
period starts at the first crossing after reset with a length of twice
``LINE_CFG``. Each later period starts exactly when the previous one ends, and
its length is twice the most recent measured line period plus the phase error
of the last crossing that should have coincided with a period start, clamped
to plus or minus 4,096 cycles. A crossing that comes early or late therefore
changes only later periods, and a frame sized against the running period can
never run into a region that moved.

We fix the phase error as follows. A period starts in the cycle after the
crossing that opens it, so a crossing in the last cycle of a period is on
time. For a crossing taken in cycle ``q`` (counted from 0) of a period of
length ``L``:

- if ``q < L/4`` the crossing is late by ``q + 1``, less the phase error
  already built into ``L``,
- if ``q >= L - L/4`` it is early by ``L - (q + 1)``,
- a crossing in the middle half is the mid-period crossing and carries no
  phase information.

The length of the next period is fixed in the last cycle of the running one,
from the registers as they stand then. A crossing in that cycle is on time and
changes nothing. An early crossing within 1/8 of the period also shortens the
measured line period, so such a step of the mains phase is corrected over two
periods (the ``cae_line`` test works one through). A larger step leaves the
line period alone and is corrected by the clamped phase error alone, 4,096
cycles a beacon period.

The two line cycles of a beacon period start at its start and at half its
length (rounded down). Tone-map region offsets count from the start of each
line cycle.

If no crossing comes within 1.25 times the line period in force, the timer
free-runs at that period, sets ``STATUS[1]`` and ``IRQ_STATUS[6]``, and keeps
the regions. ``STATUS[0]`` is set once an interval has been taken as the line
period and cleared while free-running. The first crossing after a loss ends the
free-run, and the next one measures an interval again, which the rule above
compares with the period in force only. If no crossing comes
within 1.25 times ``LINE_CFG`` after reset, the first beacon period starts
free-running at that moment, so a station without a mains signal still gets
regions.

The first period runs on ``LINE_CFG`` and the region tables as they stand at
its start, so the host must write them before the first crossing can be
taken. Otherwise the first period lasts twice the reset ``LINE_CFG`` (40 ms)
with no region in it, and the station sends nothing in that time, automatic
SACKs included. Tables written later take effect at the second period.

Regions
-------

At each beacon period start the engine captures ``ACCESS_REGION`` and
``TM_REGION``. Entries are taken in index order up to the first entry with
valid = 0. A region ends where the next valid entry starts, and the last
valid region ends at the end of the beacon period (or of the line cycle, for
tone-map regions). Time before the first access region, and every access
region of kind stay-out, is stay-out. Entries whose start is not greater than
the previous entry's are ignored with the rest of the table.

The tables are captured in the first cycle of each period (of each line cycle
for tone-map regions), and that cycle is outside every region. A region that
starts at 0 therefore begins at cycle 1. A region whose start lies beyond the
period's end never begins. Before the first beacon period there are no
regions and nothing is sized or sent.

Nothing is ever transmitted in a stay-out region. This holds for host frames,
beacons, automatic SACKs and priority-resolution signals.

Starting a frame
----------------

Frames start in descriptor order, because the PB bodies follow the
descriptors on one stream. A queued frame may start only when all of these
hold:

- the medium has been idle for ``CIFS``, or for ``EIFS`` after a failed FC,
  or for ``RIFS`` for an automatic SACK, or for ``BIFS`` between frames of a
  burst;
- the current access region suits the frame (beacon region for beacons,
  CSMA for ordinary frames after priority resolution and back-off, a TDMA
  region of the descriptor's link for TDMA frames);
- its air time, computed at sizing as the frame chapter defines, ends no
  later than the end of the current access region, and, when it uses a region
  map, no later than the end of the current tone-map region;
- no commit is taking effect in that cycle (sizing wins over a commit that
  becomes due in the same cycle, see the interface document);
- the shaper's preamble period is built (``preamble_ready``).

``preamble_ready`` is low from reset until the shaper has built the preamble
period of the reset mask. While it is low the engine sizes nothing, opens no
contention round, prepares no SACK and issues no shaper command. It still
discards aborted and invalid descriptors at the head of the queue, and a SACK
owed in that time is dropped by the rule of the SACK section below.

The descriptor has no burst field, so the engine never forms bursts of its
own. It uses ``BIFS`` as the interframe space of frames that do not contend,
which are beacons in beacon regions and TDMA frames in their link's regions.

A frame that the region in force has no room for waits for a later region.
The engine makes no try that the region in force has no room for (see "Trying
a frame" below), because a try that cannot fit still costs an interframe space
of idle medium, which can push the start in a later region past its start
need. A frame that no region it could use in the captured tables has room for,
by the start need of the sizing section below, is rejected at the head of the
queue. A frame that had room in regions of two beacon periods but did not
start, because the medium, the interframe space or another check held it
until each room had passed, is rejected as well (see "Missing a room" below).
Its PBs are consumed and its TX status says rejected. For a region-map frame a
usable region is the overlap of an access region of its kind (and link, for
TDMA) with one tone-map region, in either line cycle of the beacon period, and
its air time is taken on that tone-map region's map. Both line cycles use the
tone-map table captured for the current one.

Sizing captures the physical tone-map slot, the map's totals, the GI and the
symbol count, and broadcasts the frame-start token. From then on the frame is
in flight and runs to its announced length.

Sizing
~~~~~~

The symbol count is the least ``S`` with ``S x B >= n x C`` (frame chapter),
with ``C`` the coded bits of one PB from the coding chapter (all copies for
ROBO) and ``B`` the map's coded bits per symbol, or twice the used carriers for
ROBO. A restoring divider forms ``(n x C + B - 1) / B`` one quotient bit a
cycle over 22 bits. A sound frame takes ``S`` from the descriptor. Sizing takes
26 cycles, except the first sizing of a region-map frame in a beacon period
(below), which takes 223 cycles with eight tone-map entries (28 cycles for each
entry, less one). The checked air time is the frame chapter's, with ``RIFS``
and the SACK added when a response is expected, plus 16 cycles for the shaper
to start.

A frame goes through two kinds of sizing. When it reaches the head of the
queue, and again at each beacon period start while it waits, it is probed:
sized against the map in force and compared with every region of its kind
(and link, for TDMA) in the captured table. The final sizing follows the
end of back-off, or the start of a suitable beacon or TDMA region. It repeats
the comparison and then the frame waits, with the receiver off, for the
16-cycle switch gap. It starts only if its window still fits the regions in
the cycle of the start.

A region has room for a frame when the checked air time plus the start need
fits between the earliest cycle at which a final sizing can begin there and
the region end, where the start need is 45 cycles (37 for a sound frame) and
the earliest cycle is the region's first for a beacon or TDMA frame and
28,673 cycles after it for a CSMA frame. The 45 cycles are the 27 cycles from
the start of sizing to its result, the cycle that enters the switch gap, the
16-cycle gap and the cycle by which the window must end before the region
does. A sound frame's sizing ends with the 19-cycle walk over the access
table instead. A CSMA frame's 28,673 cycles are the two priority slots and the
first cycle of back-off, in which a count of 0 kept from an earlier round
starts the final sizing. A freshly drawn count of 0 takes one cycle more, so a
frame with no cycle to spare starts in a later round. A region that starts
with the beacon period can be used only from cycle 29 (21 for a sound frame),
when the probe at the period start is done, or from cycle 226 (162) after the
walk of a region-map frame.

A region-map frame is judged by a walk over the tone-map table instead. The
first sizing of such a frame in a beacon period, which is normally its probe,
sizes it once for each tone-map entry with that entry's map. An entry holds
the frame when the symbol count is at most 4,095 and some overlap of the
entry with a usable access region has room for it by the rule above, where
the overlap takes the place of the region. Its earliest cycle therefore
counts from the later of the two starts, and a CSMA frame's contention round
must open inside the overlap.
The frame is rejected when no entry holds it. The entry in force comes last,
so the results that a start uses are those of its map. Later sizings in the
same period use the map in force only and never reject the frame, and a
symbol count above 4,095 on that map keeps it waiting for another tone-map
region.

Trying a frame
~~~~~~~~~~~~~~

The room rule also decides, cycle by cycle, whether the engine may try the
head frame. Let ``L`` be the cycles left in the access region in force, this
cycle included, or for a region-map frame the lesser of that and the cycles
left in the tone-map region in force. The engine

- starts the final sizing of a beacon or TDMA frame only when its checked air
  time plus the start need is at most ``L``,
- opens a contention round for a CSMA frame only when its checked air time
  plus the start need plus 28,673 is at most ``L``, and
- starts the final sizing of a CSMA frame whose count has reached 0 only when
  its checked air time plus the start need is at most ``L``. Otherwise the
  frame goes back to waiting without sizing and keeps its count of 0 for its
  next round.

At a region's earliest cycle these are exactly the room rule, so a frame that
a region has room for starts there when the medium is idle, a CSMA frame holds
a kept count of 0, and no other check holds it. A final sizing never fails for
want of time. The checked air time is that
of the frame's latest sizing on the map in force: its probe, or for a
region-map frame the walk's result for the tone-map entry in force. An entry
whose symbol count exceeds 4,095 is never tried. A try can still fail when a
commit changes the map between the probe and the final sizing, or when the bit
path, the mapper or the shaper is not ready when the switch gap ends. The frame
then goes back to waiting, and if its room has passed it has missed it (below).

Missing a room
~~~~~~~~~~~~~~

The room rule counts from a region's earliest cycle, but the frame can start
there only when the medium has been idle for the interframe space. When
another station's frame, with its virtual carrier sense, ends shortly before
the region, or a contention round is lost, or an owed SACK goes first, the
frame's room can pass before it is tried. The same traffic in every beacon
period would then hold it, and every frame behind it, for good. A frame that
misses its room in two beacon periods is therefore rejected. The misses of
one period are allowed for, because a hold confined to one period (a busy
medium, lost rounds, owed SACKs) would otherwise reject a frame that the next
period holds.

The head frame has room in a cycle when all of these hold:

- transmission is enabled (``CTRL[0]``);
- the access region in force suits it (its kind, and its link for TDMA);
- it was at the head of the queue in the first cycle of that access region,
  or for a region-map frame in the first cycle of the access region or of the
  tone-map region in force, whichever began later;
- it has been probed in the current beacon period;
- the gate of "Trying a frame" that begins its try holds: for a beacon or
  TDMA frame the room to start its final sizing, for a CSMA frame the room to
  open a contention round.

A CSMA frame whose round is open when that room passes goes on with its round
and back-off, and misses its room only if it comes back to idle without
starting. A frame that comes to the head after its region began, such as one
queued behind a frame sent there, is still tried there by the gates above, but
cannot miss that room, and waits for a later region if it does not start. The
engine records that the frame has had room. It clears the record when the frame
leaves the head of the queue and in every cycle in which transmission is
disabled.

When the engine is in its idle state with the head frame probed in the current
period, and the frame has had room but has room no longer, the frame misses its
room. The record is cleared. If the frame missed no room in an earlier beacon
period, or already missed one in this period, it waits for a later room.
Otherwise, that is at its first miss in a second period, it is discarded at the
head of the queue like a rejected frame: its PBs are consumed, its TX status
says rejected, and the frame behind it comes to the head. The first cycle of a
beacon period lies outside every region, and no miss is taken in it. A SACK
that is owed, and the discard of an aborted or invalid descriptor, come first.
A try in progress (a probe, priority slots, back-off, a lost round, a final
sizing or the switch gap, or a SACK that the engine sends) ends as this chapter
says before the check is made, in the idle state that follows it. A rejection
is not an outcome, so a count kept then stays kept for the next frame of its
priority.

A CSMA frame whose back-off drew its count or counted down at least one idle
slot in this round, and whose count then reaches 0 without room or whose
back-off ends with its region, has not missed that room. The record is cleared
without a miss, because the count it now keeps is smaller (or drawn) and
serves a later room, so a freshly drawn count of 0 that misses its room by one
cycle starts from its kept 0 in the next one. A back-off that neither drew nor
counted down (a kept count of 0 without room) or one that ended in a deferral
leaves the record, and the frame then misses its room in the idle state that
follows, unless the region that follows gives it room at once.

A try (a final sizing of a beacon or TDMA frame, or a contention round) begins
only while ``CTRL[0]`` is set. Clearing the bit ends a back-off, which keeps
its count, but a final sizing that has begun runs on to its start. Probes,
rejections at the head and discards of aborted frames go on while the bit is
clear, and clearing it also clears the record and the misses.

A ``TX_ABORT`` that marks the head frame in the cycle of a rejecting miss or
later leaves its status rejected.

A beacon period start clears the probe but not the record. A frame whose room
passed while the engine was in another state misses it after its probe in the
next period, unless the region in force then has room for it, in which case
it is tried there. A frame that starts never misses its room, also when the
room passes during its final sizing or switch gap. One whose try then fails
goes back to idle and misses it there.

The frame counts as in flight (``tx_in_flight``) from the first cycle of each
sizing, through the whole walk of a region-map frame. A commit therefore never
changes a map under a sizing, and a pending commit can wait up to 223 cycles
for a walk. A frame whose final sizing does not fit goes back to waiting, and
its in-flight state ends.

A descriptor is rejected without sizing when its type is 1 (SACK), its PB
count is 0 or above 32, its PB size does not suit its ROBO mode (data and
beacon frames), or it is a sound frame or a beacon that asks for a response.
Only data frames are answered with a SACK, so such a frame would otherwise
wait ``RESP_WAIT`` and be reported as collided. A frame is rejected when its
symbol count exceeds 4,095, when its map has no loaded carrier (except a sound
frame), when no usable region has room for it, or when it misses its room in two
beacon periods. The discard token of a
rejected or aborted frame carries the descriptor's PB count, so the bit path
consumes its bodies (a type 1 descriptor is consumed as a data frame, and a
sound frame has none).

Sound frames
~~~~~~~~~~~~

A descriptor of type 2 is a sound frame. Its PB count field gives the number
of payload symbols (1 to 32), no PB bodies follow it, and its PB size and
ROBO fields are ignored. It is sized with the GI of its tone map (of the
tone-map region's map when it asks for one), which need not load any carrier,
and it takes its access like a data frame of its priority (CSMA, or TDMA when
the descriptor asks for it).

The frame token of a sound frame has ``frame_type`` 2, ``pb_count`` 0,
``pb_size`` 0, ``robo`` off, rate 1/2, the map's slot and GI, and the
descriptor's symbol count. The bit path then sends an FC item only, and the
mapper fills every used carrier of every payload symbol with PN from its
generator, reset at the first payload symbol (modulation chapter). The FC
fields follow the frame chapter, with PB size, rate, ROBO mode and PB count 0
and the map number in the tone map field.

A sound frame that asks for a response is rejected (see above).

At the receiver the synchronizer marks the payload symbols of a sound frame
``SYM_SOUND``, and the channel estimator sends the error of every used carrier
of those symbols on its ``sound_*`` stream, which the tone-map estimator
accumulates (tone-map chapter).

Priority resolution and back-off
--------------------------------

A CSMA frame first contends in two priority slots, each one contention slot
long, directly after the interframe space. Priorities use the reference
chapter's signalling table (section "CSMA Channel Access"):

.. list-table::
   :header-rows: 1

   * - Priority
     - Slot 0
     - Slot 1
   * - 3
     - send PRS
     - send PRS
   * - 2
     - send PRS
     - listen
   * - 1
     - listen
     - send PRS
   * - 0
     - listen
     - listen

A station that listens in a slot and detects a PRS there has lost and waits
for the medium to become idle again. A station that signals in slot 0 and
listens in slot 1 also loses if it detects a PRS in slot 1. A winner draws a
back-off count uniformly in 0 to CW from a 16-bit Galois LFSR (polynomial
x^16 + x^14 + x^13 + x^11 + 1), reduced to the window by masking to the
window's width and redrawing when the result exceeds CW. CW and the deferral
limit come from ``BACKOFF[priority][BPC]``.

The LFSR shifts right, and XORs 0xB400 into the shifted value when the bit
shifted out is 1. It steps once per attempt, and an attempt takes the low
eight bits of the new state ANDed with the smallest all-ones mask that covers
CW. The seed in force is loaded in the first cycle after reset, and every
write of ``LFSR_SEED`` loads it again, also with the value already held (0
loads 0xACE1). A contention round
starts only when the CSMA region has room for the frame from that cycle
("Trying a frame" above), which leaves at least two slots, and the engine
holds ``prs_slot`` high in the slots where it listens. A PRS is sent in a slot
where the table says so, after the 16-cycle switch gap, so it starts 17 cycles
into the slot. If the shaper cannot take it within the first 64 cycles of the
slot, that PRS is skipped and the round goes on. A station that lost returns
to contention when it has received frame information since the loss (a
frame-info token, whether the FC passed, failed or was refused) and the medium
is idle again. If the winner never sends, it returns after ``EIFS`` of idle
medium, counted from the loss or from the last busy cycle, whichever is later.
A SACK owed to the winner's frame is sent at its time all the same (see
"Automatic SACK").

A detection that ends without frame information does not end the lost round.
Such a detection can be a false one inside the winner's payload, or the
winner's preamble itself when it reached the station in a listening slot and
was taken for a PRS. In that case the station receives nothing of the frame
(receive chapter) and holds off for ``EIFS`` only, so a frame longer than
``EIFS`` can meet its transmission.

The count goes down by one at the end of every idle contention slot. When it
reaches zero the frame is sized and started. If the medium becomes busy while
the count is not zero, the deferral counter increases by one and the count is
kept for the next attempt. When the deferral counter passes the limit of its
level, BPC increases by one (to at most 3) and the deferral counter returns to
zero.

When the deferral counter passes its limit, the kept count is dropped and the
next round draws from the new window. A count is also kept, without a
deferral, when the CSMA region ends during back-off. The cycle between two
beacon periods is outside every region, so a back-off that reaches a period
boundary ends there and resumes in a later round.

After a frame that expected a response, the engine waits ``RESP_WAIT`` from
its last sample. A SACK FC for the frame within the window is a success: BPC
and the deferral counter of that priority return to zero. Otherwise the frame
is judged collided and BPC increases by one. The window keeps running while
the engine sends a SACK that it owes to another frame. The awaited SACK cannot
arrive in that time, because the receiver is off. Frames without a response
count as successes when their last sample is sent.

After either outcome the kept count is dropped. Beacons and TDMA frames do
not touch the back-off state.

The response window must cover ``RIFS``, the switch gap, the SACK's air time,
the channel delay both ways and the sender's FC decoding. With the reset
``RIFS`` and ``ROBO_GI`` the sender takes the TX status of a 32-PB top-mode
frame on the 50 MHz band, with the SACK's results, 87,099 cycles after the
frame's last sample (``make run-top_review_top_mode.1``), inside the reset
``RESP_WAIT`` of 100,000 cycles. The SACK's air time grows by 4 cycles with
each sample of ``ROBO_GI``, so a ``ROBO_GI`` above 3,900 samples needs a
longer ``RESP_WAIT``.

Carrier sense
-------------

The medium is busy while the receiver reports a preamble (physical carrier
sense) and until the end of the frame that a received FC announces, plus
``RIFS`` and a SACK when that FC asks for a response (virtual carrier sense).

The virtual part starts at the frame-info token and lasts
``4 x (sym_count x (4096 + gi) + 248)`` cycles, plus ``RIFS`` and the SACK's
air time when a response is asked for. Every FC that passed its checksum
counts, also one that the receiver refused at admission (``refused`` set).
Its payload is ignored, but its length still holds the medium, so a back-off
in progress cannot run out inside it. The token arrives once the FC symbol is
decoded, so this holds the medium longer than the frame: about 9,500 cycles
past the last sample of a one-PB frame at GI 556
(``make run-top_access_try_ifs.1``). A frame of another station that ends
shortly before a region can therefore keep this station from its room there
(see "Missing a room"). A failed FC makes
the next interframe space ``EIFS``. The medium also counts as busy while the
engine itself transmits and for the 16 cycles after.

Preamble detection must not fire on a steady narrowband interferer. A tone at
a multiple of 195.3125 kHz repeats every 512 samples, so the lag-512
autocorrelation alone cannot tell it from a SYNCP. The receiver therefore
declares a preamble only when, in addition, the received block correlates
with the SYNCP reference phases across the preamble's carriers, with at least
a quarter of those carriers contributing. A tone occupies one or two carriers
and fails this test.

Automatic SACK
--------------

When ``CTRL[2]`` is set and a data frame addressed to ``STATION`` asks for a
response, the engine sends a SACK ``RIFS`` after the frame's last sample. Its
PB results are those of the back end (a PB counts only if its checksum passed
and its body was stored). The SACK's air time is checked against the current
access region like any frame. If it does not fit, it is not sent, when it
falls due, without waiting for a later region, and the sender sees a collision.

The receiver's ``frame_end`` strobe comes 32 samples (128 cycles) ahead of the
frame's last sample in a clean channel, because the receiver places the frame
start ``F`` that far ahead of the PPDU's first sample (receive chapter). The
engine therefore takes the last sample to be ``END_LEAD`` = 128 cycles after
the strobe. A channel whose strongest path comes late delays the strobe, and
the SACK with it, by as much. PB records that arrive before the SACK starts
are included. The SACK starts ``RIFS`` plus the 16-cycle switch gap after the
last sample, in any access region other than stay-out, and is dropped if it
cannot start within 4,096 cycles of that time, also when it has been prepared
and waits for the bit path, the mapper or the shaper. Its FC has type 1, the
acknowledged frame's ID, ``STATION`` as source, the sender as destination and
the PB results in the host field. A SACK has no TX status record. The engine
raises ``tx_sack`` while a SACK's transmit window is open, so that the top
level keeps a late cut of the SACK (symbol chapter) off the records of host
frames. A SACK is owed ahead of every host frame that has not started, which
waits until the SACK has gone or been dropped.

The SACK is a response and takes no part in contention, so it is sent at its
time in every contention state. This includes a station that lost the
priority round to the frame that asks for the SACK, although that frame's
virtual carrier sense still covers ``RIFS`` and the SACK. The frame brought
the round's frame information, so the lost round ends when the medium is idle
after the SACK, and the next round starts after ``CIFS`` of idle medium. A
station in back-off defers to the frame as to any other and keeps its count.

The sequencer prepares an owed SACK in four of its states and returns to the
state it left once the SACK has gone or been dropped. In the other states the
SACK waits for the state to end.

======================== =======================================================
Sequencer state          When a SACK is owed
======================== =======================================================
idle                     The SACK is prepared at its time, and the engine
                         returns to idle.
lost round               As in idle. The round ends after the SACK (above).
TX status held           The host has not taken the previous record, so the
                         engine holds the next one. The SACK is prepared at its
                         time, and the engine then goes on holding the record
                         until the record path is free. Every record is
                         delivered once.
response wait            The SACK is prepared at its time. The response window
                         runs on while the SACK is sent. The record is written
                         when the window ends, or after the SACK if the window
                         ends while the SACK is sent.
priority slots, back-off The received frame makes the medium busy, so the
                         engine leaves for idle, or for the lost round when a
                         PRS was heard, before the SACK falls due.
probe, discard           A probe takes 26 cycles and then returns to idle. A
                         discard ends when the bit path and the mapper take its
                         token, which the SACK's token needs as well, and then
                         goes on to the TX status.
final sizing, switch gap The host frame is not started. It goes back to
                         waiting, as when it no longer fits, and contends again
                         after the SACK, or misses its room if that has passed.
own frame on air         The frame runs to its end. The SACK is sent from the
                         state that follows the frame's transmit window if it
                         can still start within 4,096 cycles of its time.
======================== =======================================================

A final sizing follows idle medium (the interframe space or the last idle
back-off slot), and the receiver is off from the switch gap on, so the last
two rows apply only to an FC token that no carrier sense came before.

The default ``RIFS`` of 36,000 cycles covers the last-PB status latency
target of 28,000 cycles after the last payload sample plus SACK preparation.
The decoder's deadline keeps the last status inside that target even at an
iteration limit of 16 (see the decoder chapter).

Transmit window and the AFE switch
----------------------------------

Every transmission (PPDU or PRS) has a window that opens in the cycle after
the shaper takes its command and lasts the PPDU's air time plus 16 cycles.
``afe_tx_en`` is the shaper's ``tx_active`` gated by this window, so nothing
leaves the AFE outside the checked time. ``afe_rx_en`` is a register. It falls
when the engine claims the AFE, the command is issued once it has been low for
16 cycles, and it rises again 16 cycles after the window closes. The frame
token goes to the bit path and the mapper in the same cycle as the shaper
command, and only in a cycle in which all three are ready.

Descriptor queue and abort
--------------------------

The queue holds eight descriptors. ``TX_ABORT`` marks every queued descriptor
with the tag. An abort in the first cycle of a sizing of the head frame, or
while that sizing runs, has no effect on it. A marked frame is discarded when
it reaches the head, with a discard token and the status aborted. A frame
that went back to waiting after a sizing can be aborted again. A frame marked
during its priority slots or back-off leaves back-off without a sizing and is
discarded. An abort is not an outcome, so the count stays kept for the next
frame of that priority.

TX status
~~~~~~~~~

The engine writes one ``nks_pkg::tx_status_t`` for every descriptor: the tag,
the result, the response and collision flags and the SACK's PB results. The
host formats it as the TX status record of the interface document. A frame
that the mapper reports with an underrun has the result underrun. The record
is written when the last sample is sent, or at the end of the response wait.

Ports
-----

``nks_cae`` has the parameter ``CFG`` and the type parameters
``host_cfg_t``, ``tm_table_t``, ``tx_desc_t``, ``frame_tok_t``,
``axis_req_t``, ``axis_rsp_t``, ``shaper_cmd_t``, ``pb_status_t``,
``tx_status_t`` and ``cae_status_t``, with the defaults of ``nks_pkg``. The
parameters ``ACCESS_REGIONS``, ``TM_REGIONS``, ``LINE_W``, ``AU_SHIFT``,
``FILTER_CYCLES``, ``PHASE_LIMIT``, ``SLOT_CYCLES``, ``PRS_CYCLES``,
``QUEUE_DEPTH`` and ``END_LEAD`` keep the values above except in the proofs.

======================= ====== ==================== ============================================
Port                    Dir    Type                 Use
======================= ====== ==================== ============================================
``cfg``                 in     ``host_cfg_t``       register settings and region tables
``tm_table``            in     ``tm_table_t``       committed maps, used carriers and band
``lfsr_load``           in     logic                ``LFSR_SEED`` written (pulse)
``desc_valid``          in     logic                descriptor offered
``desc_ready``          out    logic                descriptor taken
``desc``                in     ``tx_desc_t``        three descriptor words
``abort_valid``         in     logic                ``TX_ABORT`` written (pulse)
``abort_tag``           in     logic [7:0]          its tag
``bits_frame_valid``    out    logic                frame token to the bit path
``bits_frame_ready``    in     logic                taken
``map_frame_valid``     out    logic                frame token to the mapper
``map_frame_ready``     in     logic                taken
``frame_tok``           out    ``frame_tok_t``      the token
``fc_req``, ``fc_rsp``  out/in AXI4-Stream          four FC field words to the bit path
``shaper_cmd_valid``    out    logic                PPDU or PRS command
``shaper_cmd_ready``    in     logic                taken
``shaper_cmd``          out    ``shaper_cmd_t``     kind and frame ID
``shaper_tx_active``    in     logic                the shaper sends
``preamble_ready``      in     logic                the shaper's preamble period is built
``map_status_*``        in     logic, [7:0], logic  the mapper's frame status with underrun
``cs_busy``             in     logic                physical carrier sense
``prs_detect``          in     logic                a PRS was detected (pulse)
``prs_slot``            out    logic                a priority slot in which the engine listens
``fft_guard``           out    logic                a contention sizing is near (top chapter)
``rx_frame_end``        in     logic                received frame's last sample (pulse)
``rx_frame_end_id``     in     logic [7:0]          its frame ID
``rx_frame_valid``      in     logic                frame-info token (pulse)
``rx_frame_tok``        in     ``frame_tok_t``      frame information
``rx_frame_fc``         in     logic [103:0]        FC field bits
``sack_valid``          in     logic                PB record written (pulse)
``sack_status``         in     ``pb_status_t``      the record
``tx_status_valid``     out    logic                TX status offered
``tx_status_ready``     in     logic                taken
``tx_status``           out    ``tx_status_t``      the record
``mains_zc``            in     logic                asynchronous zero-cross input
``line_start``          out    logic                a line cycle starts (pulse)
``tm_region_valid``     out    logic                a tone-map region is in force
``tm_region``           out    logic [2:0]          its index
``tx_in_flight``        out    logic                a transmit frame is in flight
``status``              out    ``cae_status_t``     ``STATUS``, ``TX_QUEUE``, ``LINE_PERIOD``
``line_lost``           out    logic                free-run started (pulse)
``tx_underrun``         out    logic                a TX status with underrun (pulse)
``tx_sack``             out    logic                the open transmit window is a SACK's
``backoff_bpc``         out    logic [3:0][1:0]     BPC of each priority
``backoff_deferral``    out    logic [3:0][3:0]     deferral counter of each priority
``backoff_count``       out    logic [3:0][7:0]     back-off count of each priority
``backoff_held``        out    logic [3:0]          a count is drawn and kept, per priority
``afe_tx_en``           out    logic                transmit enable
``afe_rx_en``           out    logic                receive enable
======================= ====== ==================== ============================================

Reset
-----

``rst_n`` empties the queue and clears every timer, the back-off state, the
SACK and the window. While it is low, and in the first cycle after it, no
ready or valid output is high, and both AFE enables are low. From the second
cycle the queue takes descriptors, the line timer waits for a crossing or for
1.25 times ``LINE_CFG``, and ``afe_rx_en`` follows ``CTRL[1]``. Nothing is
sent before ``preamble_ready`` rises. A frame on air at the reset is cut off
without a status.

In ``nks_top`` the input is the shaper's ``preamble_ready`` (symbol chapter).

Verification
------------

The unit testbench (``dv/unit/cae``) plays the host, the bit path, the mapper,
the shaper, the receiver and the mains input. Its reference (``cae_ref.h``) is
written from this chapter and the frame and coding chapters: sizing, air time,
the region schedule, the line-timer rule, the priority table and the LFSR
draw. Its receiver raises ``frame_end`` 128 cycles before a received frame's
last sample, as the receiver does in a clean channel. Every run checks that
``afe_tx_en`` is never high in a stay-out region by its own schedule, that
every PPDU (with ``RIFS`` and its SACK when one is expected) ends inside its
region, that ``tx_sack`` rises only in the window of a SACK, and the tokens,
FC fields and status records. ``cae_sound`` also builds every sound frame it
sends with the bit-true model's transmitter from the same descriptor and
compares the FC fields, the symbol count, the GI and the PPDU length.

========================== ==========================================================
Test                       What it runs
========================== ==========================================================
``cae_basic``              frames of every kind, exact tokens, FC fields and status
``cae_region_end``         a TDMA region that fits a frame alone but not with its SACK
``cae_line``               an early and a late crossing, loss and return of crossings, and a
                           quarter-period step of the mains phase, early and late
``cae_oversize``           a frame longer than any region, 33 and 63 PBs, then the next frame
``cae_abort``              abort of a queued frame, an abort that meets sizing and one in back-off
``cae_priority``           all sixteen priority pairs against a station that follows the table,
                           and a lost round that a detection without frame information does not end
``cae_backoff``            eight rounds of draws, a deferral and collisions against the LFSR,
                           with BPC, deferral counter and kept count on the back-off outputs
``cae_line_reset``         reset with ``mains_zc`` high, and with a rise 1, 100 and 5,000 cycles
                           after reset, each against the line-timer rule
``cae_lfsr_load``          draws after reset, after a write of the seed already held, with no
                           write, and after a write of 0
``cae_tdma_beacon``        TDMA frames of two links, a beacon, a link with no region
                           and a beacon that asks for a response
``cae_sack``               a SACK that fits and one that would cross into stay-out, with ``tx_sack``
``cae_reset``              reset while a frame is on air, then a clean frame
``cae_random``             random tables, frames and receive traffic on four seeds
``cae_region_map``         region-map frames on the tone-map region they start in
``cae_map_fit``            region-map TDMA frames that no tone-map region of their link's
                           regions holds, rejected at the head, a region-map CSMA frame
                           that fits only with its round opened before the tone-map
                           region (rejected), and random tables with region-map frames,
                           each started or rejected
``cae_try_room``           a TDMA, beacon, region-map TDMA, CSMA and region-map CSMA frame
                           that only the later of two adjacent regions or overlaps has
                           room for, with 0 to 135 cycles to spare, sized once at the
                           earliest cycle of that room, then the frame behind it; and
                           rooms that open with the period, with the second line cycle
                           or end with their tone-map region, and a CSMA frame that a
                           freshly drawn 0 misses by one cycle, sent on its kept 0
``cae_backoff_boundary``   a back-off that reaches the period boundary ends there, and
                           the frame is probed again at the next period start
``cae_backoff_region_end`` a count that reaches 0 as its CSMA region ends is kept,
                           with no sizing in the TDMA region that follows
``cae_try_random``         random tables with adjacent regions of one kind and link, and
                           frames of every kind from a few cycles short of their room to
                           a few hundred over, each started within 46 cycles of its
                           room's earliest cycle or rejected at the head
``cae_try_disturb``        a frame with 0 to 4 cycles to spare in the later of two regions (TDMA,
                           beacon, TDMA sound, CSMA, region-map CSMA, and region-map CSMA with a
                           later tone-map region on a faster map), kept from its room by an owed
                           SACK, a SACK owed during its final sizing, a held TX status, carrier
                           sense ending just before or after the interframe space, a slower or
                           faster map committed after its probe, or a descriptor that reaches the
                           head after the room opens, then sent in the next room with room or
                           rejected at the head, where two misses in one period and a fresh 0
                           that misses by one cycle reject nothing
``cae_try_miss``           a frame of each kind at the head as its only room begins, the medium held
                           past the room by virtual or physical carrier sense in two periods:
                           it waits in the first and is rejected as the room passes in the
                           second, then the frame behind it; a miss in one period only, which is
                           forgiven; a fresh 0 with no cycle to spare and a back-off of 6 that
                           its region cuts off at 2 and whose 2 reaches 0 without room in the
                           next period (no miss, sent on the kept 0); two misses in one period
                           across two tone-map overlaps (sent in the next period); a frame that
                           reaches the head after its region began or meets its room with
                           transmission disabled (no miss); misses cleared by disabling
                           transmission; misses noticed after a lost round or an owed SACK; and
                           a ``TX_ABORT`` written in the cycle of the rejecting miss (rejected)
                           and two cycles before it (aborted)
``cae_start_need``         for a CSMA, TDMA, beacon, region-map TDMA and TDMA sound frame,
                           and a TDMA frame in a region that starts with the period, one
                           whose air time fits the region but not with its start need
                           (rejected), one that meets the need with at most 3 cycles to
                           spare (sent), then a CSMA frame
``cae_preamble``           a descriptor and an owed SACK while ``preamble_ready`` is low
``cae_sound``              sound frames against the model, and rejected ones
``cae_refused``            a refused frame sensed only up to its FC, during back-off
``cae_sack_owed``          a SACK owed in a lost round, in back-off, while deferring, to a
                           refused FC in a lost round, and after an abort in back-off
``cae_sack_held``          a SACK owed while the host holds the status path and the engine
                           holds a record, then both records delivered once
``cae_sack_sizing``        a SACK owed from an FC that comes during a host frame's final
                           sizing, then the frame
``cae_sack_stall``         a SACK whose token the bit path holds off past its limit, then a
                           host frame
``cae_sack_resp``          a SACK owed 1,000 to 8,000 cycles into the response wait of an
                           own frame that is never answered, then its record with the
                           collision bit at the end of the window
========================== ==========================================================

Running ``make coverage-NAME`` for every ``cae_*`` test and
``scripts/coverage.py`` over their data gives 94.7% of the lines and 92.0% of
the branches of ``rtl/cae`` (nks_cae_size.sv has the lowest line figure, 70.6%,
from its idle and default arms). The coverage figure predates the split into
``nks_cae_timing`` and ``nks_cae_head``, the region walk of region-map frames
and the start need. ``make synth TOP=nks_cae`` gives 17,494 cells, 2,981 of
them registers, and meets 400 MHz at the slow corner by the synthesis estimate
with 29 ps to spare, with the room gates of "Trying a frame". The layout
figures are in the physical design chapter (``make pnr TOP=nks_cae``), and its
routed netlist is equivalent to the RTL it was laid out from
(``make equiv-routed TOP=nks_cae``).

Proofs
~~~~~~

``make formal-cae`` runs SymbiYosys on ``formal/cae/nks_cae_formal.sv``, which
instantiates the engine with three access regions, two tone-map regions, an
8-bit line counter, 4-cycle allocation units, a 2-cycle glitch filter, 8-cycle
slots, a 2-cycle PRS, a two-entry queue, a phase limit of 16, a 2-cycle switch
gap and start allowance, a SACK of one fixed sample plus an FC guard interval
below 4 samples, and an ``END_LEAD`` of 1 cycle. Every other input is free,
including ``mains_zc``, the region tables, the register settings and the
receiver's strobes, and reset is asserted in the first cycle only. The sizing
divider is replaced by free results, of any latency, whose PPDU is no longer
than the checked air time, so the proofs hold for any frame length. Those
results are left undriven in the RTL and made free in every cycle by the proof
script. No start need holds for a free sizing time, so the proof build judges
a frame by its checked air time alone, which allows every judgement of the
full rule. The common synchronizer cell is replaced by the same two flops without
its concurrent assertion, which the proof tool cannot read.

The ``prove`` task is a k-induction of depth 16 with the basecase checked to
the same depth. The ``cover`` task is a bounded search to depth 44 that must
reach every cover point: a transmission, a CSMA frame start, a beacon or TDMA
frame start, a SACK start, a PRS, a lost priority round, a frame rejected at
its first miss in a second beacon period, and a back-off that ran out of room
after it drew or counted down while the frame's room was recorded. An
undecided task fails the target. ``make -j2 formal-cae`` passes in 12 minutes
43 s with two solver slots, beside other simulations on the shared machine
(load average 10 to 14 on 8 cores). The prove task takes 1 minute 30 s, with
its induction done after 41 s. The cover task reaches the rejection at step 24
and the spent back-off at step 32, and takes 11 minutes 52 s to reach its last
point, a CSMA frame start, at step 40. Steps 33 to 40 take 7 minutes of that,
so this one point sets the time of the target.

``make test-cae_proof`` runs the prove task alone and prints its result as a
unit test does, so that ``make mutants`` can name the proof as a test. When the
induction fails and the basecase holds, it runs the ``deep`` task, a bounded
search to depth 24, and counts only a counterexample from reset as a failure.

The properties are immediate assertions under ``FORMAL`` and concurrent
assertions for the simulator:

- ``afe_tx_en`` is high only where a reference written from the region rule
  (the last captured entry that has started) allows it;
- a command or frame start only happens in a region that is not stay-out,
  with its whole window inside the region;
- an open window never reaches past the end of its region;
- ``afe_tx_en`` and ``afe_rx_en`` are never both high;
- a station that heard a PRS in a slot where it listens sends no PRS and
  starts no CSMA frame in that round;
- PRS commands and listening slots follow the priority table above;
- no shaper command is issued while ``preamble_ready`` is low;
- a probed frame's final sizing starts only with room to size it
  (``room_size``), which the proof build judges by air time alone;
- a miss in a second beacon period discards the frame as rejected, and any
  other miss leaves the engine idle.

The proofs also hold the rule of "Missing a room" against a shadow that the
proof block keeps for each head frame beside the RTL's own record. The shadow
holds whether the frame was at the head when a region began, its recorded
room, the number of beacon periods in which it missed and whether it missed in
this one, and whether its back-off drew or counted down in this round. Against
it the proofs hold that:

- the frame has room in exactly the cycles given by the list of "Missing a
  room", including the first cycle of its region;
- a miss is taken exactly where the rule takes one, which is only after room
  was recorded for the same head frame, never while transmission is disabled
  and never in the first cycle of a beacon period;
- the idle state discards the head frame only when it is aborted, invalid or
  at its first miss in a second period, and the result is aborted for an
  aborted frame and rejected otherwise;
- a miss in a period that already has one, or in the first period with a
  miss, leaves the engine idle;
- a back-off that drew or counted down and then ran out of room clears the
  record without a miss;
- the record and the misses never outlive the head frame, and clearing
  ``CTRL[0]`` clears both.

The shadow counts a back-off cycle without a count as a draw from the cycle
after it, as the RTL does, also when the drawn value exceeds the window and
the draw is retried. A draw in the last cycle of a back-off therefore does not
clear the record. An induction step with the chapter's stricter reading found
such a state in the proof build, which opens a round on air time alone. In the
full design a round opens only with the contention cycles still left in the
region, so its back-off cannot end with the region in its first cycle. We have
reasoned this, not proved it.

Helper invariants on the trackers, the queue and the sequencer keep the
induction on reachable states.
