// PB loader: checksum, scrambler and writes into the PB buffers, or discard.
module nks_tx_bits_load #(
    parameter type axis_req_t = nks_pkg::axis_req_t,
    parameter type axis_rsp_t = nks_pkg::axis_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic enable, // low while the unit leaves reset

    input  logic                     job_valid,
    output logic                     job_ready,
    input  nks_tx_bits_pkg::pb_job_t job,

    input  axis_req_t s_axis_pb_req,
    output axis_rsp_t s_axis_pb_rsp,

    // PB buffer writes, both copies of one slot
    input  logic [  nks_tx_bits_pkg::NUM_SLOTS-1:0] slot_free,
    output logic                                    write_en,
    output logic [     nks_tx_bits_pkg::SLOT_W-1:0] write_slot,
    output logic [nks_tx_bits_pkg::WORD_ADDR_W-1:0] write_addr,
    output logic [     nks_tx_bits_pkg::WORD_W-1:0] write_data,

    // One pulse per PB written, after its last write
    output logic                                                    loaded,
    output logic                      [nks_tx_bits_pkg::SLOT_W-1:0] loaded_slot,
    output nks_tx_bits_pkg::pb_meta_t                               loaded_meta,

    output logic pb_len_error,
    output logic idle
);

  import nks_pkg::*;
  import nks_tx_bits_pkg::*;

  // ---------------------------------------------------------------------------
  // SEQUENCING
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_WAIT_SLOT,
    LOAD_BODY,
    LOAD_CRC,
    LOAD_DRAIN,
    LOAD_DISCARD
  } load_state_e;

  load_state_e                    load_state;
  pb_job_t                        current;
  code_params_t                   params;
  logic         [ PB_COUNT_W-1:0] pb_idx;  // reaches 63 in a discarded frame
  logic         [     SLOT_W-1:0] slot;
  logic         [WORD_ADDR_W-1:0] word_index;
  logic                           padding;  // body ended early, zero octets follow
  logic                           tlast_seen;
  logic                           current_slot_free;
  logic         [           31:0] crc;
  logic         [           10:1] scrambler;
  logic                           word_fire;
  logic                           body_write;
  logic                           last_body_word;
  logic                           last_pb;
  logic         [     WORD_W-1:0] body_word;
  scramble_t                      scrambled;
  logic                           unused_inputs;

  assign params            = code_params(current.pb_size, current.rate);
  assign last_body_word    = word_index == params.words - WORD_ADDR_W'(2);
  assign last_pb           = pb_idx == PB_COUNT_W'(current.pb_count - 1'b1);

  assign job_ready         = enable && load_state == LOAD_IDLE;
  assign current_slot_free = |(slot_free & (NUM_SLOTS'(1) << slot));

  // The word count is all the loader needs of the code parameters, and tuser
  // carries nothing on this stream.
  assign unused_inputs     = ^{params, current.discard, s_axis_pb_req.tuser};

  always_comb begin
    s_axis_pb_rsp = '0;
    s_axis_pb_rsp.tready = enable && (
        (load_state == LOAD_BODY && !padding) ||
        load_state == LOAD_DRAIN ||
        load_state == LOAD_DISCARD);
  end

  assign word_fire = s_axis_pb_req.tvalid && s_axis_pb_rsp.tready;
  assign body_write = load_state == LOAD_BODY && (padding || word_fire);
  assign body_word = padding ? '0 : s_axis_pb_req.tdata;

  assign scrambled = scramble_word(
      scrambler, (load_state == LOAD_CRC) ? crc32_append(crc) : body_word
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state   <= LOAD_IDLE;
      current      <= '0;
      pb_idx       <= '0;
      slot         <= '0;
      word_index   <= '0;
      padding      <= 1'b0;
      crc          <= '1;
      scrambler    <= '1;
      pb_len_error <= 1'b0;
    end else begin
      pb_len_error <= 1'b0;
      unique case (load_state)
        LOAD_IDLE: begin
          if (job_valid && job_ready) begin
            current    <= job;
            pb_idx     <= '0;
            word_index <= '0;
            load_state <= job.discard ? LOAD_DISCARD : LOAD_WAIT_SLOT;
          end
        end

        LOAD_WAIT_SLOT: begin
          if (current_slot_free) begin
            load_state <= LOAD_BODY;
            word_index <= '0;
            padding    <= 1'b0;
            crc        <= '1;
            scrambler  <= '1;
          end
        end

        LOAD_BODY: begin
          if (body_write) begin
            crc        <= crc32_word(crc, body_word);
            scrambler  <= scrambled.state;
            word_index <= word_index + 1'b1;
            if (word_fire && s_axis_pb_req.tlast && !last_body_word) begin
              padding      <= 1'b1;
              pb_len_error <= 1'b1;
            end
            if (last_body_word) begin
              load_state <= LOAD_CRC;
            end
          end
        end

        LOAD_CRC: begin
          slot <= (slot == SLOT_W'(NUM_SLOTS - 1)) ? '0 : slot + 1'b1;
          if (!tlast_seen) begin
            load_state   <= LOAD_DRAIN;
            pb_len_error <= 1'b1;
          end else if (last_pb) begin
            load_state <= LOAD_IDLE;
          end else begin
            pb_idx     <= pb_idx + 1'b1;
            load_state <= LOAD_WAIT_SLOT;
          end
        end

        LOAD_DRAIN: begin
          if (word_fire && s_axis_pb_req.tlast) begin
            if (last_pb) begin
              load_state <= LOAD_IDLE;
            end else begin
              pb_idx     <= pb_idx + 1'b1;
              load_state <= LOAD_WAIT_SLOT;
            end
          end
        end

        default: begin
          if (word_fire) begin
            word_index <= word_index + 1'b1;
          end
          if (word_fire && s_axis_pb_req.tlast) begin
            word_index   <= '0;
            pb_idx       <= pb_idx + 1'b1;
            pb_len_error <= !last_body_word;
            if (last_pb) begin
              load_state <= LOAD_IDLE;
            end
          end
        end
      endcase
    end
  end

  // Body tlast, remembered until the checksum word is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlast_seen <= 1'b0;
    end else if (load_state == LOAD_WAIT_SLOT) begin
      tlast_seen <= 1'b0;
    end else if (word_fire && s_axis_pb_req.tlast) begin
      tlast_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // BUFFER WRITE
  // ---------------------------------------------------------------------------
  // Registered, so the scrambler tree and the buffer's input pins sit in
  // different cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_en <= 1'b0;
      loaded   <= 1'b0;
    end else begin
      write_en <= body_write || load_state == LOAD_CRC;
      loaded   <= load_state == LOAD_CRC;
    end
  end

  always_ff @(posedge clk) begin
    if (body_write || load_state == LOAD_CRC) begin
      write_slot <= slot;
      write_addr <= word_index;
      write_data <= scrambled.data;
    end
    if (load_state == LOAD_CRC) begin
      loaded_slot               <= slot;
      loaded_meta.frame_id      <= current.frame_id;
      loaded_meta.pb_idx        <= pb_idx[PB_IDX_W-1:0];
      loaded_meta.pb_size       <= current.pb_size;
      loaded_meta.rate          <= current.rate;
      loaded_meta.robo          <= current.robo;
      loaded_meta.used_carriers <= current.used_carriers;
      loaded_meta.last          <= last_pb;
    end
  end

  assign idle = load_state == LOAD_IDLE;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_pb_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_pb_req.tvalid && !s_axis_pb_rsp.tready |=> s_axis_pb_req.tvalid);

  a_pb_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_pb_req.tvalid && !s_axis_pb_rsp.tready |=> $stable(
      {s_axis_pb_req.tdata, s_axis_pb_req.tlast}
  ));

  a_job_has_pbs :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job.pb_count != '0);

  // A rejected descriptor can ask for more PBs than a frame holds, and only
  // the discard path counts past MAX_PB_PER_FRAME.
  a_kept_job_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job.discard |-> job.pb_count <= PB_COUNT_W'(MAX_PB_PER_FRAME));

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) write_en |-> write_addr < params.words);

  a_slot_free_when_written :
  assert property (@(posedge clk) disable iff (!rst_n) load_state == LOAD_BODY |-> current_slot_free);

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  c_short_body :
  cover property (@(posedge clk) disable iff (!rst_n) load_state == LOAD_BODY && padding);

  c_long_body :
  cover property (@(posedge clk) disable iff (!rst_n) load_state == LOAD_DRAIN && word_fire);

  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n)
      load_state == LOAD_DISCARD && word_fire && s_axis_pb_req.tlast);

  c_wait_for_slot :
  cover property (@(posedge clk) disable iff (!rst_n) load_state == LOAD_WAIT_SLOT && !current_slot_free);

endmodule
