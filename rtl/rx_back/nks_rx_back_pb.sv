// PB results: body buffer, status FIFO with frame reservations, and the RX PB stream.
module nks_rx_back_pb #(
    parameter  nks_pkg::nks_cfg_t CFG         = nks_pkg::NKS_CFG,
    parameter  type               hd_tok_t    = nks_pkg::hd_tok_t,
    parameter  type               dec_tok_t   = nks_pkg::dec_tok_t,
    parameter  type               pb_status_t = nks_pkg::pb_status_t,
    parameter  type               axis_req_t  = nks_pkg::axis_req_t,
    parameter  type               axis_rsp_t  = nks_pkg::axis_rsp_t,
    localparam int unsigned       RECORDS     = CFG.status_fifo_depth,
    localparam int unsigned       FREE_W      = $clog2(RECORDS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic           word_valid,
    input logic    [31:0] word_data,
    input logic    [ 7:0] word_index,
    input logic           word_first,
    input logic           word_last,
    input hd_tok_t        word_tok,

    input logic verdict_valid,
    input logic verdict_pass,
    input logic verdict_fc,

    input logic     done_valid,
    input dec_tok_t done_tok,

    input  logic                           reserve_valid,  // a frame was admitted
    input  logic [nks_pkg::PB_COUNT_W-1:0] reserve_count,
    input  logic [                    1:0] reserve_index,  // the receiver's frame ID, low bits
    input  logic [nks_pkg::FRAME_ID_W-1:0] reserve_tag,  // frame ID field of its FC
    output logic [             FREE_W-1:0] free_records,

    output logic       sack_valid,
    output pb_status_t sack_status,
    output logic       dropped,

    output axis_req_t m_axis_req,
    input  axis_rsp_t m_axis_rsp
);

  localparam int unsigned SLOTS = CFG.body_buffer_pbs;
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned SLOT_WORDS = 129;  // body of a 520-octet PB
  localparam int unsigned BODY_DEPTH = SLOTS * SLOT_WORDS;
  localparam int unsigned BODY_ADDR_W = $clog2(BODY_DEPTH);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned STAGED_W = 3;  // status beats between the FIFO and the host
  localparam int unsigned TAGS = 4;  // admitted frames whose PBs can still be in the decoder
  localparam int unsigned TAG_INDEX_W = 2;

  typedef struct packed {
    pb_status_t status;  // frame ID from the FC
    logic has_body;
    logic [SLOT_W-1:0] slot;
    logic long_body;  // 129 body words, else 33
  } record_t;

  typedef struct packed {
    logic [31:0] data;
    logic user;
    logic last;
    logic release_slot;  // status beat of a record with a body
    logic [SLOT_W-1:0] slot;
  } beat_t;

  function automatic logic [31:0] status_word(pb_status_t status);
    return {
      4'b0, status.mean_llr, status.iterations, status.result, status.pb_idx, status.frame_id
    };
  endfunction

  // ---------------------------------------------------------------------------
  // FC FRAME IDS
  // ---------------------------------------------------------------------------
  logic [TAGS-1:0][nks_pkg::FRAME_ID_W-1:0] tag_table;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_table <= '0;
    end else if (reserve_valid) begin
      tag_table[reserve_index] <= reserve_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // BODY SLOTS
  // ---------------------------------------------------------------------------
  logic [ SLOTS-1:0] slot_busy;
  logic [ SLOTS-1:0] slot_take;
  logic [ SLOTS-1:0] slot_release;
  logic              any_free;
  logic [SLOT_W-1:0] free_slot;

  always_comb begin
    any_free  = 1'b0;
    free_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        any_free  = 1'b1;
        free_slot = SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy <= '0;
    end else begin
      slot_busy <= (slot_busy | slot_take) & ~slot_release;
    end
  end

  // ---------------------------------------------------------------------------
  // CURRENT PB
  // ---------------------------------------------------------------------------
  logic              pb_word;
  logic              cur_has_slot;
  logic [SLOT_W-1:0] cur_slot;
  logic              cur_pass;
  logic              stream_stored;
  logic              store_now;
  logic [SLOT_W-1:0] store_slot;
  logic              allocate;
  logic              pb_done;

  assign pb_word    = word_valid && !word_tok.pb.is_fc;
  assign allocate   = pb_word && word_first && !cur_has_slot && any_free;
  assign store_now  = word_first ? (cur_has_slot || any_free) : stream_stored;
  assign store_slot = cur_has_slot ? cur_slot : free_slot;
  assign pb_done    = done_valid && !done_tok.pb.is_fc;

  always_comb begin
    slot_take = '0;
    if (allocate) begin
      slot_take[free_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_has_slot  <= 1'b0;
      cur_slot      <= '0;
      cur_pass      <= 1'b0;
      stream_stored <= 1'b0;
    end else begin
      if (allocate) begin
        cur_has_slot <= 1'b1;
        cur_slot     <= free_slot;
      end else if (pb_done) begin
        cur_has_slot <= 1'b0;
      end

      if (pb_word && word_first) begin
        stream_stored <= store_now;
      end

      if (verdict_valid && !verdict_fc) begin
        cur_pass <= verdict_pass;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BODY BUFFER
  // ---------------------------------------------------------------------------
  logic                   body_wen;
  logic [BODY_ADDR_W-1:0] body_waddr;
  logic                   body_ren;
  logic [BODY_ADDR_W-1:0] body_raddr;
  logic [           31:0] body_rdata;

  function automatic logic [BODY_ADDR_W-1:0] body_address(logic [SLOT_W-1:0] slot,
                                                          logic [7:0] word);
    return BODY_ADDR_W'(slot) * BODY_ADDR_W'(SLOT_WORDS) + BODY_ADDR_W'(word);
  endfunction

  // The CRC word at the end of the stream is not kept.
  assign body_wen   = pb_word && store_now && !word_last;
  assign body_waddr = body_address(store_slot, word_index);

  nks_ram_1r1w #(
      .DEPTH(BODY_DEPTH),
      .WIDTH(32)
  ) u_body (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (body_wen),
      .waddr(body_waddr),
      .wdata(word_data),
      .ren  (body_ren),
      .raddr(body_raddr),
      .rdata(body_rdata)
  );

  // ---------------------------------------------------------------------------
  // STATUS RECORDS
  // ---------------------------------------------------------------------------
  record_t                           record_in;
  logic                              record_push;
  logic                              record_ready;
  logic                              head_valid;
  logic                              head_pop;
  record_t                           head;
  logic    [  $clog2(RECORDS+1)-1:0] occupancy;
  logic    [nks_pkg::PB_COUNT_W-1:0] reserved;
  logic                              unused_records_full;
  logic                              status_taken;
  logic    [           STAGED_W-1:0] status_in_flight;
  logic                              unused_records_empty;

  always_comb begin
    record_in                 = '0;
    record_in.status.frame_id = tag_table[done_tok.pb.frame_id[TAG_INDEX_W-1:0]];
    record_in.status.pb_idx   = done_tok.pb.pb_idx;
    record_in.long_body       = done_tok.pb.pb_size == nks_pkg::PB_520;
    record_in.slot            = cur_slot;
    if (done_tok.pb.fail) begin
      record_in.status.result = nks_pkg::PB_SHORT;
    end else if (cur_has_slot) begin
      record_in.status.result     = cur_pass ? nks_pkg::PB_PASS : nks_pkg::PB_FAIL;
      record_in.status.iterations = done_tok.iterations;
      record_in.status.mean_llr   = done_tok.mean_llr;
      record_in.has_body          = 1'b1;
    end else begin
      record_in.status.result   = nks_pkg::PB_DROPPED;
      record_in.status.mean_llr = done_tok.mean_llr;
    end
  end

  assign record_push = pb_done;

  nks_fifo #(
      .T    (record_t),
      .DEPTH(RECORDS)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (record_push),
      .in_ready (record_ready),
      .in_data  (record_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (occupancy),
      .full     (unused_records_full),
      .empty    (unused_records_empty)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved    <= '0;
      sack_valid  <= 1'b0;
      sack_status <= '0;
      dropped     <= 1'b0;
    end else begin
      reserved   <= reserved + (reserve_valid ? reserve_count : '0) - (record_push ? 6'd1 : 6'd0);
      sack_valid <= record_push;
      dropped    <= record_push && record_in.status.result == nks_pkg::PB_DROPPED;
      if (record_push) begin
        sack_status          <= record_in.status;
        sack_status.frame_id <= done_tok.pb.frame_id;  // the SACK logic matches the receiver's ID
      end
    end
  end

  assign free_records = FREE_W'(RECORDS) - FREE_W'(occupancy) - FREE_W'(reserved) - FREE_W'(status_in_flight);

  // ---------------------------------------------------------------------------
  // RX PB STREAM
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    IDLE,
    BODY,
    STATUS
  } send_e;

  send_e                     send;
  logic  [              7:0] send_word;
  logic                      issue_room;
  logic                      issue;
  logic                      staged_valid;
  logic                      staged_status;
  beat_t                     staged;
  beat_t                     queue_in;
  logic                      queue_ready;
  logic  [QUEUE_COUNT_W-1:0] queue_count;
  beat_t                     queue_out;
  logic                      queue_valid;
  logic                      body_end;
  logic                      unused_queue_full;
  logic                      unused_queue_empty;

  assign issue_room   = 32'(queue_count) + 32'(staged_valid) <= QUEUE_DEPTH - 2;
  assign issue        = issue_room && (send == BODY || send == STATUS);
  assign body_end     = send_word == (head.long_body ? 8'd128 : 8'd32);
  assign body_ren     = issue && send == BODY;
  assign body_raddr   = body_address(head.slot, send_word);
  assign head_pop     = issue && send == STATUS;

  // A record holds its slot and its place in the FIFO until the host takes
  // its status beat, so admission and drops follow the host and not the
  // output queue.
  assign status_taken = m_axis_req.tvalid && m_axis_rsp.tready && queue_out.user;

  always_comb begin
    slot_release = '0;
    if (status_taken && queue_out.release_slot) begin
      slot_release[queue_out.slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_in_flight <= '0;
    end else begin
      status_in_flight <= status_in_flight + (head_pop ? 3'd1 : 3'd0) - (status_taken ? 3'd1 : 3'd0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send          <= IDLE;
      send_word     <= '0;
      staged_valid  <= 1'b0;
      staged_status <= 1'b0;
      staged        <= '0;
    end else begin
      unique case (send)
        IDLE: begin
          if (head_valid) begin
            send      <= head.has_body ? BODY : STATUS;
            send_word <= '0;
          end
        end
        BODY: begin
          if (issue) begin
            send_word <= send_word + 1'b1;
            if (body_end) begin
              send <= STATUS;
            end
          end
        end
        STATUS: begin
          if (issue) begin
            send <= IDLE;
          end
        end
        default: send <= IDLE;
      endcase

      staged_valid <= issue;
      if (issue) begin
        staged_status       <= send == STATUS;
        staged.data         <= status_word(head.status);
        staged.user         <= send == STATUS;
        staged.last         <= send == STATUS;
        staged.release_slot <= send == STATUS && head.has_body;
        staged.slot         <= head.slot;
      end
    end
  end

  assign queue_in.data         = staged_status ? staged.data : body_rdata;
  assign queue_in.user         = staged.user;
  assign queue_in.last         = staged.last;
  assign queue_in.release_slot = staged.release_slot;
  assign queue_in.slot         = staged.slot;

  nks_fifo #(
      .T    (beat_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (staged_valid),
      .in_ready (queue_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(m_axis_rsp.tready),
      .out_data (queue_out),
      .count    (queue_count),
      .full     (unused_queue_full),
      .empty    (unused_queue_empty)
  );

  always_comb begin
    m_axis_req        = '0;
    m_axis_req.tvalid = queue_valid;
    m_axis_req.tdata  = queue_out.data;
    m_axis_req.tuser  = queue_out.user;
    m_axis_req.tlast  = queue_out.last;
  end

  // Fields of the stream token that this block has no use for
  logic unused_fields;

  assign unused_fields = ^word_tok;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // Admission keeps a record's place free for every PB of an admitted frame.
  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> record_ready);

  a_reserved_for_record :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> reserved != '0 || reserve_valid);

  a_reservation_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(occupancy) + 32'(reserved) + 32'(status_in_flight) <= RECORDS);

  a_status_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(status_in_flight) <= QUEUE_DEPTH + 1);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) staged_valid |-> queue_ready);

  a_short_has_no_stream :
  assert property (@(posedge clk) disable iff (!rst_n) pb_done && done_tok.pb.fail |-> !cur_has_slot);

  a_slot_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_take & slot_busy) == '0);

  a_slot_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_release & ~slot_busy) == '0);

  a_no_stream_during_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(pb_done && pb_word && word_first));

  a_rxpb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_req.tvalid && !m_axis_rsp.tready |=> m_axis_req.tvalid && $stable(
      m_axis_req
  ));

endmodule
