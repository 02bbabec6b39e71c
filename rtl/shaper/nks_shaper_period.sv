// SYNCP period builder and the active and shadow copies of the period.
module nks_shaper_period #(
    localparam int unsigned PERIOD_ADDR_W = $clog2(nks_preamble_pkg::SYNCP_DEPTH),
    localparam int unsigned LEVEL_W = nks_preamble_pkg::SYNCP_W
) (
    input logic clk,
    input logic rst_n,

    // Build requests and the swap from the host
    input  logic                                period_build,
    input  logic [nks_pkg::NUM_BINS/8-1:0][7:0] mask_staged,
    output logic                                period_built,
    input  logic                                mask_swap,
    output logic                                preamble_ready,

    // Reads of the active copy by the segment engine
    input  logic                            read_en,
    input  logic        [PERIOD_ADDR_W-1:0] read_addr,
    output logic signed [      LEVEL_W-1:0] read_data,

    // Every built sample, to the synchronizer's reference
    output logic                            period_wr_valid,
    output logic                            period_wr_active,
    output logic        [PERIOD_ADDR_W-1:0] period_wr_addr,
    output logic signed [      LEVEL_W-1:0] period_wr_sample
);

  import nks_preamble_pkg::*;

  // ---------------------------------------------------------------------------
  // CONSTANTS
  // ---------------------------------------------------------------------------
  localparam int LANES = PERIOD_LANES;
  localparam int STEP_W = $clog2(PERIOD_STEPS);
  localparam int PAIR_W = PERIOD_ADDR_W - 1;  // samples n and n + 256 are built together
  localparam int PHASE_W = PERIOD_ADDR_W;  // one period is 512 phase units
  localparam int COS_ADDR_W = $clog2(COS_DEPTH);
  localparam int TERM_W = COS_W + 1;
  localparam int LANE_SUM_W = TERM_W + 2;  // four lanes of one parity
  localparam int ACC_W = TERM_W + 7;  // 72 carriers of one parity
  localparam int TOTAL_W = ACC_W + 1;
  localparam int RESULT_W = TOTAL_W - COS_FRACTION;
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(PERIOD_STEPS - 1);
  localparam logic [PAIR_W-1:0] LAST_PAIR = '1;
  localparam logic signed [RESULT_W-1:0] LEVEL_MAX = RESULT_W'((1 << (LEVEL_W - 1)) - 1);
  localparam logic signed [RESULT_W-1:0] LEVEL_MIN = -RESULT_W'(1 << (LEVEL_W - 1));

  // ---------------------------------------------------------------------------
  // REQUESTS AND COPIES
  // ---------------------------------------------------------------------------
  // The reset build fills the active copy with the reset mask's period. A
  // request that comes during it waits, and one that comes during a shadow
  // build restarts that build with the new mask.
  logic                 active_copy;
  logic                 issue;  // the lanes read the table in this cycle
  logic                 build_copy;
  logic                 building;
  logic                 build_is_reset;
  logic                 reset_pending;
  logic                 request_pending;
  logic [NUM_SYNCP-1:0] keep;  // kept SYNCP carriers, turned by eight at every step
  logic                 start_build;
  logic                 restart_build;
  logic                 build_last;  // last sample of the build is written
  logic [NUM_SYNCP-1:0] staged_keep;

  always_comb begin
    for (int m = 0; m < NUM_SYNCP; m++) begin
      staged_keep[m] = !mask_staged[FIRST_SYNCP_M+m][0];
    end
  end

  assign restart_build = period_build && building && !build_is_reset;
  assign start_build   = !building && (reset_pending || request_pending || period_build) || restart_build;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_copy     <= 1'b0;
      build_copy      <= 1'b0;
      building        <= 1'b0;
      build_is_reset  <= 1'b0;
      reset_pending   <= 1'b1;
      request_pending <= 1'b0;
      preamble_ready  <= 1'b0;
      keep            <= '1;
    end else begin
      if (mask_swap) begin
        active_copy <= !active_copy;
      end
      if (period_build) begin
        request_pending <= 1'b1;
      end
      if (start_build) begin
        building <= 1'b1;
        if (reset_pending) begin
          build_is_reset <= 1'b1;
          build_copy     <= active_copy;
          reset_pending  <= 1'b0;
          keep           <= '1;
        end else begin
          build_is_reset  <= 1'b0;
          build_copy      <= !active_copy;
          request_pending <= 1'b0;
          keep            <= staged_keep;
        end
      end else begin
        if (issue) begin
          keep <= {keep[PERIOD_LANES-1:0], keep[NUM_SYNCP-1:PERIOD_LANES]};
        end
        if (build_last) begin
          building <= 1'b0;
          if (build_is_reset) begin
            preamble_ready <= 1'b1;
          end
        end
      end
    end
  end

  // The last shadow write leaves on the port one cycle after building ends, so
  // the build counts as done only once that write has gone.
  assign period_built = !request_pending && !(building && !build_is_reset) &&
      !(period_wr_valid && !period_wr_active);

  // ---------------------------------------------------------------------------
  // SCHEDULE
  // ---------------------------------------------------------------------------
  // Each cycle the eight lanes take carriers 8m for m = 10 + 8 * step + lane,
  // for the pair of samples n and n + 256. Even lanes hold even m and odd lanes
  // odd m, and an odd m changes sign over 256 samples, so the pair is
  // (even sum + odd sum, even sum - odd sum).
  logic [ STEP_W-1:0]              step;
  logic [ PAIR_W-1:0]              pair;
  logic [  LANES-1:0][PHASE_W-1:0] lane_start;  // (10 + lane) * n mod 512
  logic [  LANES-1:0][PHASE_W-1:0] lane_theta;  // m * n mod 512
  logic [PHASE_W-1:0]              pair_step;  // 8n mod 512
  logic [PHASE_W-1:0]              next_pair_step;
  logic [  LANES-1:0][PHASE_W-1:0] next_lane_start;

  assign next_pair_step = pair_step + PHASE_W'(8);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      next_lane_start[lane] = lane_start[lane] + PHASE_W'(FIRST_SYNCP_M + lane);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue      <= 1'b0;
      step       <= '0;
      pair       <= '0;
      lane_start <= '0;
      lane_theta <= '0;
      pair_step  <= '0;
    end else if (start_build) begin
      issue      <= 1'b1;
      step       <= '0;
      pair       <= '0;
      lane_start <= '0;
      lane_theta <= '0;
      pair_step  <= '0;
    end else if (issue) begin
      if (step == LAST_STEP) begin
        step       <= '0;
        pair       <= pair + 1'b1;
        pair_step  <= next_pair_step;
        lane_start <= next_lane_start;
        lane_theta <= next_lane_start;
        if (pair == LAST_PAIR) begin
          issue <= 1'b0;
        end
      end else begin
        step <= step + 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          lane_theta[lane] <= lane_theta[lane] + pair_step;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COSINE LOOKUP
  // ---------------------------------------------------------------------------
  // A phase is split into its quadrant and an offset into the quarter wave.
  // Odd quadrants read the table backwards, and their offset 0 is cos(pi / 2).
  logic [  LANES-1:0][   PHASE_W-1:0] lane_phase;
  logic [  LANES-1:0][COS_ADDR_W-1:0] lane_addr;
  logic [  LANES-1:0]                 lane_zero;
  logic [  LANES-1:0]                 lane_negate;
  logic [  LANES-1:0]                 lane_kept;
  logic [  LANES-1:0][     COS_W-1:0] lane_cos;
  logic [3*LANES-1:0]                 reference_word;

  assign reference_word = LANE_PHASE[step];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_phase[lane] = lane_theta[lane] + {reference_word[3*lane+:3], 6'd0};
      lane_kept[lane]  = keep[lane];
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_phase[lane][PHASE_W-2]) begin
        lane_addr[lane] = COS_ADDR_W'(COS_DEPTH) - lane_phase[lane][COS_ADDR_W-1:0];
        lane_zero[lane] = lane_phase[lane][COS_ADDR_W-1:0] == '0;
      end else begin
        lane_addr[lane] = lane_phase[lane][COS_ADDR_W-1:0];
        lane_zero[lane] = 1'b0;
      end
      lane_negate[lane] = lane_phase[lane][PHASE_W-1] ^ lane_phase[lane][PHASE_W-2];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_cos
    nks_rom #(
        .DEPTH(COS_DEPTH),
        .WIDTH(COS_W),
        .TABLE(COS_QUARTER)
    ) u_cos (
        .clk  (clk),
        .en   (issue),
        .addr (lane_addr[lane]),
        .rdata(lane_cos[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // TERMS AND SUMS
  // ---------------------------------------------------------------------------
  logic                                     lookup_valid;
  logic                                     lookup_first;
  logic                                     lookup_last;
  logic        [    PAIR_W-1:0]             lookup_pair;
  logic        [     LANES-1:0]             lookup_use;
  logic        [     LANES-1:0]             lookup_negate;
  logic                                     term_valid;
  logic                                     term_first;
  logic                                     term_last;
  logic        [    PAIR_W-1:0]             term_pair;
  logic        [     LANES-1:0][TERM_W-1:0] term;  // signed terms
  logic                                     sum_valid;
  logic                                     sum_first;
  logic                                     sum_last;
  logic        [    PAIR_W-1:0]             sum_pair;
  logic signed [LANE_SUM_W-1:0]             even_sum;
  logic signed [LANE_SUM_W-1:0]             odd_sum;
  logic                                     total_valid;
  logic        [    PAIR_W-1:0]             total_pair;
  logic signed [     ACC_W-1:0]             even_acc;
  logic signed [     ACC_W-1:0]             odd_acc;
  logic signed [LANE_SUM_W-1:0]             next_even;
  logic signed [LANE_SUM_W-1:0]             next_odd;

  always_comb begin
    next_even = '0;
    next_odd  = '0;
    for (int lane = 0; lane < LANES; lane += 2) begin
      next_even = next_even + LANE_SUM_W'($signed(term[lane]));
      next_odd  = next_odd + LANE_SUM_W'($signed(term[lane+1]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
      term_valid   <= 1'b0;
      sum_valid    <= 1'b0;
      total_valid  <= 1'b0;
    end else if (start_build) begin
      lookup_valid <= 1'b0;
      term_valid   <= 1'b0;
      sum_valid    <= 1'b0;
      total_valid  <= 1'b0;
    end else begin
      lookup_valid <= issue;
      term_valid   <= lookup_valid;
      sum_valid    <= term_valid;
      total_valid  <= sum_valid && sum_last;
    end
  end

  always_ff @(posedge clk) begin
    lookup_first  <= step == '0;
    lookup_last   <= step == LAST_STEP;
    lookup_pair   <= pair;
    lookup_use    <= lane_kept & ~lane_zero;
    lookup_negate <= lane_negate;

    term_first <= lookup_first;
    term_last  <= lookup_last;
    term_pair  <= lookup_pair;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!lookup_use[lane]) begin
        term[lane] <= '0;
      end else if (lookup_negate[lane]) begin
        term[lane] <= -TERM_W'(lane_cos[lane]);
      end else begin
        term[lane] <= TERM_W'(lane_cos[lane]);
      end
    end

    sum_first <= term_first;
    sum_last  <= term_last;
    sum_pair  <= term_pair;
    even_sum  <= next_even;
    odd_sum   <= next_odd;

    if (sum_valid) begin
      even_acc   <= (sum_first ? '0 : even_acc) + ACC_W'(even_sum);
      odd_acc    <= (sum_first ? '0 : odd_acc) + ACC_W'(odd_sum);
      total_pair <= sum_pair;
    end
  end

  // ---------------------------------------------------------------------------
  // ROUNDING AND WRITES
  // ---------------------------------------------------------------------------
  // The pair is written in two cycles, n first and n + 256 in the next.
  logic signed [    TOTAL_W-1:0] total_low;
  logic signed [    TOTAL_W-1:0] total_high;
  logic signed [   RESULT_W-1:0] result_low;
  logic signed [   RESULT_W-1:0] result_high;
  logic signed [    LEVEL_W-1:0] level_low;
  logic signed [    LEVEL_W-1:0] level_high;
  logic                          high_due;
  logic signed [    LEVEL_W-1:0] high_level;
  logic        [     PAIR_W-1:0] high_pair;
  logic                          write_en;
  logic        [PERIOD_ADDR_W:0] write_addr;
  logic signed [    LEVEL_W-1:0] write_data;

  localparam logic signed [TOTAL_W-1:0] HALF = TOTAL_W'(1 << (COS_FRACTION - 1));

  assign total_low   = TOTAL_W'(even_acc) + TOTAL_W'(odd_acc) + HALF;
  assign total_high  = TOTAL_W'(even_acc) - TOTAL_W'(odd_acc) + HALF;
  assign result_low  = RESULT_W'(total_low >>> COS_FRACTION);
  assign result_high = RESULT_W'(total_high >>> COS_FRACTION);

  function automatic logic signed [LEVEL_W-1:0] saturate(input logic signed [RESULT_W-1:0] value);
    if (value > LEVEL_MAX) begin
      return LEVEL_W'(LEVEL_MAX);
    end else if (value < LEVEL_MIN) begin
      return LEVEL_W'(LEVEL_MIN);
    end
    return LEVEL_W'(value);
  endfunction

  assign level_low  = saturate(result_low);
  assign level_high = saturate(result_high);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_due <= 1'b0;
    end else begin
      high_due <= total_valid && !start_build;
    end
  end

  always_ff @(posedge clk) begin
    if (total_valid) begin
      high_level <= level_high;
      high_pair  <= total_pair;
    end
  end

  always_comb begin
    write_en   = 1'b0;
    write_addr = {build_copy, 1'b0, total_pair};
    write_data = level_low;
    if (high_due) begin
      write_en   = 1'b1;
      write_addr = {build_copy, 1'b1, high_pair};
      write_data = high_level;
    end else if (total_valid) begin
      write_en = 1'b1;
    end
  end

  assign build_last = high_due && high_pair == LAST_PAIR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_wr_valid  <= 1'b0;
      period_wr_active <= 1'b0;
      period_wr_addr   <= '0;
      period_wr_sample <= '0;
    end else begin
      period_wr_valid  <= write_en;
      period_wr_active <= build_is_reset;
      period_wr_addr   <= write_addr[PERIOD_ADDR_W-1:0];
      period_wr_sample <= write_data;
    end
  end

  // ---------------------------------------------------------------------------
  // PERIOD RAM
  // ---------------------------------------------------------------------------
  // Copy in the top address bit. Reads always name the active copy.
  nks_ram_1r1w #(
      .DEPTH(2 * SYNCP_DEPTH),
      .WIDTH(LEVEL_W)
  ) u_period (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (write_en),
      .waddr(write_addr),
      .wdata(write_data),
      .ren  (read_en),
      .raddr({active_copy, read_addr}),
      .rdata(read_data)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_swap_when_built :
  assert property (@(posedge clk) disable iff (!rst_n) mask_swap |-> period_built && preamble_ready);

  a_no_read_while_reset_build :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> preamble_ready);

  a_writes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) total_valid |-> !high_due);

  a_shadow_build_target :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_en && !build_is_reset |-> write_addr[PERIOD_ADDR_W] != active_copy);

  // The reset mask keeps every SYNCP carrier, and its build reproduces the
  // generator's table exactly.
  a_reset_build_is_syncp :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_en && build_is_reset |-> write_data == SYNCP[write_addr[PERIOD_ADDR_W-1:0]]);

  a_mask_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   building && !build_is_reset && !request_pending && !period_build |-> $stable(
      staged_keep
  ));

endmodule
