// Interpolator of the receive synchronizer: one complex FIR output per block sample.
module nks_rx_sync_interp #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    localparam int unsigned FFT_W = CFG.fft_width
) (
    input logic clk,
    input logic rst_n,

    input  logic               start,
    input  logic signed [15:0] q,         // clock-offset estimate, 2^-24 samples a sample
    input  logic signed [12:0] distance,  // t - 2048 + h or j - 256 of the first block sample
    input  logic               period,    // the read wraps every 512 samples
    output logic               busy,

    // The block's read range in order, from 8 samples before its first sample
    input  logic                    in_valid,
    output logic                    in_ready,
    input  logic signed [FFT_W-1:0] in_sample,

    // Window samples
    output logic                    out_valid,
    input  logic                    out_ready,
    output logic signed [FFT_W-1:0] out_re,
    output logic signed [FFT_W-1:0] out_im,
    output logic                    out_last
);

  import nks_rx_sync_interp_pkg::*;

  localparam int unsigned TAPS = INTERP_TAPS;
  localparam int unsigned COEF_W = INTERP_COEF_W;
  localparam int unsigned ROW_W = 2 * TAPS * COEF_W;
  localparam int unsigned ROW_ADDR_W = $clog2(INTERP_STORED);
  localparam int unsigned PHASE_W = $clog2(INTERP_PHASES);
  localparam int unsigned QUEUE_DEPTH = TAPS + 2;  // room for a step of two
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned POSITION_W = 28;  // q * distance + 2^15, under 2^27 in magnitude
  localparam int unsigned WHOLE_LSB = 24;
  localparam int unsigned PRODUCT_W = FFT_W + COEF_W;
  localparam int unsigned PAIR_W = PRODUCT_W + 1;
  localparam int unsigned SUM_W = PRODUCT_W + 3;
  localparam int unsigned ROUND_SHIFT = INTERP_SCALE_BITS;
  localparam int unsigned LEAD = 5;  // the read starts at the first tap of whole part -5
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STAGES = 4;  // issue to output FIFO

  typedef logic signed [FFT_W-1:0] sample_t;
  typedef logic signed [COEF_W-1:0] coef_t;

  typedef struct packed {
    logic signed [FFT_W-1:0] re;
    logic signed [FFT_W-1:0] im;
    logic last;
  } out_word_t;

  // ---------------------------------------------------------------------------
  // POSITION
  // ---------------------------------------------------------------------------
  // Block sample t sits at t + i + phase / 256 with (i, phase) from
  // q * distance rounded to 2^-8 samples. In a period the distance starts
  // again from -256 after sample 511.
  typedef enum logic [2:0] {
    IN_IDLE,
    IN_SETUP,
    IN_SKIP,
    IN_RUN,
    IN_FLUSH
  } in_state_e;

  in_state_e                    in_state;
  logic signed [          15:0] step_q;
  logic signed [          12:0] first_distance;
  logic                         wrap_period;
  logic        [           8:0] period_index;  // j in a period
  logic signed [POSITION_W-1:0] first_position;
  logic signed [POSITION_W-1:0] position;
  logic signed [POSITION_W-1:0] position_next;
  logic signed [POSITION_W-1:0] position_wrap;
  logic signed [           3:0] whole;
  logic signed [           3:0] whole_next;
  logic        [   PHASE_W-1:0] phase;
  logic        [          11:0] out_index;  // block sample issued next
  logic        [           3:0] skip_left;  // leading samples still to drop
  logic                         issue;
  logic        [           1:0] step;  // samples dropped from the queue after the issue

  assign first_position = POSITION_W'(step_q * first_distance) + POSITION_W'(1 << 15);
  assign position_wrap = POSITION_W'(1 << 15) - (POSITION_W'(step_q) <<< 8);
  assign position_next = (wrap_period && period_index == 9'd511) ? position_wrap :
      position + POSITION_W'(step_q);
  assign whole = position[POSITION_W-1-:4];
  assign whole_next = position_next[POSITION_W-1-:4];
  assign phase = position[WHOLE_LSB-1-:PHASE_W];
  assign step = issue ? 2'(5'sd1 + 5'(whole_next) - 5'(whole)) : 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_state <= IN_IDLE;
      step_q <= '0;
      first_distance <= '0;
      wrap_period <= 1'b0;
      period_index <= '0;
      position <= '0;
      out_index <= '0;
      skip_left <= '0;
    end else if (start) begin
      in_state <= IN_SETUP;
      step_q <= q;
      first_distance <= distance;
      wrap_period <= period;
      period_index <= 9'(distance + 13'sd256);
      out_index <= '0;
    end else begin
      unique case (in_state)
        IN_SETUP: begin
          position  <= first_position;
          skip_left <= 4'(5'(first_position[POSITION_W-1-:4]) + 5'(LEAD));
          in_state  <= IN_SKIP;
        end
        IN_SKIP: begin
          if (skip_left == '0) begin
            in_state <= IN_RUN;
          end else if (in_valid) begin
            skip_left <= skip_left - 1'b1;
          end
        end
        IN_RUN: begin
          if (issue) begin
            position <= position_next;
            period_index <= period_index + 1'b1;
            out_index <= out_index + 1'b1;
            if (out_index == 12'd4095) in_state <= IN_FLUSH;
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // SAMPLE QUEUE
  // ---------------------------------------------------------------------------
  // Entry 0 is the first tap of the next block sample. Samples past the last
  // tap of the block are dropped.
  sample_t                     queue       [QUEUE_DEPTH];
  logic    [QUEUE_COUNT_W-1:0] queue_count;
  logic                        push;
  logic    [QUEUE_COUNT_W-1:0] kept;
  logic                        credit;
  logic    [  OUT_COUNT_W-1:0] out_count;
  logic    [  OUT_COUNT_W-1:0] in_flight;

  always_comb begin
    unique case (in_state)
      IN_SKIP:  in_ready = skip_left != '0;
      IN_RUN:   in_ready = queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH);
      IN_FLUSH: in_ready = 1'b1;
      default:  in_ready = 1'b0;
    endcase
  end

  assign push   = in_valid && in_ready && in_state == IN_RUN;
  assign credit = 32'(out_count) + 32'(in_flight) < OUT_DEPTH;
  assign issue  = in_state == IN_RUN && queue_count >= QUEUE_COUNT_W'(TAPS) && credit;
  assign kept   = queue_count - QUEUE_COUNT_W'(step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else if (start) begin
      queue_count <= '0;
    end else begin
      queue_count <= kept + QUEUE_COUNT_W'(push);
    end
  end

  // The queue is data only, so it is not reset.
  always_ff @(posedge clk) begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (push && QUEUE_COUNT_W'(j) == kept) begin
        queue[j] <= in_sample;
      end else if (j + 2 < QUEUE_DEPTH && step == 2'd2) begin
        queue[j] <= queue[j+2];
      end else if (j + 1 < QUEUE_DEPTH && step == 2'd1) begin
        queue[j] <= queue[j+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COEFFICIENTS
  // ---------------------------------------------------------------------------
  // Phases above 128 read phase 256 - p with the taps reversed and conjugated.
  logic                  mirror;
  logic [ROW_ADDR_W-1:0] row_addr;
  logic [     ROW_W-1:0] row;

  assign mirror   = phase > PHASE_W'(INTERP_STORED - 1);
  assign row_addr = mirror ? ROW_ADDR_W'(9'd256 - 9'(phase)) : ROW_ADDR_W'(phase);

  nks_rom #(
      .DEPTH(INTERP_STORED),
      .WIDTH(ROW_W),
      .TABLE(INTERP_COEF)
  ) u_coef (
      .clk  (clk),
      .en   (issue),
      .addr (row_addr),
      .rdata(row)
  );

  // ---------------------------------------------------------------------------
  // PIPELINE
  // ---------------------------------------------------------------------------
  logic                        s1_valid;
  logic                        s1_last;
  logic                        s1_mirror;
  sample_t                     s1_tap    [  TAPS];
  logic                        s2_valid;
  logic                        s2_last;
  sample_t                     s2_tap    [  TAPS];
  coef_t                       s2_re     [  TAPS];
  coef_t                       s2_im     [  TAPS];
  logic                        s3_valid;
  logic                        s3_last;
  logic signed [PRODUCT_W-1:0] s3_re     [  TAPS];
  logic signed [PRODUCT_W-1:0] s3_im     [  TAPS];
  logic                        s4_valid;
  logic                        s4_last;
  logic signed [   PAIR_W-1:0] s4_re     [TAPS/2];
  logic signed [   PAIR_W-1:0] s4_im     [TAPS/2];
  logic signed [    SUM_W-1:0] sum_re;
  logic signed [    SUM_W-1:0] sum_im;
  out_word_t                   result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      s3_valid  <= 1'b0;
      s4_valid  <= 1'b0;
      s1_last   <= 1'b0;
      s2_last   <= 1'b0;
      s3_last   <= 1'b0;
      s4_last   <= 1'b0;
      s1_mirror <= 1'b0;
    end else begin
      s1_valid <= issue;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s1_last  <= issue && out_index == 12'd4095;
      s2_last  <= s1_last;
      s3_last  <= s2_last;
      s4_last  <= s3_last;
      if (issue) s1_mirror <= mirror;
    end
  end

  // Taps, coefficients and products are data, taken with their stage's valid
  always_ff @(posedge clk) begin
    if (issue) begin
      for (int i = 0; i < TAPS; i++) s1_tap[i] <= queue[i];
    end
    if (s1_valid) begin
      for (int i = 0; i < TAPS; i++) begin
        s2_tap[i] <= s1_tap[i];
        if (s1_mirror) begin
          s2_re[i] <= row[(TAPS-1-i)*2*COEF_W+:COEF_W];
          s2_im[i] <= -row[(TAPS-1-i)*2*COEF_W+COEF_W+:COEF_W];
        end else begin
          s2_re[i] <= row[i*2*COEF_W+:COEF_W];
          s2_im[i] <= row[i*2*COEF_W+COEF_W+:COEF_W];
        end
      end
    end
    if (s2_valid) begin
      for (int i = 0; i < TAPS; i++) begin
        s3_re[i] <= s2_tap[i] * s2_re[i];
        s3_im[i] <= s2_tap[i] * s2_im[i];
      end
    end
    if (s3_valid) begin
      for (int i = 0; i < TAPS / 2; i++) begin
        s4_re[i] <= PAIR_W'(s3_re[2*i]) + PAIR_W'(s3_re[2*i+1]);
        s4_im[i] <= PAIR_W'(s3_im[2*i]) + PAIR_W'(s3_im[2*i+1]);
      end
    end
  end

  // Sum, round half up and saturate to the FFT's rails
  function automatic logic signed [FFT_W-1:0] scale(input logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] rounded;
    rounded = (value + SUM_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
    if (rounded > SUM_W'((1 << (FFT_W - 1)) - 1)) return {1'b0, {(FFT_W - 1) {1'b1}}};
    if (rounded < -SUM_W'(1 << (FFT_W - 1))) return {1'b1, {(FFT_W - 1) {1'b0}}};
    return rounded[FFT_W-1:0];
  endfunction

  assign sum_re = SUM_W'(s4_re[0]) + SUM_W'(s4_re[1]) + SUM_W'(s4_re[2]) + SUM_W'(s4_re[3]);
  assign sum_im = SUM_W'(s4_im[0]) + SUM_W'(s4_im[1]) + SUM_W'(s4_im[2]) + SUM_W'(s4_im[3]);
  assign result = '{re: scale(sum_re), im: scale(sum_im), last: s4_last};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + OUT_COUNT_W'(issue) - OUT_COUNT_W'(s4_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  out_word_t out_word;
  logic      unused_out_ready;
  logic      unused_out_full;
  logic      out_empty;

  nks_fifo #(
      .T    (out_word_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s4_valid),
      .in_ready (unused_out_ready),
      .in_data  (result),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_word),
      .count    (out_count),
      .full     (unused_out_full),
      .empty    (out_empty)
  );

  assign out_re = out_word.re;
  assign out_im = out_word.im;
  assign out_last = out_word.last;
  assign busy = (in_state != IN_IDLE && in_state != IN_FLUSH) || in_flight != '0 || !out_empty;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_skip_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_state == IN_SETUP |-> $signed(
      first_position[POSITION_W-1-:4]
  ) >= -5 && $signed(
      first_position[POSITION_W-1-:4]
  ) <= 4);

  a_step_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> step <= 2'd2);

  a_queue_holds_step :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> queue_count >= QUEUE_COUNT_W'(step));

  a_out_never_full_on_push :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid |-> !unused_out_full);

  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= OUT_COUNT_W'(STAGES));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_word
  ));

endmodule
