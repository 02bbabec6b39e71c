// Control of the receive synchronizer: detection, probe, boundary, frame timing and windows.
module nks_rx_sync_ctrl #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type frame_tok_t = nks_pkg::frame_tok_t,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    localparam int unsigned GAIN_W = CFG.gain_width,
    localparam int unsigned NUM_FLAGS = CFG.sample_buffer_depth / 64,
    localparam int unsigned INDEX_W = 16,
    localparam int unsigned ADDR_W = $clog2(CFG.sample_buffer_depth),
    localparam int unsigned CORR_W = CFG.adc_width + 11
) (
    input logic clk,
    input logic rst_n,

    input logic                     afe_tick,
    input logic [       GAIN_W-1:0] afe_gain,
    input logic [nks_pkg::GI_W-1:0] fc_gi,
    input logic                     prs_slot,

    // Front end
    output logic                 agc_run,
    output logic                 restart,
    output logic                 agc_detect,
    input  logic                 gain_changed,
    input  logic                 gain_kept,
    input  logic [  INDEX_W-1:0] change_index,
    input  logic                 write_en,
    input  logic [  INDEX_W-1:0] write_index,
    input  logic                 write_first,
    input  logic [NUM_FLAGS-1:0] impulse_flags,

    // Correlator and probe
    output logic                      corr_enable,
    input  logic                      corr_valid,
    input  logic        [INDEX_W-1:0] corr_index,
    input  logic signed [ CORR_W-1:0] corr_value,
    input  logic                      corr_positive,
    input  logic                      corr_strong,
    input  logic                      corr_detect,
    input  logic                      preamble_ready,
    input  logic                      probe_result_valid,
    input  logic                      probe_result_pass,

    // Averaging
    output logic                     capture_en,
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
    output logic                                  prs_detect,
    output logic                                  cs_busy,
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
  localparam logic [INDEX_W-1:0] TIMING_OFFSET = INDEX_W'(4895);
  localparam logic [INDEX_W-1:0] PERIOD = INDEX_W'(512);
  localparam logic [INDEX_W-1:0] PEAK_SPAN = INDEX_W'(512);  // samples from nd in which the peak is taken
  localparam int unsigned BOUNDARY_PERIODS = 10;
  localparam int unsigned EDGE_COUNT_W = $clog2(BOUNDARY_PERIODS + 1);
  localparam logic [INDEX_W-1:0] INFO_LIMIT = INDEX_W'(10240);
  localparam logic [INDEX_W-1:0] FRAME_TAIL = INDEX_W'(4591);  // window start to last frame sample
  localparam logic [INDEX_W-1:0] TAIL_HOLD = INDEX_W'(2048);  // search waits for the last window read
  localparam logic [INDEX_W-1:0] RESUME_DELAY = INDEX_W'(8);  // deciding sample to n0 after a failure
  localparam logic [INDEX_W-1:0] READ_LEAD = INDEX_W'(8);  // read range before a block's first sample
  localparam logic [INDEX_W-1:0] READ_REACH = INDEX_W'(4103);  // last sample of the read range
  localparam int unsigned AGC_SETTLE = 16;
  localparam int unsigned AGC_HOLD = 528;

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
  // SAMPLE HISTORY
  // ---------------------------------------------------------------------------
  index_t        written;  // last sample written
  logic   [ 2:0] prs_history;  // prs_slot at the last three ticks
  logic          gain_recent;  // the last gain change is less than 4,096 samples back
  logic   [12:0] gain_age;
  index_t        gain_index;  // ng

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '1;
      prs_history <= '0;
    end else begin
      if (write_en) written <= write_index;
      if (afe_tick) prs_history <= {prs_history[1:0], prs_slot};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_age   <= '0;
      gain_index <= index_t'(0) - index_t'(AGC_SETTLE);
    end else if (gain_changed) begin
      gain_age   <= '0;
      gain_index <= change_index;
    end else if (write_en && write_first) begin
      // With no change in a search, ng counts as n0 - AGC_SETTLE.
      gain_age   <= 13'(AGC_SETTLE);
      gain_index <= write_index - index_t'(AGC_SETTLE);
    end else if (write_en && gain_age != '1) begin
      gain_age <= gain_age + 1'b1;
    end
  end

  assign gain_recent = gain_age < 13'd4096;

  // First sample of the current search, so that correlator results still in
  // flight from before a return to search are never taken for a detection.
  // The search goes live when that sample leaves the correlator. A flag is
  // kept rather than an index comparison, because a search can last longer
  // than half the range of the sample index.
  index_t search_first;
  logic   search_armed;
  logic   search_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_first <= '0;
      search_armed <= 1'b0;
      search_live  <= 1'b0;
    end else if (write_en && write_first) begin
      search_first <= write_index;
      search_armed <= 1'b1;
      search_live  <= 1'b0;
    end else if (restart) begin
      search_armed <= 1'b0;
      search_live  <= 1'b0;
    end else if (search_armed && corr_valid && corr_index == search_first) begin
      search_live <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ST_SEARCH,
    ST_DETECTED,
    ST_FRAME
  } state_e;

  typedef enum logic [1:0] {
    PROBE_CAPTURE,
    PROBE_START,
    PROBE_WAIT,
    PROBE_KNOWN
  } probe_state_e;

  typedef enum logic [1:0] {
    EDGE_PEAK,
    EDGE_SEARCH,
    EDGE_FOUND,
    EDGE_FAILED
  } edge_state_e;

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

  state_e state;
  probe_state_e probe_state;
  edge_state_e edge_state;
  frame_state_e frame_state;

  index_t detect_index;  // nd
  index_t edge_index;  // next aligned sample, nc once found
  index_t peak_index;  // np
  logic signed [CORR_W-1:0] peak_value;
  logic [EDGE_COUNT_W-1:0] edge_count;  // aligned samples tested
  logic edge_weak;  // the last aligned sample was weak
  logic prs_mode;
  logic probe_pass;
  logic agc_frozen;
  index_t frozen_index;  // last sample of the block that kept the gain
  logic leaving;  // a failed frame waits for n0
  index_t resume_index;  // n0 after a failure
  logic [nks_pkg::GI_W-1:0] frame_fc_gi;
  logic [nks_pkg::FRAME_ID_W-1:0] frame_id;
  logic [nks_pkg::FRAME_ID_W-1:0] next_frame_id;
  index_t frame_start;  // F
  logic [1:0] periods_log2;
  logic [3:0] periods_keep;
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

  // Detection and boundary conditions from the correlator
  logic   detect_now;
  logic   hold_ok;
  index_t since_gain;

  // The gain counts as frozen at nc only for a block that ended by nc
  logic   frozen_at_edge;
  logic   kept_after_detect;

  assign frozen_at_edge = agc_frozen && reached(edge_index, frozen_index);
  assign kept_after_detect = gain_kept && reached(written, detect_index + index_t'(3));

  assign since_gain = corr_index - gain_index;
  assign hold_ok = !gain_recent || $signed(since_gain) >= $signed(index_t'(AGC_HOLD));
  // In the cycle of a restart the live flag still belongs to the old search.
  assign detect_now = state == ST_SEARCH && corr_valid && corr_detect && hold_ok && search_live &&
      preamble_ready && !restart;

  // The boundary test at an aligned sample
  index_t peak_next;
  logic   edge_negative;
  logic   edge_give_up;

  assign peak_next = (corr_value > peak_value) ? corr_index : peak_index;
  assign edge_negative = corr_strong && !corr_positive;
  assign edge_give_up = (edge_weak && !corr_strong) ||
      edge_count == EDGE_COUNT_W'(BOUNDARY_PERIODS);

  // Averaging choice
  localparam int unsigned MAX_PERIODS = 4;

  logic [1:0] choose_log2;
  logic [MAX_PERIODS-1:0] choose_keep;
  index_t average_first;  // S0
  logic choose_ok;
  index_t settle_point;
  index_t candidate_start;

  assign settle_point = gain_index + index_t'(AGC_SETTLE);
  assign candidate_start = edge_index - TIMING_OFFSET;
  always_comb begin
    choose_ok = 1'b1;
    if (!gain_recent || reached(candidate_start + index_t'(1536), settle_point)) begin
      choose_log2 = 2'd2;
    end else if (reached(candidate_start + index_t'(2560), settle_point)) begin
      choose_log2 = 2'd1;
    end else if (reached(candidate_start + index_t'(3072), settle_point)) begin
      choose_log2 = 2'd0;
    end else begin
      choose_log2 = 2'd0;
      choose_ok   = 1'b0;
    end
  end

  // A period is left out of the average when a 64-sample block it touches holds
  // an impulse mark, whatever the gain did then.
  assign average_first = candidate_start + index_t'(3584) -
      index_t'({choose_log2 == 2'd2, choose_log2 == 2'd1, choose_log2 == 2'd0, 9'd0});

  for (genvar p = 0; p < MAX_PERIODS; p++) begin : g_period_hit
    index_t                 period_first;
    logic   [   FLAG_W-1:0] hit_first;
    logic   [   FLAG_W-1:0] hit_span;
    logic   [NUM_FLAGS-1:0] hit_mask;

    assign period_first = average_first + index_t'(p * 512);
    assign hit_first    = period_first[6+:FLAG_W];
    assign hit_span     = FLAG_W'((period_first + index_t'(511)) >> 6) - hit_first;
    always_comb begin
      for (int b = 0; b < NUM_FLAGS; b++) begin
        hit_mask[b] = (FLAG_W'(b) - hit_first) <= hit_span;
      end
    end
    assign choose_keep[p] = (p < (1 << choose_log2)) && !(|(impulse_flags & hit_mask));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_SEARCH;
      probe_state <= PROBE_START;
      edge_state <= EDGE_SEARCH;
      frame_state <= FR_AVERAGE;
      detect_index <= '0;
      edge_index <= '0;
      peak_index <= '0;
      peak_value <= '0;
      edge_count <= '0;
      edge_weak <= 1'b0;
      prs_mode <= 1'b0;
      probe_pass <= 1'b0;
      agc_frozen <= 1'b0;
      frozen_index <= '0;
      leaving <= 1'b0;
      resume_index <= '0;
      frame_fc_gi <= '0;
      frame_id <= '0;
      next_frame_id <= '0;
      frame_start <= '0;
      periods_log2 <= '0;
      periods_keep <= '0;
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
      restart <= 1'b0;
      cs_busy <= 1'b0;
      prs_detect <= 1'b0;
      sco_valid <= 1'b0;
      sco_q <= '0;
      sco_frame_id <= '0;
      frame_end <= 1'b0;
      frame_end_id <= '0;
      frame_drop <= 1'b0;
      frame_drop_id <= '0;
    end else begin
      avg_start <= 1'b0;
      feed_start <= 1'b0;
      bank_take <= 1'b0;
      restart <= 1'b0;
      prs_detect <= 1'b0;
      sco_valid <= 1'b0;
      frame_end <= 1'b0;
      frame_drop <= 1'b0;

      unique case (state)
        // ---------------------------------------------------------------------
        ST_SEARCH: begin
          if (detect_now) begin
            state <= ST_DETECTED;
            detect_index <= corr_index;
            prs_mode <= prs_history[2];
            frame_fc_gi <= fc_gi;
            agc_frozen <= 1'b0;
            leaving <= 1'b0;
            // Only a PRS is probed. A preamble raises carrier sense at once and
            // is confirmed by its boundary.
            probe_state <= prs_history[2] ? PROBE_CAPTURE : PROBE_KNOWN;
            probe_pass <= !prs_history[2];
            cs_busy <= !prs_history[2];
            edge_state <= EDGE_PEAK;
            peak_index <= corr_index;
            peak_value <= corr_value;
            edge_count <= '0;
            edge_weak <= 1'b0;
          end
        end

        // ---------------------------------------------------------------------
        ST_DETECTED: begin
          // The AGC runs on until a block that ends at nd + 3 or later keeps the gain.
          // A kept block is reported two cycles after its last write, so written
          // then holds its last sample.
          if (kept_after_detect && !agc_frozen) begin
            agc_frozen   <= 1'b1;
            frozen_index <= written;
          end

          // Probe block: the period after detection, eight times into the FFT.
          // Detection can come a few hundred samples into a preamble, so the
          // period before it may still hold the idle medium.
          unique case (probe_state)
            PROBE_CAPTURE: begin
              if (corr_valid && corr_index == detect_index + PERIOD) probe_state <= PROBE_START;
            end
            PROBE_START: begin
              // The average memory now holds samples nd + 1 to nd + 512.
              if (!feed_busy) begin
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
                probe_state <= PROBE_WAIT;
              end
            end
            PROBE_WAIT: begin
              if (probe_result_valid) begin
                probe_pass  <= probe_result_pass;
                probe_state <= PROBE_KNOWN;
                if (probe_result_pass && prs_mode) prs_detect <= 1'b1;
                if (probe_result_pass && !prs_mode) cs_busy <= 1'b1;
              end
            end
            default: ;
          endcase

          // Boundary: the first aligned sample whose two-period correlation
          // is strong and negative
          if (corr_valid) begin
            unique case (edge_state)
              EDGE_PEAK: begin
                if (corr_value > peak_value) begin
                  peak_index <= corr_index;
                  peak_value <= corr_value;
                end
                if (corr_index == detect_index + PEAK_SPAN - 1'b1) begin
                  edge_state <= EDGE_SEARCH;
                  edge_index <= peak_next + PERIOD;
                  edge_count <= EDGE_COUNT_W'(1);
                end
              end
              EDGE_SEARCH: begin
                if (corr_index == edge_index) begin
                  if (edge_negative) begin
                    edge_state <= EDGE_FOUND;
                  end else if (edge_give_up) begin
                    edge_state <= EDGE_FAILED;
                  end else begin
                    edge_index <= edge_index + PERIOD;
                    edge_count <= edge_count + 1'b1;
                    edge_weak  <= !corr_strong;
                  end
                end
              end
              default: ;
            endcase
          end

          // Outcome, once the probe result is known. A failed frame returns to
          // search with the sample RESUME_DELAY after the one that decided, in
          // the cycle after written reaches the sample before it.
          if (leaving) begin
            if (reached(written, resume_index - 1'b1)) begin
              state   <= ST_SEARCH;
              restart <= 1'b1;
              cs_busy <= 1'b0;
              leaving <= 1'b0;
            end
          end else if (probe_state == PROBE_KNOWN) begin
            if (!probe_pass || prs_mode) begin
              state   <= ST_SEARCH;
              restart <= 1'b1;
              cs_busy <= 1'b0;
            end else if (edge_state == EDGE_FAILED) begin
              leaving <= 1'b1;
              resume_index <= edge_index + RESUME_DELAY;
            end else if (edge_state == EDGE_FOUND) begin
              if (!choose_ok || !frozen_at_edge || choose_keep == '0) begin
                leaving <= 1'b1;
                resume_index <= edge_index + RESUME_DELAY;
              end else begin
                state <= ST_FRAME;
                frame_state <= FR_AVERAGE;
                frame_start <= candidate_start;
                periods_log2 <= choose_log2;
                periods_keep <= choose_keep;
                frame_id <= next_frame_id;
                next_frame_id <= next_frame_id + 1'b1;
              end
            end
          end
        end

        // ---------------------------------------------------------------------
        default: begin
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
                  feed_tok.sym.kind <= (info_type == nks_pkg::FRAME_SOUND) ?
                      nks_pkg::SYM_SOUND : nks_pkg::SYM_PAYLOAD;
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
              if (reached(written, fc_nominal + INFO_LIMIT)) begin
                state <= ST_SEARCH;
                restart <= 1'b1;
                cs_busy <= 1'b0;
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
              if (reached(written, frame_last)) begin
                frame_end <= 1'b1;
                frame_end_id <= frame_id;
                cs_busy <= 1'b0;
                frame_state <= FR_TAIL;
                if (reached(written, frame_last + TAIL_HOLD)) begin
                  state   <= ST_SEARCH;
                  restart <= 1'b1;
                end
              end
            end
            FR_DROP: begin
              // Search restarts a cycle after the token, so a tick in the token's own
              // cycle stays out of it.
              state   <= ST_SEARCH;
              restart <= 1'b1;
              cs_busy <= 1'b0;
            end
            default: begin
              // The correlator's reads would slow the last window's read, so search waits.
              if (reached(written, frame_last + TAIL_HOLD)) begin
                state   <= ST_SEARCH;
                restart <= 1'b1;
              end
            end
          endcase
        end
      endcase
    end
  end

  assign agc_run = state == ST_SEARCH || (state == ST_DETECTED && !agc_frozen);
  assign agc_detect = detect_now;
  assign capture_en = state == ST_DETECTED && probe_state == PROBE_CAPTURE && corr_valid;
  assign corr_enable = state != ST_FRAME;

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
  assert property (@(posedge clk) disable iff (!rst_n) avg_start && state == ST_FRAME |-> reached(
      written, frame_start + index_t'(3583)
  ) && !reached(
      written, avg_start_index + index_t'(CFG.sample_buffer_depth - 2048)
  ));

  a_probe_result_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_result_valid |-> state == ST_DETECTED && probe_state == PROBE_WAIT);

  // The front end reports a kept block two cycles after the block's last write
  a_kept_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) gain_kept |-> $past(write_en, 2));

  // Detection is taken before a block ending at nd + 3 can report that it kept the gain
  a_detect_before_kept :
  assert property (@(posedge clk) disable iff (!rst_n) detect_now |-> !reached(
      written, corr_index + index_t'(3)
  ));

  // A failure is decided before its restart is due
  a_resume_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      leaving
  ) |-> !reached(
      written, resume_index - 1'b1
  ));

  a_gain_frozen_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_FRAME && $past(
      state == ST_FRAME
  ) |-> $stable(
      afe_gain
  ));

endmodule
