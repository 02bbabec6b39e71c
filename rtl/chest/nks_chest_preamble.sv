// Preamble estimate on the SYNCP carriers, captured as the FFT delivers it.
module nks_chest_preamble #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    localparam int unsigned Y_W = CFG.fft_width,
    localparam int unsigned H_W = CFG.fft_width + 2,
    localparam int unsigned SLOPE_W = 24
) (
    input logic clk,
    input logic rst_n,

    input logic                                fft_valid,
    input logic signed [              Y_W-1:0] fft_re,
    input logic signed [              Y_W-1:0] fft_im,
    input logic        [nks_pkg::FFT_LOG2-1:0] fft_bin,
    input logic                                fft_last,
    input fft_tok_t                            fft_tok,

    input logic signed [SLOPE_W-1:0] slope_in,

    // Estimate of the current half, read by the walker
    output logic current_half,
    input logic read_en,
    input logic read_half,
    input logic [7:0] read_m,
    output logic signed [H_W-1:0] read_re,
    output logic signed [H_W-1:0] read_im,

    // Per-half summary
    output nks_chest_pkg::float_t power[2],
    output logic signed [nks_pkg::FFT_EXP_W-1:0] exponent[2],
    output logic signed [SLOPE_W-1:0] slope[2],

    output logic busy
);

  import nks_pkg::*;
  import nks_chest_pkg::*;

  localparam int unsigned ACC_W = 2 * H_W + 8;

  // ---------------------------------------------------------------------------
  // SELECT
  // ---------------------------------------------------------------------------
  logic preamble_sample;
  logic syncp_bin;

  assign preamble_sample = fft_valid && !fft_tok.inverse && fft_tok.sym.kind == SYM_PREAMBLE;
  assign syncp_bin = fft_bin[2:0] == 3'd0 && fft_bin >= FFT_LOG2'(8 * FIRST_SYNCP) &&
      fft_bin <= FFT_LOG2'(LAST_SYNCP_CARRIER);

  // ---------------------------------------------------------------------------
  // PIPELINE
  // ---------------------------------------------------------------------------
  // Bin, its phase and its window turn
  logic                        s1_valid;
  logic                        s1_last;
  logic signed [      Y_W-1:0] s1_re;
  logic signed [      Y_W-1:0] s1_im;
  logic        [          7:0] s1_m;
  logic        [          2:0] s1_phase;
  logic        [          8:0] s1_turn;
  logic        [          8:0] turn_step;

  // Turn stages: the block is aligned with the FC window, which leaves carrier
  // 8m turned by m * (G - 504) / 512 against the window-free estimate.
  logic                        t2_valid;
  logic                        t2_last;
  logic                        t3_valid;
  logic                        t3_last;
  logic                        t4_valid;
  logic                        t4_last;
  logic signed [      Y_W-1:0] t2_re;
  logic signed [      Y_W-1:0] t2_im;
  logic        [          7:0] t2_m;
  logic        [          2:0] t2_phase;
  logic signed [         16:0] t2_cos;
  logic signed [         16:0] t2_sin;
  logic signed [     Y_W+16:0] t3_re_cos;
  logic signed [     Y_W+16:0] t3_im_sin;
  logic signed [     Y_W+16:0] t3_re_sin;
  logic signed [     Y_W+16:0] t3_im_cos;
  logic        [          7:0] t3_m;
  logic        [          2:0] t3_phase;
  logic signed [        Y_W:0] t4_re;
  logic signed [        Y_W:0] t4_im;
  logic        [          7:0] t4_m;
  logic        [          2:0] t4_phase;

  // Quarter turn, then sum or product
  logic                        s2_valid;
  logic                        s2_last;
  logic                        s2_odd;
  logic        [          7:0] s2_m;
  logic signed [     H_W+14:0] s2_re;
  logic signed [     H_W+14:0] s2_im;

  // Estimate written
  logic                        s3_valid;
  logic                        s3_last;
  logic signed [      H_W-1:0] s3_re;
  logic signed [      H_W-1:0] s3_im;

  // Power
  logic                        s4_valid;
  logic                        s4_last;
  logic        [    2*H_W-1:0] s4_square_re;
  logic        [    2*H_W-1:0] s4_square_im;

  logic                        s5_last;
  logic        [    ACC_W-1:0] power_sum;
  logic                        write_half;
  logic signed [FFT_EXP_W-1:0] block_exponent;
  logic signed [  SLOPE_W-1:0] block_slope;

  nks_rom #(
      .DEPTH(nks_ref_phase_pkg::REF_PHASE_DEPTH),
      .WIDTH(3),
      .TABLE(nks_ref_phase_pkg::REF_PHASE)
  ) u_phase (
      .clk  (clk),
      .en   (preamble_sample),
      .addr (fft_bin[CARRIER_W-1:0]),
      .rdata(s1_phase)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_last  <= 1'b0;
      t2_valid <= 1'b0;
      t2_last  <= 1'b0;
      t3_valid <= 1'b0;
      t3_last  <= 1'b0;
      t4_valid <= 1'b0;
      t4_last  <= 1'b0;
      s2_valid <= 1'b0;
      s2_last  <= 1'b0;
      s3_valid <= 1'b0;
      s3_last  <= 1'b0;
      s4_valid <= 1'b0;
      s4_last  <= 1'b0;
      s5_last  <= 1'b0;
    end else begin
      s1_valid <= preamble_sample && syncp_bin;
      s1_last  <= preamble_sample && fft_last;
      t2_valid <= s1_valid;
      t2_last  <= s1_last;
      t3_valid <= t2_valid;
      t3_last  <= t2_last;
      t4_valid <= t3_valid;
      t4_last  <= t3_last;
      s2_valid <= t4_valid;
      s2_last  <= t4_last;
      s3_valid <= s2_valid;
      s3_last  <= s2_last;
      s4_valid <= s3_valid;
      s4_last  <= s3_last;
      s5_last  <= s4_last;
    end
  end

  assign turn_step = 9'(WINDOW_TURN + 8) - 9'(fft_tok.sym.gi);

  always_ff @(posedge clk) begin
    if (preamble_sample) begin
      s1_re <= fft_re;
      s1_im <= fft_im;
      s1_m <= 8'(fft_bin >> 3);
      s1_turn <= 9'(fft_bin[10:3] * turn_step);
      block_exponent <= fft_tok.exponent;
      block_slope <= slope_in;
    end
  end

  nks_chest_sincos u_turn (
      .clk    (clk),
      .en     (s1_valid),
      .angle  ({s1_turn, 3'd0}),
      .cos_out(t2_cos),
      .sin_out(t2_sin)
  );

  always_ff @(posedge clk) begin
    t2_re <= s1_re;
    t2_im <= s1_im;
    t2_m <= s1_m;
    t2_phase <= s1_phase;
  end

  always_ff @(posedge clk) begin
    t3_re_cos <= t2_re * t2_cos;
    t3_im_sin <= t2_im * t2_sin;
    t3_re_sin <= t2_re * t2_sin;
    t3_im_cos <= t2_im * t2_cos;
    t3_m <= t2_m;
    t3_phase <= t2_phase;
    t4_re <= (Y_W + 1)'(round_shift(WIDE'(t3_re_cos) - WIDE'(t3_im_sin), 14));
    t4_im <= (Y_W + 1)'(round_shift(WIDE'(t3_re_sin) + WIDE'(t3_im_cos), 14));
    t4_m <= t3_m;
    t4_phase <= t3_phase;
  end

  // Quarter turn by (-j)^q, then the -pi/4 rotation for odd phases
  logic signed [Y_W+1:0] turn_re;
  logic signed [Y_W+1:0] turn_im;

  always_comb begin
    unique case (t4_phase[2:1])
      2'd0: begin
        turn_re = (Y_W + 2)'(t4_re);
        turn_im = (Y_W + 2)'(t4_im);
      end
      2'd1: begin
        turn_re = (Y_W + 2)'(t4_im);
        turn_im = -(Y_W + 2)'(t4_re);
      end
      2'd2: begin
        turn_re = -(Y_W + 2)'(t4_re);
        turn_im = -(Y_W + 2)'(t4_im);
      end
      default: begin
        turn_re = -(Y_W + 2)'(t4_im);
        turn_im = (Y_W + 2)'(t4_re);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    s2_m   <= t4_m;
    s2_odd <= t4_phase[0];
    if (t4_phase[0]) begin
      s2_re <= (H_W + 15)'(turn_re) + (H_W + 15)'(turn_im);
      s2_im <= (H_W + 15)'(turn_im) - (H_W + 15)'(turn_re);
    end else begin
      s2_re <= (H_W + 15)'(turn_re) * (H_W + 15)'(SYNCP_SCALE);
      s2_im <= (H_W + 15)'(turn_im) * (H_W + 15)'(SYNCP_SCALE);
    end
  end

  logic signed [H_W-1:0] estimate_re;
  logic signed [H_W-1:0] estimate_im;

  assign estimate_re = H_W'(saturate(s2_odd ? WIDE'(s2_re) : round_shift(WIDE'(s2_re), 13), H_W));
  assign estimate_im = H_W'(saturate(s2_odd ? WIDE'(s2_im) : round_shift(WIDE'(s2_im), 13), H_W));

  always_ff @(posedge clk) begin
    s3_re <= estimate_re;
    s3_im <= estimate_im;
    s4_square_re <= (2 * H_W)'(s3_re * s3_re);
    s4_square_im <= (2 * H_W)'(s3_im * s3_im);
  end

  // ---------------------------------------------------------------------------
  // STORE
  // ---------------------------------------------------------------------------
  logic [2*H_W-1:0] read_word;

  nks_ram_1r1w #(
      .DEPTH(512),
      .WIDTH(2 * H_W)
  ) u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (s2_valid),
      .waddr({write_half, s2_m}),
      .wdata({estimate_im, estimate_re}),
      .ren  (read_en),
      .raddr({read_half, read_m}),
      .rdata(read_word)
  );

  assign read_re = read_word[H_W-1:0];
  assign read_im = read_word[2*H_W-1:H_W];

  // ---------------------------------------------------------------------------
  // SUMMARY
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_sum <= '0;
      write_half <= 1'b0;
      current_half <= 1'b0;
    end else begin
      if (s5_last) begin
        power_sum <= '0;
        write_half <= !write_half;
        current_half <= write_half;
      end else if (s4_valid) begin
        power_sum <= power_sum + ACC_W'(s4_square_re) + ACC_W'(s4_square_im);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s5_last) begin
      power[write_half] <= to_float(FLOAT_IN_W'(power_sum));
      exponent[write_half] <= block_exponent;
      slope[write_half] <= block_slope;
    end
  end

  assign busy = s1_valid || s1_last || t2_valid || t2_last || t3_valid || t3_last || t4_valid ||
      t4_last || s2_valid || s2_last || s3_valid || s3_last || s4_valid || s4_last || s5_last;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_last_not_with_power :
  assert property (@(posedge clk) disable iff (!rst_n) s5_last |-> !s4_valid);

  a_read_other_half :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && read_en |-> read_half != write_half);

endmodule
