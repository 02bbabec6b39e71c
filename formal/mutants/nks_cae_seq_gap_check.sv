// Sequencer with every input free, checked on when its gap count can be read.
module nks_mutant_check (
    input  logic clk,
    input  logic rst_n,
    output logic bad
);

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  // Every other port is left open, so the proof script makes the inputs free.
  nks_cae_seq u_seq (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ---------------------------------------------------------------------------
  // EDGE SINCE RESET
  // ---------------------------------------------------------------------------
  // Every clock edge out of reset writes the gap count.
  logic written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= 1'b0;
    end else begin
      written <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTY
  // ---------------------------------------------------------------------------
  // The count reaches the rest of the design only through gap_done, which
  // is used only by a claim (the prepare state or a PRS claim).
  assign bad = !written && u_seq.claim;

endmodule
