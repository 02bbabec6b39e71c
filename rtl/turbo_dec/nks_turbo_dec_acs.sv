// Eight-state radix-4 add-compare-select in modulo arithmetic, forward or backward.
module nks_turbo_dec_acs #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter bit BACKWARD = 1'b0,
    localparam int unsigned M = CFG.metric_width
) (
    input logic [7:0][M-1:0] metric_in,
    input logic [3:0][1:0][M-1:0] branch,  // [ab][parity]
    output logic [7:0][M-1:0] metric_out
);

  import nks_turbo_dec_pkg::*;

  // Modulo order: x counts as at least y when x - y wraps to a non-negative value.
  function automatic logic [M-1:0] max2(logic [M-1:0] x, logic [M-1:0] y);
    logic [M-1:0] difference;
    difference = x - y;
    return difference[M-1] ? y : x;
  endfunction

  for (genvar state = 0; state < NUM_STATES; state++) begin : g_state
    logic [3:0][M-1:0] candidate;

    for (genvar ab = 0; ab < 4; ab++) begin : g_input
      if (BACKWARD) begin : g_backward
        localparam int TO = next_state(state, ab);
        assign candidate[ab] = metric_in[TO] + branch[ab][parity_bit(state, ab)];
      end else begin : g_forward
        localparam int FROM = predecessor(state, ab);
        assign candidate[ab] = metric_in[FROM] + branch[ab][parity_bit(FROM, ab)];
      end
    end

    assign metric_out[state] = max2(
        max2(candidate[0], candidate[1]), max2(candidate[2], candidate[3])
    );
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  if (M < 4) begin : g_width_check
    $error("nks_turbo_dec_acs needs a metric width of at least 4");
  end

endmodule
