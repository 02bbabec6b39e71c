// Ramp rotation, FC estimate, combination and reference-phase turn of each carrier.
module nks_chest_estimate #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    localparam int unsigned Y_W = CFG.fft_width,
    localparam int unsigned YR_W = Y_W + 3,
    localparam int unsigned H_W = Y_W + 2,
    localparam int unsigned K_W = nks_pkg::CARRIER_W
) (
    input logic clk,
    input logic rst_n,

    // Issued carrier
    input logic                  issue_valid,
    input logic        [K_W-1:0] issue_k,
    input logic        [   11:0] issue_angle,
    input logic        [    2:0] issue_frac,
    input logic signed [H_W-1:0] issue_low_re,
    input logic signed [H_W-1:0] issue_low_im,
    input logic signed [H_W-1:0] issue_high_re,
    input logic signed [H_W-1:0] issue_high_im,

    // Bin from the buffer, one cycle after the issue
    input logic [2*Y_W-1:0] bin,

    // Carrier control at the stages that need it
    input logic [2:0] x_angle_s3,
    input logic       fc_only_s6,
    input logic       used_s6,

    input nks_chest_pkg::pass_e pass_kind,
    input logic signed [5:0]    pass_exp_diff,

    output logic signed [YR_W-1:0] s3_y_re,   // ramped bin
    output logic signed [YR_W-1:0] s3_y_im,
    output logic signed [   H_W:0] s7_e_re,   // FC residual
    output logic signed [   H_W:0] s7_e_im,
    output logic signed [ H_W-1:0] s10_h_re,  // turned estimate
    output logic signed [ H_W-1:0] s10_h_im
);

  import nks_chest_pkg::*;

  // ---------------------------------------------------------------------------
  // RAMP ROTATION
  // ---------------------------------------------------------------------------
  logic        [ 2:0] carrier_phase;
  logic signed [16:0] s1_cos;
  logic signed [16:0] s1_sin;

  nks_chest_sincos u_ramp (
      .clk    (clk),
      .en     (issue_valid),
      .angle  (issue_angle),
      .cos_out(s1_cos),
      .sin_out(s1_sin)
  );

  nks_rom #(
      .DEPTH(nks_ref_phase_pkg::REF_PHASE_DEPTH),
      .WIDTH(3),
      .TABLE(nks_ref_phase_pkg::REF_PHASE)
  ) u_phase (
      .clk  (clk),
      .en   (issue_valid),
      .addr (issue_k),
      .rdata(carrier_phase)
  );

  // Stage 1: bin, rotation, interpolation inputs
  logic signed [H_W-1:0] s1_low_re;
  logic signed [H_W-1:0] s1_low_im;
  logic signed [H_W-1:0] s1_high_re;
  logic signed [H_W-1:0] s1_high_im;
  logic        [    2:0] s1_frac;
  logic signed [Y_W-1:0] s1_y_re;
  logic signed [Y_W-1:0] s1_y_im;

  always_ff @(posedge clk) begin
    s1_low_re  <= issue_low_re;
    s1_low_im  <= issue_low_im;
    s1_high_re <= issue_high_re;
    s1_high_im <= issue_high_im;
    s1_frac    <= issue_frac;
  end

  assign s1_y_re = bin[Y_W-1:0];
  assign s1_y_im = bin[2*Y_W-1:Y_W];

  // Stage 2: rotation products and the interpolated preamble estimate
  logic signed [Y_W+16:0] s2_re_cos;
  logic signed [Y_W+16:0] s2_im_sin;
  logic signed [Y_W+16:0] s2_re_sin;
  logic signed [Y_W+16:0] s2_im_cos;
  logic signed [ H_W-1:0] s2_interp_re;
  logic signed [ H_W-1:0] s2_interp_im;
  logic        [     2:0] s2_phase;

  always_ff @(posedge clk) begin
    s2_re_cos <= s1_y_re * s1_cos;
    s2_im_sin <= s1_y_im * s1_sin;
    s2_re_sin <= s1_y_re * s1_sin;
    s2_im_cos <= s1_y_im * s1_cos;
    s2_interp_re <= H_W'(round_shift(
        WIDE'(s1_low_re) * WIDE'(8 - int'(s1_frac)) + WIDE'(s1_high_re) * WIDE'(s1_frac), 3
    ));
    s2_interp_im <= H_W'(round_shift(
        WIDE'(s1_low_im) * WIDE'(8 - int'(s1_frac)) + WIDE'(s1_high_im) * WIDE'(s1_frac), 3
    ));
    s2_phase <= carrier_phase;
  end

  // Stage 3: ramped bin
  logic signed [H_W-1:0] s3_interp_re;
  logic signed [H_W-1:0] s3_interp_im;
  logic        [    2:0] s3_phase;

  always_ff @(posedge clk) begin
    s3_y_re <= YR_W'(round_shift(WIDE'(s2_re_cos) - WIDE'(s2_im_sin), 12));
    s3_y_im <= YR_W'(round_shift(WIDE'(s2_re_sin) + WIDE'(s2_im_cos), 12));
    s3_interp_re <= s2_interp_re;
    s3_interp_im <= s2_interp_im;
    s3_phase <= s2_phase;
  end

  // ---------------------------------------------------------------------------
  // FC ESTIMATE AND COMBINATION
  // ---------------------------------------------------------------------------
  // Stage 4: quarter turn by the transmitted point's angle, then the -pi/4 part
  logic        [     2:0] point_angle;
  logic signed [  YR_W:0] turn_re;
  logic signed [  YR_W:0] turn_im;
  logic signed [YR_W+1:0] s4_g_re;
  logic signed [YR_W+1:0] s4_g_im;
  logic                   s4_odd;
  logic signed [ H_W-1:0] s4_interp_re;
  logic signed [ H_W-1:0] s4_interp_im;
  logic        [     2:0] phase_pipe   [4:7];

  assign point_angle = s3_phase + x_angle_s3;

  always_comb begin
    unique case (point_angle[2:1])
      2'd0: begin
        turn_re = (YR_W + 1)'(s3_y_re);
        turn_im = (YR_W + 1)'(s3_y_im);
      end
      2'd1: begin
        turn_re = (YR_W + 1)'(s3_y_im);
        turn_im = -(YR_W + 1)'(s3_y_re);
      end
      2'd2: begin
        turn_re = -(YR_W + 1)'(s3_y_re);
        turn_im = -(YR_W + 1)'(s3_y_im);
      end
      default: begin
        turn_re = -(YR_W + 1)'(s3_y_im);
        turn_im = (YR_W + 1)'(s3_y_re);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    s4_odd <= point_angle[0];
    if (point_angle[0]) begin
      s4_g_re <= (YR_W + 2)'(turn_re) + (YR_W + 2)'(turn_im);
      s4_g_im <= (YR_W + 2)'(turn_im) - (YR_W + 2)'(turn_re);
    end else begin
      s4_g_re <= (YR_W + 2)'(turn_re);
      s4_g_im <= (YR_W + 2)'(turn_im);
    end
    s4_interp_re  <= s3_interp_re;
    s4_interp_im  <= s3_interp_im;
    phase_pipe[4] <= s3_phase;
    for (int s = 5; s <= 7; s++) begin
      phase_pipe[s] <= phase_pipe[s-1];
    end
  end

  // Stage 5: scale by 1/sqrt(2) or 1
  logic signed [YR_W+18:0] s5_f_re;
  logic signed [YR_W+18:0] s5_f_im;
  logic signed [  H_W-1:0] s5_interp_re;
  logic signed [  H_W-1:0] s5_interp_im;

  always_ff @(posedge clk) begin
    s5_f_re <= s4_g_re * $signed({1'b0, s4_odd ? 16'(HALF_ROOT) : 16'd32768});
    s5_f_im <= s4_g_im * $signed({1'b0, s4_odd ? 16'(HALF_ROOT) : 16'd32768});
    s5_interp_re <= s4_interp_re;
    s5_interp_im <= s4_interp_im;
  end

  // Stage 6: FC estimate on the preamble's exponent
  logic signed [H_W-1:0] s6_f_re;
  logic signed [H_W-1:0] s6_f_im;
  logic signed [H_W-1:0] s6_interp_re;
  logic signed [H_W-1:0] s6_interp_im;

  always_ff @(posedge clk) begin
    s6_f_re <= H_W'(scale(
        saturate(round_shift(WIDE'(s5_f_re), 15), H_W + 4), int'(pass_exp_diff), H_W
    ));
    s6_f_im <= H_W'(scale(
        saturate(round_shift(WIDE'(s5_f_im), 15), H_W + 4), int'(pass_exp_diff), H_W
    ));
    s6_interp_re <= s5_interp_re;
    s6_interp_im <= s5_interp_im;
  end

  // Stage 7: estimate used for the coefficient, and the residual
  logic signed [H_W-1:0] s7_h_re;
  logic signed [H_W-1:0] s7_h_im;
  logic signed [H_W-1:0] previous_re;
  logic signed [H_W-1:0] previous_im;

  always_ff @(posedge clk) begin
    if (pass_kind != PASS_REFINE) begin
      s7_h_re <= s6_interp_re;
      s7_h_im <= s6_interp_im;
    end else if (fc_only_s6) begin
      s7_h_re <= s6_f_re;
      s7_h_im <= s6_f_im;
    end else begin
      s7_h_re <= H_W'(WIDE'(s6_interp_re) + round_shift(
          WIDE'(s6_f_re) - WIDE'(s6_interp_re), FC_SHARE_SHIFT
      ));
      s7_h_im <= H_W'(WIDE'(s6_interp_im) + round_shift(
          WIDE'(s6_f_im) - WIDE'(s6_interp_im), FC_SHARE_SHIFT
      ));
    end
    if (fc_only_s6) begin
      s7_e_re <= (H_W + 1)'(s6_f_re) - (H_W + 1)'(previous_re);
      s7_e_im <= (H_W + 1)'(s6_f_im) - (H_W + 1)'(previous_im);
    end else begin
      s7_e_re <= (H_W + 1)'(s6_f_re) - (H_W + 1)'(s6_interp_re);
      s7_e_im <= (H_W + 1)'(s6_f_im) - (H_W + 1)'(s6_interp_im);
    end
    if (used_s6) begin
      previous_re <= s6_f_re;
      previous_im <= s6_f_im;
    end
  end

  // Stages 8 to 10: the channel turned by the carrier's reference phase, so
  // that the coefficient also removes the mapper's rotation
  logic signed [ H_W+1:0] s8_t_re;
  logic signed [ H_W+1:0] s8_t_im;
  logic                   s8_odd;
  logic signed [H_W+18:0] s9_t_re;
  logic signed [H_W+18:0] s9_t_im;
  logic signed [   H_W:0] phase_re;
  logic signed [   H_W:0] phase_im;

  always_comb begin
    unique case (phase_pipe[7][2:1])
      2'd0: begin
        phase_re = (H_W + 1)'(s7_h_re);
        phase_im = (H_W + 1)'(s7_h_im);
      end
      2'd1: begin
        phase_re = -(H_W + 1)'(s7_h_im);
        phase_im = (H_W + 1)'(s7_h_re);
      end
      2'd2: begin
        phase_re = -(H_W + 1)'(s7_h_re);
        phase_im = -(H_W + 1)'(s7_h_im);
      end
      default: begin
        phase_re = (H_W + 1)'(s7_h_im);
        phase_im = -(H_W + 1)'(s7_h_re);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    s8_odd <= phase_pipe[7][0];
    if (phase_pipe[7][0]) begin
      s8_t_re <= (H_W + 2)'(phase_re) - (H_W + 2)'(phase_im);
      s8_t_im <= (H_W + 2)'(phase_re) + (H_W + 2)'(phase_im);
    end else begin
      s8_t_re <= (H_W + 2)'(phase_re);
      s8_t_im <= (H_W + 2)'(phase_im);
    end
    s9_t_re  <= s8_t_re * $signed({1'b0, s8_odd ? 16'(HALF_ROOT) : 16'd32768});
    s9_t_im  <= s8_t_im * $signed({1'b0, s8_odd ? 16'(HALF_ROOT) : 16'd32768});
    s10_h_re <= H_W'(saturate(round_shift(WIDE'(s9_t_re), 15), H_W));
    s10_h_im <= H_W'(saturate(round_shift(WIDE'(s9_t_im), 15), H_W));
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_issue_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(issue_valid));

  a_angle_known :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !$isunknown(
      {issue_angle, issue_k}
  ));

endmodule
