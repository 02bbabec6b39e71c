// Transmit read-out of 136-octet PBs at one rate, checked row by row against the channel interleaver's rules.
module nks_tx_rows_check #(
    parameter int unsigned RATE = 0,  // 0 for 1/2, 1 for 16/21, 2 for 8/9
    localparam int unsigned ROW_W = nks_tx_bits_pkg::TABLE_ROW_W,
    localparam int unsigned OUT_W = nks_tx_bits_pkg::OUT_ROW_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             out_ready,
    input  logic             target_parity,  // held constant by the proof
    input  logic [ROW_W-1:0] target_row,
    output logic             count_bad,
    output logic             once_bad,
    output logic             rotate_bad,
    output logic             out_valid,
    output logic             hold_bad,
    output logic             restart_bad
);

  import nks_pkg::*;
  import nks_tx_bits_pkg::*;

  // Table sizes of a 136-octet PB from the coding chapter
  localparam int unsigned INFO_ROWS = 272;
  localparam int unsigned PARITY_ROWS = (RATE == 0) ? 272 : (RATE == 1) ? 85 : 34;
  localparam int unsigned TOTAL_ROWS = INFO_ROWS + PARITY_ROWS;
  localparam code_rate_e RATE_CODE = (RATE == 0) ? RATE_1_2 : (RATE == 1) ? RATE_16_21 : RATE_8_9;

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  pb_meta_t   meta;
  bits_beat_t out_beat;

  always_comb begin
    meta         = '0;
    meta.pb_size = PB_136;
    meta.rate    = RATE_CODE;
    meta.robo    = ROBO_OFF;
    meta.last    = 1'b1;
  end

  // Both halves of the coded store always hold a PB, so blocks follow back to back.
  nks_tx_bits_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .info_en      (1'b0),
      .info_bank    (2'd0),
      .info_addr    ('0),
      .info_data    (2'd0),
      .parity_en    (1'b0),
      .parity_bank  (2'd0),
      .parity_addr  ('0),
      .parity_data  (2'd0),
      .half_full    (2'b11),
      .half_meta    ({meta, meta}),
      .half_release (),
      .released_half(),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_beat     (out_beat),
      .idle         ()
  );

  // ---------------------------------------------------------------------------
  // OBSERVED ROWS
  // ---------------------------------------------------------------------------
  logic             issue;
  logic             parity_row;
  logic [ROW_W-1:0] row;
  logic             block_end;
  logic             running;

  assign issue      = u_out.issue;
  assign parity_row = u_out.emit_parity;
  assign row        = u_out.table_row;
  assign block_end  = u_out.last_of_copy;
  assign running    = u_out.out_state == 2'd2;  // OUT_RUN

  // ---------------------------------------------------------------------------
  // BLOCK COUNTS
  // ---------------------------------------------------------------------------
  logic [OUT_W-1:0] rows_seen;
  logic [OUT_W-1:0] info_seen;
  logic [OUT_W-1:0] parity_seen;
  logic [      1:0] target_seen;  // stops at 2
  logic             target_valid;  // a row of the target's table
  logic             target_now;
  logic             last_row;

  assign target_valid = target_row < ROW_W'(target_parity ? PARITY_ROWS : INFO_ROWS);
  assign target_now = issue && parity_row == target_parity && row == target_row;
  assign last_row = rows_seen == OUT_W'(TOTAL_ROWS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_seen   <= '0;
      info_seen   <= '0;
      parity_seen <= '0;
      target_seen <= '0;
    end else if (issue) begin
      if (block_end) begin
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

  // The last row of a block completes exactly Ri information and Rp parity rows.
  assign count_bad = issue && (block_end != last_row ||
      (last_row && (info_seen + OUT_W'(!parity_row) != OUT_W'(INFO_ROWS) ||
                    parity_seen + OUT_W'(parity_row) != OUT_W'(PARITY_ROWS))));

  // The target row is emitted once a block, and only rows of its table are emitted.
  assign once_bad = issue && (
      row >= ROW_W'(parity_row ? PARITY_ROWS : INFO_ROWS) ||
      (target_now && target_seen != 2'd0) ||
      (last_row && target_valid && target_seen + 2'(target_now) != 2'd1));

  // ---------------------------------------------------------------------------
  // SUB-BANK ROTATION
  // ---------------------------------------------------------------------------
  // Beat bit m of output row t is column (t + m) mod 4 of the row read.
  logic [1:0] pending_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_phase <= '0;
    end else if (issue) begin
      pending_phase <= rows_seen[1:0];
    end
  end

  always_comb begin
    rotate_bad = 1'b0;
    for (int m = 0; m < 4; m++) begin
      if (u_out.read_pending && u_out.rotated[m] != u_out.column_bits[2'(pending_phase+2'(m))]) begin
        rotate_bad = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STALLS
  // ---------------------------------------------------------------------------
  // A cycle without a row leaves the generator where it was.
  localparam int unsigned GEN_W = 2 * OUT_W + 4 * ROW_W;

  logic             stalled;
  logic [GEN_W-1:0] gen_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled    <= 1'b0;
      gen_before <= '0;
    end else begin
      stalled    <= running && !issue;
      gen_before <= u_out.gen;
    end
  end

  assign hold_bad = stalled && u_out.gen != gen_before;

  // ---------------------------------------------------------------------------
  // BLOCK START
  // ---------------------------------------------------------------------------
  // Every block starts from the cleared generator: its row count follows the
  // checker's, and at row 0 the whole state is zero. Without ROBO there is one
  // copy and no start-row phase.
  assign restart_bad = u_out.gen.row >= OUT_W'(TOTAL_ROWS) ||
      (u_out.gen.row == '0 && u_out.gen != '0) ||
      (running && u_out.gen.row != rows_seen) || u_out.copy_rows != rows_seen ||
      (u_out.out_state == 2'd0 && rows_seen != '0) ||  // OUT_IDLE
      u_out.out_state == 2'd1 || u_out.copy != '0;  // OUT_SHIFTS

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n) !count_bad);

  a_once :
  assert property (@(posedge clk) disable iff (!rst_n) !once_bad);

  a_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) !rotate_bad);

  a_stall_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_bad);

  a_block_start :
  assert property (@(posedge clk) disable iff (!rst_n) !restart_bad);

endmodule
