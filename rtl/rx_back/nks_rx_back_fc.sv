// FC handling: parse, admission, frame-info broadcast, re-encode request and the RX FC record.
module nks_rx_back_fc #(
    parameter  nks_pkg::nks_cfg_t CFG               = nks_pkg::NKS_CFG,
    parameter  type               hd_tok_t          = nks_pkg::hd_tok_t,
    parameter  type               dec_tok_t         = nks_pkg::dec_tok_t,
    parameter  type               frame_tok_t       = nks_pkg::frame_tok_t,
    parameter  type               fc_reencode_req_t = nks_pkg::fc_reencode_req_t,
    parameter  type               map_query_req_t   = nks_pkg::map_query_req_t,
    parameter  type               map_query_rsp_t   = nks_pkg::map_query_rsp_t,
    parameter  type               axis_req_t        = nks_pkg::axis_req_t,
    parameter  type               axis_rsp_t        = nks_pkg::axis_rsp_t,
    localparam int unsigned       FREE_W            = $clog2(CFG.status_fifo_depth + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic           word_valid,
    input logic    [31:0] word_data,
    input logic    [ 7:0] word_index,
    input hd_tok_t        word_tok,

    input logic verdict_valid,
    input logic verdict_pass,
    input logic verdict_fc,

    input logic     done_valid,
    input dec_tok_t done_tok,

    input logic [nks_pkg::ITER_W-1:0] rx_iter_limit,

    input  logic [             FREE_W-1:0] free_records,
    output logic                           reserve_valid,
    output logic [nks_pkg::PB_COUNT_W-1:0] reserve_count,

    output map_query_req_t map_query_req,
    input  map_query_rsp_t map_query_rsp,

    output logic               frame_valid,
    output frame_tok_t         frame_tok,
    output logic       [103:0] frame_fc,

    output logic             reenc_valid,
    input  logic             reenc_ready,
    output fc_reencode_req_t reenc_req,

    output axis_req_t m_axis_req,
    input  axis_rsp_t m_axis_rsp,

    output logic missed,
    output logic fc_failed
);

  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [3:0] RECORD_FC = 4'd1;
  localparam int unsigned PASS_WORDS = 5;
  localparam int unsigned FAIL_WORDS = 1;

  // FC field positions, from the frame chapter
  typedef struct packed {
    logic [31:0] host;  // 103:72
    logic [7:0] destination;  // 71:64
    logic [7:0] source;  // 63:56
    logic [7:0] frame_id;  // 55:48
    logic [2:0] reserved;  // 47:45
    logic band;  // 44
    logic response;  // 43
    logic [12:0] gi;  // 42:30
    logic [11:0] sym_count;  // 29:18
    logic [5:0] pb_count;  // 17:12
    logic [3:0] tone_map;  // 11:8
    logic [1:0] robo;  // 7:6
    logic [1:0] rate;  // 5:4
    logic [1:0] pb_size;  // 3:2
    logic [1:0] frame_type;  // 1:0
  } fc_fields_t;

  typedef struct packed {
    logic [31:0] data;
    logic last;
  } beat_t;

  typedef enum logic [1:0] {
    IDLE,
    QUERY,
    DECIDE
  } state_e;

  // ---------------------------------------------------------------------------
  // CAPTURE
  // ---------------------------------------------------------------------------
  // Every FC stream overwrites the block, and the last one before the done
  // token is the decoder's output.
  logic [3:0][31:0] block;
  logic             block_pass;

  always_ff @(posedge clk) begin
    if (word_valid && word_tok.pb.is_fc) begin
      block[word_index[1:0]] <= word_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_pass <= 1'b0;
    end else if (verdict_valid && verdict_fc) begin
      block_pass <= verdict_pass;
    end
  end

  // ---------------------------------------------------------------------------
  // PARSE
  // ---------------------------------------------------------------------------
  fc_fields_t                           fields;
  state_e                               state;
  logic       [nks_pkg::FRAME_ID_W-1:0] frame_id;
  logic                                 fc_done;
  logic                                 carries_pbs;  // data or beacon frame
  logic                                 needs_room;
  logic                                 fields_bad;
  logic                                 room;
  logic                                 admit;
  logic                                 refuse_missed;
  logic                                 record_room;
  logic                                 accept;
  logic                                 emit_fail;
  logic                                 emit_pass;
  logic       [      QUEUE_COUNT_W-1:0] queue_count;

  assign fields = fc_fields_t'({block[3][7:0], block[2], block[1], block[0]});
  assign fc_done = done_valid && done_tok.pb.is_fc;
  assign carries_pbs = fields.frame_type == nks_pkg::FRAME_DATA || fields.frame_type == nks_pkg::FRAME_BEACON;
  assign fields_bad  = carries_pbs && (((fields.pb_size == 2'd0 || fields.pb_size == 2'd3) && fields.pb_count != '0)
                                       || fields.rate == 2'd3
                                       || fields.pb_count > 6'(nks_pkg::MAX_PB_PER_FRAME));
  assign needs_room = carries_pbs && fields.pb_count != '0 && !fields_bad;

  assign room = 32'(free_records) >= 32'(fields.pb_count);
  assign admit = !fields_bad && (!needs_room || room);
  assign refuse_missed = needs_room && !room;

  // Refuse a frame whose FC record would not fit in the queue and count it as
  // missed, so that no PB reaches the host without its record. Only the host
  // moves the count before the record is written, and it can only lower it.
  assign record_room = 32'(queue_count) + (emit_pass ? PASS_WORDS : FAIL_WORDS) <= QUEUE_DEPTH;
  assign accept = admit && record_room;

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  frame_tok_t token;

  assign emit_fail = state == IDLE && fc_done && !block_pass;
  assign emit_pass = state == DECIDE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= IDLE;
      frame_id <= '0;
    end else begin
      unique case (state)
        IDLE: begin
          if (fc_done) begin
            frame_id <= done_tok.pb.frame_id;
            if (block_pass) begin
              state <= QUERY;
            end
          end
        end
        QUERY: begin
          if (map_query_rsp.valid) begin
            state <= DECIDE;
          end
        end
        DECIDE:  state <= IDLE;
        default: state <= IDLE;
      endcase
    end
  end

  // Slot and totals of the FC's map, held from the answer to the decision
  map_query_rsp_t map_info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_info <= '0;
    end else if (state == QUERY && map_query_rsp.valid) begin
      map_info <= map_query_rsp;
    end
  end

  always_comb begin
    map_query_req       = '0;
    map_query_req.valid = state == QUERY;
    map_query_req.map   = fields.tone_map;
  end

  // ---------------------------------------------------------------------------
  // FRAME INFORMATION
  // ---------------------------------------------------------------------------
  always_comb begin
    token            = '0;
    token.frame_id   = frame_id;
    token.frame_type = nks_pkg::frame_type_e'(fields.frame_type);
    token.robo       = nks_pkg::robo_mode_e'(fields.robo);
    unique case (fields.robo)
      nks_pkg::ROBO_OFF: begin
        token.pb_size = nks_pkg::pb_size_e'(fields.pb_size);
        token.rate    = nks_pkg::code_rate_e'(fields.rate);
      end
      nks_pkg::ROBO_MINI: begin
        token.pb_size = nks_pkg::PB_136;
        token.rate    = nks_pkg::RATE_1_2;
      end
      default: begin
        token.pb_size = nks_pkg::PB_520;
        token.rate    = nks_pkg::RATE_1_2;
      end
    endcase
    token.band          = nks_pkg::band_e'(fields.band);
    token.map_slot      = map_info.slot;
    token.gi            = fields.gi;
    token.pb_count      = fields.pb_count;
    token.sym_count     = fields.sym_count;
    token.used_carriers = map_info.used_carriers;
    token.iter_limit    = rx_iter_limit;
    token.resp_req      = fields.response;
    token.refused       = !accept;
    if (!carries_pbs) begin
      token.bits_per_sym = '0;
    end else if (fields.robo != nks_pkg::ROBO_OFF) begin
      token.bits_per_sym = nks_pkg::BITS_PER_SYM_W'({map_info.used_carriers, 1'b0});
    end else begin
      token.bits_per_sym = map_info.bits_per_sym;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid   <= 1'b0;
      frame_tok     <= '0;
      frame_fc      <= '0;
      reserve_valid <= 1'b0;
      reserve_count <= '0;
      missed        <= 1'b0;
      fc_failed     <= 1'b0;
    end else begin
      frame_valid   <= emit_fail || emit_pass;
      reserve_valid <= emit_pass && needs_room && accept;
      reserve_count <= fields.pb_count;
      missed        <= (emit_pass && (refuse_missed || !record_room)) || (emit_fail && !record_room);
      fc_failed     <= emit_fail;
      if (emit_fail) begin
        frame_tok          <= '0;
        frame_tok.frame_id <= done_tok.pb.frame_id;
        frame_tok.fc_fail  <= 1'b1;
        frame_fc           <= '0;
      end else if (emit_pass) begin
        frame_tok <= token;
        frame_fc  <= fields;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RE-ENCODE REQUEST
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reenc_valid <= 1'b0;
      reenc_req   <= '0;
    end else begin
      if (emit_pass) begin
        reenc_valid             <= 1'b1;
        reenc_req.frame_id      <= frame_id;
        reenc_req.used_carriers <= map_info.used_carriers;
        reenc_req.block         <= block;
      end else if (reenc_ready) begin
        reenc_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RX FC RECORD
  // ---------------------------------------------------------------------------
  logic  [              4:0][31:0] record;
  logic  [              2:0]       record_length;
  logic  [              2:0]       record_position;
  logic                            writing;
  logic                            record_start;
  logic                            queue_ready;
  logic                            queue_valid;
  beat_t                           queue_in;
  beat_t                           queue_out;

  logic                            unused_queue_full;
  logic                            unused_queue_empty;

  assign record_start = (emit_fail || emit_pass) && record_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing         <= 1'b0;
      record_length   <= '0;
      record_position <= '0;
      record          <= '0;
    end else begin
      if (record_start) begin
        writing <= 1'b1;
        record_position <= '0;
        record_length <= emit_pass ? 3'(PASS_WORDS) : 3'(FAIL_WORDS);
        record[0] <= {25'b0, refuse_missed && emit_pass, admit && emit_pass, emit_pass, RECORD_FC};
        record[1] <= block[0];
        record[2] <= block[1];
        record[3] <= block[2];
        record[4] <= {24'b0, block[3][7:0]};
      end else if (writing) begin
        record_position <= record_position + 1'b1;
        if (record_position + 1'b1 == record_length) begin
          writing <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    unique case (record_position)
      3'd0:    queue_in.data = record[0];
      3'd1:    queue_in.data = record[1];
      3'd2:    queue_in.data = record[2];
      3'd3:    queue_in.data = record[3];
      default: queue_in.data = record[4];
    endcase
  end

  assign queue_in.last = record_position + 1'b1 == record_length;

  nks_fifo #(
      .T    (beat_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (writing),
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
    m_axis_req.tlast  = queue_out.last;
  end

  // Fields of the shared tokens that this block has no use for
  logic unused_fields;

  assign unused_fields = ^{word_index[7:2], word_tok, done_tok, map_info.valid};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_one_fc_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) fc_done |-> state == IDLE && !writing);

  a_reenc_free :
  assert property (@(posedge clk) disable iff (!rst_n) emit_pass |-> !reenc_valid || reenc_ready);

  a_reenc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reenc_valid && !reenc_ready |=> reenc_valid && $stable(
      reenc_req
  ));

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) writing |-> queue_ready);

  a_rxfc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_req.tvalid && !m_axis_rsp.tready |=> m_axis_req.tvalid && $stable(
      m_axis_req
  ));

endmodule
