// Shared FFT output: inverse blocks to the shaper, forward blocks to the estimator and sync unit.
module nks_top_fft_route (
    input logic clk,
    input logic rst_n,

    input logic               fft_valid,
    input logic               fft_last,
    input logic               fft_inverse,
    input nks_pkg::sym_kind_e fft_kind,

    output logic shaper_valid,
    output logic chest_valid,
    output logic sync_valid
);

  import nks_pkg::*;

  // ---------------------------------------------------------------------------
  // DESTINATIONS
  // ---------------------------------------------------------------------------
  // Probe blocks (kind SYM_PRS) are the sync unit's alone. They are kept away
  // from the estimator because its bank logic counts every forward block
  // other than a preamble as one that claimed a bank.
  logic probe;

  assign probe        = fft_kind == SYM_PRS;
  assign shaper_valid = fft_valid && fft_inverse;
  assign chest_valid  = fft_valid && !fft_inverse && !probe;
  assign sync_valid   = fft_valid && !fft_inverse && probe;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_one_destination :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {shaper_valid, chest_valid, sync_valid}
  ));

  a_every_sample_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_valid |-> shaper_valid || chest_valid || sync_valid);

  a_block_keeps_destination :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_valid && !fft_last ##1 fft_valid |-> $stable(
      fft_inverse
  ) && $stable(
      probe
  ));

endmodule
