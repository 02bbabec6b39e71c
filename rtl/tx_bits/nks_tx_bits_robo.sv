// Start rows of the ROBO copies, searched once per frame over 64 rotation steps.
module nks_tx_bits_robo (
    input logic clk,
    input logic rst_n,

    input logic start,
    input nks_pkg::robo_mode_e robo,
    input logic [nks_pkg::USED_CARRIERS_W-1:0] used_carriers,
    output logic busy,
    output logic [nks_tx_bits_pkg::MAX_COPIES-1:0][nks_tx_bits_pkg::OUT_ROW_W-1:0] start_row
);

  import nks_pkg::*;
  import nks_tx_bits_pkg::*;

  localparam int CARR_W = USED_CARRIERS_W;
  localparam int HALF_W = 13;  // carriers of one copy, 1088 or 4160
  localparam int SPACING_W = CARR_W + 6;  // m U for m up to 63
  localparam int STEPS = 64;
  localparam int STEP_W = 6;
  localparam int REDUCE_SHIFTS = 5;  // 4160 / 128 is below 2^6
  localparam int PAIRS = MAX_COPIES * (MAX_COPIES - 1) / 2;
  localparam int PIPE = 4;  // places, distances, gaps, half minima
  localparam int SHIFT_W = 3;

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
    ROBO_IDLE,
    ROBO_REDUCE,  // l = (L/2) mod U by shifted subtraction
    ROBO_STEP,    // rotation step t of candidate m
    ROBO_SIGMA,   // sigma_k and the unwrapped place of copy k
    ROBO_CUTS,    // one wrap stage a cycle into the gap pipeline
    ROBO_JUDGE    // keep the candidate with the widest closest pair
  } robo_state_e;

  robo_state_e                            robo_state;
  logic        [              COPY_W-1:0] copies;
  carrier_t                               modulus;  // U
  logic        [              HALF_W-1:0] half_block;  // L/2
  logic        [              HALF_W-1:0] remainder;
  logic        [             SHIFT_W-1:0] shift;
  carrier_t                               residue;  // l
  logic        [HALF_W+REDUCE_SHIFTS-1:0] shifted_modulus;

  assign shifted_modulus = (HALF_W + REDUCE_SHIFTS)'(modulus) << shift;

  // ---------------------------------------------------------------------------
  // CANDIDATE
  // ---------------------------------------------------------------------------
  logic     [    STEP_W-1:0] candidate;  // m
  logic     [ SPACING_W-1:0] spacing_sum;  // m U
  carrier_t                  step;  // t
  carrier_t                  multiple;  // k t mod U
  carrier_t                  copy_residue;  // k l mod U
  logic     [    COPY_W-1:0] copy;
  carrier_t [MAX_COPIES-1:0] sigma;
  carrier_t [MAX_COPIES-1:0] place;  // (k l - sigma_k) mod U
  logic                      fits;  // every sigma_k below L/2
  carrier_t                  closest;
  carrier_t                  best;
  logic                      have_best;
  carrier_t [MAX_COPIES-1:0] best_sigma;
  carrier_t                  spacing;
  carrier_t                  even_multiple;

  assign spacing       = carrier_t'(spacing_sum >> 6);
  assign even_multiple = {multiple[CARR_W-1:1], 1'b0};

  // ---------------------------------------------------------------------------
  // GAP PIPELINE
  // ---------------------------------------------------------------------------
  logic     [    COPY_W-1:0] cut;
  carrier_t                  cut_sigma;
  logic                      cut_issue;
  logic     [      PIPE-1:0] pipe_valid;
  carrier_t [MAX_COPIES-1:0] stage_place;
  carrier_t [     PAIRS-1:0] pair_distance;
  logic     [     PAIRS-1:0] pair_used;
  logic     [     PAIRS-1:0] pair_live;
  carrier_t [     PAIRS-1:0] pair_gap;  // the modulus for unused pairs
  carrier_t [           1:0] half_gap;
  carrier_t                  stage_gap;

  always_comb begin
    cut_sigma = '0;
    for (int k = 0; k < MAX_COPIES; k++) begin
      if (cut == COPY_W'(k)) begin
        cut_sigma = sigma[k];
      end
    end
  end

  assign cut_issue = robo_state == ROBO_CUTS;

  // Pairs (a, b) with a < b, counted in a fixed order.
  always_comb begin
    int unsigned index;
    index = 0;
    for (int b = 1; b < MAX_COPIES; b++) begin
      for (int a = 0; a < b; a++) begin
        pair_used[index] = COPY_W'(b) < copies;
        index++;
      end
    end
  end

  always_ff @(posedge clk) begin
    int unsigned index;
    if (cut_issue) begin
      for (int k = 0; k < MAX_COPIES; k++) begin
        stage_place[k] <= (sigma[k] > cut_sigma) ? add_mod(place[k], residue, modulus) : place[k];
      end
    end
    if (pipe_valid[0]) begin
      index = 0;
      for (int b = 1; b < MAX_COPIES; b++) begin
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
  logic judge_wins;

  assign judge_wins = fits && (!have_best || closest > best);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      robo_state   <= ROBO_IDLE;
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

      unique case (robo_state)
        ROBO_IDLE: begin
          if (start) begin
            robo_state  <= ROBO_REDUCE;
            copies      <= COPY_W'(robo_copies(robo));
            modulus     <= used_carriers;
            half_block  <= (robo == ROBO_MINI) ? HALF_W'(1088) : HALF_W'(4160);
            remainder   <= (robo == ROBO_MINI) ? HALF_W'(1088) : HALF_W'(4160);
            shift       <= SHIFT_W'(REDUCE_SHIFTS);
            candidate   <= '0;
            spacing_sum <= '0;
            have_best   <= 1'b0;
            best        <= '0;
            best_sigma  <= '0;
            sigma       <= '0;
          end
        end

        ROBO_REDUCE: begin
          if ((HALF_W + REDUCE_SHIFTS)'(remainder) >= shifted_modulus) begin
            remainder <= remainder - HALF_W'(shifted_modulus);
          end
          if (shift == '0) begin
            robo_state <= ROBO_STEP;
          end else begin
            shift <= shift - 1'b1;
          end
        end

        ROBO_STEP: begin
          residue      <= carrier_t'(remainder);
          step         <= sub_mod(carrier_t'(remainder), spacing, modulus);
          multiple     <= '0;
          copy_residue <= '0;
          copy         <= '0;
          fits         <= 1'b1;
          robo_state   <= ROBO_SIGMA;
        end

        ROBO_SIGMA: begin
          sigma[copy]  <= even_multiple;
          place[copy]  <= sub_mod(copy_residue, even_multiple, modulus);
          fits         <= fits && HALF_W'(even_multiple) < half_block;
          multiple     <= add_mod(multiple, step, modulus);
          copy_residue <= add_mod(copy_residue, residue, modulus);
          if (copy == copies - 1'b1) begin
            cut        <= '0;
            closest    <= modulus;
            robo_state <= ROBO_CUTS;
          end else begin
            copy <= copy + 1'b1;
          end
        end

        ROBO_CUTS: begin
          if (cut == copies - 1'b1) begin
            robo_state <= ROBO_JUDGE;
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
              robo_state <= ROBO_IDLE;
              for (int k = 0; k < MAX_COPIES; k++) begin
                start_row[k] <= OUT_ROW_W'(judge_wins ? sigma[k][CARR_W-1:1] : best_sigma[k][CARR_W-1:1]);
              end
            end else begin
              robo_state <= ROBO_STEP;
            end
          end
        end
      endcase
    end
  end

  assign busy = robo_state != ROBO_IDLE;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  if (PAIRS != 10) begin : g_pairs_check
    $error("the gap minimum is written for five copies");
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_robo_mode :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> robo != ROBO_OFF);

  a_inputs_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> $stable({robo, used_carriers}));

  a_carriers_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> used_carriers >= USED_CARRIERS_W'(MIN_USED_CARRIERS) &&
      used_carriers <= USED_CARRIERS_W'(MAX_USED_CARRIERS));

  a_reduced :
  assert property (@(posedge clk) disable iff (!rst_n)
      robo_state == ROBO_STEP |-> remainder < HALF_W'(modulus));

  // At least one step fits, so the result is never the cleared vector by default.
  a_some_step_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      robo_state == ROBO_JUDGE && pipe_valid == '0 && candidate == STEP_W'(STEPS - 1) |->
      have_best || fits);

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  c_step_does_not_fit :
  cover property (@(posedge clk) disable iff (!rst_n) robo_state == ROBO_JUDGE && pipe_valid == '0 && !fits);

endmodule
