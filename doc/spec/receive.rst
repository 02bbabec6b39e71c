Receive synchronization and channel estimation
==============================================

The receiver front end (``nks_rx_sync``) and the channel estimator
(``nks_chest``) are not built yet. This chapter holds the rules they must keep
because other units, the interface or the design review depend on them. The
fixed-point detail of detection, AGC and estimation will be added here before
the units are written, so that the reference model can follow it.

Sample buffer
-------------

Every ADC sample is written into a circular buffer of at least 8,192 samples.
The buffer is never stalled and never skips a sample. Reading a sample that
has already been overwritten is an error that the unit asserts against. The
FC and payload symbols are read from the buffer into the FFT, so the FC path
(FFT, demap, decode, parse and reference re-encode) can use the buffer's slack
and must be done before the first payload symbol's FFT starts.

Preamble detection and carrier sense
------------------------------------

Detection uses the lag-512 autocorrelation over one SYNCP period, combined
over successive periods, and compares it with the windowed power by a
multiply and compare. A steady tone at a multiple of 195.3125 kHz passes that
test, so a preamble is declared only when the block also correlates with the
SYNCP reference phases across at least a quarter of the preamble's carriers.
The SYNCP/SYNCM boundary is the sign change of the same correlation. Physical
carrier sense is this detection.

An impulse that falls on the SYNCP/SYNCM boundary must not move the boundary
by more than the search allows. The boundary decision therefore uses the
correlation over at least two short symbols on either side.

AGC
---

``afe_gain`` is adjusted over the first SYNCP periods after detection and is
frozen before the periods used for the channel estimate. It is never changed
inside a frame after that point. It returns to its search value after the
frame ends.

FFT window and sample-clock offset
----------------------------------

The sync unit places each FFT window from the frame timing, the GI of the
symbol and the sample-clock drift. When the accumulated drift passes half a
sample, the window slips by one sample, and the slip is recorded in the symbol
token's ``sample_offset`` (the window's integer offset from the nominal frame
timing, signed).

The channel estimator applies the phase ramp of the fractional drift minus the
token's ``sample_offset`` on every carrier. A window slip therefore never reaches
the slicer as a phase jump.

Erasures
--------

The short-window power detector marks a symbol erased when an impulse falls
inside its FFT window. An erased symbol's token has ``erased`` = 1 and the
demapper gives its carriers zero LLRs.

Channel estimate
----------------

The averaged SYNCP periods give the channel on every eighth carrier, which is
interpolated in between. In the 50 MHz band the carriers above the SYNCP
carriers are estimated from the FC alone. When the FC decodes, its block is
re-encoded by the transmit bit path and the estimate is refined on every used
carrier with H = Y conj(X). Equalizer coefficients 1/H come from a
table-seeded Newton-Raphson reciprocal, once per estimate. The per-carrier SNR
weight for the demapper comes from the preamble repetitions and the FC
residual, and from the PN symbols of sound frames.
