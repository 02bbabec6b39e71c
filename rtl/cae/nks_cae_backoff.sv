// Back-off state per priority: LFSR draw, count, deferral counter and BPC.
module nks_cae_backoff #(
    parameter type backoff_entry_t = nks_pkg::backoff_entry_t,
    parameter int unsigned PRIORITIES = nks_pkg::NUM_PRIORITIES,
    parameter int unsigned LEVELS     = nks_pkg::NUM_BPC_LEVELS
) (
    input logic clk,
    input logic rst_n,

    input backoff_entry_t [PRIORITIES-1:0][LEVELS-1:0] table_in,  // BACKOFF[priority][BPC]
    input logic           [           15:0]            lfsr_seed,
    input logic                                        lfsr_load,  // LFSR_SEED written

    input  logic [1:0] prio,  // priority of the round in progress
    input  logic       active,  // the engine is in back-off
    input  logic       medium_busy,
    input  logic       slot_end,
    input  logic       outcome_valid,
    input  logic       outcome_success,
    output logic       have_count,
    output logic       count_zero,
    output logic       defer,

    // State of every priority for the host
    output logic [PRIORITIES-1:0][1:0] bpc,
    output logic [PRIORITIES-1:0][3:0] deferral,
    output logic [PRIORITIES-1:0][7:0] count,
    output logic [PRIORITIES-1:0]      have  // a count is drawn and kept
);

  backoff_entry_t             level;
  logic [            15:0]    lfsr;
  logic [            15:0]    lfsr_next;
  logic                       seeded;
  logic [            15:0]    seed;
  logic [             7:0]    draw_mask;
  logic [             7:0]    draw;
  logic                       draw_step;
  logic                       draw_ok;

  assign level = table_in[prio][bpc[prio]];
  assign have_count = have[prio];
  assign count_zero = count[prio] == '0;

  // ---------------------------------------------------------------------------
  // DRAW
  // ---------------------------------------------------------------------------
  // Galois LFSR x^16 + x^14 + x^13 + x^11 + 1, one step per attempt
  assign lfsr_next = {1'b0, lfsr[15:1]} ^ (lfsr[0] ? 16'hB400 : 16'h0000);
  assign seed = lfsr_seed == '0 ? 16'hACE1 : lfsr_seed;
  assign draw_mask = level.window | (level.window >> 1) | (level.window >> 2) | (level.window >> 3) |
      (level.window >> 4) | (level.window >> 5) | (level.window >> 6) | (level.window >> 7);
  assign draw = lfsr_next[7:0] & draw_mask;
  assign draw_step = active && !have[prio];
  assign draw_ok = draw <= level.window;

  // The seed in force is loaded in the first cycle after reset and again on
  // every write of LFSR_SEED, whether or not the value changed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr   <= 16'hACE1;
      seeded <= 1'b0;
    end else if (lfsr_load || !seeded) begin
      lfsr   <= seed;
      seeded <= 1'b1;
    end else if (draw_step) begin
      lfsr <= lfsr_next;
    end
  end

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  assign defer = active && have[prio] && count[prio] != '0 && medium_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bpc      <= '0;
      deferral <= '0;
      count    <= '0;
      have     <= '0;
    end else begin
      if (draw_step && draw_ok) begin
        count[prio] <= draw;
        have[prio]  <= 1'b1;
      end else if (active && have[prio] && count[prio] != '0 && slot_end && !medium_busy) begin
        count[prio] <= count[prio] - 1'b1;
      end

      if (defer) begin
        if (deferral[prio] >= level.deferral) begin
          bpc[prio]      <= bpc[prio] == 2'd3 ? 2'd3 : bpc[prio] + 1'b1;
          deferral[prio] <= '0;
          have[prio]     <= 1'b0;
        end else begin
          deferral[prio] <= deferral[prio] + 1'b1;
        end
      end

      if (outcome_valid) begin
        have[prio]     <= 1'b0;
        deferral[prio] <= '0;
        if (outcome_success) begin
          bpc[prio] <= '0;
        end else begin
          bpc[prio] <= bpc[prio] == 2'd3 ? 2'd3 : bpc[prio] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
`ifndef FORMAL
  a_no_outcome_in_backoff :
  assert property (@(posedge clk) disable iff (!rst_n) !(active && outcome_valid));

  a_lfsr_never_zero :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr != '0);
`endif
`endif

endmodule
