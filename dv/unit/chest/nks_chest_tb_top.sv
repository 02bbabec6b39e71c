// Channel estimator with its struct ports flattened for the C++ harness.
module nks_chest_tb_top
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              fft_valid,
    input logic signed [               15:0] fft_re,
    input logic signed [               15:0] fft_im,
    input logic        [               11:0] fft_bin,
    input logic                              fft_last,
    input logic                              fft_inverse,
    input logic signed [      FFT_EXP_W-1:0] fft_exponent,
    input logic        [     FRAME_ID_W-1:0] fft_frame_id,
    input logic        [                2:0] fft_kind,
    input logic        [    SYM_COUNT_W-1:0] fft_sym_idx,
    input logic        [     MAP_SLOT_W-1:0] fft_map_slot,
    input logic        [                1:0] fft_robo,
    input logic                              fft_band,
    input logic        [           GI_W-1:0] fft_gi,
    input logic                              fft_sym_last,
    input logic                              fft_erased,
    input logic signed [SAMPLE_OFFSET_W-1:0] fft_sample_offset,

    output logic bank_ready,
    input  logic bank_take,

    input logic               sco_valid,
    input logic signed [15:0] sco_q,

    input logic                  frame_valid,
    input logic [FRAME_ID_W-1:0] frame_id,
    input logic                  frame_band,
    input logic                  frame_fc_fail,

    input  logic                  reenc_valid,
    output logic                  reenc_ready,
    input  logic [           3:0] reenc_data,
    input  logic [           2:0] reenc_count,
    input  logic                  reenc_last,
    input  logic [FRAME_ID_W-1:0] reenc_frame_id,

    output logic                  tm_req_valid,
    output logic [MAP_SLOT_W-1:0] tm_req_slot,
    output logic [           8:0] tm_req_group,
    input  logic                  tm_rsp_valid,
    input  logic [          31:0] tm_rsp_codes,
    output logic                  nm_req_valid,
    output logic [           8:0] nm_req_group,
    input  logic                  nm_rsp_valid,
    input  logic [           7:0] nm_rsp_mask,

    output logic                          out_valid,
    input  logic                          out_ready,
    output logic signed [           13:0] out_point_i,
    output logic signed [           13:0] out_point_q,
    output logic        [            7:0] out_weight,
    output logic        [            3:0] out_code,
    output logic                          out_last,
    output logic        [ FRAME_ID_W-1:0] out_frame_id,
    output logic        [            2:0] out_kind,
    output logic        [SYM_COUNT_W-1:0] out_sym_idx,
    output logic                          out_erased,

    output logic                   sound_valid,
    output logic [           10:0] sound_carrier,
    output logic [            7:0] sound_error,
    output logic                   sound_last,
    output logic [SYM_COUNT_W-1:0] sound_sym_idx,

    output logic idle,

    // Store writes of the refinement, probed for the comparison with the model
    output logic        coef_write,
    output logic [10:0] coef_k,
    output logic [42:0] coef_word,
    output logic        noise_write,
    output logic [ 7:0] noise_group,
    output logic [12:0] noise_word
);

  fft_tok_t     fft_tok;
  frame_tok_t   frame;
  bits_beat_t   beat;
  tm_read_req_t tm_req;
  tm_read_rsp_t tm_rsp;
  nm_read_req_t nm_req;
  nm_read_rsp_t nm_rsp;
  eq_carrier_t  carrier;
  sym_tok_t     out_tok;
  sym_tok_t     sound_tok;

  always_comb begin
    fft_tok                   = '0;
    fft_tok.inverse           = fft_inverse;
    fft_tok.exponent          = fft_exponent;
    fft_tok.sym.frame_id      = fft_frame_id;
    fft_tok.sym.kind          = sym_kind_e'(fft_kind);
    fft_tok.sym.sym_idx       = fft_sym_idx;
    fft_tok.sym.map_slot      = fft_map_slot;
    fft_tok.sym.robo          = robo_mode_e'(fft_robo);
    fft_tok.sym.band          = band_e'(fft_band);
    fft_tok.sym.gi            = fft_gi;
    fft_tok.sym.last          = fft_sym_last;
    fft_tok.sym.erased        = fft_erased;
    fft_tok.sym.sample_offset = fft_sample_offset;

    frame                     = '0;
    frame.frame_id            = frame_id;
    frame.band                = band_e'(frame_band);
    frame.fc_fail             = frame_fc_fail;

    beat                      = '0;
    beat.data                 = reenc_data;
    beat.count                = reenc_count;
    beat.last                 = reenc_last;
    beat.tok.frame_id         = reenc_frame_id;
    beat.tok.is_fc            = 1'b1;

    tm_rsp                    = '0;
    tm_rsp.valid              = tm_rsp_valid;
    tm_rsp.codes              = tm_rsp_codes;
    nm_rsp                    = '0;
    nm_rsp.valid              = nm_rsp_valid;
    nm_rsp.mask               = nm_rsp_mask;
  end

  nks_chest u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .fft_valid    (fft_valid),
      .fft_re       (fft_re),
      .fft_im       (fft_im),
      .fft_bin      (fft_bin),
      .fft_last     (fft_last),
      .fft_tok      (fft_tok),
      .bank_ready   (bank_ready),
      .bank_take    (bank_take),
      .sco_valid    (sco_valid),
      .sco_q        (sco_q),
      .frame_valid  (frame_valid),
      .frame_tok    (frame),
      .reenc_valid  (reenc_valid),
      .reenc_ready  (reenc_ready),
      .reenc_beat   (beat),
      .tm_req       (tm_req),
      .tm_rsp       (tm_rsp),
      .nm_req       (nm_req),
      .nm_rsp       (nm_rsp),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_data     (carrier),
      .out_last     (out_last),
      .out_tok      (out_tok),
      .sound_valid  (sound_valid),
      .sound_carrier(sound_carrier),
      .sound_error  (sound_error),
      .sound_last   (sound_last),
      .sound_tok    (sound_tok),
      .idle         (idle)
  );

  assign tm_req_valid  = tm_req.valid;
  assign tm_req_slot   = tm_req.slot;
  assign tm_req_group  = tm_req.group;
  assign nm_req_valid  = nm_req.valid;
  assign nm_req_group  = nm_req.group;
  assign out_point_i   = carrier.point_i;
  assign out_point_q   = carrier.point_q;
  assign out_weight    = carrier.weight;
  assign out_code      = carrier.code;
  assign out_frame_id  = out_tok.frame_id;
  assign out_kind      = out_tok.kind;
  assign out_sym_idx   = out_tok.sym_idx;
  assign out_erased    = out_tok.erased;
  assign sound_sym_idx = sound_tok.sym_idx;

  // STORE PROBES
  assign coef_write    = u_dut.u_coef.en && u_dut.u_coef.we;
  assign coef_k        = u_dut.u_coef.addr;
  assign coef_word     = u_dut.u_coef.wdata;
  assign noise_write   = u_dut.u_noise.wen;
  assign noise_group   = u_dut.u_noise.waddr;
  assign noise_word    = u_dut.u_noise.wdata;

endmodule
