// Extrinsic values and hard decision of one symbol from its forward and backward metrics.
module nks_turbo_dec_extr #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    localparam int unsigned M = CFG.metric_width,
    localparam int unsigned C = CFG.llr_acc_width,
    localparam int unsigned E = CFG.ext_width
) (
    input logic clk,

    // Stage 1 inputs
    input logic        [  7:0][M-1:0] alpha,
    input logic        [  7:0][M-1:0] beta,
    input logic signed [C-1:0]        llr_a,
    input logic signed [C-1:0]        llr_b,
    input logic signed [C-1:0]        llr_y,
    input logic signed [  2:0][E-1:0] apriori, // ab = 01, 10, 11

    // Stage 6 outputs
    output logic signed [2:0][E-1:0] extrinsic,
    output logic        [1:0]        decision    // {a, b}
);

  import nks_turbo_dec_pkg::*;

  localparam int unsigned SUM_W = M + 2;  // a(S') + b(S) - y * lY
  localparam int unsigned RAW_W = M + 3;  // u(ab)
  localparam int unsigned POST_W = M + 5;  // d(ab)
  localparam int unsigned SCALED_W = RAW_W + 2;
  localparam logic signed [E-1:0] EXT_MAX = E'((1 << (E - 1)) - 1);

  // ---------------------------------------------------------------------------
  // STAGE 1: METRICS RELATIVE TO STATE 0
  // ---------------------------------------------------------------------------
  logic signed [M-1:0] alpha_rel[NUM_STATES];
  logic signed [M-1:0] beta_rel[NUM_STATES];
  logic signed [C-1:0] llr_a_1;
  logic signed [C-1:0] llr_b_1;
  logic signed [C-1:0] llr_y_1;
  logic signed [E-1:0] apriori_1[3];

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_STATES; s++) begin
      alpha_rel[s] <= alpha[s] - alpha[0];
      beta_rel[s]  <= beta[s] - beta[0];
    end
    llr_a_1 <= llr_a;
    llr_b_1 <= llr_b;
    llr_y_1 <= llr_y;
    for (int k = 0; k < 3; k++) begin
      apriori_1[k] <= $signed(apriori[k]);
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: TRANSITION SUMS AND A-POSTERIORI OFFSETS
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] transition_sum[4][NUM_STATES];  // [ab][predecessor state]
  logic signed [POST_W-1:0] offset_2[4];  // apr(ab) - a*lA - b*lB

  always_ff @(posedge clk) begin
    for (int ab = 0; ab < 4; ab++) begin
      for (int s = 0; s < NUM_STATES; s++) begin
        logic signed [SUM_W-1:0] sum;
        sum = SUM_W'(alpha_rel[s]) + SUM_W'(beta_rel[next_state(s, ab)]);
        if (parity_bit(s, ab) != 0) begin
          sum = sum - SUM_W'(llr_y_1);
        end
        transition_sum[ab][s] <= sum;
      end
    end

    offset_2[0] <= '0;
    offset_2[1] <= POST_W'(apriori_1[0]) - POST_W'(llr_b_1);
    offset_2[2] <= POST_W'(apriori_1[1]) - POST_W'(llr_a_1);
    offset_2[3] <= POST_W'(apriori_1[2]) - POST_W'(llr_a_1) - POST_W'(llr_b_1);
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: FIRST TWO COMPARE LEVELS
  // ---------------------------------------------------------------------------
  function automatic logic signed [SUM_W-1:0] larger(logic signed [SUM_W-1:0] x,
                                                     logic signed [SUM_W-1:0] y);
    return (x >= y) ? x : y;
  endfunction

  logic signed [SUM_W-1:0] pair_max[4][4];
  logic signed [SUM_W-1:0] partial_max[4][2];
  logic signed [POST_W-1:0] offset_3[4];

  always_comb begin
    for (int ab = 0; ab < 4; ab++) begin
      for (int k = 0; k < 4; k++) begin
        pair_max[ab][k] = larger(transition_sum[ab][2*k], transition_sum[ab][2*k+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int ab = 0; ab < 4; ab++) begin
      partial_max[ab][0] <= larger(pair_max[ab][0], pair_max[ab][1]);
      partial_max[ab][1] <= larger(pair_max[ab][2], pair_max[ab][3]);
    end
    offset_3 <= offset_2;
  end

  // ---------------------------------------------------------------------------
  // STAGE 4: BEST TRANSITION PER INPUT AND RAW EXTRINSIC
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] best[4];
  logic signed [RAW_W-1:0] raw_4[4];
  logic signed [POST_W-1:0] offset_4[4];

  always_comb begin
    for (int ab = 0; ab < 4; ab++) begin
      best[ab] = larger(partial_max[ab][0], partial_max[ab][1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int ab = 0; ab < 4; ab++) begin
      raw_4[ab] <= RAW_W'(best[ab]) - RAW_W'(best[0]);
    end
    offset_4 <= offset_3;
  end

  // ---------------------------------------------------------------------------
  // STAGE 5: SCALING AND A-POSTERIORI VALUES
  // ---------------------------------------------------------------------------
  logic signed [E-1:0] extrinsic_5[3];
  logic signed [POST_W-1:0] posterior_5[4];

  always_ff @(posedge clk) begin
    posterior_5[0] <= '0;
    for (int ab = 1; ab < 4; ab++) begin
      logic signed [SCALED_W-1:0] triple;
      logic signed [SCALED_W-1:0] scaled;
      triple = SCALED_W'(raw_4[ab]) + (SCALED_W'(raw_4[ab]) <<< 1);
      scaled = triple >>> 2;
      if (scaled > SCALED_W'(EXT_MAX)) begin
        extrinsic_5[ab-1] <= EXT_MAX;
      end else if (scaled < -SCALED_W'(EXT_MAX)) begin
        extrinsic_5[ab-1] <= -EXT_MAX;
      end else begin
        extrinsic_5[ab-1] <= E'(scaled);
      end
      posterior_5[ab] <= POST_W'(raw_4[ab]) + offset_4[ab];
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 6: DECISION
  // ---------------------------------------------------------------------------
  // Ties go to the lower input index, so 00 wins when all four are equal.
  logic signed [POST_W-1:0] low_best;
  logic signed [POST_W-1:0] high_best;
  logic [1:0] low_index;
  logic [1:0] high_index;

  always_comb begin
    low_index  = (posterior_5[1] > posterior_5[0]) ? 2'd1 : 2'd0;
    low_best   = posterior_5[low_index];
    high_index = (posterior_5[3] > posterior_5[2]) ? 2'd3 : 2'd2;
    high_best  = posterior_5[high_index];
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 3; k++) begin
      extrinsic[k] <= extrinsic_5[k];
    end
    decision <= (high_best > low_best) ? high_index : low_index;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  if (E < 3 || M < C + 2) begin : g_width_check
    $error("nks_turbo_dec_extr needs ext_width of 3 or more and metric_width of llr_acc_width + 2");
  end

endmodule
