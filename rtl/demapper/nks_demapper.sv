// Soft demapper: equalized carriers in, deinterleaved LLR rows out to the turbo decoder.
module nks_demapper #(
    parameter  nks_pkg::nks_cfg_t CFG          = nks_pkg::NKS_CFG,
    parameter  type               eq_carrier_t = nks_pkg::eq_carrier_t,
    parameter  type               sym_tok_t    = nks_pkg::sym_tok_t,
    parameter  type               frame_tok_t  = nks_pkg::frame_tok_t,
    parameter  type               row_tok_t    = nks_pkg::llr_row_tok_t,
    localparam int unsigned       SUM_W        = CFG.llr_acc_width,
    localparam int unsigned       ORPHAN_W     = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic        in_valid,
    output logic        in_ready,
    input  eq_carrier_t in_data,
    input  logic        in_last,
    input  sym_tok_t    in_tok,

    input logic       frame_valid,
    input frame_tok_t frame_tok,

    input logic [nks_pkg::ITER_W-1:0] fc_iter_limit,

    input logic                           frame_end,
    input logic [nks_pkg::FRAME_ID_W-1:0] frame_end_id,

    output logic                      row_valid,
    input  logic                      row_ready,
    output logic     [3:0][SUM_W-1:0] row_data,
    output logic                      row_last,
    output row_tok_t                  row_tok,

    output logic                           frame_done,
    output logic [nks_pkg::FRAME_ID_W-1:0] frame_done_id,

    output logic [ORPHAN_W-1:0] orphan_count
);

  localparam int unsigned LLR_W = CFG.llr_width;
  localparam int unsigned MAX_BITS = 12;

  typedef struct packed {
    logic is_fc;
    logic [nks_pkg::USED_CARRIERS_W-1:0] index;  // used carrier of the FC symbol
    logic last;  // last carrier of the symbol
    logic frame_end;  // last carrier of the frame's payload
    logic [nks_pkg::FRAME_ID_W-1:0] frame_id;
  } tag_t;

  typedef struct packed {
    logic [3:0][SUM_W-1:0] data;
    logic last;
    row_tok_t tok;
  } row_beat_t;

  // ---------------------------------------------------------------------------
  // FRAME INFORMATION
  // ---------------------------------------------------------------------------
  frame_tok_t                                         info;
  logic                                               info_valid;
  logic                                               copies_busy;
  logic                                               copies_ready;
  logic       [3:0][nks_demapper_pkg::OUT_ROWS_W-1:0] start_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info       <= '0;
      info_valid <= 1'b0;
    end else if (frame_valid) begin
      info       <= frame_tok;
      info_valid <= 1'b1;
    end
  end

  // A new frame's information restarts the search, because it replaces the
  // frame that the rows were being searched for.
  nks_robo_search #(
      .ROW_W(nks_demapper_pkg::OUT_ROWS_W)
  ) u_copies (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (frame_valid && !frame_tok.fc_fail && !frame_tok.refused),
      .robo         (frame_tok.robo),
      .used_carriers(frame_tok.used_carriers),
      .busy         (copies_busy),
      .start_row    (start_row)
  );

  assign copies_ready = !copies_busy;

  // ---------------------------------------------------------------------------
  // INPUT GATE
  // ---------------------------------------------------------------------------
  logic                                is_fc_symbol;
  logic                                is_payload;
  logic                                is_sound;
  logic                                info_match;
  logic                                frame_decoded;  // the frame has PBs to demap
  logic                                payload_busy;
  logic                                fc_busy;
  logic                                route;  // the beat goes through the LLR pipeline
  logic                                drop;  // the beat is taken and produces nothing
  logic                                pipe_ready;
  logic                                alive;  // out of reset
  logic                                route_fire;
  logic                                drop_fire;
  logic [nks_pkg::USED_CARRIERS_W-1:0] fc_index;
  logic [      nks_pkg::TM_CODE_W-1:0] code;
  tag_t                                in_tag;
  logic                                seq_busy;
  logic                                rows_done;
  logic [     nks_pkg::FRAME_ID_W-1:0] rows_done_id;
  logic                                rows_release;
  logic                                orphan;  // payload of an ended frame without information

  assign is_fc_symbol  = in_tok.kind == nks_pkg::SYM_FC;
  assign is_payload    = in_tok.kind == nks_pkg::SYM_PAYLOAD;
  assign is_sound      = in_tok.kind == nks_pkg::SYM_SOUND;
  assign info_match    = info_valid && info.frame_id == in_tok.frame_id;
  assign frame_decoded = !info.fc_fail && !info.refused && info.pb_count != '0;

  // Payload symbols wait for their frame information and the copy start rows.
  // An FC symbol waits until the previous frame's rows and its end beats are
  // out, so the frame information never changes under a running frame. A
  // payload symbol whose frame has ended without information is dropped.
  always_comb begin
    route = 1'b0;
    drop  = 1'b0;
    if (is_fc_symbol) begin
      route = !payload_busy && !fc_busy;
    end else if (is_payload) begin
      if (info_match && copies_ready && !fc_busy) begin
        route = frame_decoded;
        drop  = !frame_decoded;
      end else if (orphan) begin
        drop = 1'b1;
      end
    end else begin
      drop = 1'b1;
    end
  end

  // No carrier is taken while the unit is in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  assign in_ready   = alive && ((route && pipe_ready) || drop);
  assign route_fire = in_valid && alive && route && pipe_ready;
  assign drop_fire  = in_valid && alive && drop;

  always_comb begin
    if (is_fc_symbol || info.robo != nks_pkg::ROBO_OFF) begin
      code = nks_pkg::TM_QPSK;
    end else begin
      code = in_data.code;
    end
  end

  assign in_tag.is_fc     = is_fc_symbol;
  assign in_tag.index     = fc_index;
  assign in_tag.last      = in_last;
  assign in_tag.frame_end = is_payload && in_last && in_tok.last;
  assign in_tag.frame_id  = in_tok.frame_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_index     <= '0;
      payload_busy <= 1'b0;
    end else begin
      if (route_fire && is_fc_symbol) begin
        fc_index <= in_last ? '0 : fc_index + 1'b1;
      end

      if (route_fire && is_payload) begin
        payload_busy <= 1'b1;
      end else if (rows_release) begin
        payload_busy <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ORPHAN SYMBOLS
  // ---------------------------------------------------------------------------
  // The synchronizer ends a frame with payload only after its information, so
  // a payload symbol that reaches its frame's end without information has lost
  // its FC upstream. The latest ended frame is kept, and a token of that frame
  // clears it so that a reused ID is not taken for an ended frame.
  logic                           ended_valid;
  logic [nks_pkg::FRAME_ID_W-1:0] ended_id;
  logic                           ended_counted;
  logic                           orphan_fire;

  assign orphan      = is_payload && !info_match && ended_valid && ended_id == in_tok.frame_id;
  assign orphan_fire = drop_fire && orphan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_valid   <= 1'b0;
      ended_id      <= '0;
      ended_counted <= 1'b0;
      orphan_count  <= '0;
    end else begin
      if (orphan_fire && !ended_counted && orphan_count != '1) begin
        orphan_count <= orphan_count + 1'b1;
      end

      if (frame_end) begin
        ended_valid   <= 1'b1;
        ended_id      <= frame_end_id;
        ended_counted <= 1'b0;
      end else if (frame_valid && frame_tok.frame_id == ended_id) begin
        ended_valid <= 1'b0;
      end else if (orphan_fire) begin
        ended_counted <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LLR PIPELINE
  // ---------------------------------------------------------------------------
  logic                           llr_valid;
  logic                           llr_ready;
  logic [MAX_BITS-1:0][LLR_W-1:0] llr_values;
  logic [         3:0]            llr_count;
  tag_t                           llr_tag;

  nks_demapper_llr #(
      .CFG  (CFG),
      .tag_t(tag_t)
  ) u_llr (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid && alive && route),
      .in_ready  (pipe_ready),
      .in_point_i(in_data.point_i),
      .in_point_q(in_data.point_q),
      .in_weight (in_data.weight),
      .in_code   (code),
      .in_erased (in_tok.erased),
      .in_tag    (in_tag),
      .out_valid (llr_valid),
      .out_ready (llr_ready),
      .out_llr   (llr_values),
      .out_count (llr_count),
      .out_tag   (llr_tag)
  );

  logic fc_in_ready;
  logic pack_in_ready;

  assign llr_ready = llr_tag.is_fc ? fc_in_ready : pack_in_ready;

  // ---------------------------------------------------------------------------
  // FC COMBINER
  // ---------------------------------------------------------------------------
  logic                      fc_row_valid;
  logic                      fc_row_ready;
  logic     [3:0][SUM_W-1:0] fc_row_data;
  logic                      fc_row_last;
  row_tok_t                  fc_row_tok;
  logic                      fc_reading;
  logic                      fc_finished;

  nks_demapper_fc #(
      .CFG      (CFG),
      .row_tok_t(row_tok_t)
  ) u_fc (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (llr_valid && llr_tag.is_fc),
      .in_ready   (fc_in_ready),
      .in_llr_i   (llr_values[0]),
      .in_llr_q   (llr_values[1]),
      .in_index   (llr_tag.index),
      .in_last    (llr_tag.last),
      .in_frame_id(llr_tag.frame_id),
      .iter_limit (fc_iter_limit),
      .out_valid  (fc_row_valid),
      .out_ready  (fc_row_ready),
      .out_data   (fc_row_data),
      .out_last   (fc_row_last),
      .out_tok    (fc_row_tok),
      .busy       (fc_reading)
  );

  assign fc_finished = fc_row_valid && fc_row_ready && fc_row_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_busy <= 1'b0;
    end else if (route_fire && is_fc_symbol && in_last) begin
      fc_busy <= 1'b1;
    end else if (fc_finished) begin
      fc_busy <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // PAYLOAD ROWS
  // ---------------------------------------------------------------------------
  logic                  group_valid;
  logic                  group_ready;
  logic [3:0][LLR_W-1:0] group_llr;
  logic                  group_end;

  nks_demapper_pack #(
      .CFG(CFG)
  ) u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (llr_valid && !llr_tag.is_fc),
      .in_ready (pack_in_ready),
      .in_llr   (llr_values),
      .in_count (llr_count),
      .in_end   (llr_tag.frame_end),
      .out_valid(group_valid),
      .out_ready(group_ready),
      .out_llr  (group_llr),
      .out_end  (group_end)
  );

  logic                      seq_row_valid;
  logic                      seq_row_ready;
  logic     [3:0][SUM_W-1:0] seq_row_data;
  logic                      seq_row_last;
  row_tok_t                  seq_row_tok;

  nks_demapper_rows #(
      .CFG        (CFG),
      .frame_tok_t(frame_tok_t),
      .row_tok_t  (row_tok_t)
  ) u_rows (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (info),
      .start_row    (start_row),
      .in_valid     (group_valid),
      .in_ready     (group_ready),
      .in_llr       (group_llr),
      .in_end       (group_end),
      .out_valid    (seq_row_valid),
      .out_ready    (seq_row_ready),
      .out_data     (seq_row_data),
      .out_last     (seq_row_last),
      .out_tok      (seq_row_tok),
      .busy         (seq_busy),
      .frame_done   (rows_done),
      .frame_done_id(rows_done_id)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  row_beat_t merged;
  logic      merged_valid;
  logic      merged_ready;
  row_beat_t out_beat;

  assign merged_valid  = fc_row_valid || seq_row_valid;
  assign merged.data   = fc_row_valid ? fc_row_data : seq_row_data;
  assign merged.last   = fc_row_valid ? fc_row_last : seq_row_last;
  assign merged.tok    = fc_row_valid ? fc_row_tok : seq_row_tok;
  assign fc_row_ready  = merged_ready;
  assign seq_row_ready = merged_ready && !fc_row_valid;

  nks_skid #(
      .T(row_beat_t)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (merged_valid),
      .in_ready (merged_ready),
      .in_data  (merged),
      .out_valid(row_valid),
      .out_ready(row_ready),
      .out_data (out_beat)
  );

  assign row_data = out_beat.data;
  assign row_last = out_beat.last;
  assign row_tok  = out_beat.tok;

  // ---------------------------------------------------------------------------
  // FRAME DONE
  // ---------------------------------------------------------------------------
  // A frame with rows is done once its last beat has left the output slice.
  // The next FC waits for that too, so nothing else can be in the slice. A
  // frame without rows ends when its last payload or sound symbol is taken.
  logic                           done_pending;
  logic [nks_pkg::FRAME_ID_W-1:0] done_pending_id;
  logic                           dropped_end;

  assign rows_release = done_pending && !seq_row_valid && !row_valid;
  assign dropped_end  = drop_fire && !orphan && in_last && in_tok.last && (is_payload || is_sound);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pending    <= 1'b0;
      done_pending_id <= '0;
      frame_done      <= 1'b0;
      frame_done_id   <= '0;
    end else begin
      if (rows_done) begin
        done_pending    <= 1'b1;
        done_pending_id <= rows_done_id;
      end else if (rows_release) begin
        done_pending <= 1'b0;
      end

      frame_done <= rows_release || dropped_end;
      if (rows_release) begin
        frame_done_id <= done_pending_id;
      end else if (dropped_end) begin
        frame_done_id <= in_tok.frame_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ) && $stable(
      in_tok
  ) && $stable(
      in_last
  ));

  a_one_row_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(fc_row_valid && seq_row_valid));

  a_fc_not_over_payload :
  assert property (@(posedge clk) disable iff (!rst_n) fc_reading |-> !seq_busy);

  a_one_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n) !(rows_release && dropped_end));

  a_done_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rows_done |-> !done_pending);

  a_row_tok_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && !row_ready |=> row_valid && $stable(
      row_tok
  ) && $stable(
      row_data
  ) && $stable(
      row_last
  ));

  // A new frame's information comes only after its FC, which waits for the
  // previous frame to finish.
  a_info_not_under_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid |-> !payload_busy);

  a_orphan_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) orphan_count == '1 |=> orphan_count == '1);

  a_fail_ends_block :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && row_tok.pb.fail |-> row_last);

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  c_orphan_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) orphan_fire && in_last && in_tok.last);

endmodule
