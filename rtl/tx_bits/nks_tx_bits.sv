// Transmit bit path: checksums, scrambler, turbo encoder, channel interleaver and copiers.
module nks_tx_bits #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type frame_tok_t = nks_pkg::frame_tok_t,
    parameter type axis_req_t = nks_pkg::axis_req_t,
    parameter type axis_rsp_t = nks_pkg::axis_rsp_t,
    parameter type bits_beat_t = nks_pkg::bits_beat_t,
    parameter type fc_reencode_req_t = nks_pkg::fc_reencode_req_t
) (
    input logic clk,
    input logic rst_n,

    input  logic       frame_valid,
    output logic       frame_ready,
    input  frame_tok_t frame_tok,

    input  axis_req_t s_axis_fc_req,
    output axis_rsp_t s_axis_fc_rsp,
    input  axis_req_t s_axis_pb_req,
    output axis_rsp_t s_axis_pb_rsp,

    output logic       bits_valid,
    input  logic       bits_ready,
    output bits_beat_t bits_beat,

    input  logic             reenc_req_valid,
    output logic             reenc_req_ready,
    input  fc_reencode_req_t reenc_req,

    output logic       reenc_valid,
    input  logic       reenc_ready,
    output bits_beat_t reenc_beat,

    output logic pb_len_error,
    output logic idle
);

  import nks_pkg::*;
  import nks_tx_bits_pkg::*;
  import nks_circulation_pkg::*;

  localparam int JOB_DEPTH = 4;

  // ---------------------------------------------------------------------------
  // RESET RELEASE
  // ---------------------------------------------------------------------------
  // Ready outputs stay low until the first edge after reset, so no port takes
  // a transfer while the logic behind it is in reset.
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // FRAME SEQUENCING
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [FRAME_ID_W-1:0] frame_id;
    logic                  has_payload;
  } order_t;

  logic    has_pbs;
  logic    frame_fire;
  logic    fc_job_in_ready;
  logic    pb_job_in_ready;
  logic    order_in_ready;
  fc_job_t fc_job_in;
  pb_job_t pb_job_in;
  order_t  order_in;

  assign has_pbs = frame_tok.pb_count != '0 &&
      frame_tok.frame_type != FRAME_SACK && frame_tok.frame_type != FRAME_SOUND;

  assign frame_ready = running && fc_job_in_ready && pb_job_in_ready && order_in_ready;
  assign frame_fire = frame_valid && frame_ready;

  always_comb begin
    fc_job_in.frame_id      = frame_tok.frame_id;
    fc_job_in.used_carriers = frame_tok.used_carriers;

    pb_job_in.frame_id      = frame_tok.frame_id;
    pb_job_in.pb_size       = effective_size(frame_tok.pb_size, frame_tok.robo);
    pb_job_in.rate          = effective_rate(frame_tok.rate, frame_tok.robo);
    pb_job_in.robo          = frame_tok.robo;
    pb_job_in.used_carriers = frame_tok.used_carriers;
    pb_job_in.pb_count      = frame_tok.pb_count;
    pb_job_in.discard       = frame_tok.discard;

    order_in.frame_id       = frame_tok.frame_id;
    order_in.has_payload    = has_pbs;
  end

  logic    fc_job_valid;
  logic    fc_job_ready;
  fc_job_t fc_job;
  logic    pb_job_valid;
  logic    pb_job_ready;
  pb_job_t pb_job;
  logic    order_valid;
  logic    order_ready;
  order_t  order;
  logic    fc_job_empty;
  logic [$clog2(JOB_DEPTH+1)-1:0] unused_fc_jobs_count;
  logic [$clog2(JOB_DEPTH+1)-1:0] unused_pb_jobs_count;
  logic [$clog2(JOB_DEPTH+1)-1:0] unused_order_count;
  logic    unused_fc_jobs_full;
  logic    unused_pb_jobs_full;
  logic    unused_order_full;
  logic    pb_job_empty;
  logic    order_empty;

  nks_fifo #(
      .T    (fc_job_t),
      .DEPTH(JOB_DEPTH)
  ) u_fc_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_fire && !frame_tok.discard),
      .in_ready (fc_job_in_ready),
      .in_data  (fc_job_in),
      .out_valid(fc_job_valid),
      .out_ready(fc_job_ready),
      .out_data (fc_job),
      .count    (unused_fc_jobs_count),
      .full     (unused_fc_jobs_full),
      .empty    (fc_job_empty)
  );

  nks_fifo #(
      .T    (pb_job_t),
      .DEPTH(JOB_DEPTH)
  ) u_pb_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_fire && has_pbs),
      .in_ready (pb_job_in_ready),
      .in_data  (pb_job_in),
      .out_valid(pb_job_valid),
      .out_ready(pb_job_ready),
      .out_data (pb_job),
      .count    (unused_pb_jobs_count),
      .full     (unused_pb_jobs_full),
      .empty    (pb_job_empty)
  );

  nks_fifo #(
      .T    (order_t),
      .DEPTH(JOB_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_fire && !frame_tok.discard),
      .in_ready (order_in_ready),
      .in_data  (order_in),
      .out_valid(order_valid),
      .out_ready(order_ready),
      .out_data (order),
      .count    (unused_order_count),
      .full     (unused_order_full),
      .empty    (order_empty)
  );

  // ---------------------------------------------------------------------------
  // FC PATHS
  // ---------------------------------------------------------------------------
  logic                             fc_block_valid;
  logic                             fc_block_ready;
  logic       [  FC_BLOCK_BITS-1:0] fc_block;
  logic       [USED_CARRIERS_W-1:0] fc_used_carriers;
  logic       [     FRAME_ID_W-1:0] fc_frame_id;
  logic                             fc_valid;
  logic                             fc_ready;
  bits_beat_t                       fc_beat;
  logic                             fc_idle;
  logic                             reenc_idle;
  logic                             reenc_in_ready;

  nks_tx_bits_fc_in #(
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_fc_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (running),
      .job_valid    (fc_job_valid),
      .job_ready    (fc_job_ready),
      .job          (fc_job),
      .s_axis_fc_req(s_axis_fc_req),
      .s_axis_fc_rsp(s_axis_fc_rsp),
      .block_valid  (fc_block_valid),
      .block_ready  (fc_block_ready),
      .block        (fc_block),
      .used_carriers(fc_used_carriers),
      .frame_id     (fc_frame_id)
  );

  nks_tx_bits_fc #(
      .bits_beat_t(bits_beat_t)
  ) u_fc_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (fc_block_valid),
      .in_ready        (fc_block_ready),
      .in_block        (fc_block),
      .in_used_carriers(fc_used_carriers),
      .in_frame_id     (fc_frame_id),
      .out_valid       (fc_valid),
      .out_ready       (fc_ready),
      .out_beat        (fc_beat),
      .idle            (fc_idle)
  );

  // The re-encoder has its own FC encoder, so a receive-side request never
  // waits on a transmit frame.
  nks_tx_bits_fc #(
      .bits_beat_t(bits_beat_t)
  ) u_fc_reencode (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (reenc_req_valid && running),
      .in_ready        (reenc_in_ready),
      .in_block        (reenc_req.block),
      .in_used_carriers(reenc_req.used_carriers),
      .in_frame_id     (reenc_req.frame_id),
      .out_valid       (reenc_valid),
      .out_ready       (reenc_ready),
      .out_beat        (reenc_beat),
      .idle            (reenc_idle)
  );

  assign reenc_req_ready = reenc_in_ready && running;

  // ---------------------------------------------------------------------------
  // LOADER AND PB BUFFERS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_LOADED,
    SLOT_PREPASSED
  } slot_state_e;

  slot_state_e [  NUM_SLOTS-1:0] slot_state;
  pb_meta_t    [  NUM_SLOTS-1:0] slot_meta;
  rsc_state_t  [  NUM_SLOTS-1:0] slot_start_natural;
  rsc_state_t  [  NUM_SLOTS-1:0] slot_start_interleaved;
  logic        [  NUM_SLOTS-1:0] slot_free;

  logic                          write_en;
  logic        [     SLOT_W-1:0] write_slot;
  logic        [WORD_ADDR_W-1:0] write_addr;
  logic        [     WORD_W-1:0] write_data;
  logic                          loaded;
  logic        [     SLOT_W-1:0] loaded_slot;
  pb_meta_t                      loaded_meta;
  logic                          load_idle;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_free
    assign slot_free[s] = slot_state[s] == SLOT_FREE;
  end

  nks_tx_bits_load #(
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (running),
      .job_valid    (pb_job_valid),
      .job_ready    (pb_job_ready),
      .job          (pb_job),
      .s_axis_pb_req(s_axis_pb_req),
      .s_axis_pb_rsp(s_axis_pb_rsp),
      .slot_free    (slot_free),
      .write_en     (write_en),
      .write_slot   (write_slot),
      .write_addr   (write_addr),
      .write_data   (write_data),
      .loaded       (loaded),
      .loaded_slot  (loaded_slot),
      .loaded_meta  (loaded_meta),
      .pb_len_error (pb_len_error),
      .idle         (load_idle)
  );

  logic [     SLOT_W-1:0] prepass_ptr;
  logic                   prepass_natural_en;
  logic [WORD_ADDR_W-1:0] prepass_natural_addr;
  logic [     WORD_W-1:0] prepass_natural_word;
  logic                   prepass_interleaved_en;
  logic [WORD_ADDR_W-1:0] prepass_interleaved_addr;
  logic [     WORD_W-1:0] prepass_interleaved_word;
  logic [     SLOT_W-1:0] encode_ptr;
  logic                   encode_natural_en;
  logic [WORD_ADDR_W-1:0] encode_natural_addr;
  logic [     WORD_W-1:0] encode_natural_word;
  logic                   encode_interleaved_en;
  logic [WORD_ADDR_W-1:0] encode_interleaved_addr;
  logic [     WORD_W-1:0] encode_interleaved_word;

  nks_tx_bits_buffers u_buffers (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .write_en                (write_en),
      .write_slot              (write_slot),
      .write_addr              (write_addr),
      .write_data              (write_data),
      .prepass_slot            (prepass_ptr),
      .prepass_natural_en      (prepass_natural_en),
      .prepass_natural_addr    (prepass_natural_addr),
      .prepass_natural_word    (prepass_natural_word),
      .prepass_interleaved_en  (prepass_interleaved_en),
      .prepass_interleaved_addr(prepass_interleaved_addr),
      .prepass_interleaved_word(prepass_interleaved_word),
      .encode_slot             (encode_ptr),
      .encode_natural_en       (encode_natural_en),
      .encode_natural_addr     (encode_natural_addr),
      .encode_natural_word     (encode_natural_word),
      .encode_interleaved_en   (encode_interleaved_en),
      .encode_interleaved_addr (encode_interleaved_addr),
      .encode_interleaved_word (encode_interleaved_word)
  );

  // ---------------------------------------------------------------------------
  // PRE-PASS AND ENCODING PASS
  // ---------------------------------------------------------------------------
  pb_meta_t           prepass_meta;
  logic               unused_prepass_meta;
  pb_meta_t           encode_meta;
  slot_state_e        prepass_slot_state;
  slot_state_e        encode_slot_state;
  rsc_state_t         encode_start_natural;
  rsc_state_t         encode_start_interleaved;
  logic               prepass_busy;
  logic         [4:0] unused_prepass_sym;  // the pre-pass only needs its end states
  logic               encode_busy;
  rsc_state_t   [1:0] unused_encode_end;  // checked inside the encoder
  logic               prepass_active;
  logic               prepass_start;
  logic               prepass_done;
  code_params_t       prepass_params;
  rsc_state_t         prepass_end_natural;
  rsc_state_t         prepass_end_interleaved;

  logic               encode_active;
  logic               encode_start;
  logic               encode_done;
  code_params_t       encode_params;
  logic               encode_half;
  logic         [1:0] encode_settle;  // last coded-store writes still in flight
  logic               sym_valid;
  logic               sym_a;
  logic               sym_b;
  logic               sym_y1;
  logic               sym_y2;

  logic         [1:0] half_full;
  pb_meta_t     [1:0] half_meta;
  logic               half_release;
  logic               released_half;

  // Slot selection, written as AND-OR muxes so no read passes the third slot
  always_comb begin
    prepass_meta             = '0;
    prepass_slot_state       = SLOT_FREE;
    encode_meta              = '0;
    encode_slot_state        = SLOT_FREE;
    encode_start_natural     = '0;
    encode_start_interleaved = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (prepass_ptr == SLOT_W'(s)) begin
        prepass_meta       = slot_meta[s];
        prepass_slot_state = slot_state[s];
      end
      if (encode_ptr == SLOT_W'(s)) begin
        encode_meta              = slot_meta[s];
        encode_slot_state        = slot_state[s];
        encode_start_natural     = slot_start_natural[s];
        encode_start_interleaved = slot_start_interleaved[s];
      end
    end
  end

  assign prepass_params = code_params(prepass_meta.pb_size, prepass_meta.rate);
  assign unused_prepass_meta = ^prepass_meta;  // the pre-pass needs only the code
  assign encode_params = code_params(encode_meta.pb_size, encode_meta.rate);
  assign prepass_start = !prepass_active && prepass_slot_state == SLOT_LOADED;
  assign encode_start   = !encode_active && encode_slot_state == SLOT_PREPASSED &&
      !half_full[encode_half] && encode_settle == '0;

  nks_tx_bits_turbo #(
      .ENCODE(1'b0)
  ) u_prepass (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (prepass_start),
      .busy             (prepass_busy),
      .params           (prepass_params),
      .start_natural    ('0),
      .start_interleaved('0),
      .natural_en       (prepass_natural_en),
      .natural_addr     (prepass_natural_addr),
      .natural_word     (prepass_natural_word),
      .interleaved_en   (prepass_interleaved_en),
      .interleaved_addr (prepass_interleaved_addr),
      .interleaved_word (prepass_interleaved_word),
      .sym_valid        (unused_prepass_sym[0]),
      .sym_a            (unused_prepass_sym[1]),
      .sym_b            (unused_prepass_sym[2]),
      .sym_y1           (unused_prepass_sym[3]),
      .sym_y2           (unused_prepass_sym[4]),
      .done             (prepass_done),
      .end_natural      (prepass_end_natural),
      .end_interleaved  (prepass_end_interleaved)
  );

  nks_tx_bits_turbo #(
      .ENCODE(1'b1)
  ) u_encode (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (encode_start),
      .busy             (encode_busy),
      .params           (encode_params),
      .start_natural    (encode_start_natural),
      .start_interleaved(encode_start_interleaved),
      .natural_en       (encode_natural_en),
      .natural_addr     (encode_natural_addr),
      .natural_word     (encode_natural_word),
      .interleaved_en   (encode_interleaved_en),
      .interleaved_addr (encode_interleaved_addr),
      .interleaved_word (encode_interleaved_word),
      .sym_valid        (sym_valid),
      .sym_a            (sym_a),
      .sym_b            (sym_b),
      .sym_y1           (sym_y1),
      .sym_y2           (sym_y2),
      .done             (encode_done),
      .end_natural      (unused_encode_end[0]),
      .end_interleaved  (unused_encode_end[1])
  );

  // Slot and half bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state             <= {NUM_SLOTS{SLOT_FREE}};
      slot_meta              <= '0;
      slot_start_natural     <= '0;
      slot_start_interleaved <= '0;
      prepass_ptr            <= '0;
      prepass_active         <= 1'b0;
      encode_ptr             <= '0;
      encode_active          <= 1'b0;
      encode_half            <= 1'b0;
      encode_settle          <= '0;
      half_full              <= '0;
      half_meta              <= '0;
    end else begin
      if (loaded) begin
        slot_state[loaded_slot] <= SLOT_LOADED;
        slot_meta[loaded_slot]  <= loaded_meta;
      end

      if (prepass_start) begin
        prepass_active <= 1'b1;
      end
      if (prepass_done) begin
        prepass_active <= 1'b0;
        slot_state[prepass_ptr] <= SLOT_PREPASSED;
        slot_start_natural[prepass_ptr] <= circulation_state(
            prepass_params.residue, prepass_end_natural
        );
        slot_start_interleaved[prepass_ptr] <= circulation_state(
            prepass_params.residue, prepass_end_interleaved
        );
        prepass_ptr <= (prepass_ptr == SLOT_W'(NUM_SLOTS - 1)) ? '0 : prepass_ptr + 1'b1;
      end

      encode_settle <= {encode_settle[0], encode_done};
      if (encode_start) begin
        encode_active          <= 1'b1;
        half_meta[encode_half] <= encode_meta;
      end
      if (encode_done) begin
        encode_active          <= 1'b0;
        slot_state[encode_ptr] <= SLOT_FREE;
        encode_ptr             <= (encode_ptr == SLOT_W'(NUM_SLOTS - 1)) ? '0 : encode_ptr + 1'b1;
      end
      // The half becomes readable once the puncturer's last write has landed.
      if (encode_settle[1]) begin
        half_full[encode_half] <= 1'b1;
        encode_half            <= !encode_half;
      end
      if (half_release) begin
        half_full[released_half] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PUNCTURING AND OUTPUT
  // ---------------------------------------------------------------------------
  logic                         info_en;
  logic       [            1:0] info_bank;
  logic       [BANK_ADDR_W-1:0] info_addr;
  logic       [            1:0] info_data;
  logic                         parity_en;
  logic       [            1:0] parity_bank;
  logic       [BANK_ADDR_W-1:0] parity_addr;
  logic       [            1:0] parity_data;
  logic                         payload_valid;
  logic                         payload_ready;
  bits_beat_t                   payload_beat;
  logic                         out_idle;

  nks_tx_bits_punct u_punct (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (encode_start),
      .params     (encode_params),
      .rate       (encode_meta.rate),
      .half       (encode_half),
      .sym_valid  (sym_valid),
      .sym_a      (sym_a),
      .sym_b      (sym_b),
      .sym_y1     (sym_y1),
      .sym_y2     (sym_y2),
      .info_en    (info_en),
      .info_bank  (info_bank),
      .info_addr  (info_addr),
      .info_data  (info_data),
      .parity_en  (parity_en),
      .parity_bank(parity_bank),
      .parity_addr(parity_addr),
      .parity_data(parity_data)
  );

  nks_tx_bits_out #(
      .bits_beat_t(bits_beat_t)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .info_en      (info_en),
      .info_bank    (info_bank),
      .info_addr    (info_addr),
      .info_data    (info_data),
      .parity_en    (parity_en),
      .parity_bank  (parity_bank),
      .parity_addr  (parity_addr),
      .parity_data  (parity_data),
      .half_full    (half_full),
      .half_meta    (half_meta),
      .half_release (half_release),
      .released_half(released_half),
      .out_valid    (payload_valid),
      .out_ready    (payload_ready),
      .out_beat     (payload_beat),
      .idle         (out_idle)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT ORDER
  // ---------------------------------------------------------------------------
  // Each frame sends its FC item, then its payload item when it has PBs.
  logic in_payload;
  logic bits_fire;

  assign bits_valid    = order_valid && (in_payload ? payload_valid : fc_valid);
  assign bits_beat     = in_payload ? payload_beat : fc_beat;
  assign fc_ready      = order_valid && !in_payload && bits_ready;
  assign payload_ready = order_valid && in_payload && bits_ready;
  assign bits_fire     = bits_valid && bits_ready;
  assign order_ready   = bits_fire && bits_beat.last && (in_payload || !order.has_payload);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_payload <= 1'b0;
    end else if (bits_fire && bits_beat.last) begin
      in_payload <= !in_payload && order.has_payload;
    end
  end

  assign idle = fc_job_empty && pb_job_empty && order_empty && load_idle && fc_idle &&
      reenc_idle && out_idle && !prepass_active && !encode_active && encode_settle == '0 &&
      slot_free == '1 && half_full == '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_frame_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid && !frame_ready |=> frame_valid);

  a_frame_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid && !frame_ready |=> $stable(
      frame_tok
  ));

  a_reenc_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reenc_req_valid && !reenc_req_ready |=> reenc_req_valid);

  a_bits_held :
  assert property (@(posedge clk) disable iff (!rst_n) bits_valid && !bits_ready |=> bits_valid && $stable(
      bits_beat
  ));

  a_bits_frame_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      bits_valid |-> bits_beat.tok.frame_id == order.frame_id && bits_beat.tok.is_fc == !in_payload);

  a_no_ready_in_reset_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      !running |-> !frame_ready && !s_axis_fc_rsp.tready && !s_axis_pb_rsp.tready && !reenc_req_ready);

  a_loaded_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) loaded |-> slot_state[loaded_slot] == SLOT_FREE);

  a_prepass_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) prepass_start |-> !prepass_busy);

  a_encode_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) encode_start |-> !encode_busy);

  a_encode_half_free :
  assert property (@(posedge clk) disable iff (!rst_n) encode_settle[1] |-> !half_full[encode_half]);

  // CFG carries no field this unit uses yet.
  logic unused_cfg;
  assign unused_cfg = ^CFG;

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  c_all_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_n) slot_free == '0);

  c_both_halves_full :
  cover property (@(posedge clk) disable iff (!rst_n) half_full == 2'b11);

  c_fc_and_reencode_together :
  cover property (@(posedge clk) disable iff (!rst_n) fc_valid && reenc_valid);

endmodule
