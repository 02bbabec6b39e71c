// Equalizer coefficient conj(H) / |H|^2 by a seeded Newton-Raphson step.
module nks_chest_recip #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    localparam int unsigned H_W = CFG.fft_width + 2,
    localparam int unsigned C_W = CFG.fft_width,
    localparam int unsigned POWER_W = 2 * H_W,
    localparam int unsigned LATENCY = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                  in_valid,
    input logic signed [H_W-1:0] in_re,
    input logic signed [H_W-1:0] in_im,

    output logic                            out_valid,
    output logic signed           [C_W-1:0] out_re,
    output logic signed           [C_W-1:0] out_im,
    output logic                  [    5:0] out_log,    // p = floor(log2 |H|^2)
    output nks_chest_pkg::float_t           out_power
);

  import nks_chest_pkg::*;

  localparam int unsigned X_W = 17;  // 1.16

  logic [LATENCY-1:0] valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid[LATENCY-1];

  // ---------------------------------------------------------------------------
  // POWER
  // ---------------------------------------------------------------------------
  logic        [POWER_W-1:0] square_re;
  logic        [POWER_W-1:0] square_im;
  logic signed [    H_W-1:0] h1_re;
  logic signed [    H_W-1:0] h1_im;
  logic        [  POWER_W:0] power;
  logic signed [    H_W-1:0] h2_re;
  logic signed [    H_W-1:0] h2_im;

  always_ff @(posedge clk) begin
    square_re <= POWER_W'(in_re * in_re);
    square_im <= POWER_W'(in_im * in_im);
    h1_re <= in_re;
    h1_im <= in_im;
    power <= (POWER_W + 1)'(square_re) + (POWER_W + 1)'(square_im);
    h2_re <= h1_re;
    h2_im <= h1_im;
  end

  // ---------------------------------------------------------------------------
  // NORMALIZE
  // ---------------------------------------------------------------------------
  int                    top;
  logic        [X_W-1:0] norm;
  logic        [X_W-1:0] n3_x;
  logic        [    5:0] n3_log;
  float_t                n3_power;
  logic signed [H_W-1:0] n3_re;
  logic signed [H_W-1:0] n3_im;

  always_comb begin
    top = 0;
    for (int i = 0; i <= POWER_W; i++) begin
      if (power[i]) begin
        top = i;
      end
    end
    if (top >= 16) begin
      norm = X_W'(power >> (top - 16));
    end else begin
      norm = X_W'(power << (16 - top));
    end
  end

  always_ff @(posedge clk) begin
    n3_x <= norm;
    n3_log <= 6'(top);
    n3_power <= to_float(FLOAT_IN_W'(power));
    n3_re <= h2_re;
    n3_im <= h2_im;
  end

  // ---------------------------------------------------------------------------
  // NEWTON-RAPHSON STEP
  // ---------------------------------------------------------------------------
  logic        [  X_W-1:0] seed;
  logic        [  X_W-1:0] n4_seed;
  logic        [2*X_W-1:0] n4_product;
  logic        [  X_W-1:0] n5_seed;
  logic        [    X_W:0] n5_error;
  logic        [2*X_W+1:0] n6_product;
  logic        [  X_W-1:0] recip;

  logic        [      5:0] log_pipe   [4:7];
  float_t                  power_pipe [4:7];
  logic signed [  H_W-1:0] re_pipe    [4:6];
  logic signed [  H_W-1:0] im_pipe    [4:6];

  assign seed = nks_chest_tables_pkg::SEED[n3_x[15:10]];

  always_ff @(posedge clk) begin
    n4_seed <= seed;
    n4_product <= n3_x * seed;
    n5_seed <= n4_seed;
    n5_error <= (X_W + 1)'(131072) - (X_W + 1)'((n4_product + (2 * X_W)'(32768)) >> 16);
    n6_product <= (2 * X_W + 2)'(n5_seed * n5_error);

    log_pipe[4] <= n3_log;
    power_pipe[4] <= n3_power;
    re_pipe[4] <= n3_re;
    im_pipe[4] <= n3_im;
    for (int s = 5; s <= 7; s++) begin
      log_pipe[s]   <= log_pipe[s-1];
      power_pipe[s] <= power_pipe[s-1];
    end
    for (int s = 5; s <= 6; s++) begin
      re_pipe[s] <= re_pipe[s-1];
      im_pipe[s] <= im_pipe[s-1];
    end
  end

  assign recip = X_W'((n6_product + (2 * X_W + 2)'(32768)) >> 16);

  // ---------------------------------------------------------------------------
  // COEFFICIENT
  // ---------------------------------------------------------------------------
  logic signed [H_W+X_W:0] n7_re;
  logic signed [H_W+X_W:0] n7_im;
  int                      shift;

  always_ff @(posedge clk) begin
    n7_re <= re_pipe[6] * $signed({1'b0, recip});
    n7_im <= -(im_pipe[6] * $signed({1'b0, recip}));
  end

  assign shift = int'(log_pipe[7][5:1]) + 2;

  always_ff @(posedge clk) begin
    out_re <= C_W'(saturate(round_shift(WIDE'(n7_re), shift), C_W));
    out_im <= C_W'(saturate(round_shift(WIDE'(n7_im), shift), C_W));
    out_log <= log_pipe[7];
    out_power <= power_pipe[7];
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_seed_near_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid[4] && power_pipe[5].zero == 1'b0 |-> n5_error > (X_W + 1)'(65000) && n5_error < (X_W + 1)'(66100));

endmodule
