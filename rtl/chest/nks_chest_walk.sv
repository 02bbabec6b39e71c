// Pass sequencer and carrier walker of the channel estimator, with the timing drift state.
module nks_chest_walk #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    parameter type sym_tok_t = nks_pkg::sym_tok_t,
    parameter type frame_tok_t = nks_pkg::frame_tok_t,
    parameter type bits_beat_t = nks_pkg::bits_beat_t,
    parameter type tm_read_req_t = nks_pkg::tm_read_req_t,
    parameter type tm_read_rsp_t = nks_pkg::tm_read_rsp_t,
    parameter type nm_read_req_t = nks_pkg::nm_read_req_t,
    parameter type nm_read_rsp_t = nks_pkg::nm_read_rsp_t,
    localparam int unsigned H_W = CFG.fft_width + 2,
    localparam int unsigned K_W = nks_pkg::CARRIER_W,
    localparam int unsigned SLOPE_W = 24,
    localparam int unsigned DRIFT_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Frequency-domain buffer
    input  logic               head_valid,
    input  fft_tok_t           head_tok,
    input  logic               head_half,
    output logic               head_release,
    output logic               read_en,
    output logic     [K_W-1:0] read_addr,

    // Preamble estimate
    output logic                                 pre_read_en,
    output logic        [                   7:0] pre_read_m,
    input  logic signed [               H_W-1:0] pre_re,
    input  logic signed [               H_W-1:0] pre_im,
    input  logic signed [           SLOPE_W-1:0] pre_slope   [2],
    input  logic signed [nks_pkg::FFT_EXP_W-1:0] pre_exponent[2],

    // Preamble preparation before the FC pass
    output logic                       prep_start,
    input  logic                       prep_done,
    input  logic signed  [DRIFT_W-1:0] prep_delay,
    input  nm_read_req_t               prep_nm_req,

    // Frame information and FC reference
    input  logic       frame_valid,
    input  frame_tok_t frame_tok,
    input  logic       reenc_valid,
    output logic       reenc_ready,
    input  bits_beat_t reenc_beat,

    // Tone map and notch mask
    output tm_read_req_t tm_req,
    input  tm_read_rsp_t tm_rsp,
    output nm_read_req_t nm_req,
    input  nm_read_rsp_t nm_rsp,

    // Pipeline status
    input logic                      credit_ok,
    input logic                      pipe_busy,
    input logic                      track_valid,
    input logic signed [DRIFT_W-1:0] track_drift,
    input logic signed [SLOPE_W-1:0] track_slope,

    // Pass
    output nks_chest_pkg::pass_e       pass_kind,
    output sym_tok_t                   pass_tok,
    output logic                       pass_start,
    output logic                       pass_band,
    output logic signed          [5:0] pass_exp_diff,
    output logic                       pass_half,

    // Issued carrier
    output logic                  issue_valid,
    output logic        [K_W-1:0] issue_k,
    output logic                  issue_used,
    output logic                  issue_fc_only,
    output logic        [    3:0] issue_out_code,
    output logic        [    3:0] issue_slice_code,
    output logic        [   11:0] issue_angle,
    output logic        [    2:0] issue_frac,
    output logic signed [H_W-1:0] issue_low_re,
    output logic signed [H_W-1:0] issue_low_im,
    output logic signed [H_W-1:0] issue_high_re,
    output logic signed [H_W-1:0] issue_high_im,
    output logic        [    2:0] issue_x_angle,
    output logic                  issue_group_end,
    output logic                  issue_end,

    output logic idle
);

  import nks_pkg::*;
  import nks_chest_pkg::*;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PREP,
    ST_ADVANCE,
    ST_DRIFT,
    ST_RAMP,
    ST_FETCH,
    ST_LOAD,
    ST_WALK,
    ST_DRAIN,
    ST_WAIT_REF
  } state_e;

  localparam logic [K_W-1:0] FIRST = K_W'(FIRST_CARRIER);

  state_e                     state;
  logic signed [ DRIFT_W-1:0] drift;
  logic signed [ SLOPE_W-1:0] slope;
  logic signed [SLOPE_W+14:0] advance;
  logic signed [ DRIFT_W-1:0] ramp;
  logic        [ DRIFT_W-1:0] phase;
  logic        [     K_W-1:0] carrier;
  logic        [     K_W-1:0] last_carrier;
  frame_tok_t                 frame_info;
  logic                       unused_fields;
  logic                       frame_info_valid;

  // ---------------------------------------------------------------------------
  // FRAME INFORMATION
  // ---------------------------------------------------------------------------
  logic                       frame_match;
  logic                       fc_failed;

  assign frame_match = frame_info_valid && frame_info.frame_id == pass_tok.frame_id;
  assign fc_failed   = frame_match && frame_info.fc_fail;

  // A new FC forgets the last frame's information, so a reused frame ID never matches.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_info_valid <= 1'b0;
    end else if (frame_valid) begin
      frame_info_valid <= 1'b1;
    end else if (state == ST_IDLE && head_valid && !pipe_busy && head_tok.sym.kind == SYM_FC) begin
      frame_info_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_valid) begin
      frame_info <= frame_tok;
    end
  end

  // ---------------------------------------------------------------------------
  // CARRIER GROUPS
  // ---------------------------------------------------------------------------
  logic        [    7:0] mask_now;
  logic        [   31:0] codes_now;
  logic        [    7:0] mask_next;
  logic        [   31:0] codes_next;
  logic signed [H_W-1:0] low_re;
  logic signed [H_W-1:0] low_im;
  logic signed [H_W-1:0] high_re;
  logic signed [H_W-1:0] high_im;
  logic signed [H_W-1:0] next_re;
  logic signed [H_W-1:0] next_im;
  logic                  estimate_pending;

  logic                  issue;
  logic                  group_first;
  logic                  group_last;
  logic        [K_W-4:0] group;
  logic        [K_W-3:0] estimate_m;
  logic                  used;
  logic        [    3:0] map_code;

  assign group = carrier[K_W-1:3];
  assign group_first = carrier[2:0] == 3'd0 || carrier == FIRST;
  assign group_last = carrier[2:0] == 3'd7;
  assign used = !mask_now[carrier[2:0]];
  assign map_code = codes_now[4*carrier[2:0]+:4];

  // Next group's preamble carrier, clamped to the SYNCP range
  always_comb begin
    estimate_m = (K_W - 2)'(group) + (K_W - 2)'(2);
    if (estimate_m > (K_W - 2)'(LAST_SYNCP)) begin
      estimate_m = (K_W - 2)'(LAST_SYNCP);
    end else if (estimate_m < (K_W - 2)'(FIRST_SYNCP)) begin
      estimate_m = (K_W - 2)'(FIRST_SYNCP);
    end
  end

  always_comb begin
    tm_req = '0;
    nm_req = '0;
    pre_read_en = 1'b0;
    pre_read_m = 8'(FIRST_SYNCP);
    if (state == ST_PREP) begin
      nm_req = prep_nm_req;
    end else if (state == ST_FETCH) begin
      tm_req.valid = 1'b1;
      tm_req.group = (K_W - 2)'(FIRST_CARRIER / 8);
      nm_req.valid = 1'b1;
      nm_req.group = (K_W - 2)'(FIRST_CARRIER / 8);
      pre_read_en  = 1'b1;
    end else if (issue && group_first) begin
      tm_req.valid = 1'b1;
      tm_req.group = (K_W - 2)'(group) + 1'b1;
      nm_req.valid = 1'b1;
      nm_req.group = (K_W - 2)'(group) + 1'b1;
      pre_read_en  = 1'b1;
      pre_read_m   = 8'(estimate_m);
    end
    tm_req.slot = pass_tok.map_slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_pending <= 1'b0;
    end else begin
      estimate_pending <= pre_read_en;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_LOAD) begin
      mask_now <= nm_rsp.mask;
      codes_now <= tm_rsp.codes;
      low_re <= pre_re;
      low_im <= pre_im;
      high_re <= pre_re;
      high_im <= pre_im;
    end else begin
      if (nm_rsp.valid) begin
        mask_next <= nm_rsp.mask;
      end
      if (tm_rsp.valid) begin
        codes_next <= tm_rsp.codes;
      end
      if (estimate_pending) begin
        next_re <= pre_re;
        next_im <= pre_im;
      end
      if (issue && group_last) begin
        mask_now <= mask_next;
        codes_now <= codes_next;
        low_re <= high_re;
        low_im <= high_im;
        high_re <= next_re;
        high_im <= next_im;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FC REFERENCE BITS
  // ---------------------------------------------------------------------------
  logic [7:0] x_bits;
  logic [3:0] x_count;
  logic       x_done;
  logic       x_take;
  logic       x_pop;

  assign reenc_ready = pass_kind == PASS_REFINE && state inside {ST_ADVANCE, ST_DRIFT, ST_RAMP,
      ST_FETCH, ST_LOAD, ST_WALK} && x_count <= 4'd2 && !x_done;
  assign x_take = reenc_valid && reenc_ready;
  assign x_pop = issue && used && pass_kind == PASS_REFINE;

  // Bits above the beat's count are not defined and would stay behind in the
  // register for the next frame, so they are cleared on the way in.
  logic [7:0] x_beat_bits;

  assign x_beat_bits = 8'(reenc_beat.data) & ~(8'hff << reenc_beat.count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_bits  <= '0;
      x_count <= '0;
      x_done  <= 1'b0;
    end else begin
      logic [7:0] bits_after;
      logic [3:0] count_after;
      bits_after  = x_bits;
      count_after = x_count;
      if (x_pop) begin
        bits_after  = bits_after >> 2;
        count_after = count_after - 4'd2;
      end
      if (x_take) begin
        bits_after  = bits_after | (x_beat_bits << count_after);
        count_after = count_after + 4'(reenc_beat.count);
      end
      x_bits  <= bits_after;
      x_count <= count_after;
      if (x_take && reenc_beat.last) begin
        x_done <= 1'b1;
      end else if (state == ST_IDLE) begin
        x_done <= 1'b0;
      end
    end
  end

  // QPSK angle in multiples of pi/4 from the I and Q bits
  always_comb begin
    unique case (x_bits[1:0])
      2'b11:   issue_x_angle = 3'd1;
      2'b10:   issue_x_angle = 3'd3;
      2'b00:   issue_x_angle = 3'd5;
      default: issue_x_angle = 3'd7;
    endcase
  end

  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  logic ready_to_issue;

  always_comb begin
    ready_to_issue = 1'b1;
    if (used) begin
      ready_to_issue = pass_kind == PASS_REFINE ? x_count >= 4'd2 : credit_ok;
    end
  end

  assign issue = state == ST_WALK && ready_to_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      pass_kind <= PASS_DATA;
      pass_tok <= '0;
      pass_band <= 1'b0;
      pass_exp_diff <= '0;
      pass_half <= 1'b0;
      drift <= '0;
      slope <= '0;
      advance <= '0;
      ramp <= '0;
      phase <= '0;
      carrier <= FIRST;
      last_carrier <= K_W'(LAST_CARRIER_30M);
    end else begin
      if (track_valid) begin
        drift <= drift + track_drift;
        slope <= SLOPE_W'(saturate(WIDE'(slope) + WIDE'(track_slope), SLOPE_W));
      end

      unique case (state)
        ST_IDLE: begin
          if (head_valid && !pipe_busy) begin
            pass_tok <= head_tok.sym;
            pass_band <= head_tok.sym.band;
            pass_half <= head_half;
            pass_exp_diff <= 6'(head_tok.exponent) - 6'(pre_exponent[head_half]);
            if (head_tok.sym.kind == SYM_FC) begin
              pass_kind <= PASS_FC;
              state <= ST_PREP;
            end else if (head_tok.sym.kind inside {SYM_PAYLOAD, SYM_SOUND}) begin
              pass_kind <= PASS_DATA;
              state <= ST_ADVANCE;
            end
          end
        end

        ST_PREP: begin
          if (prep_done) begin
            state <= ST_ADVANCE;
          end
        end

        ST_WAIT_REF: begin
          if (fc_failed) begin
            state <= ST_IDLE;
          end else if (reenc_valid) begin
            pass_kind <= PASS_REFINE;
            pass_band <= frame_match ? frame_info.band : pass_tok.band;
            state <= ST_ADVANCE;
          end
        end

        ST_ADVANCE: begin
          if (pass_kind == PASS_FC) begin
            advance <= pre_slope[pass_half] * (SLOPE_W + 15)'(FC_TO_PREAMBLE + int'(pass_tok.gi));
            slope   <= pre_slope[pass_half];
          end else if (pass_kind == PASS_DATA) begin
            advance <= slope * (SLOPE_W + 15)'(SYMBOL_BODY + int'(pass_tok.gi));
          end else begin
            advance <= '0;
          end
          state <= ST_DRIFT;
        end

        ST_DRIFT: begin
          drift <= (pass_kind == PASS_FC ? prep_delay : drift) + DRIFT_W'(round_shift(
              WIDE'(advance), 12
          ));
          last_carrier <= pass_band ? K_W'(LAST_CARRIER_50M) : K_W'(LAST_CARRIER_30M);
          state <= ST_RAMP;
        end

        ST_RAMP: begin
          ramp  <= drift - (DRIFT_W'(pass_tok.sample_offset) <<< 20) + (DRIFT_W'(WINDOW_TURN) <<< 20);
          state <= ST_FETCH;
        end

        ST_FETCH: begin
          phase <= (ramp << 6) + (ramp << 3) + (ramp << 1);
          state <= ST_LOAD;
        end

        ST_LOAD: begin
          carrier <= FIRST;
          state   <= ST_WALK;
        end

        ST_WALK: begin
          if (issue) begin
            carrier <= carrier + 1'b1;
            phase   <= phase + ramp;
            if (carrier == last_carrier) begin
              state <= ST_DRAIN;
            end
          end
        end

        ST_DRAIN: begin
          if (!pipe_busy && !track_valid) begin
            state <= pass_kind == PASS_FC ? ST_WAIT_REF : ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  assign head_release = (state == ST_IDLE && head_valid && !pipe_busy &&
      !(head_tok.sym.kind inside {SYM_FC, SYM_PAYLOAD, SYM_SOUND})) ||
      (state == ST_WAIT_REF && fc_failed) ||
      (state == ST_DRAIN && !pipe_busy && !track_valid && pass_kind != PASS_FC);

  assign unused_fields = ^{frame_info, head_tok};

  assign pass_start = state == ST_LOAD;
  assign prep_start = state == ST_IDLE && head_valid && !pipe_busy && head_tok.sym.kind == SYM_FC;
  assign read_en = issue;
  assign read_addr = carrier;
  assign idle = state == ST_IDLE && !head_valid && !pipe_busy;

  // ---------------------------------------------------------------------------
  // ISSUE
  // ---------------------------------------------------------------------------
  always_comb begin
    issue_valid = issue;
    issue_k = carrier;
    issue_used = used;
    issue_fc_only = pass_band && carrier > K_W'(LAST_SYNCP_CARRIER);
    issue_angle = phase[31:20] + 12'(phase[19]);
    issue_frac = carrier[2:0];
    issue_low_re = low_re;
    issue_low_im = low_im;
    issue_high_re = high_re;
    issue_high_im = high_im;
    issue_group_end = group_last || carrier == last_carrier;
    issue_end = carrier == last_carrier;

    if (pass_kind != PASS_DATA || pass_tok.robo != ROBO_OFF) begin
      issue_out_code = TM_QPSK;
    end else if (pass_tok.kind == SYM_SOUND) begin
      issue_out_code = TM_ZERO;
    end else begin
      issue_out_code = map_code;
    end

    if (pass_tok.kind == SYM_SOUND) begin
      issue_slice_code = TM_BPSK;
    end else if (pass_tok.robo != ROBO_OFF) begin
      issue_slice_code = TM_QPSK;
    end else if (map_code >= TM_BPSK && map_code <= TM_4096QAM) begin
      issue_slice_code = map_code;
    end else begin
      issue_slice_code = TM_BPSK;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_group_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_LOAD |-> tm_rsp.valid && nm_rsp.valid);

  a_reference_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      x_take |-> reenc_beat.tok.frame_id == pass_tok.frame_id && reenc_beat.tok.is_fc);

  a_reference_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_DRAIN && pass_kind == PASS_REFINE |-> x_count == 4'd0 && x_done);

  a_reference_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      reenc_valid && !reenc_ready |=> reenc_valid && $stable(
      reenc_beat
  ));

  a_walk_in_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> carrier >= FIRST && carrier <= last_carrier);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) head_release |-> head_valid);

endmodule
