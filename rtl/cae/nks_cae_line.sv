// Line-cycle timer: filtered mains crossings, period measurement and beacon periods.
module nks_cae_line #(
    parameter int unsigned LINE_W        = 24,
    parameter int unsigned FILTER_CYCLES = 4096,
    parameter int unsigned PHASE_LIMIT   = 4096,
    localparam int unsigned BP_W         = LINE_W + 2
) (
    input logic clk,
    input logic rst_n,

    input logic              mains_zc,
    input logic [LINE_W-1:0] line_cfg,

    // Beacon period and its two line cycles
    output logic            running,
    output logic [BP_W-1:0] bp_pos,
    output logic [BP_W-1:0] bp_len,
    output logic            bp_start,
    output logic [BP_W-1:0] line_pos,
    output logic [BP_W-1:0] line_len,
    output logic            line_start,

    // Status
    output logic              crossing,
    output logic              locked,
    output logic              free_running,
    output logic              line_lost,
    output logic [LINE_W-1:0] line_period
);

  localparam int unsigned FILTER_W = $clog2(FILTER_CYCLES + 1);
  localparam int unsigned SINCE_W = LINE_W + 1;
  localparam int unsigned ERR_W = BP_W + 1;
  localparam logic [BP_W-1:0] MIN_LEN = BP_W'(2);

  // ---------------------------------------------------------------------------
  // SYNCHRONIZER AND GLITCH FILTER
  // ---------------------------------------------------------------------------
  logic                zc_sync;
  logic                filtered;
  logic [FILTER_W-1:0] stable_count;
  logic [         1:0] settle;  // cycles since reset, saturating at 3
  logic                primed;

  nks_sync_cell #(
      .WIDTH(1)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(mains_zc),
      .sync_out(zc_sync)
  );

  // The synchronizer shows its reset value for the first two cycles after
  // reset. The filter follows it without counting until the first real sample
  // has come through, so a level already high at reset is no crossing.
  assign primed = settle == 2'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle <= '0;
    end else if (!primed) begin
      settle <= settle + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filtered     <= 1'b0;
      stable_count <= '0;
    end else if (!primed || zc_sync == filtered) begin
      filtered     <= zc_sync;
      stable_count <= '0;
    end else if (stable_count == FILTER_W'(FILTER_CYCLES - 1)) begin
      filtered     <= zc_sync;
      stable_count <= '0;
    end else begin
      stable_count <= stable_count + 1'b1;
    end
  end

  assign crossing = primed && (zc_sync != filtered) && (stable_count == FILTER_W'(FILTER_CYCLES - 1)) && zc_sync;

  // ---------------------------------------------------------------------------
  // PERIOD MEASUREMENT
  // ---------------------------------------------------------------------------
  logic [SINCE_W-1:0] since;  // cycles since the last crossing, saturating
  logic               seen;  // a crossing since reset or since the loss
  logic               measured;  // a period measured since reset
  logic [ LINE_W-1:0] period;  // last measured period
  logic [ LINE_W-1:0] period_force;
  logic [SINCE_W-1:0] lost_limit;
  logic               lose;
  logic [SINCE_W-1:0] interval;  // the interval a crossing in this cycle closes
  logic [ LINE_W-1:0] previous;  // the interval before it
  logic               previous_valid;
  logic [SINCE_W-1:0] force_low;
  logic [SINCE_W-1:0] force_high;
  logic [SINCE_W-1:0] previous_low;
  logic [SINCE_W-1:0] previous_high;
  logic               near_force;
  logic               near_previous;
  logic               take_period;

  assign period_force = measured ? period : line_cfg;
  assign lost_limit = SINCE_W'(period_force) + SINCE_W'(period_force >> 2);
  assign lose = !free_running && (since > lost_limit);
  assign interval = since + 1'b1;

  // Acceptance windows, 1/8 either side. They are registered because a
  // crossing is never closer than two filter lengths to the one before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_low     <= '0;
      force_high    <= '0;
      previous_low  <= '0;
      previous_high <= '0;
    end else begin
      force_low     <= SINCE_W'(period_force) - SINCE_W'(period_force >> 3);
      force_high    <= SINCE_W'(period_force) + SINCE_W'(period_force >> 3);
      previous_low  <= SINCE_W'(previous) - SINCE_W'(previous >> 3);
      previous_high <= SINCE_W'(previous) + SINCE_W'(previous >> 3);
    end
  end

  // A single short or long interval is a step of the mains phase and leaves
  // the period alone. A second one that agrees with it is a new frequency.
  assign near_force = interval >= force_low && interval <= force_high;
  assign near_previous = previous_valid && interval >= previous_low && interval <= previous_high;
  assign take_period = near_force || near_previous;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since          <= '0;
      seen           <= 1'b0;
      measured       <= 1'b0;
      period         <= '0;
      previous       <= '0;
      previous_valid <= 1'b0;
      free_running   <= 1'b0;
      locked         <= 1'b0;
    end else begin
      if (crossing) begin
        since <= '0;
      end else if (since != '1) begin
        since <= interval;
      end

      if (crossing) begin
        seen         <= 1'b1;
        free_running <= 1'b0;
        if (seen && since < SINCE_W'({LINE_W{1'b1}})) begin
          previous       <= LINE_W'(interval);
          previous_valid <= 1'b1;
          if (take_period) begin
            period   <= LINE_W'(interval);
            measured <= 1'b1;
            locked   <= 1'b1;
          end
        end
      end else if (lose) begin
        free_running   <= 1'b1;
        seen           <= 1'b0;
        locked         <= 1'b0;
        previous_valid <= 1'b0;
      end
    end
  end

  assign line_lost = lose && !crossing;

  // ---------------------------------------------------------------------------
  // PHASE ERROR
  // ---------------------------------------------------------------------------
  // A period starts in the cycle after the crossing that opens it, so a
  // crossing in the last cycle is on time. One in the first quarter is late by
  // its position plus one, less the correction already built into this
  // period's length. One in the last quarter is early by the rest of the period.
  logic signed [ERR_W-1:0] applied;  // correction inside the current length
  logic signed [ERR_W-1:0] phase_err;
  logic signed [ERR_W-1:0] err_raw;
  logic signed [ERR_W-1:0] err_clamped;
  logic        [ BP_W-1:0] pos_next;
  logic                    near_start;
  logic                    near_end;

  assign pos_next = bp_pos + 1'b1;
  assign near_start = bp_pos < (bp_len >> 2);
  assign near_end = bp_pos >= bp_len - (bp_len >> 2);

  always_comb begin
    if (near_start) begin
      err_raw = $signed({1'b0, pos_next}) - applied;
    end else begin
      err_raw = $signed({1'b0, pos_next}) - $signed({1'b0, bp_len});
    end
    if (err_raw > $signed(ERR_W'(PHASE_LIMIT))) begin
      err_clamped = $signed(ERR_W'(PHASE_LIMIT));
    end else if (err_raw < -$signed(ERR_W'(PHASE_LIMIT))) begin
      err_clamped = -$signed(ERR_W'(PHASE_LIMIT));
    end else begin
      err_clamped = err_raw;
    end
  end

  // ---------------------------------------------------------------------------
  // BEACON PERIOD
  // ---------------------------------------------------------------------------
  logic                    last_cycle;
  logic                    first_start;
  logic signed [ERR_W-1:0] next_len_raw;
  logic        [ BP_W-1:0] next_len;
  logic        [ BP_W-1:0] half;

  assign last_cycle = running && (bp_pos == bp_len - 1'b1);
  assign first_start = !running && (crossing || lose);
  assign next_len_raw = $signed({2'b00, period_force, 1'b0}) + phase_err;
  assign next_len = next_len_raw < $signed({1'b0, MIN_LEN}) ? MIN_LEN : BP_W'(next_len_raw);
  assign half = bp_len >> 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running     <= 1'b0;
      bp_pos      <= '0;
      bp_len      <= MIN_LEN;
      bp_start    <= 1'b0;
      applied     <= '0;
      phase_err   <= '0;
      line_period <= '0;
    end else begin
      bp_start <= first_start || last_cycle;

      if (first_start) begin
        running     <= 1'b1;
        bp_pos      <= '0;
        bp_len      <= {1'b0, line_cfg, 1'b0} < MIN_LEN ? MIN_LEN : {1'b0, line_cfg, 1'b0};
        line_period <= line_cfg;
        applied     <= '0;
        phase_err   <= '0;
      end else if (last_cycle) begin
        bp_pos      <= '0;
        bp_len      <= next_len;
        line_period <= period_force;
        applied     <= phase_err;
        phase_err   <= '0;
      end else if (running) begin
        bp_pos <= bp_pos + 1'b1;
        if (crossing && (near_start || near_end)) begin
          phase_err <= err_clamped;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LINE CYCLES
  // ---------------------------------------------------------------------------
  always_comb begin
    if (bp_pos < half) begin
      line_pos = bp_pos;
      line_len = half;
    end else begin
      line_pos = bp_pos - half;
      line_len = bp_len - half;
    end
  end

  assign line_start = bp_start || (running && bp_pos == half && bp_pos != '0);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (!running || bp_pos < bp_len);
      assert (bp_len >= MIN_LEN);
    end
  end
`endif

`ifndef SYNTHESIS
`ifndef FORMAL
  a_pos_in_period :
  assert property (@(posedge clk) disable iff (!rst_n) bp_pos < bp_len);

  a_min_len :
  assert property (@(posedge clk) disable iff (!rst_n) bp_len >= MIN_LEN);

  a_step_keeps_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      crossing && !near_force && !near_previous |=> period == $past(period));

  a_start_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) bp_start |-> bp_pos == '0);

  a_err_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_err <= $signed(ERR_W'(PHASE_LIMIT)) && phase_err >= -$signed(ERR_W'(PHASE_LIMIT)));
`endif
`endif

endmodule
