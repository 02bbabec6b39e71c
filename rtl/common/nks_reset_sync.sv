// Reset synchronizer with asynchronous assertion and synchronous deassertion.
module nks_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = chain[STAGES-1];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  if (STAGES < 2) begin : g_stages_check
    $error("nks_reset_sync needs at least two stages");
  end

  a_release_after_stages :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(rst_n_in, STAGES));

  a_assert_with_input :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out);

endmodule
