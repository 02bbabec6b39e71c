// Start rows of the ROBO copies of a frame, searched over 64 rotation steps.
module nks_robo_search #(
    parameter int unsigned ROW_W = 12
) (
    input logic clk,
    input logic rst_n,

    input logic                                               start,
    input nks_pkg::robo_mode_e                                robo,
    input logic                [nks_pkg::USED_CARRIERS_W-1:0] used_carriers,

    output logic                  busy,
    output logic [3:0][ROW_W-1:0] start_row  // entry k-1 for copy k
);

  localparam int unsigned COPIES_MAX = 5;
  localparam int unsigned CARR_W = nks_pkg::USED_CARRIERS_W;
  localparam int unsigned HALF_W = 13;  // carriers of one copy, 1088 or 4160
  localparam int unsigned SPACING_W = CARR_W + 6;  // m U for m up to 63
  localparam int unsigned STEPS = 64;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned REDUCE_SHIFTS = 5;  // 4160 / 128 is below 2^6
  localparam int unsigned PAIRS = COPIES_MAX * (COPIES_MAX - 1) / 2;
  localparam int unsigned PIPE = 4;  // places, distances, gaps, half minima

  typedef logic [CARR_W-1:0] carrier_t;

  // ---------------------------------------------------------------------------
  // MODULAR HELPERS
  // ---------------------------------------------------------------------------
  function automatic carrier_t add_mod(carrier_t a, carrier_t b, carrier_t modulus);
    logic [CARR_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= {1'b0, modulus}) ? CARR_W'(sum - {1'b0, modulus}) : sum[CARR_W-1:0];
  endfunction

  function automatic carrier_t sub_mod(carrier_t a, carrier_t b, carrier_t modulus);
    return (a >= b) ? carrier_t'(a - b) : carrier_t'(a + modulus - b);
  endfunction

  function automatic carrier_t min2(carrier_t a, carrier_t b);
    return (b < a) ? b : a;
  endfunction

  function automatic carrier_t min5(carrier_t a, carrier_t b, carrier_t c, carrier_t d,
                                    carrier_t e);
    return min2(min2(a, b), min2(c, min2(d, e)));
  endfunction

  // ---------------------------------------------------------------------------
  // FRAME CONSTANTS
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    IDLE,
    REDUCE,  // l = (L/2) mod U by shifted subtraction
    STEP,    // rotation step t of candidate m
    SIGMA,   // sigma_k and the unwrapped place of copy k
    CUTS,    // one wrap stage a cycle into the gap pipeline
    JUDGE    // keep the candidate with the widest closest pair
  } state_e;

  state_e                              state;
  logic     [                     2:0] copies;
  carrier_t                            modulus;  // U
  logic     [              HALF_W-1:0] half_block;  // L/2
  logic     [              HALF_W-1:0] remainder;
  logic     [             SHIFT_W-1:0] shift;
  carrier_t                            residue;  // l
  logic     [HALF_W+REDUCE_SHIFTS-1:0] shifted_modulus;

  assign shifted_modulus = (HALF_W + REDUCE_SHIFTS)'(modulus) << shift;

  // ---------------------------------------------------------------------------
  // CANDIDATE
  // ---------------------------------------------------------------------------
  logic     [    STEP_W-1:0] candidate;  // m
  logic     [ SPACING_W-1:0] spacing_sum;  // m U
  carrier_t                  step;  // t
  carrier_t                  multiple;  // k t mod U
  carrier_t                  copy_residue;  // k l mod U
  logic     [           2:0] copy;
  carrier_t [COPIES_MAX-1:0] sigma;
  carrier_t [COPIES_MAX-1:0] place;  // (k l - sigma_k) mod U
  logic                      fits;  // every sigma_k below L/2
  carrier_t                  closest;
  carrier_t                  best;
  logic                      have_best;
  carrier_t [COPIES_MAX-1:0] best_sigma;
  carrier_t                  spacing;
  carrier_t                  even_multiple;

  assign spacing       = carrier_t'(spacing_sum >> 6);
  assign even_multiple = {multiple[CARR_W-1:1], 1'b0};

  // ---------------------------------------------------------------------------
  // GAP PIPELINE
  // ---------------------------------------------------------------------------
  logic     [           2:0] cut;
  carrier_t                  cut_sigma;
  logic                      cut_issue;
  logic     [      PIPE-1:0] pipe_valid;
  carrier_t [COPIES_MAX-1:0] stage_place;
  carrier_t [     PAIRS-1:0] pair_distance;
  logic     [     PAIRS-1:0] pair_used;
  logic     [     PAIRS-1:0] pair_live;
  carrier_t [     PAIRS-1:0] pair_gap;  // the modulus for unused pairs
  carrier_t [           1:0] half_gap;
  carrier_t                  stage_gap;

  always_comb begin
    cut_sigma = '0;
    for (int k = 0; k < COPIES_MAX; k++) begin
      if (cut == 3'(k)) begin
        cut_sigma = sigma[k];
      end
    end
  end

  assign cut_issue = state == CUTS;

  // Pairs (a, b) with a < b, counted in a fixed order.
  always_comb begin
    int unsigned index;
    index = 0;
    for (int b = 1; b < COPIES_MAX; b++) begin
      for (int a = 0; a < b; a++) begin
        pair_used[index] = 3'(b) < copies;
        index++;
      end
    end
  end

  always_ff @(posedge clk) begin
    int unsigned index;
    if (cut_issue) begin
      for (int k = 0; k < COPIES_MAX; k++) begin
        stage_place[k] <= (sigma[k] > cut_sigma) ? add_mod(place[k], residue, modulus) : place[k];
      end
    end
    if (pipe_valid[0]) begin
      index = 0;
      for (int b = 1; b < COPIES_MAX; b++) begin
        for (int a = 0; a < b; a++) begin
          pair_distance[index] <= sub_mod(stage_place[b], stage_place[a], modulus);
          index++;
        end
      end
      pair_live <= pair_used;
    end
    if (pipe_valid[1]) begin
      for (int p = 0; p < PAIRS; p++) begin
        if (!pair_live[p]) begin
          pair_gap[p] <= modulus;
        end else if (pair_distance[p] > modulus - pair_distance[p]) begin
          pair_gap[p] <= modulus - pair_distance[p];
        end else begin
          pair_gap[p] <= pair_distance[p];
        end
      end
    end
    if (pipe_valid[2]) begin
      half_gap[0] <= min5(pair_gap[0], pair_gap[1], pair_gap[2], pair_gap[3], pair_gap[4]);
      half_gap[1] <= min5(pair_gap[5], pair_gap[6], pair_gap[7], pair_gap[8], pair_gap[9]);
    end
  end

  assign stage_gap = min2(half_gap[0], half_gap[1]);

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // A start during a search begins again for the new frame, and a start
  // without ROBO stops the search.
  logic judge_wins;

  assign judge_wins = fits && (!have_best || closest > best);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= IDLE;
      copies       <= '0;
      modulus      <= '0;
      half_block   <= '0;
      remainder    <= '0;
      shift        <= '0;
      residue      <= '0;
      candidate    <= '0;
      spacing_sum  <= '0;
      step         <= '0;
      multiple     <= '0;
      copy_residue <= '0;
      copy         <= '0;
      sigma        <= '0;
      place        <= '0;
      fits         <= 1'b0;
      cut          <= '0;
      pipe_valid   <= '0;
      closest      <= '0;
      best         <= '0;
      have_best    <= 1'b0;
      best_sigma   <= '0;
      start_row    <= '0;
    end else begin
      pipe_valid <= {pipe_valid[PIPE-2:0], cut_issue};
      if (pipe_valid[PIPE-1] && stage_gap < closest) begin
        closest <= stage_gap;
      end

      if (start && robo == nks_pkg::ROBO_OFF) begin
        state <= IDLE;
      end else if (start) begin
        state       <= REDUCE;
        copies      <= 3'(nks_pkg::robo_copies(robo));
        modulus     <= used_carriers;
        half_block  <= (robo == nks_pkg::ROBO_MINI) ? HALF_W'(1088) : HALF_W'(4160);
        remainder   <= (robo == nks_pkg::ROBO_MINI) ? HALF_W'(1088) : HALF_W'(4160);
        shift       <= SHIFT_W'(REDUCE_SHIFTS);
        candidate   <= '0;
        spacing_sum <= '0;
        have_best   <= 1'b0;
        best        <= '0;
        best_sigma  <= '0;
        sigma       <= '0;
        pipe_valid  <= '0;
      end else begin
        unique case (state)
          IDLE: begin
          end

          REDUCE: begin
            if ((HALF_W + REDUCE_SHIFTS)'(remainder) >= shifted_modulus) begin
              remainder <= remainder - HALF_W'(shifted_modulus);
            end
            if (shift == '0) begin
              state <= STEP;
            end else begin
              shift <= shift - 1'b1;
            end
          end

          STEP: begin
            residue      <= carrier_t'(remainder);
            step         <= sub_mod(carrier_t'(remainder), spacing, modulus);
            multiple     <= '0;
            copy_residue <= '0;
            copy         <= '0;
            fits         <= 1'b1;
            state        <= SIGMA;
          end

          SIGMA: begin
            sigma[copy]  <= even_multiple;
            place[copy]  <= sub_mod(copy_residue, even_multiple, modulus);
            fits         <= fits && HALF_W'(even_multiple) < half_block;
            multiple     <= add_mod(multiple, step, modulus);
            copy_residue <= add_mod(copy_residue, residue, modulus);
            if (copy == copies - 1'b1) begin
              cut     <= '0;
              closest <= modulus;
              state   <= CUTS;
            end else begin
              copy <= copy + 1'b1;
            end
          end

          CUTS: begin
            if (cut == copies - 1'b1) begin
              state <= JUDGE;
            end else begin
              cut <= cut + 1'b1;
            end
          end

          default: begin
            // Wait for the last stage to leave the pipeline.
            if (pipe_valid == '0) begin
              if (judge_wins) begin
                best       <= closest;
                have_best  <= 1'b1;
                best_sigma <= sigma;
              end
              candidate   <= candidate + 1'b1;
              spacing_sum <= spacing_sum + SPACING_W'(modulus);
              if (candidate == STEP_W'(STEPS - 1)) begin
                state <= IDLE;
                for (int k = 1; k < COPIES_MAX; k++) begin
                  start_row[k-1] <= ROW_W'(judge_wins ? sigma[k][CARR_W-1:1] : best_sigma[k][CARR_W-1:1]);
                end
              end else begin
                state <= STEP;
              end
            end
          end
        endcase
      end
    end
  end

  assign busy = state != IDLE;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  if (PAIRS != 10) begin : g_pairs_check
    $error("the gap minimum is written for five copies");
  end

  if (ROW_W < CARR_W - 1) begin : g_row_check
    $error("a start row needs CARR_W - 1 bits");
  end

  a_carriers_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && robo != nks_pkg::ROBO_OFF |->
      used_carriers >= CARR_W'(nks_pkg::MIN_USED_CARRIERS) &&
      used_carriers <= CARR_W'(nks_pkg::MAX_USED_CARRIERS));

  a_reduced :
  assert property (@(posedge clk) disable iff (!rst_n) state == STEP |-> remainder < HALF_W'(modulus));

  // At least one step fits, so the result is never the cleared vector by default.
  a_some_step_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == JUDGE && pipe_valid == '0 && candidate == STEP_W'(STEPS - 1) |-> have_best || fits);

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) start && busy);

  c_step_does_not_fit :
  cover property (@(posedge clk) disable iff (!rst_n) state == JUDGE && pipe_valid == '0 && !fits);

endmodule
