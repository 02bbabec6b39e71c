// Demapper FC read-out, checked on its row beats against the channel interleaver's rules.
module nks_rx_fc_check #(
    localparam int unsigned LLR_W = nks_pkg::NKS_CFG.llr_width,
    localparam int unsigned SUM_W = nks_pkg::NKS_CFG.llr_acc_width,
    localparam int unsigned ROW_W = nks_pkg::ROW_W,
    localparam int unsigned CARRIER_W = nks_pkg::USED_CARRIERS_W
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic [    LLR_W-1:0] in_llr_i,
    input  logic [    LLR_W-1:0] in_llr_q,
    input  logic [CARRIER_W-1:0] in_index,
    input  logic                 in_last,
    input  logic                 out_ready,
    input  logic                 target_parity,  // held constant by the proof
    input  logic [    ROW_W-1:0] target_row,
    output logic                 in_ready,
    output logic                 out_valid,
    output logic                 count_bad,
    output logic                 once_bad,
    output logic                 column_bad,
    output logic                 hold_bad,
    output logic                 restart_bad
);

  import nks_pkg::*;

  // The FC block of the coding chapter
  localparam int unsigned INFO_ROWS = 32;
  localparam int unsigned PARITY_ROWS = 32;
  localparam int unsigned TOTAL_ROWS = 64;
  localparam int unsigned OUT_W = 7;

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic         [3:0][SUM_W-1:0] out_data;
  logic                          out_last;
  llr_row_tok_t                  out_tok;

  nks_demapper_fc u_fc (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_llr_i   (in_llr_i),
      .in_llr_q   (in_llr_q),
      .in_index   (in_index),
      .in_last    (in_last),
      .in_frame_id('0),
      .iter_limit ('0),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data),
      .out_last   (out_last),
      .out_tok    (out_tok),
      .busy       ()
  );

  // ---------------------------------------------------------------------------
  // ROW BEATS
  // ---------------------------------------------------------------------------
  logic             beat;
  logic [OUT_W-1:0] rows_seen;
  logic [OUT_W-1:0] info_seen;
  logic [OUT_W-1:0] parity_seen;
  logic [      1:0] target_seen;  // stops at 2
  logic             parity_row;
  logic             target_valid;  // a row of the target's table
  logic             target_now;
  logic             last_row;

  assign beat         = out_valid && out_ready;
  assign parity_row   = out_tok.kind == ROW_PARITY;
  assign target_valid = target_row < ROW_W'(target_parity ? PARITY_ROWS : INFO_ROWS);
  assign target_now   = beat && parity_row == target_parity && out_tok.row == target_row;
  assign last_row     = rows_seen == OUT_W'(TOTAL_ROWS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_seen   <= '0;
      info_seen   <= '0;
      parity_seen <= '0;
      target_seen <= '0;
    end else if (beat) begin
      if (out_last) begin
        rows_seen   <= '0;
        info_seen   <= '0;
        parity_seen <= '0;
        target_seen <= '0;
      end else begin
        rows_seen <= rows_seen + 1'b1;
        if (parity_row) begin
          parity_seen <= parity_seen + 1'b1;
        end else begin
          info_seen <= info_seen + 1'b1;
        end
        if (target_now && target_seen != 2'd2) begin
          target_seen <= target_seen + 1'b1;
        end
      end
    end
  end

  assign count_bad = beat && (out_last != last_row || !out_tok.pb.is_fc || out_tok.accumulate ||
      (last_row && (info_seen + OUT_W'(!parity_row) != OUT_W'(INFO_ROWS) ||
                    parity_seen + OUT_W'(parity_row) != OUT_W'(PARITY_ROWS))));

  assign once_bad = beat && (
      out_tok.row >= ROW_W'(parity_row ? PARITY_ROWS : INFO_ROWS) ||
      (target_now && target_seen != 2'd0) ||
      (last_row && target_valid && target_seen + 2'(target_now) != 2'd1));

  // ---------------------------------------------------------------------------
  // COLUMNS
  // ---------------------------------------------------------------------------
  // Column c of row beat t holds coded position 4t + (c - t) mod 4. A new
  // symbol can overwrite the accumulators under the block's last beat, so a
  // beat is compared only while they still hold its block.
  logic block_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_held <= 1'b0;
    end else if (u_fc.row_emit) begin
      block_held <= 1'b1;
    end else if (u_fc.in_fire) begin
      block_held <= 1'b0;
    end
  end

  always_comb begin
    column_bad = 1'b0;
    for (int c = 0; c < 4; c++) begin
      if (out_valid && block_held &&
          out_data[c] != u_fc.sums[{rows_seen[5:0], 2'(2'(c) - rows_seen[1:0])}]) begin
        column_bad = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STALLS
  // ---------------------------------------------------------------------------
  // A cycle in which no row is emitted leaves the generator where it was.
  localparam int unsigned GEN_W = $bits(nks_demapper_pkg::row_state_t);

  logic             stalled;
  logic [GEN_W-1:0] gen_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled    <= 1'b0;
      gen_before <= '0;
    end else begin
      stalled    <= u_fc.reading && !u_fc.row_emit;
      gen_before <= u_fc.generator;
    end
  end

  assign hold_bad = stalled && u_fc.generator != gen_before;

  // ---------------------------------------------------------------------------
  // BLOCK START
  // ---------------------------------------------------------------------------
  // Every FC block starts from the cleared generator.
  logic fresh;  // symbol ended, no row emitted yet

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= 1'b0;
    end else if (u_fc.in_fire && in_last) begin
      fresh <= 1'b1;
    end else if (u_fc.row_emit) begin
      fresh <= 1'b0;
    end
  end

  assign restart_bad = fresh && u_fc.generator != '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n) !count_bad);

  a_once :
  assert property (@(posedge clk) disable iff (!rst_n) !once_bad);

  a_columns :
  assert property (@(posedge clk) disable iff (!rst_n) !column_bad);

  a_stall_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_bad);

  a_block_start :
  assert property (@(posedge clk) disable iff (!rst_n) !restart_bad);

endmodule
