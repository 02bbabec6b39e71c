// Mapper with its struct ports flattened for the C++ harness.
module nks_mapper_tb_top
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   frame_valid,
    output logic                   frame_ready,
    input  logic [ FRAME_ID_W-1:0] frame_id,
    input  logic [            1:0] frame_type,
    input  logic [            1:0] frame_robo,
    input  logic                   frame_band,
    input  logic [ MAP_SLOT_W-1:0] frame_map_slot,
    input  logic [       GI_W-1:0] frame_gi,
    input  logic [       GI_W-1:0] frame_fc_gi,
    input  logic [ PB_COUNT_W-1:0] frame_pb_count,
    input  logic [SYM_COUNT_W-1:0] frame_sym_count,
    input  logic                   frame_discard,

    input  logic                  bits_valid,
    output logic                  bits_ready,
    input  logic [ BEAT_BITS-1:0] bits_data,
    input  logic [           2:0] bits_count,
    input  logic                  bits_last,
    input  logic                  bits_is_fc,
    input  logic [FRAME_ID_W-1:0] bits_frame_id,

    output logic                  tm_req_valid,
    output logic [MAP_SLOT_W-1:0] tm_req_slot,
    output logic [           8:0] tm_req_group,
    input  logic                  tm_rsp_valid,
    input  logic [          31:0] tm_rsp_codes,
    output logic                  nm_req_valid,
    output logic [           8:0] nm_req_group,
    input  logic                  nm_rsp_valid,
    input  logic [           7:0] nm_rsp_mask,

    input logic sym_deadline,
    input logic [FRAME_ID_W-1:0] deadline_frame_id,
    input logic bank_ready,
    output logic bank_take,
    output logic fft_drain,
    output logic out_inverse,
    output logic signed [4:0] out_exponent,

    output logic                          out_valid,
    input  logic                          out_ready,
    output logic signed [           15:0] out_re,
    output logic signed [           15:0] out_im,
    output logic                          out_last,
    output logic        [ FRAME_ID_W-1:0] out_frame_id,
    output logic        [            2:0] out_kind,
    output logic        [SYM_COUNT_W-1:0] out_sym_idx,
    output logic        [ MAP_SLOT_W-1:0] out_map_slot,
    output logic        [            1:0] out_robo,
    output logic                          out_band,
    output logic        [       GI_W-1:0] out_gi,
    output logic                          out_sym_last,

    output logic                  status_valid,
    output logic [FRAME_ID_W-1:0] status_frame_id,
    output logic                  status_underrun,
    output logic                  status_reserved
);

  frame_tok_t   frame_tok;
  bits_beat_t   bits_beat;
  tm_read_req_t tm_req;
  tm_read_rsp_t tm_rsp;
  nm_read_req_t nm_req;
  nm_read_rsp_t nm_rsp;
  fft_tok_t     out_tok;

  always_comb begin
    frame_tok              = '0;
    frame_tok.frame_id     = frame_id;
    frame_tok.frame_type   = frame_type_e'(frame_type);
    frame_tok.robo         = robo_mode_e'(frame_robo);
    frame_tok.band         = band_e'(frame_band);
    frame_tok.map_slot     = frame_map_slot;
    frame_tok.gi           = frame_gi;
    frame_tok.fc_gi        = frame_fc_gi;
    frame_tok.pb_count     = frame_pb_count;
    frame_tok.sym_count    = frame_sym_count;
    frame_tok.discard      = frame_discard;

    bits_beat              = '0;
    bits_beat.data         = bits_data;
    bits_beat.count        = bits_count;
    bits_beat.last         = bits_last;
    bits_beat.tok.is_fc    = bits_is_fc;
    bits_beat.tok.frame_id = bits_frame_id;

    tm_rsp                 = '0;
    tm_rsp.valid           = tm_rsp_valid;
    tm_rsp.codes           = tm_rsp_codes;
    nm_rsp                 = '0;
    nm_rsp.valid           = nm_rsp_valid;
    nm_rsp.mask            = nm_rsp_mask;
  end

  assign tm_req_valid = tm_req.valid;
  assign tm_req_slot  = tm_req.slot;
  assign tm_req_group = 9'(tm_req.group);
  assign nm_req_valid = nm_req.valid;
  assign nm_req_group = 9'(nm_req.group);

  assign out_frame_id = out_tok.sym.frame_id;
  assign out_kind     = out_tok.sym.kind;
  assign out_sym_idx  = out_tok.sym.sym_idx;
  assign out_map_slot = out_tok.sym.map_slot;
  assign out_robo     = out_tok.sym.robo;
  assign out_band     = out_tok.sym.band;
  assign out_gi       = out_tok.sym.gi;
  assign out_sym_last = out_tok.sym.last;
  assign out_inverse  = out_tok.inverse;
  assign out_exponent = out_tok.exponent;

  nks_mapper u_mapper (
      .clk              (clk),
      .rst_n            (rst_n),
      .frame_valid      (frame_valid),
      .frame_ready      (frame_ready),
      .frame_tok        (frame_tok),
      .bits_valid       (bits_valid),
      .bits_ready       (bits_ready),
      .bits_beat        (bits_beat),
      .tm_req           (tm_req),
      .tm_rsp           (tm_rsp),
      .nm_req           (nm_req),
      .nm_rsp           (nm_rsp),
      .sym_deadline     (sym_deadline),
      .deadline_frame_id(deadline_frame_id),
      .bank_ready       (bank_ready),
      .bank_take        (bank_take),
      .fft_drain        (fft_drain),
      .out_valid        (out_valid),
      .out_ready        (out_ready),
      .out_re           (out_re),
      .out_im           (out_im),
      .out_last         (out_last),
      .out_tok          (out_tok),
      .status_valid     (status_valid),
      .status_frame_id  (status_frame_id),
      .status_underrun  (status_underrun),
      .status_reserved  (status_reserved)
  );

endmodule
