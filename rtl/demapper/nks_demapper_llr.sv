// Max-log LLR pipeline: one equalized carrier in, up to twelve weighted LLRs out.
module nks_demapper_llr #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type tag_t = logic,
    localparam int unsigned EQ_W = CFG.eq_width,
    localparam int unsigned SNR_W = CFG.snr_width,
    localparam int unsigned LLR_W = CFG.llr_width,
    localparam int unsigned MAX_BITS = 12
) (
    input logic clk,
    input logic rst_n,

    input  logic                                 in_valid,
    output logic                                 in_ready,
    input  logic signed [              EQ_W-1:0] in_point_i,
    input  logic signed [              EQ_W-1:0] in_point_q,
    input  logic        [             SNR_W-1:0] in_weight,
    input  logic        [nks_pkg::TM_CODE_W-1:0] in_code,     // 1 to 8, anything else loads no bits
    input  logic                                 in_erased,
    input  tag_t                                 in_tag,

    output logic                                  out_valid,
    input  logic                                  out_ready,
    output logic signed [MAX_BITS-1:0][LLR_W-1:0] out_llr,    // stream order, c[0] in entry 0
    output logic        [         3:0]            out_count,
    output tag_t                                  out_tag
);

  // ---------------------------------------------------------------------------
  // WIDTHS AND CONSTANTS
  // ---------------------------------------------------------------------------
  localparam int unsigned RAIL_BITS = 6;
  localparam int unsigned GAIN_W = 16;  // grid gain, unsigned, top bit clear
  localparam int unsigned PROD_W = EQ_W + GAIN_W;
  localparam int unsigned GRID_SHIFT = EQ_W - 2;  // (EQ_W - 3) + 9 - 8
  localparam int unsigned METRIC_W = 18;
  localparam int unsigned MANT_W = 4;
  localparam int unsigned EXP_W = SNR_W - MANT_W;
  localparam int unsigned FACTOR_W = 13;
  localparam int unsigned WEIGHTED_W = METRIC_W + FACTOR_W;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned STAGES = 6;
  localparam logic signed [LLR_W-1:0] LLR_MAX = LLR_W'((1 << (LLR_W - 1)) - 1);
  localparam logic signed [PROD_W-1:0] GRID_HALF = PROD_W'(1 << (GRID_SHIFT - 1));

  typedef logic signed [METRIC_W-1:0] metric_t;
  typedef logic signed [WEIGHTED_W-1:0] weighted_t;
  typedef metric_t [RAIL_BITS-1:0] rail_metrics_t;

  function automatic logic [GAIN_W-1:0] grid_gain(logic [nks_pkg::TM_CODE_W-1:0] code);
    unique case (code)
      nks_pkg::TM_BPSK:    return 16'd512;
      nks_pkg::TM_QPSK:    return 16'd724;
      nks_pkg::TM_8QAM:    return 16'd1254;
      nks_pkg::TM_16QAM:   return 16'd1619;
      nks_pkg::TM_64QAM:   return 16'd3318;
      nks_pkg::TM_256QAM:  return 16'd6676;
      nks_pkg::TM_1024QAM: return 16'd13371;
      nks_pkg::TM_4096QAM: return 16'd26752;
      default:             return 16'd0;
    endcase
  endfunction

  function automatic logic [7:0] scale_mantissa(logic [nks_pkg::TM_CODE_W-1:0] code);
    unique case (code)
      nks_pkg::TM_BPSK:   return 8'd128;
      nks_pkg::TM_QPSK:   return 8'd128;
      nks_pkg::TM_8QAM:   return 8'd171;
      nks_pkg::TM_16QAM:  return 8'd205;
      nks_pkg::TM_64QAM:  return 8'd195;
      nks_pkg::TM_256QAM: return 8'd193;
      default:            return 8'd192;
    endcase
  endfunction

  function automatic logic [SHIFT_W-1:0] scale_shift(logic [nks_pkg::TM_CODE_W-1:0] code);
    unique case (code)
      nks_pkg::TM_BPSK:    return 5'd4;
      nks_pkg::TM_QPSK:    return 5'd5;
      nks_pkg::TM_8QAM:    return 5'd7;
      nks_pkg::TM_16QAM:   return 5'd8;
      nks_pkg::TM_64QAM:   return 5'd10;
      nks_pkg::TM_256QAM:  return 5'd12;
      nks_pkg::TM_1024QAM: return 5'd14;
      default:             return 5'd16;
    endcase
  endfunction

  // Bits on the I rail; the Q rail has the rest
  function automatic logic [2:0] rail_i_bits(logic [nks_pkg::TM_CODE_W-1:0] code);
    unique case (code)
      nks_pkg::TM_BPSK:    return 3'd1;
      nks_pkg::TM_QPSK:    return 3'd1;
      nks_pkg::TM_8QAM:    return 3'd2;
      nks_pkg::TM_16QAM:   return 3'd2;
      nks_pkg::TM_64QAM:   return 3'd3;
      nks_pkg::TM_256QAM:  return 3'd4;
      nks_pkg::TM_1024QAM: return 3'd5;
      nks_pkg::TM_4096QAM: return 3'd6;
      default:             return 3'd0;
    endcase
  endfunction

  function automatic logic [2:0] rail_q_bits(logic [nks_pkg::TM_CODE_W-1:0] code);
    unique case (code)
      nks_pkg::TM_BPSK:    return 3'd0;
      nks_pkg::TM_QPSK:    return 3'd1;
      nks_pkg::TM_8QAM:    return 3'd1;
      nks_pkg::TM_16QAM:   return 3'd2;
      nks_pkg::TM_64QAM:   return 3'd3;
      nks_pkg::TM_256QAM:  return 3'd4;
      nks_pkg::TM_1024QAM: return 3'd5;
      nks_pkg::TM_4096QAM: return 3'd6;
      default:             return 3'd0;
    endcase
  endfunction

  // Gray PAM threshold of rail bit k, 2^(r-k) on the grid
  function automatic metric_t threshold(logic [2:0] rail_bits, logic [2:0] k);
    logic [3:0] exponent;
    exponent = 4'(rail_bits) + 4'd8 - 4'(k);
    return metric_t'(1) <<< exponent;
  endfunction

  // |x| - t with both signs of x computed side by side
  function automatic metric_t fold(metric_t x, metric_t t);
    metric_t positive;
    metric_t negative;
    positive = x - t;
    negative = ~x - (t - metric_t'(1));
    return x[METRIC_W-1] ? negative : positive;
  endfunction

  // ---------------------------------------------------------------------------
  // PIPELINE CONTROL
  // ---------------------------------------------------------------------------
  logic [STAGES-1:0] stage_valid;
  logic              advance;

  assign advance   = !stage_valid[STAGES-1] || out_ready;
  assign in_ready  = advance;
  assign out_valid = stage_valid[STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (advance) begin
      stage_valid <= {stage_valid[STAGES-2:0], in_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 1: GRID GAIN AND WEIGHT FACTOR
  // ---------------------------------------------------------------------------
  logic signed [  PROD_W-1:0] s1_prod_i;
  logic signed [  PROD_W-1:0] s1_prod_q;
  logic        [FACTOR_W-1:0] s1_factor;
  logic        [ SHIFT_W-1:0] s1_shift_less1;  // s - 1
  logic                       s1_zero;
  logic        [         2:0] s1_bits_i;
  logic        [         2:0] s1_bits_q;
  tag_t                       s1_tag;

  logic        [  MANT_W-1:0] in_mantissa;
  logic        [   EXP_W-1:0] in_exponent;

  assign in_mantissa = in_weight[MANT_W-1:0];
  assign in_exponent = in_weight[SNR_W-1:MANT_W];

  always_ff @(posedge clk) begin
    if (advance) begin
      s1_prod_i      <= in_point_i * $signed({1'b0, grid_gain(in_code)});
      s1_prod_q      <= in_point_q * $signed({1'b0, grid_gain(in_code)});
      s1_factor      <= FACTOR_W'({1'b1, in_mantissa}) * FACTOR_W'(scale_mantissa(in_code));
      s1_shift_less1 <= SHIFT_W'(5'd14 + scale_shift(in_code) - SHIFT_W'(in_exponent));
      s1_zero        <= in_erased || (in_weight == '0);
      s1_bits_i      <= rail_i_bits(in_code);
      s1_bits_q      <= rail_q_bits(in_code);
      s1_tag         <= in_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: ROUND ONTO THE GRID
  // ---------------------------------------------------------------------------
  metric_t                    s2_metric_i;
  metric_t                    s2_metric_q;
  logic        [FACTOR_W-1:0] s2_factor;
  logic        [ SHIFT_W-1:0] s2_shift_less1;
  logic                       s2_zero;
  logic        [         2:0] s2_bits_i;
  logic        [         2:0] s2_bits_q;
  tag_t                       s2_tag;

  // The rounded grid value is the top METRIC_W bits of the sum, and the
  // fraction bits below them are dropped by design.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [  PROD_W-1:0] grid_sum_i;
  logic signed [  PROD_W-1:0] grid_sum_q;
  /* verilator lint_on UNUSEDSIGNAL */
  metric_t                    grid_i;
  metric_t                    grid_q;

  assign grid_sum_i = s1_prod_i + GRID_HALF;
  assign grid_sum_q = s1_prod_q + GRID_HALF;
  assign grid_i     = metric_t'(grid_sum_i >>> GRID_SHIFT);
  assign grid_q     = metric_t'(grid_sum_q >>> GRID_SHIFT);

  always_ff @(posedge clk) begin
    if (advance) begin
      s2_metric_i    <= -grid_i;
      s2_metric_q    <= -grid_q;
      s2_factor      <= s1_factor;
      s2_shift_less1 <= s1_shift_less1;
      s2_zero        <= s1_zero;
      s2_bits_i      <= s1_bits_i;
      s2_bits_q      <= s1_bits_q;
      s2_tag         <= s1_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: BIT METRICS 1 TO 3
  // ---------------------------------------------------------------------------
  rail_metrics_t                s3_rail_i;
  rail_metrics_t                s3_rail_q;
  logic          [FACTOR_W-1:0] s3_factor;
  logic          [ SHIFT_W-1:0] s3_shift_less1;
  logic                         s3_zero;
  logic          [         2:0] s3_bits_i;
  logic          [         2:0] s3_bits_q;
  tag_t                         s3_tag;

  rail_metrics_t                low_i;
  rail_metrics_t                low_q;

  always_comb begin
    low_i    = '0;
    low_q    = '0;
    low_i[0] = s2_metric_i;
    low_q[0] = s2_metric_q;
    for (int unsigned k = 1; k < 4; k++) begin
      low_i[k] = fold(low_i[k-1], threshold(s2_bits_i, 3'(k)));
      low_q[k] = fold(low_q[k-1], threshold(s2_bits_q, 3'(k)));
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s3_rail_i      <= low_i;
      s3_rail_q      <= low_q;
      s3_factor      <= s2_factor;
      s3_shift_less1 <= s2_shift_less1;
      s3_zero        <= s2_zero;
      s3_bits_i      <= s2_bits_i;
      s3_bits_q      <= s2_bits_q;
      s3_tag         <= s2_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 4: BIT METRICS 4 AND 5, STREAM ORDER
  // ---------------------------------------------------------------------------
  metric_t       [MAX_BITS-1:0] s4_metric;
  logic          [FACTOR_W-1:0] s4_factor;
  logic          [ SHIFT_W-1:0] s4_shift_less1;
  logic                         s4_zero;
  logic          [         3:0] s4_count;
  tag_t                         s4_tag;

  rail_metrics_t                full_i;
  rail_metrics_t                full_q;
  metric_t       [MAX_BITS-1:0] ordered;

  always_comb begin
    full_i = s3_rail_i;
    full_q = s3_rail_q;
    for (int unsigned k = 4; k < RAIL_BITS; k++) begin
      full_i[k] = fold(full_i[k-1], threshold(s3_bits_i, 3'(k)));
      full_q[k] = fold(full_q[k-1], threshold(s3_bits_q, 3'(k)));
    end

    // I bits first, then Q bits
    ordered = '0;
    for (int unsigned j = 0; j < MAX_BITS; j++) begin
      if (j < RAIL_BITS && 3'(j) < s3_bits_i) begin
        ordered[j] = full_i[j];
      end else begin
        for (int unsigned k = 0; k < RAIL_BITS; k++) begin
          if (j == k + 32'(s3_bits_i)) begin
            ordered[j] = full_q[k];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s4_metric      <= ordered;
      s4_factor      <= s3_factor;
      s4_shift_less1 <= s3_shift_less1;
      s4_zero        <= s3_zero;
      s4_count       <= 4'(s3_bits_i) + 4'(s3_bits_q);
      s4_tag         <= s3_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 5: WEIGHT
  // ---------------------------------------------------------------------------
  weighted_t [MAX_BITS-1:0] s5_weighted;
  logic      [ SHIFT_W-1:0] s5_shift_less1;
  logic                     s5_zero;
  logic      [         3:0] s5_count;
  tag_t                     s5_tag;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned j = 0; j < MAX_BITS; j++) begin
        s5_weighted[j] <= weighted_t'(s4_metric[j]) * $signed({1'b0, s4_factor});
      end
      s5_shift_less1 <= s4_shift_less1;
      s5_zero        <= s4_zero;
      s5_count       <= s4_count;
      s5_tag         <= s4_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 6: ROUND AND SATURATE
  // ---------------------------------------------------------------------------
  logic signed [MAX_BITS-1:0][LLR_W-1:0] rounded;

  always_comb begin
    for (int unsigned j = 0; j < MAX_BITS; j++) begin
      weighted_t halves;
      weighted_t whole;
      halves = s5_weighted[j] >>> s5_shift_less1;
      whole  = (halves + weighted_t'(1)) >>> 1;
      if (s5_zero) begin
        rounded[j] = '0;
      end else if (whole > weighted_t'(LLR_MAX)) begin
        rounded[j] = LLR_MAX;
      end else if (whole < -weighted_t'(LLR_MAX)) begin
        rounded[j] = -LLR_MAX;
      end else begin
        rounded[j] = LLR_W'(whole);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_llr   <= rounded;
      out_count <= s5_count;
      out_tag   <= s5_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_llr
  ) && $stable(
      out_count
  ));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_count <= 4'(MAX_BITS));

  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[4] |-> s5_shift_less1 >= 5'd3 && s5_shift_less1 <= 5'd30);

endmodule
