// Decision-directed sample-clock phase detector and loop update.
module nks_chest_track #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    localparam int unsigned Z_W = CFG.eq_width,
    localparam int unsigned K_W = nks_pkg::CARRIER_W,
    localparam int unsigned SLOPE_W = 24,
    localparam int unsigned DRIFT_W = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                  in_valid,
    input logic                  in_used,
    input logic                  in_end,
    input logic signed [Z_W-1:0] in_re,
    input logic signed [Z_W-1:0] in_im,
    input logic        [    3:0] in_code,
    input logic        [K_W-1:0] in_k,
    input logic                  enable,    // payload or sound symbol, not erased
    input logic                  band,

    output logic                      update_valid,
    output logic signed [DRIFT_W-1:0] update_drift,
    output logic signed [SLOPE_W-1:0] update_slope,
    output logic                      busy
);

  import nks_chest_pkg::*;

  localparam int unsigned STAGES = 7;
  localparam int unsigned ACC_W = 40;

  logic [STAGES-1:0] valid;
  logic [STAGES-1:0] use_carrier;
  logic [STAGES-1:0] finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
      use_carrier <= '0;
      finish <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], in_valid};
      use_carrier <= {use_carrier[STAGES-2:0], in_valid && in_used && enable};
      finish <= {finish[STAGES-2:0], in_valid && in_end && enable};
    end
  end

  // ---------------------------------------------------------------------------
  // SLICER
  // ---------------------------------------------------------------------------
  logic signed [Z_W+15:0] t1_grid_re;
  logic signed [Z_W+15:0] t1_grid_im;
  logic        [     3:0] t1_code;
  logic        [ K_W-1:0] k_pipe     [1:6];

  always_ff @(posedge clk) begin
    t1_grid_re <= in_re * $signed({1'b0, grid_gain(in_code)});
    t1_grid_im <= in_im * $signed({1'b0, grid_gain(in_code)});
    t1_code <= in_code;
    k_pipe[1] <= in_k;
    for (int s = 2; s <= 6; s++) begin
      k_pipe[s] <= k_pipe[s-1];
    end
  end

  logic signed [17:0] grid_re;
  logic signed [17:0] grid_im;
  logic signed [17:0] t2_grid_re;
  logic signed [17:0] t2_grid_im;
  logic signed [ 7:0] t2_level_re;
  logic signed [ 7:0] t2_level_im;
  logic        [ 3:0] t2_code;

  assign grid_re = 18'((t1_grid_re + (Z_W + 16)'(2048)) >>> 12);
  assign grid_im = 18'((t1_grid_im + (Z_W + 16)'(2048)) >>> 12);

  always_ff @(posedge clk) begin
    t2_grid_re <= grid_re;
    t2_grid_im <= grid_im;
    t2_level_re <= slice(grid_re, rail_bits_i(t1_code));
    t2_level_im <= slice(grid_im, rail_bits_q(t1_code));
    t2_code <= t1_code;
  end

  // ---------------------------------------------------------------------------
  // PHASE ERROR
  // ---------------------------------------------------------------------------
  logic signed [     25:0] t3_cross_a;
  logic signed [     25:0] t3_cross_b;
  logic        [      3:0] t3_code;
  logic signed [     26:0] t4_cross;
  logic        [     16:0] t4_scale;
  logic signed [     44:0] t5_product;
  logic signed [     15:0] t6_error;
  logic signed [     27:0] t7_moment;
  logic signed [ACC_W-1:0] moment_sum;

  always_ff @(posedge clk) begin
    t3_cross_a <= t2_grid_im * t2_level_re;
    t3_cross_b <= t2_grid_re * t2_level_im;
    t3_code <= t2_code;
    t4_cross <= 27'(t3_cross_a) - 27'(t3_cross_b);
    t4_scale <= energy_scale(t3_code);
    t5_product <= t4_cross * $signed({1'b0, t4_scale});
    t6_error <= 16'(saturate(round_shift(WIDE'(t5_product), 16), 16));
    t7_moment <= t6_error * $signed({1'b0, k_pipe[6]});
  end

  // ---------------------------------------------------------------------------
  // LOOP UPDATE
  // ---------------------------------------------------------------------------
  logic signed [ACC_W+8:0] gain_product;
  logic                    gain_valid;
  int                      sum_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moment_sum   <= '0;
      gain_valid   <= 1'b0;
      update_valid <= 1'b0;
    end else begin
      gain_valid   <= finish[STAGES-1];
      update_valid <= gain_valid;
      if (finish[STAGES-1]) begin
        moment_sum <= '0;
      end else if (use_carrier[STAGES-1]) begin
        moment_sum <= moment_sum + ACC_W'(t7_moment);
      end
    end
  end

  // The last carrier's moment is added here, in the cycle that closes the symbol.
  logic signed [ACC_W-1:0] closing_sum;

  assign closing_sum = use_carrier[STAGES-1] ? moment_sum + ACC_W'(t7_moment) : moment_sum;

  always_ff @(posedge clk) begin
    gain_product <= (ACC_W + 9)'(closing_sum) * (ACC_W + 9)'(LOOP_GAIN);
  end

  assign sum_shift = band ? SUM_SQUARES_50M : SUM_SQUARES_30M;

  always_ff @(posedge clk) begin
    update_drift <= -DRIFT_W'(round_shift(WIDE'(gain_product), sum_shift - 13));
    update_slope <= -SLOPE_W'(round_shift(WIDE'(gain_product), sum_shift - 12));
  end

  assign busy = |valid || gain_valid || update_valid;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_one_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) finish[STAGES-1] |=> !finish[STAGES-1]);

endmodule
