// Constellation point pipeline: Gray levels, reference phase, unity-power scale.
module nks_mapper_point #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type sym_tok_t = nks_pkg::sym_tok_t,
    localparam int unsigned POINT_W = CFG.fft_width
) (
    input logic clk,
    input logic rst_n,

    input logic advance,  // every stage moves when high

    // Issued bin
    input logic                             in_valid,
    input logic     [                  1:0] in_kind,
    input logic     [                  2:0] in_mod,
    input logic     [                 11:0] in_bits,
    input logic     [nks_pkg::FFT_LOG2-1:0] in_bin,
    input logic                             in_last,
    input sym_tok_t                         in_tok,

    // Point
    output logic                      out_valid,
    output logic signed [POINT_W-1:0] out_re,
    output logic signed [POINT_W-1:0] out_im,
    output logic                      out_last,
    output sym_tok_t                  out_tok
);

  import nks_ref_phase_pkg::*;

  // ---------------------------------------------------------------------------
  // CONSTANTS
  // ---------------------------------------------------------------------------
  localparam logic [1:0] KIND_ZERO = 2'd0;
  localparam logic [1:0] KIND_DATA = 2'd1;
  localparam logic [1:0] KIND_PN = 2'd2;

  localparam logic [2:0] MOD_BPSK = 3'd0;
  localparam logic [2:0] MOD_QPSK = 3'd1;
  localparam logic [2:0] MOD_8QAM = 3'd2;

  localparam int LEVEL_W = 7;  // odd levels up to +/-63
  localparam int OPERAND_W = 8;  // level sums up to +/-126
  localparam int SCALE_W = 23;  // signed view of 22-bit constants
  localparam int PRODUCT_W = OPERAND_W + SCALE_W;
  localparam int ROUND_SHIFT = 8;

  // Unity-power scales with 8 fraction bits, round(2^21 / sqrt(P)) and round(2^21 / sqrt(2P))
  localparam logic signed [SCALE_W-1:0] SCALE_EVEN[8] = '{
      23'sd2097152,
      23'sd1482910,
      23'sd856159,
      23'sd663178,
      23'sd323598,
      23'sd160844,
      23'sd80304,
      23'sd40137
  };
  localparam logic signed [SCALE_W-1:0] SCALE_ODD[8] = '{
      23'sd1482910,
      23'sd1048576,
      23'sd605396,
      23'sd468937,
      23'sd228818,
      23'sd113734,
      23'sd56784,
      23'sd28381
  };

  // ---------------------------------------------------------------------------
  // RAIL LEVELS
  // ---------------------------------------------------------------------------
  function automatic logic [5:0] gray_to_binary(logic [5:0] gray);
    logic [5:0] binary;
    binary[5] = gray[5];
    for (int i = 4; i >= 0; i--) begin
      binary[i] = binary[i+1] ^ gray[i];
    end
    return binary;
  endfunction

  // First bit on air is the most significant Gray bit of the rail.
  function automatic logic signed [LEVEL_W-1:0] rail_level(logic [5:0] bits_first_low,
                                                           logic [2:0] width);
    logic [5:0] gray;
    logic [5:0] value;
    logic [7:0] twice;
    gray = '0;
    for (int i = 0; i < 6; i++) begin
      if (3'(i) < width) begin
        gray[width-3'd1-3'(i)] = bits_first_low[i];
      end
    end
    value = gray_to_binary(gray);
    twice = {1'b0, value, 1'b0};
    return LEVEL_W'(twice - ((8'd1 << width) - 8'd1));
  endfunction

  // ---------------------------------------------------------------------------
  // STAGE 1: ISSUED BIN, PHASE ROM
  // ---------------------------------------------------------------------------
  logic                       s1_valid;
  logic     [            1:0] s1_kind;
  logic     [            2:0] s1_mod;
  logic     [           11:0] s1_bits;
  logic                       s1_zero_bin;
  logic                       s1_last;
  sym_tok_t                   s1_tok;
  logic     [REF_PHASE_W-1:0] s1_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (advance) begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && in_valid) begin
      s1_kind     <= in_kind;
      s1_mod      <= in_mod;
      s1_bits     <= in_bits;
      s1_zero_bin <= in_bin[nks_pkg::FFT_LOG2-1];
      s1_last     <= in_last;
      s1_tok      <= in_tok;
    end
  end

  nks_rom #(
      .DEPTH(REF_PHASE_DEPTH),
      .WIDTH(REF_PHASE_W),
      .TABLE(REF_PHASE)
  ) u_phase_rom (
      .clk  (clk),
      .en   (advance && in_valid),
      .addr (in_bin[nks_pkg::FFT_LOG2-2:0]),
      .rdata(s1_phase)
  );

  // ---------------------------------------------------------------------------
  // STAGE 2: LEVELS
  // ---------------------------------------------------------------------------
  logic signed [LEVEL_W-1:0] level_i;
  logic signed [LEVEL_W-1:0] level_q;
  logic        [        2:0] scale_sel;

  always_comb begin
    level_i   = '0;
    level_q   = '0;
    scale_sel = s1_mod;
    unique case (s1_kind)
      KIND_DATA: begin
        unique case (s1_mod)
          MOD_BPSK: begin
            level_i = rail_level({5'd0, s1_bits[0]}, 3'd1);
          end
          MOD_QPSK: begin
            level_i = rail_level({5'd0, s1_bits[0]}, 3'd1);
            level_q = rail_level({5'd0, s1_bits[1]}, 3'd1);
          end
          MOD_8QAM: begin
            level_i = rail_level({4'd0, s1_bits[1:0]}, 3'd2);
            level_q = rail_level({5'd0, s1_bits[2]}, 3'd1);
          end
          3'd3: begin
            level_i = rail_level({4'd0, s1_bits[1:0]}, 3'd2);
            level_q = rail_level({4'd0, s1_bits[3:2]}, 3'd2);
          end
          3'd4: begin
            level_i = rail_level({3'd0, s1_bits[2:0]}, 3'd3);
            level_q = rail_level({3'd0, s1_bits[5:3]}, 3'd3);
          end
          3'd5: begin
            level_i = rail_level({2'd0, s1_bits[3:0]}, 3'd4);
            level_q = rail_level({2'd0, s1_bits[7:4]}, 3'd4);
          end
          3'd6: begin
            level_i = rail_level({1'd0, s1_bits[4:0]}, 3'd5);
            level_q = rail_level({1'd0, s1_bits[9:5]}, 3'd5);
          end
          default: begin
            level_i = rail_level(s1_bits[5:0], 3'd6);
            level_q = rail_level(s1_bits[11:6], 3'd6);
          end
        endcase
      end
      KIND_PN: begin
        level_i   = s1_bits[0] ? LEVEL_W'(1) : -LEVEL_W'(1);
        scale_sel = MOD_BPSK;
      end
      default: begin
      end
    endcase
  end

  logic                          s2_valid;
  logic signed [    LEVEL_W-1:0] s2_level_i;
  logic signed [    LEVEL_W-1:0] s2_level_q;
  logic        [            2:0] s2_scale_sel;
  logic        [REF_PHASE_W-1:0] s2_phase;
  logic                          s2_last;
  sym_tok_t                      s2_tok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else if (advance) begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s1_valid) begin
      // Bins 2048 and up share ROM addresses with 0 to 2047 but are always zero.
      s2_level_i   <= s1_zero_bin ? '0 : level_i;
      s2_level_q   <= s1_zero_bin ? '0 : level_q;
      s2_scale_sel <= scale_sel;
      s2_phase     <= s1_phase;
      s2_last      <= s1_last;
      s2_tok       <= s1_tok;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: EIGHTH-TURN OPERANDS
  // ---------------------------------------------------------------------------
  logic                        s3_valid;
  logic signed [OPERAND_W-1:0] s3_operand_i;
  logic signed [OPERAND_W-1:0] s3_operand_q;
  logic signed [  SCALE_W-1:0] s3_scale;
  logic        [          1:0] s3_quarter;
  logic                        s3_last;
  sym_tok_t                    s3_tok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else if (advance) begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s2_valid) begin
      if (s2_phase[0]) begin
        s3_operand_i <= OPERAND_W'(s2_level_i) - OPERAND_W'(s2_level_q);
        s3_operand_q <= OPERAND_W'(s2_level_i) + OPERAND_W'(s2_level_q);
        s3_scale     <= SCALE_ODD[s2_scale_sel];
      end else begin
        s3_operand_i <= OPERAND_W'(s2_level_i);
        s3_operand_q <= OPERAND_W'(s2_level_q);
        s3_scale     <= SCALE_EVEN[s2_scale_sel];
      end
      s3_quarter <= s2_phase[2:1];
      s3_last    <= s2_last;
      s3_tok     <= s2_tok;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 4: SCALE
  // ---------------------------------------------------------------------------
  logic                        s4_valid;
  logic signed [PRODUCT_W-1:0] s4_product_i;
  logic signed [PRODUCT_W-1:0] s4_product_q;
  logic        [          1:0] s4_quarter;
  logic                        s4_last;
  sym_tok_t                    s4_tok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else if (advance) begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s3_valid) begin
      s4_product_i <= PRODUCT_W'(s3_operand_i) * PRODUCT_W'(s3_scale);
      s4_product_q <= PRODUCT_W'(s3_operand_q) * PRODUCT_W'(s3_scale);
      s4_quarter   <= s3_quarter;
      s4_last      <= s3_last;
      s4_tok       <= s3_tok;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 5: ROUND AND QUARTER TURN
  // ---------------------------------------------------------------------------
  logic signed [PRODUCT_W-1:0] rounded_i_wide;
  logic signed [PRODUCT_W-1:0] rounded_q_wide;
  logic signed [  POINT_W-1:0] rounded_i;
  logic signed [  POINT_W-1:0] rounded_q;

  assign rounded_i_wide = (s4_product_i + PRODUCT_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
  assign rounded_q_wide = (s4_product_q + PRODUCT_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
  assign rounded_i = POINT_W'(rounded_i_wide);
  assign rounded_q = POINT_W'(rounded_q_wide);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s4_valid) begin
      unique case (s4_quarter)
        2'd0: begin
          out_re <= rounded_i;
          out_im <= rounded_q;
        end
        2'd1: begin
          out_re <= -rounded_q;
          out_im <= rounded_i;
        end
        2'd2: begin
          out_re <= -rounded_i;
          out_im <= -rounded_q;
        end
        default: begin
          out_re <= rounded_q;
          out_im <= -rounded_i;
        end
      endcase
      out_last <= s4_last;
      out_tok  <= s4_tok;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The largest rail is 13,969, so the narrowing above never drops bits.
  a_round_fits_i :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s4_valid |-> rounded_i_wide == PRODUCT_W'(rounded_i));

  a_round_fits_q :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s4_valid |-> rounded_q_wide == PRODUCT_W'(rounded_q));

  a_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   advance && in_valid |-> in_kind inside {KIND_ZERO, KIND_DATA, KIND_PN});

endmodule
