// Frame timing and FFT windows of the receive synchronizer.
module nks_rx_sync_frame #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type frame_tok_t = nks_pkg::frame_tok_t,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    localparam int unsigned NUM_FLAGS = CFG.sample_buffer_depth / 64,
    localparam int unsigned INDEX_W = 16,
    localparam int unsigned ADDR_W = $clog2(CFG.sample_buffer_depth)
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_FLAGS-1:0] impulse_flags,

    // Detection
    input  logic                           probe_feed,
    input  logic [            INDEX_W-1:0] written,
    input  logic [            INDEX_W-1:0] detect_index,
    input  logic [      nks_pkg::GI_W-1:0] frame_fc_gi,
    input  logic [nks_pkg::FRAME_ID_W-1:0] next_frame_id,
    input  logic                           in_frame,
    input  logic [            INDEX_W-1:0] frame_start,
    input  logic [                    1:0] periods_log2,
    input  logic [                    3:0] periods_keep,
    input  logic [nks_pkg::FRAME_ID_W-1:0] frame_id,
    output logic                           frame_exit,
    output logic                           frame_quiet,

    // Averaging
    output logic                     avg_start,
    output logic        [ADDR_W-1:0] avg_start_addr,
    output logic        [       1:0] avg_log2,
    output logic        [       3:0] avg_keep,
    input  logic                     avg_busy,
    input  logic                     avg_done,
    input  logic signed [      15:0] avg_q,

    // Feeder
    output logic                     feed_start,
    output logic                     feed_from_buffer,
    output logic        [ADDR_W-1:0] feed_start_addr,
    output logic        [       2:0] feed_shift,
    output logic signed [      15:0] feed_q,
    output logic signed [      12:0] feed_distance,
    output logic                     feed_period,
    output fft_tok_t                 feed_tok,
    input  logic                     feed_busy,
    input  logic                     window_read,       // a window sample is read from the buffer

    // Frame information and the estimator's banks
    input  logic       frame_valid,
    input  frame_tok_t frame_tok,
    input  logic       bank_ready,
    output logic       bank_take,

    output logic                                  sco_valid,
    output logic signed [                   15:0] sco_q,
    output logic        [nks_pkg::FRAME_ID_W-1:0] sco_frame_id,
    output logic                                  frame_end,
    output logic        [nks_pkg::FRAME_ID_W-1:0] frame_end_id,
    output logic                                  frame_drop,
    output logic        [nks_pkg::FRAME_ID_W-1:0] frame_drop_id
);

  localparam int unsigned FLAG_W = $clog2(NUM_FLAGS);
  localparam int unsigned DRIFT_W = 44;
  localparam int unsigned STEP_W = 15;
  localparam int unsigned OFFSET_W = nks_pkg::SAMPLE_OFFSET_W;
  localparam int unsigned WHOLE_W = DRIFT_W - 24;  // drift in whole samples
  localparam int unsigned SHIFT_W = 9;  // window shift below GI 744, at most 372
  localparam logic [nks_pkg::GI_W-1:0] UNTAPERED_GI = nks_pkg::GI_W'(744);
  localparam logic signed [WHOLE_W:0] OFFSET_MAX = (WHOLE_W + 1)'((1 << (OFFSET_W - 1)) - 1);
  localparam logic signed [WHOLE_W:0] OFFSET_MIN = -(WHOLE_W + 1)'(1 << (OFFSET_W - 1));
  localparam logic [INDEX_W-1:0] INFO_LIMIT = INDEX_W'(10240);
  localparam logic [INDEX_W-1:0] FRAME_TAIL = INDEX_W'(4591);  // window start to last frame sample
  localparam logic [INDEX_W-1:0] TAIL_HOLD = INDEX_W'(2048);  // search waits for the last window read
  localparam logic [INDEX_W-1:0] READ_LEAD = INDEX_W'(8);  // read range before a block's first sample
  localparam logic [INDEX_W-1:0] READ_REACH = INDEX_W'(4103);  // last sample of the read range

  typedef logic [INDEX_W-1:0] index_t;

  // Modular comparison of sample indices that are less than half the range apart
  function automatic logic reached(index_t now, index_t target);
    index_t difference;
    difference = now - target;
    return !difference[INDEX_W-1];
  endfunction

  index_t avg_start_index;
  index_t feed_start_index;

  assign avg_start_addr  = avg_start_index[ADDR_W-1:0];
  assign feed_start_addr = feed_start_index[ADDR_W-1:0];

  // ---------------------------------------------------------------------------
  // FRAME STATE
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    FR_AVERAGE,
    FR_PREAMBLE,
    FR_FC_DRIFT,
    FR_WINDOW_WAIT,
    FR_INFO,
    FR_PAY_DRIFT,
    FR_END,
    FR_TAIL,
    FR_DROP
  } frame_state_e;

  frame_state_e frame_state;
  logic signed [15:0] q;

  // Frame information, of which the unit keeps only what places the payload windows
  logic unused_frame_fields;
  assign unused_frame_fields = ^frame_tok;

  nks_pkg::frame_type_e info_type;
  logic [nks_pkg::GI_W-1:0] info_gi;
  logic [nks_pkg::SYM_COUNT_W-1:0] info_sym_count;
  logic [nks_pkg::MAP_SLOT_W-1:0] info_slot;
  nks_pkg::robo_mode_e info_robo;
  nks_pkg::band_e info_band;
  logic [nks_pkg::SYM_COUNT_W-1:0] sym_index;

  // The preamble block starts at sample (fc_gi + 264) mod 512 of the period
  logic [8:0] preamble_first;
  assign preamble_first = 9'(frame_fc_gi) + 9'd264;

  // Windows
  index_t window_nominal;  // W
  index_t window_start;  // W + sample_offset
  logic [nks_pkg::GI_W-1:0] window_gi;
  logic [SHIFT_W-1:0] window_shift;  // floor((744 - G) / 2) below GI 744
  logic [nks_pkg::GI_W-1:0] shift_difference;
  index_t fc_nominal;
  index_t frame_last;
  logic signed [DRIFT_W-1:0] drift;
  logic signed [OFFSET_W-1:0] window_offset;
  logic window_is_fc;
  logic [2:0] drift_step;
  logic signed [STEP_W+16:0] drift_product;
  logic [STEP_W-1:0] drift_distance;
  logic signed [DRIFT_W-1:0] drift_rounded;
  logic signed [WHOLE_W-1:0] drift_whole;
  logic signed [WHOLE_W:0] offset_sum;
  logic signed [OFFSET_W-1:0] offset_saturated;

  assign drift_rounded = drift + DRIFT_W'(1 << 23);

  logic unused_drift_fraction;
  assign unused_drift_fraction = ^drift_rounded[23:0];

  // Window shift of the symbol chapter below GI 744
  assign window_gi = window_is_fc ? frame_fc_gi : info_gi;
  assign shift_difference = UNTAPERED_GI - window_gi;

  logic unused_shift_bits;
  assign unused_shift_bits = ^{shift_difference[nks_pkg::GI_W-1:SHIFT_W+1], shift_difference[0]};

  assign offset_sum = (WHOLE_W + 1)'(drift_whole) + (WHOLE_W + 1)'(window_shift);
  always_comb begin
    if (offset_sum > OFFSET_MAX) begin
      offset_saturated = OFFSET_W'(OFFSET_MAX);
    end else if (offset_sum < OFFSET_MIN) begin
      offset_saturated = OFFSET_W'(OFFSET_MIN);
    end else begin
      offset_saturated = OFFSET_W'(offset_sum);
    end
  end

  // Erasure over the window's 64-sample blocks
  logic [FLAG_W-1:0] flag_first;
  logic [FLAG_W-1:0] flag_span;
  logic [NUM_FLAGS-1:0] flag_mask;
  logic window_erased;
  index_t window_end;
  logic window_ready;

  index_t read_first;

  assign read_first = window_start - READ_LEAD;
  assign window_end = window_start + READ_REACH;
  assign flag_first = read_first[6+:FLAG_W];
  assign flag_span  = window_end[6+:FLAG_W] - flag_first;
  always_comb begin
    for (int b = 0; b < NUM_FLAGS; b++) begin
      flag_mask[b] = (FLAG_W'(b) - flag_first) <= flag_span;
    end
  end
  assign window_erased = |(impulse_flags & flag_mask);
  assign window_ready  = reached(written, window_end | index_t'(63));

  // Frame end and return to search
  logic info_late;  // no frame information by W_fc + INFO_LIMIT
  logic last_passed;  // the frame's last sample is written
  logic hold_passed;  // and the tail hold after it

  assign info_late   = reached(written, fc_nominal + INFO_LIMIT);
  assign last_passed = reached(written, frame_last);
  assign hold_passed = reached(written, frame_last + TAIL_HOLD);

  always_comb begin
    frame_exit  = 1'b0;
    frame_quiet = 1'b0;
    if (in_frame) begin
      unique case (frame_state)
        FR_INFO: begin
          frame_exit  = info_late;
          frame_quiet = info_late;
        end
        FR_END: begin
          frame_exit  = last_passed && hold_passed;
          frame_quiet = last_passed;
        end
        FR_DROP: begin
          // Search restarts a cycle after the token, so a tick in the token's own
          // cycle stays out of it.
          frame_exit  = 1'b1;
          frame_quiet = 1'b1;
        end
        FR_TAIL: begin
          // The correlator's reads would slow the last window's read, so search waits.
          frame_exit = hold_passed;
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state <= FR_AVERAGE;
      q <= '0;
      info_type <= nks_pkg::FRAME_DATA;
      info_gi <= '0;
      info_sym_count <= '0;
      info_slot <= '0;
      info_robo <= nks_pkg::ROBO_OFF;
      info_band <= nks_pkg::BAND_30M;
      sym_index <= '0;
      window_nominal <= '0;
      window_start <= '0;
      fc_nominal <= '0;
      frame_last <= '0;
      drift <= '0;
      window_offset <= '0;
      window_is_fc <= 1'b0;
      drift_step <= '0;
      drift_whole <= '0;
      window_shift <= '0;
      drift_product <= '0;
      drift_distance <= '0;
      avg_start <= 1'b0;
      avg_start_index <= '0;
      avg_log2 <= '0;
      avg_keep <= '0;
      feed_start <= 1'b0;
      bank_take <= 1'b0;
      feed_from_buffer <= 1'b0;
      feed_start_index <= '0;
      feed_shift <= '0;
      feed_q <= '0;
      feed_distance <= '0;
      feed_period <= 1'b0;
      feed_tok <= '0;
      sco_valid <= 1'b0;
      sco_q <= '0;
      sco_frame_id <= '0;
      frame_end <= 1'b0;
      frame_end_id <= '0;
      frame_drop <= 1'b0;
      frame_drop_id <= '0;
    end else begin
      avg_start  <= 1'b0;
      feed_start <= 1'b0;
      bank_take  <= 1'b0;
      sco_valid  <= 1'b0;
      frame_end  <= 1'b0;
      frame_drop <= 1'b0;

      // Probe block of a detection, the samples nd + 1 to nd + 512 from the
      // average memory, eight times into the FFT
      if (probe_feed) begin
        feed_start <= 1'b1;
        feed_from_buffer <= 1'b0;
        feed_start_index <= detect_index + 1'b1 - READ_LEAD;
        feed_shift <= 3'd4;
        feed_q <= '0;
        feed_distance <= '0;
        feed_period <= 1'b1;
        feed_tok <= '0;
        feed_tok.sym.kind <= nks_pkg::SYM_PRS;
        feed_tok.sym.frame_id <= next_frame_id;
        feed_tok.sym.gi <= frame_fc_gi;
        feed_tok.exponent <= -5'sd4;
      end

      // A frame starts with the preamble block
      if (!in_frame) begin
        frame_state <= FR_AVERAGE;
      end else begin
        unique case (frame_state)
          FR_AVERAGE: begin
            if (!avg_busy && !feed_busy) begin
              avg_start <= 1'b1;
              avg_start_index <= frame_start + index_t'(3584) - index_t'({periods_log2 == 2'd2,
                                                                        periods_log2 == 2'd1,
                                                                        periods_log2 == 2'd0,
                                                                        9'd0});
              avg_log2 <= periods_log2;
              avg_keep <= periods_keep;
              frame_state <= FR_PREAMBLE;
            end
          end
          FR_PREAMBLE: begin
            if (avg_done) begin
              q <= avg_q;
              sco_valid <= 1'b1;
              sco_q <= avg_q;
              sco_frame_id <= frame_id;
              feed_start <= 1'b1;
              feed_from_buffer <= 1'b0;
              feed_start_index <= index_t'(frame_fc_gi) + index_t'(264) - READ_LEAD;
              feed_shift <= 3'd0;
              feed_q <= avg_q;
              feed_distance <= 13'(preamble_first) - 13'sd256;
              feed_period <= 1'b1;
              feed_tok <= '0;
              feed_tok.sym.kind <= nks_pkg::SYM_PREAMBLE;
              feed_tok.sym.frame_id <= frame_id;
              feed_tok.sym.gi <= frame_fc_gi;
              feed_tok.exponent <= -5'sd4;
              fc_nominal <= frame_start + index_t'(4872) + index_t'(frame_fc_gi);
              window_nominal <= frame_start + index_t'(4872) + index_t'(frame_fc_gi);
              drift <= '0;
              drift_distance <= STEP_W'(4872) + STEP_W'(frame_fc_gi);
              drift_step <= '0;
              window_is_fc <= 1'b1;
              frame_state <= FR_FC_DRIFT;
            end
          end
          FR_FC_DRIFT, FR_PAY_DRIFT: begin
            // Drift += q * distance, then the slip and the window shift
            drift_step <= drift_step + 1'b1;
            unique case (drift_step)
              3'd0: begin
                drift_product <= q * $signed({1'b0, drift_distance});
                window_shift  <= (window_gi < UNTAPERED_GI) ? shift_difference[1+:SHIFT_W] : '0;
              end
              3'd1: drift <= drift + DRIFT_W'(drift_product);
              3'd2: drift_whole <= drift_rounded[DRIFT_W-1:24];
              3'd3: window_offset <= offset_saturated;
              default: begin
                window_start <= window_nominal + index_t'(window_offset);
                frame_state  <= FR_WINDOW_WAIT;
              end
            endcase
          end
          FR_WINDOW_WAIT: begin
            if (window_ready && !feed_busy && !feed_start && bank_ready) begin
              bank_take <= 1'b1;
              feed_start <= 1'b1;
              feed_from_buffer <= 1'b1;
              feed_start_index <= read_first;
              feed_shift <= 3'd4;
              feed_q <= q;
              feed_distance <= 13'(window_shift) - 13'sd2048;
              feed_period <= 1'b0;
              feed_tok <= '0;
              feed_tok.exponent <= -5'sd4;
              feed_tok.sym.frame_id <= frame_id;
              feed_tok.sym.erased <= window_erased;
              feed_tok.sym.sample_offset <= window_offset;
              if (window_is_fc) begin
                feed_tok.sym.kind <= nks_pkg::SYM_FC;
                feed_tok.sym.gi <= frame_fc_gi;
                frame_last <= window_start + FRAME_TAIL - index_t'(window_shift);
                frame_state <= FR_INFO;
              end else begin
                feed_tok.sym.kind <= (info_type == nks_pkg::FRAME_SOUND) ? nks_pkg::SYM_SOUND : nks_pkg::SYM_PAYLOAD;
                feed_tok.sym.sym_idx <= sym_index;
                feed_tok.sym.map_slot <= info_slot;
                feed_tok.sym.robo <= info_robo;
                feed_tok.sym.band <= info_band;
                feed_tok.sym.gi <= info_gi;
                feed_tok.sym.last <= sym_index == info_sym_count - 1'b1;
                frame_last <= window_start + FRAME_TAIL - index_t'(window_shift);
                if (sym_index == info_sym_count - 1'b1) begin
                  frame_state <= FR_END;
                end else begin
                  sym_index <= sym_index + 1'b1;
                  window_nominal <= window_nominal + index_t'(4096) + index_t'(info_gi);
                  drift_distance <= STEP_W'(4096) + STEP_W'(info_gi);
                  drift_step <= '0;
                  window_is_fc <= 1'b0;
                  frame_state <= FR_PAY_DRIFT;
                end
              end
            end
          end
          FR_INFO: begin
            // A token in the cycle after sample W_fc + INFO_LIMIT is written comes too late
            if (info_late) begin
              frame_drop <= 1'b1;
              frame_drop_id <= frame_id;
            end else if (frame_valid && frame_tok.frame_id == frame_id) begin
              info_type <= frame_tok.frame_type;
              info_gi <= frame_tok.gi;
              info_sym_count <= frame_tok.sym_count;
              info_slot <= frame_tok.map_slot;
              info_robo <= frame_tok.robo;
              info_band <= frame_tok.band;
              if (frame_tok.fc_fail) begin
                frame_state <= FR_DROP;
              end else if (frame_tok.sym_count == 0) begin
                frame_state <= FR_END;
              end else begin
                sym_index <= '0;
                window_nominal <= fc_nominal + index_t'(4096) + index_t'(frame_tok.gi);
                drift_distance <= STEP_W'(4096) + STEP_W'(frame_tok.gi);
                drift_step <= '0;
                window_is_fc <= 1'b0;
                frame_state <= FR_PAY_DRIFT;
              end
            end
          end
          FR_END: begin
            // The last window can start after the frame's last sample when frame info was late.
            // A SACK whose frame info comes after the tail hold restarts the
            // search here, so that n0 follows the token as for a failed FC.
            if (last_passed) begin
              frame_end <= 1'b1;
              frame_end_id <= frame_id;
              frame_state <= FR_TAIL;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_window_complete :
  assert property (@(posedge clk) disable iff (!rst_n) feed_start && feed_from_buffer |-> reached(
      written, feed_start_index + READ_LEAD + READ_REACH
  ));

  // The buffer is never overrun: a window's first sample is still held at every read.
  a_window_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) window_read |-> !reached(
      written, feed_start_index + index_t'(CFG.sample_buffer_depth)
  ));

  a_average_written :
  assert property (@(posedge clk) disable iff (!rst_n) avg_start && in_frame |-> reached(
      written, frame_start + index_t'(3583)
  ) && !reached(
      written, avg_start_index + index_t'(CFG.sample_buffer_depth - 2048)
  ));

  // The probe block is asked for only outside a frame and with the feeder idle
  a_probe_feed_idle :
  assert property (@(posedge clk) disable iff (!rst_n) probe_feed |-> !in_frame && !feed_busy);

endmodule
