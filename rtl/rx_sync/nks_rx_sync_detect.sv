// Detection, reference-phase probe and boundary search of the receive synchronizer.
module nks_rx_sync_detect #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    localparam int unsigned GAIN_W = CFG.gain_width,
    localparam int unsigned NUM_FLAGS = CFG.sample_buffer_depth / 64,
    localparam int unsigned INDEX_W = 16,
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
    output logic                      capture_en,
    input  logic                      probe_result_valid,
    input  logic                      probe_result_pass,

    // Frame timing
    input  logic                           feed_busy,
    output logic                           probe_feed,     // the probe block goes to the feeder now
    output logic [            INDEX_W-1:0] written,        // last sample written
    output logic [            INDEX_W-1:0] detect_index,   // nd
    output logic [      nks_pkg::GI_W-1:0] frame_fc_gi,
    output logic [nks_pkg::FRAME_ID_W-1:0] next_frame_id,
    output logic                           in_frame,
    output logic [            INDEX_W-1:0] frame_start,    // F
    output logic [                    1:0] periods_log2,
    output logic [                    3:0] periods_keep,
    output logic [nks_pkg::FRAME_ID_W-1:0] frame_id,
    input  logic                           frame_exit,     // the frame returns to search now
    input  logic                           frame_quiet,    // carrier sense falls now

    output logic prs_detect,
    output logic cs_busy
);

  localparam int unsigned FLAG_W = $clog2(NUM_FLAGS);
  localparam logic [INDEX_W-1:0] TIMING_OFFSET = INDEX_W'(4895);
  localparam logic [INDEX_W-1:0] PERIOD = INDEX_W'(512);
  localparam logic [INDEX_W-1:0] PEAK_SPAN = INDEX_W'(512);  // samples from nd in which the peak is taken
  localparam logic [INDEX_W-1:0] PEAK_LEAD = INDEX_W'(8);  // samples by which the search passes its peak
  localparam int unsigned BOUNDARY_PERIODS = 10;
  localparam int unsigned EDGE_COUNT_W = $clog2(BOUNDARY_PERIODS + 1);
  localparam logic [INDEX_W-1:0] RESUME_DELAY = INDEX_W'(8);  // deciding sample to n0 after a failure
  localparam int unsigned AGC_SETTLE = 16;
  localparam int unsigned AGC_HOLD = 528;

  typedef logic [INDEX_W-1:0] index_t;

  // Modular comparison of sample indices that are less than half the range apart
  function automatic logic reached(index_t now, index_t target);
    index_t difference;
    difference = now - target;
    return !difference[INDEX_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // SAMPLE HISTORY
  // ---------------------------------------------------------------------------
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
  // STATES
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

  state_e state;
  probe_state_e probe_state;
  edge_state_e edge_state;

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

  // Detection and boundary conditions from the correlator
  logic detect_now;
  logic hold_ok;
  index_t since_gain;

  // The gain counts as frozen at nc only for a block that ended by nc
  logic frozen_at_edge;
  logic kept_after_detect;

  assign frozen_at_edge = agc_frozen && reached(edge_index, frozen_index);
  assign kept_after_detect = gain_kept && reached(written, detect_index + index_t'(3));

  assign since_gain = corr_index - gain_index;
  assign hold_ok = !gain_recent || $signed(since_gain) >= $signed(index_t'(AGC_HOLD));
  // In the cycle of a restart the live flag still belongs to the old search.
  assign detect_now = state == ST_SEARCH && corr_valid && corr_detect && hold_ok && search_live &&
      preamble_ready && !restart;

  // ---------------------------------------------------------------------------
  // PEAK SEARCH
  // ---------------------------------------------------------------------------
  // The end test takes the distance from the registered peak beside the
  // compare, since a result above the register becomes the peak and cannot
  // end the search.
  logic span_passed;  // nd + PEAK_SPAN - 1 is behind the search
  logic span_reached;
  logic corr_over_peak;
  logic peak_behind;
  logic peak_done;
  index_t peak_next;
  logic signed [CORR_W-1:0] peak_next_value;

  assign span_reached = span_passed || corr_index == detect_index + PEAK_SPAN - 1'b1;
  assign corr_over_peak = corr_value > peak_value;
  assign peak_behind = corr_index - peak_index >= PEAK_LEAD;
  assign peak_done = span_reached && peak_behind && !corr_over_peak;
  assign peak_next = corr_over_peak ? corr_index : peak_index;
  assign peak_next_value = corr_over_peak ? corr_value : peak_value;

  // The boundary test at an aligned sample
  logic edge_negative;
  logic edge_give_up;

  assign edge_negative = corr_strong && !corr_positive;
  assign edge_give_up = (edge_weak && !corr_strong) || edge_count == EDGE_COUNT_W'(BOUNDARY_PERIODS);

  // ---------------------------------------------------------------------------
  // AVERAGING CHOICE
  // ---------------------------------------------------------------------------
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

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_SEARCH;
      probe_state <= PROBE_START;
      edge_state <= EDGE_SEARCH;
      detect_index <= '0;
      edge_index <= '0;
      peak_index <= '0;
      peak_value <= '0;
      span_passed <= 1'b0;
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
      restart <= 1'b0;
      cs_busy <= 1'b0;
      prs_detect <= 1'b0;
    end else begin
      restart <= 1'b0;
      prs_detect <= 1'b0;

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
            span_passed <= 1'b0;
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
              if (probe_feed) probe_state <= PROBE_WAIT;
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
                peak_index <= peak_next;
                peak_value <= peak_next_value;
                if (span_reached) span_passed <= 1'b1;
                if (peak_done) begin
                  edge_state <= EDGE_SEARCH;
                  edge_index <= peak_index + PERIOD;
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
          if (frame_exit) begin
            state   <= ST_SEARCH;
            restart <= 1'b1;
          end
          if (frame_quiet) cs_busy <= 1'b0;
        end
      endcase
    end
  end

  assign probe_feed = state == ST_DETECTED && probe_state == PROBE_START && !feed_busy;
  assign in_frame = state == ST_FRAME;
  assign agc_run = state == ST_SEARCH || (state == ST_DETECTED && !agc_frozen);
  assign agc_detect = detect_now;
  assign capture_en = state == ST_DETECTED && probe_state == PROBE_CAPTURE && corr_valid;
  assign corr_enable = state != ST_FRAME;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_probe_result_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_result_valid |-> state == ST_DETECTED && probe_state == PROBE_WAIT);

  // The front end reports a kept block two cycles after the block's last write
  a_kept_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) gain_kept |-> $past(write_en, 2));

  // Detection is taken before a block ending at nd + 3 can report that it kept the gain
  a_detect_before_kept :
  assert property (@(posedge clk) disable iff (!rst_n) detect_now |-> !reached(written, corr_index + index_t'(3)));

  // A failure is decided before its restart is due
  a_resume_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(leaving) |-> !reached(written, resume_index - 1'b1));

  a_gain_frozen_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_FRAME && $past(
      state == ST_FRAME
  ) |-> $stable(
      afe_gain
  ));

  logic peak_searching;

  assign peak_searching = state == ST_DETECTED && edge_state == EDGE_PEAK && corr_valid;

  // The peak search ends before its first boundary test at np + 512
  a_peak_before_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) peak_searching |-> !reached(corr_index, peak_index + PERIOD));

  c_peak_past_span :
  cover property (@(posedge clk) disable iff (!rst_n) peak_searching && span_passed);

  // Frame timing reports an exit or a fall of carrier sense only within a frame
  a_frame_reports_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_exit || frame_quiet |-> state == ST_FRAME);

endmodule
