// Buffer allocation, block order, iteration control, verdicts and done tokens.
module nks_turbo_dec_ctrl #(
    parameter type hd_tok_t  = nks_pkg::hd_tok_t,
    parameter type dec_tok_t = nks_pkg::dec_tok_t
) (
    input logic clk,
    input logic rst_n,

    // Row interface
    input  logic             row_valid,
    output logic             row_ready,
    input  nks_pkg::pb_tok_t row_pb,
    input  logic             row_last,
    output logic             beat,
    output logic             beat_buffer,
    input  logic             complete,
    input  logic             complete_buffer,

    // Deadline reference
    input logic                           frame_end,
    input logic [nks_pkg::FRAME_ID_W-1:0] frame_end_id,

    // Early stop of payload blocks
    input logic early_stop,

    // Half-iteration sequencer
    output logic              half_start,
    output logic              half_abort,
    output nks_pkg::pb_size_e half_size,
    output logic              half_decoder,
    output logic              half_first_pass,
    input  logic              half_busy,
    input  logic              half_done,

    // Datapath setup
    output logic                [nks_turbo_dec_pkg::NUM_BUFFERS-1:0] buffer_decoding,
    output logic                                                     decode_buffer,
    output nks_pkg::code_rate_e                                      decode_rate,
    output logic                                                     decision_half,
    input  logic                [ nks_turbo_dec_pkg::MEAN_SUM_W-1:0] mean_sum,

    // Hard-decision stream
    output logic              stream_start,
    output logic              stream_half,
    output nks_pkg::pb_size_e stream_size,
    output hd_tok_t           stream_tok,
    input  logic              stream_busy,

    // Back end
    input  logic     verdict_valid,
    input  logic     verdict_pass,
    output logic     done_valid,
    output dec_tok_t done_tok
);

  import nks_pkg::*;
  import nks_turbo_dec_pkg::*;

  localparam int PRODUCT_W = MEAN_SUM_W + MEAN_FACTOR_W;

  typedef enum logic [1:0] {
    BUF_FREE     = 2'd0,
    BUF_FILLING  = 2'd1,
    BUF_FULL     = 2'd2,
    BUF_DECODING = 2'd3
  } buffer_state_e;

  typedef enum logic [2:0] {
    DEC_IDLE        = 3'd0,
    DEC_START       = 3'd1,  // natural half-iteration waits for its decision buffer
    DEC_NATURAL     = 3'd2,
    DEC_INTERLEAVED = 3'd3,
    DEC_VERDICT     = 3'd4   // interleaved half done, verdict still to come
  } decode_state_e;

  // A hard-decision stream from request to verdict
  typedef struct packed {
    logic              valid;
    logic              half;
    logic              final_stream;  // the block ends at its verdict whatever it says
    pb_tok_t           pb;
    logic [ITER_W-1:0] iteration;
    logic [7:0]        mean;
  } stream_t;

  // ---------------------------------------------------------------------------
  // INPUT BUFFERS
  // ---------------------------------------------------------------------------
  buffer_state_e state                                  [NUM_BUFFERS];
  pb_tok_t       buffer_tok                             [NUM_BUFFERS];
  logic          oldest;
  logic          fill_open;
  logic          fill_buffer;
  logic          enabled;  // no transfer while in reset
  logic          any_free;
  logic          free_pick;
  logic          allocate;
  logic          release_block;
  logic          release_buffer;
  logic          select;
  logic          select_buffer;

  assign any_free    = state[0] == BUF_FREE || state[1] == BUF_FREE;
  assign free_pick   = state[0] != BUF_FREE;
  assign row_ready   = enabled && (fill_open || any_free);
  assign beat        = row_valid && row_ready;
  assign beat_buffer = fill_open ? fill_buffer : free_pick;
  assign allocate    = beat && !fill_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled     <= 1'b0;
      fill_open   <= 1'b0;
      fill_buffer <= 1'b0;
      oldest      <= 1'b0;
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        state[b]      <= BUF_FREE;
        buffer_tok[b] <= '0;
      end
    end else begin
      enabled <= 1'b1;

      if (beat) begin
        fill_open   <= !row_last;
        fill_buffer <= beat_buffer;
        // The last beat's token carries the fail flag.
        if (allocate || row_last) begin
          buffer_tok[beat_buffer] <= row_pb;
        end
      end
      if (allocate) begin
        state[beat_buffer] <= BUF_FILLING;
        if (state[!beat_buffer] == BUF_FREE) begin
          oldest <= beat_buffer;
        end
      end

      if (complete) begin
        state[complete_buffer] <= BUF_FULL;
      end
      if (select) begin
        state[select_buffer] <= BUF_DECODING;
      end
      if (release_block) begin
        state[release_buffer] <= BUF_FREE;
        oldest <= !release_buffer;
      end
    end
  end

  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_decoding
    assign buffer_decoding[b] = state[b] == BUF_DECODING;
  end

  // ---------------------------------------------------------------------------
  // BLOCK CHOICE
  // ---------------------------------------------------------------------------
  // The FC block goes ahead of a queued payload block, and a payload block
  // waits while the other buffer fills with an FC block or is about to.
  logic [NUM_BUFFERS-1:0] full;
  logic [NUM_BUFFERS-1:0] is_fc;
  logic                   candidate_valid;
  logic                   candidate;

  always_comb begin
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      full[b]  = state[b] == BUF_FULL;
      is_fc[b] = buffer_tok[b].is_fc;
    end
    candidate_valid = 1'b0;
    candidate       = oldest;
    if (full[0] && full[1]) begin
      candidate_valid = 1'b1;
      candidate       = (is_fc[0] != is_fc[1]) ? is_fc[1] : oldest;
    end else if (full[0] || full[1]) begin
      candidate = full[1];
      candidate_valid = is_fc[candidate]
          || !(state[!candidate] == BUF_FILLING && is_fc[!candidate])
          && !(state[!candidate] == BUF_FREE && row_valid && row_pb.is_fc);
    end
  end

  // ---------------------------------------------------------------------------
  // DEADLINE
  // ---------------------------------------------------------------------------
  logic [FRAME_ID_W-1:0] deadline_id;
  logic                  deadline_armed;
  logic [DEADLINE_W-1:0] deadline_count;
  logic                  deadline_passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_id     <= '0;
      deadline_armed  <= 1'b0;
      deadline_count  <= '0;
      deadline_passed <= 1'b0;
    end else if (frame_end) begin
      deadline_id     <= frame_end_id;
      deadline_armed  <= 1'b1;
      deadline_count  <= '0;
      deadline_passed <= 1'b0;
    end else if (deadline_armed) begin
      deadline_count <= deadline_count + 1'b1;
      if (deadline_count == DEADLINE_W'(DEADLINE_CYCLES - 1)) begin
        deadline_armed  <= 1'b0;
        deadline_passed <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BLOCK IN DECODE
  // ---------------------------------------------------------------------------
  decode_state_e                 dec_state;
  logic                          block_buffer;
  pb_tok_t                       block_tok;
  logic          [   ITER_W-1:0] limit;
  logic          [   ITER_W-1:0] iteration;
  logic                          stop_on_pass;  // a passing verdict ends the block
  logic          [          7:0] block_mean;
  logic                          natural_half;  // decision buffer half of the next natural pass
  logic                          continue_ok;  // verdict came during the interleaved pass
  logic          [   ITER_W-1:0] candidate_limit;
  logic          [   ITER_W-1:0] cut_floor;
  logic                          late;
  logic                          backlog;
  logic                          may_cut;
  stream_t                       pending;
  stream_t                       active;
  logic                          short_block;
  logic                          emit_short;
  logic                          verdict_final;
  logic                          verdict_block;
  logic                          block_ends;
  logic          [PRODUCT_W-1:0] mean_product;
  logic          [PRODUCT_W-1:0] mean_rounded;
  logic          [          7:0] mean_now;
  logic                          natural_ok;

  always_comb begin
    if (buffer_tok[candidate].iter_limit == '0) begin
      candidate_limit = ITER_W'(1);
    end else if (buffer_tok[candidate].iter_limit > ITER_W'(MAX_ITERATIONS)) begin
      candidate_limit = ITER_W'(MAX_ITERATIONS);
    end else begin
      candidate_limit = buffer_tok[candidate].iter_limit;
    end
  end

  assign cut_floor = (limit < ITER_W'(MIN_CUT_ITERATIONS)) ? limit : ITER_W'(MIN_CUT_ITERATIONS);
  assign late = deadline_passed && block_tok.frame_id == deadline_id && !block_tok.is_fc;
  assign backlog = state[!block_buffer] == BUF_FULL && row_valid && !row_ready;
  assign may_cut = iteration >= cut_floor && (late || backlog);

  // round(Z * R / 2^20), saturated to eight bits
  assign mean_product = PRODUCT_W'(mean_sum) * PRODUCT_W'(mean_factor(block_tok.pb_size));
  assign mean_rounded = (mean_product + PRODUCT_W'(1 << (MEAN_SHIFT - 1))) >> MEAN_SHIFT;
  assign mean_now = (mean_rounded > PRODUCT_W'(255)) ? 8'd255 : mean_rounded[7:0];

  assign short_block = buffer_tok[candidate].fail;
  assign emit_short = dec_state == DEC_IDLE && candidate_valid && short_block && !pending.valid
      && !active.valid;
  assign select = dec_state == DEC_IDLE && candidate_valid && (!short_block || emit_short);
  assign select_buffer = candidate;

  assign verdict_final = verdict_valid && active.valid && active.final_stream;
  assign verdict_block = verdict_valid && active.valid && !active.final_stream;
  assign block_ends = verdict_block && ((verdict_pass && stop_on_pass) || may_cut);

  assign natural_ok = !pending.valid && !(active.valid && active.half == natural_half);

  assign release_block = emit_short
      || (dec_state == DEC_NATURAL && half_done && iteration == limit)
      || block_ends;
  assign release_buffer = emit_short ? candidate : block_buffer;

  assign half_start = dec_state == DEC_START && natural_ok
      || dec_state == DEC_NATURAL && half_done && iteration != limit;
  assign half_decoder = dec_state == DEC_NATURAL;
  assign half_first_pass = iteration == ITER_W'(1);
  assign half_size = block_tok.pb_size;
  assign half_abort = block_ends && half_busy;

  assign decode_buffer = block_buffer;
  assign decode_rate = block_tok.rate;
  assign decision_half = natural_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_state    <= DEC_IDLE;
      block_buffer <= 1'b0;
      block_tok    <= '0;
      limit        <= ITER_W'(1);
      iteration    <= ITER_W'(1);
      stop_on_pass <= 1'b1;
      block_mean   <= '0;
      natural_half <= 1'b0;
      continue_ok  <= 1'b0;
    end else begin
      unique case (dec_state)
        DEC_IDLE: begin
          if (select && !short_block) begin
            dec_state    <= DEC_START;
            block_buffer <= candidate;
            block_tok    <= buffer_tok[candidate];
            limit        <= candidate_limit;
            iteration    <= ITER_W'(1);
            // The payload's frame information waits on the FC, so an FC block
            // always stops at its first pass.
            stop_on_pass <= early_stop || buffer_tok[candidate].is_fc;
          end
        end
        DEC_START: begin
          if (natural_ok) begin
            dec_state <= DEC_NATURAL;
          end
        end
        DEC_NATURAL: begin
          if (half_done) begin
            natural_half <= !natural_half;
            continue_ok  <= 1'b0;
            if (iteration == ITER_W'(1)) begin
              block_mean <= mean_now;
            end
            dec_state <= (iteration == limit) ? DEC_IDLE : DEC_INTERLEAVED;
          end
        end
        DEC_INTERLEAVED: begin
          if (block_ends) begin
            dec_state <= DEC_IDLE;
          end else if (half_done && (continue_ok || verdict_block)) begin
            dec_state <= DEC_START;
            iteration <= iteration + 1'b1;
          end else if (half_done) begin
            dec_state <= DEC_VERDICT;
          end else if (verdict_block) begin
            continue_ok <= 1'b1;
          end
        end
        DEC_VERDICT: begin
          if (block_ends) begin
            dec_state <= DEC_IDLE;
          end else if (verdict_block) begin
            dec_state <= DEC_START;
            iteration <= iteration + 1'b1;
          end
        end
        default: dec_state <= DEC_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // STREAMS AND VERDICTS
  // ---------------------------------------------------------------------------
  stream_t natural_stream;

  always_comb begin
    natural_stream.valid        = 1'b1;
    natural_stream.half         = natural_half;
    natural_stream.final_stream = iteration == limit;
    natural_stream.pb           = block_tok;
    natural_stream.iteration    = iteration;
    natural_stream.mean         = (iteration == ITER_W'(1)) ? mean_now : block_mean;
  end

  assign stream_start = pending.valid && !active.valid && !stream_busy;
  assign stream_half  = pending.half;
  assign stream_size  = pending.pb.pb_size;
  assign stream_tok   = '{pb: pending.pb, half_iter: pending.iteration};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      active  <= '0;
    end else begin
      if (stream_start) begin
        active  <= pending;
        pending <= '0;
      end else if (verdict_valid) begin
        active <= '0;
      end
      if (dec_state == DEC_NATURAL && half_done) begin
        pending <= natural_stream;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DONE TOKENS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done_tok   <= '0;
    end else begin
      done_valid <= verdict_final || block_ends || emit_short;
      if (verdict_final || verdict_block) begin
        done_tok <= '{pb: active.pb, iterations: active.iteration, mean_llr: active.mean};
      end else if (emit_short) begin
        done_tok <= '{pb: buffer_tok[candidate], iterations: '0, mean_llr: '0};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_verdict_expected :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> active.valid);

  a_token_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && fill_open |-> row_pb.frame_id == buffer_tok[fill_buffer].frame_id
                            && row_pb.pb_idx == buffer_tok[fill_buffer].pb_idx
                            && row_pb.pb_size == buffer_tok[fill_buffer].pb_size);

  a_complete_from_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete |-> state[complete_buffer] == BUF_FILLING);

  a_pending_free_when_pushed :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_state == DEC_NATURAL && half_done |-> !pending.valid || stream_start);

  a_cut_after_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_ends && !(verdict_pass && stop_on_pass) |-> iteration >= cut_floor);

  // Checked from the second edge of a reset, because the simulator applies a
  // reset that is low from time zero only at the first edge.
  a_ready_not_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !row_ready);

endmodule
