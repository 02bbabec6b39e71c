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

Line cycle and beacon period
----------------------------

``mains_zc`` passes through a synchronizer cell and a glitch filter that
accepts a new level only after it has been stable for 4,096 cycles. A rising
edge of the filtered signal is a crossing. The line period is the time
between two successive crossings, measured with a 24-bit counter.

The beacon period is two line cycles. Its length and its region boundaries
are fixed when it starts and never move while it runs. The first beacon
period starts at the first crossing after reset with a length of twice
``LINE_CFG``. Each later period starts exactly when the previous one ends, and
its length is twice the most recent measured line period plus the phase error
of the last crossing that should have coincided with a period start, clamped
to plus or minus 4,096 cycles. A crossing that comes early or late therefore
changes only later periods, and a frame sized against the running period can
never run into a region that moved.

The two line cycles of a beacon period start at its start and at half its
length. Tone-map region offsets count from the start of each line cycle.

If no crossing comes within 1.25 times the line period in force, the timer
free-runs at that period, sets ``STATUS[1]`` and ``IRQ_STATUS[6]``, and keeps
the regions. ``STATUS[0]`` is set once two crossings have been measured and
cleared while free-running.

Regions
-------

At each beacon period start the engine captures ``ACCESS_REGION`` and
``TM_REGION``. Entries are taken in index order up to the first entry with
valid = 0. A region ends where the next valid entry starts, and the last
valid region ends at the end of the beacon period (or of the line cycle, for
tone-map regions). Time before the first access region, and every access
region of kind stay-out, is stay-out. Entries whose start is not greater than
the previous entry's are ignored with the rest of the table.

Nothing is ever transmitted in a stay-out region. This holds for host frames,
beacons and automatic SACKs.

Starting a frame
----------------

A queued frame may start only when all of these hold:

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
  becomes due in the same cycle, see the interface document).

If the checks fail for want of time, the frame waits for a later region. A
frame whose air time exceeds the longest region it could use in the captured
tables is rejected at the head of the queue. Its PBs are consumed and its TX
status says rejected.

Sizing captures the physical tone-map slot, the map's totals, the GI and the
symbol count, and broadcasts the frame-start token. From then on the frame is
in flight and runs to its announced length.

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

The count goes down by one at the end of every idle contention slot. When it
reaches zero the frame is sized and started. If the medium becomes busy while
the count is not zero, the deferral counter increases by one and the count is
kept for the next attempt. When the deferral counter passes the limit of its
level, BPC increases by one (to at most 3) and the deferral counter returns to
zero.

After a frame that expected a response, the engine waits ``RESP_WAIT`` from
its last sample. A SACK FC for the frame within the window is a success: BPC
and the deferral counter of that priority return to zero. Otherwise the frame
is judged collided and BPC increases by one. Frames without a response count
as successes when their last sample is sent.

Carrier sense
-------------

The medium is busy while the receiver reports a preamble (physical carrier
sense) and until the end of the frame that a received FC announces, plus
``RIFS`` and a SACK when that FC asks for a response (virtual carrier sense).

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
access region like any frame. If it does not fit, it is not sent, and the
sender sees a collision.

The default ``RIFS`` of 36,000 cycles covers the last-PB status latency
target of 28,000 cycles after the last payload sample plus SACK preparation.
The decoder's deadline keeps the last status inside that target even at an
iteration limit of 16 (see the decoder chapter).
