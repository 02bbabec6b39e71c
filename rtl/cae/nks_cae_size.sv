// Frame sizing: symbol count by a sequential divider, then the checked air time.
module nks_cae_size #(
    parameter int unsigned AIR_W = 30
) (
    input logic clk,
    input logic rst_n,

    input logic                                  start,
    input logic                                  sound,
    input nks_pkg::pb_size_e                     pb_size,
    input nks_pkg::code_rate_e                   rate,
    input nks_pkg::robo_mode_e                   robo,
    input logic [   nks_pkg::PB_COUNT_W-1:0]     pb_count,  // symbols for a sound frame
    input logic [nks_pkg::BITS_PER_SYM_W-1:0]    bits_per_sym,
    input logic [         nks_pkg::GI_W-1:0]     gi,
    input logic [         nks_pkg::GI_W-1:0]     fc_gi,
    input logic                                  resp,
    input logic [                      19:0]     rifs,

    output logic                             busy,
    output logic                             done,
    output logic                             too_long,  // no symbol count fits the token
    output logic [nks_pkg::SYM_COUNT_W-1:0]  sym_count,
    output logic [               AIR_W-1:0]  ppdu_cycles,  // preamble to the last tail sample
    output logic [               AIR_W-1:0]  air_cycles  // with RIFS and the SACK when a response is expected
);

  import nks_pkg::*;

  localparam int unsigned CODED_W = 16;
  localparam int unsigned NUM_W = 22;
  localparam int unsigned QUOT_W = NUM_W;
  localparam int unsigned STEP_W = $clog2(NUM_W + 1);
  localparam int unsigned PROD_W = SYM_COUNT_W + GI_W + 1;
  localparam int unsigned FIXED_SAMPLES = PREAMBLE_SAMPLES + FFT_SIZE + ROLLOFF / 2;

  typedef enum logic [2:0] {
    SZ_IDLE,
    SZ_PRODUCT,
    SZ_DIVIDE,
    SZ_SYMBOLS,
    SZ_AIR,
    SZ_DONE
  } size_state_e;

  size_state_e state;

  // ---------------------------------------------------------------------------
  // CODED BITS PER PB
  // ---------------------------------------------------------------------------
  function automatic logic [CODED_W-1:0] coded_bits(pb_size_e size, code_rate_e code_rate, robo_mode_e mode);
    unique case (mode)
      ROBO_MINI: return CODED_W'(5 * 2176);
      ROBO_STD:  return CODED_W'(4 * 8320);
      ROBO_HS:   return CODED_W'(2 * 8320);
      default: begin
        if (size == PB_136) begin
          return code_rate == RATE_1_2 ? CODED_W'(2176) : code_rate == RATE_16_21 ? CODED_W'(1428) : CODED_W'(1224);
        end
        return code_rate == RATE_1_2 ? CODED_W'(8320) : code_rate == RATE_16_21 ? CODED_W'(5460) : CODED_W'(4680);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  logic                      req_sound;
  logic [    CODED_W-1:0]    req_coded;
  logic [ PB_COUNT_W-1:0]    req_count;
  logic [BITS_PER_SYM_W-1:0] req_bits;
  logic [       GI_W-1:0]    req_gi;
  logic [       GI_W-1:0]    req_fc_gi;
  logic                      req_resp;
  logic [           19:0]    req_rifs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_sound <= 1'b0;
      req_coded <= '0;
      req_count <= '0;
      req_bits  <= '0;
      req_gi    <= '0;
      req_fc_gi <= '0;
      req_resp  <= 1'b0;
      req_rifs  <= '0;
    end else if (start && state == SZ_IDLE) begin
      req_sound <= sound;
      req_coded <= coded_bits(pb_size, rate, robo);
      req_count <= pb_count;
      req_bits  <= bits_per_sym;
      req_gi    <= gi;
      req_fc_gi <= fc_gi;
      req_resp  <= resp;
      req_rifs  <= rifs;
    end
  end

  // ---------------------------------------------------------------------------
  // DIVIDER
  // ---------------------------------------------------------------------------
  // The least S with S * B >= n * C is the quotient of n * C + B - 1 by B,
  // formed one bit a cycle by restoring division.
  logic [         NUM_W-1:0] numerator;
  logic [        QUOT_W-1:0] quotient;
  logic [BITS_PER_SYM_W-1:0] remainder;
  logic [BITS_PER_SYM_W:0]   trial;
  logic [        STEP_W-1:0] step;
  logic [        PROD_W-1:0] payload_samples;

  assign trial = {remainder, numerator[NUM_W-1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= SZ_IDLE;
      numerator       <= '0;
      quotient        <= '0;
      remainder       <= '0;
      step            <= '0;
      too_long        <= 1'b0;
      sym_count       <= '0;
      payload_samples <= '0;
      ppdu_cycles     <= '0;
      air_cycles      <= '0;
    end else begin
      unique case (state)
        SZ_IDLE: begin
          if (start) begin
            state <= SZ_PRODUCT;
          end
        end

        SZ_PRODUCT: begin
          numerator <= NUM_W'(req_count) * NUM_W'(req_coded) + NUM_W'(req_bits) - 1'b1;
          remainder <= '0;
          quotient  <= '0;
          step      <= STEP_W'(NUM_W);
          if (req_sound || req_count == '0) begin
            quotient <= QUOT_W'(req_sound ? req_count : '0);
            state    <= SZ_SYMBOLS;
          end else if (req_bits == '0) begin
            quotient <= '1;
            state    <= SZ_SYMBOLS;
          end else begin
            state <= SZ_DIVIDE;
          end
        end

        SZ_DIVIDE: begin
          numerator <= numerator << 1;
          if (trial >= {1'b0, req_bits}) begin
            remainder <= BITS_PER_SYM_W'(trial - {1'b0, req_bits});
            quotient  <= {quotient[QUOT_W-2:0], 1'b1};
          end else begin
            remainder <= BITS_PER_SYM_W'(trial);
            quotient  <= {quotient[QUOT_W-2:0], 1'b0};
          end
          step <= step - 1'b1;
          if (step == STEP_W'(1)) begin
            state <= SZ_SYMBOLS;
          end
        end

        SZ_SYMBOLS: begin
          too_long        <= quotient >= QUOT_W'(1 << SYM_COUNT_W);
          sym_count       <= SYM_COUNT_W'(quotient);
          payload_samples <= PROD_W'(SYM_COUNT_W'(quotient)) * PROD_W'(FFT_SIZE + 32'(req_gi));
          state           <= SZ_AIR;
        end

        SZ_AIR: begin
          ppdu_cycles <= AIR_W'({AIR_W'(FIXED_SAMPLES) + AIR_W'(req_fc_gi) + AIR_W'(payload_samples), 2'b00});
          if (req_resp) begin
            air_cycles <= AIR_W'({AIR_W'(FIXED_SAMPLES) + AIR_W'(req_fc_gi) + AIR_W'(payload_samples), 2'b00}) +
                AIR_W'(req_rifs) + AIR_W'({AIR_W'(FIXED_SAMPLES) + AIR_W'(req_fc_gi), 2'b00});
          end else begin
            air_cycles <= AIR_W'({AIR_W'(FIXED_SAMPLES) + AIR_W'(req_fc_gi) + AIR_W'(payload_samples), 2'b00});
          end
          state <= SZ_DONE;
        end

        default: begin
          state <= SZ_IDLE;
        end
      endcase
    end
  end

  assign busy = state != SZ_IDLE;
  assign done = state == SZ_DONE;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
`ifndef FORMAL
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == SZ_IDLE);

  a_divider_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == SZ_SYMBOLS && !req_sound && req_count != '0 && req_bits != '0 |->
      64'(quotient) * 64'(req_bits) >= 64'(req_count) * 64'(req_coded) &&
      (quotient == '0 || 64'(quotient - 1'b1) * 64'(req_bits) < 64'(req_count) * 64'(req_coded)));
`endif
`endif

endmodule
