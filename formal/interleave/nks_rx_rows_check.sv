// Demapper row sequencer on one-PB frames of 136 octets at one rate, checked on its row beats.
module nks_rx_rows_check #(
    parameter int unsigned RATE = 0,  // 0 for 1/2, 1 for 16/21, 2 for 8/9
    localparam int unsigned LLR_W = nks_pkg::NKS_CFG.llr_width,
    localparam int unsigned SUM_W = nks_pkg::NKS_CFG.llr_acc_width,
    localparam int unsigned ROW_W = nks_pkg::ROW_W,
    localparam int unsigned OUT_W = nks_demapper_pkg::OUT_ROWS_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic [      3:0][LLR_W-1:0] in_llr,
    input  logic                        in_end,
    input  logic                        out_ready,
    input  logic                        target_parity,   // held constant by the proof
    input  logic [ROW_W-1:0]            target_row,
    output logic                        in_ready,
    output logic                        out_valid,
    output logic                        environment_ok,
    output logic                        count_bad,
    output logic                        once_bad,
    output logic                        column_bad,
    output logic                        hold_bad,
    output logic                        restart_bad
);

  import nks_pkg::*;

  // Table sizes of a 136-octet PB from the coding chapter
  localparam int unsigned INFO_ROWS = 272;
  localparam int unsigned PARITY_ROWS = (RATE == 0) ? 272 : (RATE == 1) ? 85 : 34;
  localparam int unsigned TOTAL_ROWS = INFO_ROWS + PARITY_ROWS;
  localparam code_rate_e RATE_CODE = (RATE == 0) ? RATE_1_2 : (RATE == 1) ? RATE_16_21 : RATE_8_9;

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  frame_tok_t                    frame;
  logic         [3:0][SUM_W-1:0] out_data;
  logic                          out_last;
  llr_row_tok_t                  out_tok;

  always_comb begin
    frame          = '0;
    frame.pb_size  = PB_136;
    frame.rate     = RATE_CODE;
    frame.robo     = ROBO_OFF;
    frame.pb_count = PB_COUNT_W'(1);
  end

  nks_demapper_rows u_rows (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (frame),
      .start_row    ('0),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_llr       (in_llr),
      .in_end       (in_end),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_data     (out_data),
      .out_last     (out_last),
      .out_tok      (out_tok),
      .busy         (),
      .frame_done   (),
      .frame_done_id()
  );

  // ---------------------------------------------------------------------------
  // GROUPS TAKEN
  // ---------------------------------------------------------------------------
  logic                        take;
  logic                        beat;
  logic [OUT_W-1:0]            groups;  // groups of the current PB
  logic [      1:0]            taken_phase;
  logic [      3:0][LLR_W-1:0] taken_llr;

  assign take = u_rows.group_take;  // a group outside the frame's PBs is dropped
  assign beat = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      groups      <= '0;
      taken_phase <= '0;
      taken_llr   <= '0;
    end else if (take) begin
      groups      <= (groups == OUT_W'(TOTAL_ROWS - 1)) ? '0 : groups + 1'b1;
      taken_phase <= groups[1:0];
      taken_llr   <= in_llr;
    end
  end

  // Column c of row beat t is stream LLR (c - t) mod 4 of its group. The
  // output register holds one group, so the beat on the port is the group
  // taken last.
  always_comb begin
    column_bad = 1'b0;
    for (int c = 0; c < 4; c++) begin
      if (out_valid && out_data[c] != SUM_W'($signed(taken_llr[2'(2'(c)-taken_phase)]))) begin
        column_bad = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ROW BEATS
  // ---------------------------------------------------------------------------
  logic [OUT_W-1:0] rows_seen;
  logic [OUT_W-1:0] info_seen;
  logic [OUT_W-1:0] parity_seen;
  logic [      1:0] target_seen;  // stops at 2
  logic             parity_row;
  logic             target_valid;  // a row of the target's table
  logic             target_now;
  logic             last_row;

  assign parity_row = out_tok.kind == ROW_PARITY;
  assign target_valid = target_row < ROW_W'(target_parity ? PARITY_ROWS : INFO_ROWS);
  assign target_now = beat && parity_row == target_parity && out_tok.row == target_row;
  assign last_row = rows_seen == OUT_W'(TOTAL_ROWS - 1);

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

  assign count_bad = beat && (out_last != last_row || out_tok.pb.fail || out_tok.accumulate ||
      (last_row && (info_seen + OUT_W'(!parity_row) != OUT_W'(INFO_ROWS) ||
                    parity_seen + OUT_W'(parity_row) != OUT_W'(PARITY_ROWS))));

  assign once_bad = beat && (
      out_tok.row >= ROW_W'(parity_row ? PARITY_ROWS : INFO_ROWS) ||
      (target_now && target_seen != 2'd0) ||
      (last_row && target_valid && target_seen + 2'(target_now) != 2'd1));

  // ---------------------------------------------------------------------------
  // STALLS
  // ---------------------------------------------------------------------------
  // A cycle in which no group is taken leaves the generator where it was.
  localparam int unsigned GEN_W = $bits(nks_demapper_pkg::row_state_t);

  logic             stalled;
  logic [GEN_W-1:0] gen_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled    <= 1'b0;
      gen_before <= '0;
    end else begin
      stalled    <= u_rows.state == 2'd1 && !take;  // RUN
      gen_before <= u_rows.generator;
    end
  end

  assign hold_bad = stalled && u_rows.generator != gen_before;

  // ---------------------------------------------------------------------------
  // BLOCK START
  // ---------------------------------------------------------------------------
  // Every PB starts from the cleared generator: its row count follows the
  // checker's, and at row 0 the whole state is zero. Without ROBO there is one
  // copy.
  assign restart_bad = u_rows.generator.t >= OUT_W'(TOTAL_ROWS) ||
      (u_rows.generator.t == '0 && u_rows.generator != '0) ||
      u_rows.generator.t != groups || u_rows.rows_done != groups ||
      (u_rows.state != 2'd1 && groups != '0) ||  // outside RUN
      (u_rows.state != 2'd0 && (u_rows.copy != '0 || u_rows.copies != 3'd1 ||
                                 u_rows.format != nks_demapper_pkg::block_format(
          PB_136, RATE_CODE
      )));

  // Only whole PBs are sent: the frame end comes after the PB's last group.
  assign environment_ok = !(in_valid && in_end && u_rows.state == 2'd1);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_environment :
  assume property (@(posedge clk) disable iff (!rst_n) environment_ok);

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
