// Mapper: walks the bins of each symbol and loads the used carriers from the coded bit stream.
module nks_mapper #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type frame_tok_t = nks_pkg::frame_tok_t,
    parameter type bits_beat_t = nks_pkg::bits_beat_t,
    parameter type sym_tok_t = nks_pkg::sym_tok_t,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    parameter type tm_read_req_t = nks_pkg::tm_read_req_t,
    parameter type tm_read_rsp_t = nks_pkg::tm_read_rsp_t,
    parameter type nm_read_req_t = nks_pkg::nm_read_req_t,
    parameter type nm_read_rsp_t = nks_pkg::nm_read_rsp_t,
    localparam int unsigned POINT_W = CFG.fft_width
) (
    input logic clk,
    input logic rst_n,

    // Frame start
    input  logic       frame_valid,
    output logic       frame_ready,
    input  frame_tok_t frame_tok,

    // Coded bits
    input  logic       bits_valid,
    output logic       bits_ready,
    input  bits_beat_t bits_beat,

    // Tone map and notch mask
    output tm_read_req_t tm_req,
    input  tm_read_rsp_t tm_rsp,
    output nm_read_req_t nm_req,
    input  nm_read_rsp_t nm_rsp,

    // Symbol deadlines and bank credits from the shaper
    input logic sym_deadline,
    input logic [nks_pkg::FRAME_ID_W-1:0] deadline_frame_id,
    input logic bank_ready,
    output logic bank_take,

    // Points to the IFFT
    output logic                      out_valid,
    input  logic                      out_ready,
    output logic signed [POINT_W-1:0] out_re,
    output logic signed [POINT_W-1:0] out_im,
    output logic                      out_last,
    output fft_tok_t                  out_tok,
    output logic                      fft_drain,

    // Frame status
    output logic                           status_valid,
    output logic [nks_pkg::FRAME_ID_W-1:0] status_frame_id,
    output logic                           status_underrun,
    output logic                           status_reserved
);

  import nks_pkg::*;

  // ---------------------------------------------------------------------------
  // CONSTANTS
  // ---------------------------------------------------------------------------
  localparam int BIN_W = FFT_LOG2;
  localparam int GROUP_W = CARRIER_W - 3;
  localparam int POS_W = SYM_COUNT_W + 1;  // FC symbol, then payload symbols
  localparam int ACC_W = 16;
  localparam int ACC_COUNT_W = 5;
  localparam logic [ACC_COUNT_W-1:0] ACC_ROOM = ACC_COUNT_W'(ACC_W - BEAT_BITS);
  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(FFT_SIZE - 1);
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_BINS / 8 - 1);

  localparam logic [1:0] KIND_ZERO = 2'd0;
  localparam logic [1:0] KIND_DATA = 2'd1;
  localparam logic [1:0] KIND_PN = 2'd2;
  localparam logic [2:0] MOD_QPSK = 3'd1;
  localparam int MAPPER_EXPONENT = -13;  // 8,192 is 1.0

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_FETCH,  // read group 0 of the symbol
    ST_LOAD,   // group 0 arrives
    ST_WALK,
    ST_FINISH  // all symbols issued, items draining
  } state_e;

  typedef enum logic [1:0] {
    IN_FC,
    IN_PAYLOAD,
    IN_NONE
  } input_phase_e;

  typedef struct packed {
    logic signed [POINT_W-1:0] re;
    logic signed [POINT_W-1:0] im;
    logic                      last;
    fft_tok_t                  tok;
  } point_t;

  // ---------------------------------------------------------------------------
  // FRAME STATE
  // ---------------------------------------------------------------------------
  state_e                         state;
  input_phase_e                   input_phase;
  logic         [ FRAME_ID_W-1:0] frame_id;
  frame_type_e                    frame_type;
  robo_mode_e                     frame_robo;
  band_e                          frame_band;
  logic         [ MAP_SLOT_W-1:0] frame_map_slot;
  logic         [       GI_W-1:0] frame_gi;
  logic         [       GI_W-1:0] frame_fc_gi;
  logic         [SYM_COUNT_W-1:0] frame_sym_count;
  logic                           has_payload;
  logic         [      POS_W-1:0] sym_pos;
  logic         [      BIN_W-1:0] bin;
  logic         [      POS_W-1:0] deadline_count;
  logic                           underrun;
  logic                           reserved_seen;
  logic                           alive;  // low in reset and in the first cycle after it
  logic         [            9:0] pn;  // bit 0 is r[1]

  logic                           frame_fire;
  logic                           carrier_reserved;
  logic                           walk_fire;
  logic                           symbol_end;
  logic                           frame_end;
  logic                           walking;
  logic                           late;
  logic                           advance;
  logic                           input_drained;

  assign frame_ready = alive && (state == ST_IDLE);
  assign frame_fire  = frame_valid && frame_ready;
  assign walking     = state inside {ST_FETCH, ST_LOAD, ST_WALK};
  assign late        = walking && (deadline_count > sym_pos);
  assign symbol_end  = walk_fire && (bin == LAST_BIN);
  assign frame_end   = symbol_end && (sym_pos == POS_W'(frame_sym_count));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      sym_pos       <= '0;
      bin           <= '0;
      underrun      <= 1'b0;
      reserved_seen <= 1'b0;
      has_payload   <= 1'b0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (frame_fire && !frame_tok.discard) begin
            state         <= ST_FETCH;
            has_payload   <= frame_tok.pb_count != '0;
            sym_pos       <= '0;
            underrun      <= 1'b0;
            reserved_seen <= 1'b0;
          end
        end
        ST_FETCH: begin
          state <= ST_LOAD;
        end
        ST_LOAD: begin
          state <= ST_WALK;
          bin   <= '0;
        end
        ST_WALK: begin
          if (walk_fire) begin
            bin <= bin + 1'b1;
          end
          if (frame_end) begin
            state <= ST_FINISH;
          end else if (symbol_end) begin
            state   <= ST_FETCH;
            sym_pos <= sym_pos + 1'b1;
          end
        end
        default: begin
          if (input_drained) begin
            state <= ST_IDLE;
          end
        end
      endcase

      if (late) begin
        underrun <= 1'b1;
      end
      if (walk_fire && carrier_reserved) begin
        reserved_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_id        <= '0;
      frame_type      <= FRAME_DATA;
      frame_robo      <= ROBO_OFF;
      frame_band      <= BAND_30M;
      frame_map_slot  <= '0;
      frame_gi        <= '0;
      frame_fc_gi     <= '0;
      frame_sym_count <= '0;
    end else if (frame_fire) begin
      frame_id        <= frame_tok.frame_id;
      frame_type      <= frame_tok.frame_type;
      frame_robo      <= frame_tok.robo;
      frame_band      <= frame_tok.band;
      frame_map_slot  <= frame_tok.map_slot;
      frame_gi        <= frame_tok.gi;
      frame_fc_gi     <= frame_tok.fc_gi;
      frame_sym_count <= frame_tok.sym_count;
    end
  end

  // Strobes for another frame's PPDU, which can still be on air, are not counted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_count <= '0;
    end else if (frame_fire) begin
      deadline_count <= '0;
    end else if (sym_deadline && deadline_frame_id == frame_id && state != ST_IDLE) begin
      deadline_count <= deadline_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // TONE MAP AND MASK GROUPS
  // ---------------------------------------------------------------------------
  logic [8*TM_CODE_W-1:0] current_codes;
  logic [            7:0] current_mask;
  logic [8*TM_CODE_W-1:0] next_codes;
  logic [            7:0] next_mask;
  logic                   group_request;
  logic [    GROUP_W-1:0] request_group;

  // The next group is read at the first bin of a group, so it is in well before its first bin.
  always_comb begin
    group_request = 1'b0;
    request_group = '0;
    if (state == ST_FETCH) begin
      group_request = 1'b1;
    end else if (walk_fire && bin[2:0] == 3'd0 && !bin[BIN_W-1] && bin[BIN_W-2:3] != LAST_GROUP) begin
      group_request = 1'b1;
      request_group = bin[BIN_W-2:3] + 1'b1;
    end
  end

  always_comb begin
    tm_req       = '0;
    tm_req.valid = group_request;
    tm_req.slot  = frame_map_slot;
    tm_req.group = type (tm_req.group)'(request_group);
    nm_req       = '0;
    nm_req.valid = group_request;
    nm_req.group = type (nm_req.group)'(request_group);
  end

  always_ff @(posedge clk) begin
    if (state == ST_LOAD) begin
      current_codes <= tm_rsp.codes;
      current_mask  <= nm_rsp.mask;
    end else if (walk_fire && bin[2:0] == 3'd7) begin
      current_codes <= next_codes;
      current_mask  <= next_mask;
    end
    if (state != ST_LOAD && tm_rsp.valid) begin
      next_codes <= tm_rsp.codes;
    end
    if (state != ST_LOAD && nm_rsp.valid) begin
      next_mask <= nm_rsp.mask;
    end
  end

  // ---------------------------------------------------------------------------
  // BIT ACCUMULATOR
  // ---------------------------------------------------------------------------
  logic [      ACC_W-1:0] acc;  // oldest bit in bit 0, zero above the count
  logic [ACC_COUNT_W-1:0] acc_count;
  logic                   fc_done;
  logic                   payload_done;
  logic                   accept_bits;
  logic                   drain_bits;
  logic                   bits_fire;
  logic [ACC_COUNT_W-1:0] take;
  logic [  BEAT_BITS-1:0] beat_data;
  logic [ACC_COUNT_W-1:0] beat_count;
  logic [      ACC_W-1:0] kept;
  logic [ACC_COUNT_W-1:0] kept_count;

  assign fc_done       = input_phase != IN_FC;
  assign input_drained = input_phase == IN_NONE;
  assign payload_done  = input_phase == IN_NONE;

  always_comb begin
    accept_bits = 1'b0;
    drain_bits  = 1'b0;
    if (state != ST_IDLE && !underrun) begin
      accept_bits = acc_count <= ACC_ROOM && walking &&
          ((input_phase == IN_FC && sym_pos == '0) ||
           (input_phase == IN_PAYLOAD && sym_pos != '0));
    end
    if (state != ST_IDLE) begin
      drain_bits = (input_phase == IN_FC && (sym_pos != '0 || underrun || state == ST_FINISH)) ||
          (input_phase == IN_PAYLOAD && (underrun || state == ST_FINISH));
    end
  end

  assign kept       = walk_fire ? acc >> take : acc;
  assign kept_count = walk_fire ? acc_count - take : acc_count;
  assign bits_ready = accept_bits || drain_bits;
  assign bits_fire  = bits_valid && bits_ready;

  always_comb begin
    beat_data = '0;
    for (int i = 0; i < BEAT_BITS; i++) begin
      if (3'(i) < bits_beat.count) begin
        beat_data[i] = bits_beat.data[i];
      end
    end
    beat_count = ACC_COUNT_W'(bits_beat.count);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc         <= '0;
      acc_count   <= '0;
      input_phase <= IN_NONE;
    end else begin
      if (frame_fire) begin
        acc         <= '0;
        acc_count   <= '0;
        input_phase <= frame_tok.discard ? IN_NONE : IN_FC;
      end else if (late || (symbol_end && sym_pos == '0)) begin
        // Leftover FC bits and the bits of a late carrier are dropped.
        acc       <= '0;
        acc_count <= '0;
      end else begin
        if (bits_fire && accept_bits) begin
          acc       <= kept | (ACC_W'(beat_data) << kept_count);
          acc_count <= kept_count + beat_count;
        end else begin
          acc       <= kept;
          acc_count <= kept_count;
        end
      end

      if (bits_fire && bits_beat.last) begin
        if (input_phase == IN_FC && has_payload) begin
          input_phase <= IN_PAYLOAD;
        end else begin
          input_phase <= IN_NONE;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CARRIER DECISION
  // ---------------------------------------------------------------------------
  logic                 in_band;
  logic                 carrier_used;
  logic [TM_CODE_W-1:0] carrier_code;
  logic                 fixed_qpsk;
  logic                 sound_symbol;
  logic [          3:0] carrier_bits;
  logic                 item_done;
  logic [          1:0] issue_kind;
  logic [          2:0] issue_mod;
  logic [         11:0] issue_bits;
  logic                 can_issue;
  logic [    BIN_W-1:0] last_carrier;

  assign last_carrier = (frame_band == BAND_50M) ? BIN_W'(LAST_CARRIER_50M) : BIN_W'(LAST_CARRIER_30M);
  assign in_band = bin >= BIN_W'(FIRST_CARRIER) && bin <= last_carrier;
  assign carrier_used = in_band && !current_mask[bin[2:0]];
  assign carrier_code = current_codes[bin[2:0]*TM_CODE_W+:TM_CODE_W];
  assign fixed_qpsk = sym_pos == '0 || frame_robo != ROBO_OFF;
  assign sound_symbol = sym_pos != '0 && frame_type == FRAME_SOUND;
  assign item_done = (sym_pos == '0) ? fc_done : payload_done;
  assign carrier_reserved = carrier_used && !fixed_qpsk && !sound_symbol && tm_reserved(
      carrier_code
  );

  always_comb begin
    if (sound_symbol) begin
      carrier_bits = 4'd0;
    end else if (fixed_qpsk) begin
      carrier_bits = 4'd2;
    end else begin
      carrier_bits = tm_bits(carrier_code);
    end
  end

  always_comb begin
    issue_kind = KIND_ZERO;
    issue_mod  = fixed_qpsk ? MOD_QPSK : 3'(carrier_code - 1'b1);
    issue_bits = acc[11:0];
    take       = '0;
    can_issue  = 1'b1;
    if (!carrier_used) begin
      issue_kind = KIND_ZERO;
    end else if (underrun || carrier_bits == 4'd0) begin
      issue_kind = KIND_PN;
      issue_bits = {11'd0, pn[0]};
    end else if (acc_count >= ACC_COUNT_W'(carrier_bits)) begin
      issue_kind = KIND_DATA;
      take       = ACC_COUNT_W'(carrier_bits);
    end else if (item_done && acc_count != '0) begin
      // Missing bits of the carrier that ends the item are zero.
      issue_kind = KIND_DATA;
      take       = acc_count;
    end else if (item_done) begin
      issue_kind = KIND_PN;
      issue_bits = {11'd0, pn[0]};
    end else begin
      can_issue = 1'b0;
    end
  end

  assign walk_fire = state == ST_WALK && advance && can_issue;

  // ---------------------------------------------------------------------------
  // PN GENERATOR
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn <= '1;
    end else if (state == ST_FETCH && sym_pos <= POS_W'(1)) begin
      pn <= '1;
    end else if (walk_fire && issue_kind == KIND_PN) begin
      pn <= {pn[8:0], pn[9] ^ pn[2]};
    end
  end

  // ---------------------------------------------------------------------------
  // SYMBOL TOKEN
  // ---------------------------------------------------------------------------
  sym_tok_t symbol_tok;
  fft_tok_t block_tok;

  always_comb begin
    symbol_tok          = '0;
    symbol_tok.frame_id = frame_id;
    if (sym_pos == '0) begin
      symbol_tok.kind = SYM_FC;
      symbol_tok.gi   = frame_fc_gi;
    end else begin
      symbol_tok.kind    = (frame_type == FRAME_SOUND) ? SYM_SOUND : SYM_PAYLOAD;
      symbol_tok.sym_idx = SYM_COUNT_W'(sym_pos - 1'b1);
      symbol_tok.gi      = frame_gi;
    end
    symbol_tok.map_slot = frame_map_slot;
    symbol_tok.robo     = frame_robo;
    symbol_tok.band     = frame_band;
    symbol_tok.last     = sym_pos == POS_W'(frame_sym_count);

    block_tok           = '0;
    block_tok.sym       = symbol_tok;
    block_tok.inverse   = 1'b1;
    block_tok.exponent  = FFT_EXP_W'(MAPPER_EXPONENT);
  end

  // ---------------------------------------------------------------------------
  // POINT PIPELINE AND OUTPUT
  // ---------------------------------------------------------------------------
  logic   point_valid;
  point_t point;
  logic   skid_valid;
  logic   skid_ready;

  nks_mapper_point #(
      .CFG      (CFG),
      .sym_tok_t(fft_tok_t)
  ) u_point (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance),
      .in_valid (walk_fire),
      .in_kind  (issue_kind),
      .in_mod   (issue_mod),
      .in_bits  (issue_bits),
      .in_bin   (bin),
      .in_last  (bin == LAST_BIN),
      .in_tok   (block_tok),
      .out_valid(point_valid),
      .out_re   (point.re),
      .out_im   (point.im),
      .out_last (point.last),
      .out_tok  (point.tok)
  );

  point_t out_point;

  nks_skid #(
      .T(point_t)
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (point_valid),
      .in_ready (advance),
      .in_data  (point),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data (out_point)
  );

  assign out_re   = out_point.re;
  assign out_im   = out_point.im;
  assign out_last = out_point.last;
  assign out_tok  = out_point.tok;

  // ---------------------------------------------------------------------------
  // BANK CLAIM AND DRAIN
  // ---------------------------------------------------------------------------
  // A symbol's IFFT output leaves only during the flush that follows it, so the
  // shaper bank is claimed then and not when the symbol starts. The next symbol
  // is held back until the flush has begun, because a block that followed
  // directly would push the last one out without a bank.
  logic drain_wait;  // last bin taken, flush not yet started

  assign bank_take  = drain_wait && bank_ready;
  assign out_valid  = skid_valid && !drain_wait && !fft_drain;
  assign skid_ready = out_ready && !drain_wait && !fft_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_wait <= 1'b0;
      fft_drain  <= 1'b0;
    end else begin
      fft_drain <= bank_take;
      if (out_valid && out_ready && out_last) begin
        drain_wait <= 1'b1;
      end else if (bank_take) begin
        drain_wait <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  // One status a frame. A frame in underrun reports it from its first late
  // cycle, so the status comes two cycles after the deadline strobe that made
  // it late, in the cycle the underrun begins, while the frame is still on air
  // and before its late bits, which may come after the PPDU. Its reserved flag
  // covers the carriers placed up to then. Any other frame reports once its
  // symbols are all walked and its input drained to the last item.
  logic first_late;
  logic finish_status;

  assign first_late    = late && !underrun;
  assign finish_status = state == ST_FINISH && input_drained && !underrun;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_valid    <= 1'b0;
      status_frame_id <= '0;
      status_underrun <= 1'b0;
      status_reserved <= 1'b0;
    end else begin
      status_valid <= first_late || finish_status;
      if (first_late || finish_status) begin
        status_frame_id <= frame_id;
        status_underrun <= first_late;
        status_reserved <= reserved_seen || (walk_fire && carrier_reserved);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_frame_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   frame_valid && !frame_ready |=> frame_valid && $stable(
      frame_tok
  ));

  a_bits_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bits_valid && !bits_ready |=> bits_valid && $stable(
      bits_beat
  ));

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_point
  ));

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bits_valid |-> bits_beat.count inside {[3'd1 : 3'd4]});

  a_beat_item :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bits_fire |-> bits_beat.tok.is_fc == (input_phase == IN_FC) &&
                                 bits_beat.tok.frame_id == frame_id);

  a_tm_latency :
  assert property (@(posedge clk) disable iff (!rst_n) tm_req.valid |=> tm_rsp.valid);

  a_nm_latency :
  assert property (@(posedge clk) disable iff (!rst_n) nm_req.valid |=> nm_rsp.valid);

  a_acc_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) acc_count <= ACC_COUNT_W'(ACC_W));

  a_take_available :
  assert property (@(posedge clk) disable iff (!rst_n) walk_fire |-> take <= acc_count);

  a_take_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) bank_take |-> bank_ready);

  a_one_status_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(first_late && finish_status));

  a_no_ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_IDLE |-> !bits_ready);

endmodule
