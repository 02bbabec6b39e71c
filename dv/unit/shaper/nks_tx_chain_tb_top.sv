// Mapper, FFT and shaper in a chain, with struct ports flattened for the C++ harness.
module nks_tx_chain_tb_top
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

    input  logic                  cmd_valid,
    output logic                  cmd_ready,
    input  logic [FRAME_ID_W-1:0] cmd_frame_id,

    input  logic                  period_build,
    input  logic [NUM_BINS/8-1:0] mask_staged,   // bit 0 of each group, the SYNCP carrier 8g
    output logic                  period_built,
    input  logic                  mask_swap,
    output logic                  shaper_idle,

    input  logic                       afe_tick,
    output logic signed [        11:0] dac_data,
    output logic                       tx_active,
    output logic                       done,
    output logic                       sym_deadline,
    output logic                       fft_saturated,
    output logic                       fft_out_valid,
    output logic signed [        15:0] fft_out_re,
    output logic signed [        15:0] fft_out_im,
    output logic        [FFT_LOG2-1:0] fft_out_bin,
    output logic                       fft_out_last,
    output logic                       fft_out_inverse,
    output logic                       map_fire,
    output logic signed [        15:0] map_out_re,
    output logic signed [        15:0] map_out_im,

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
  shaper_cmd_t  cmd;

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

    cmd                    = '0;
    cmd.kind               = SHAPER_PPDU;
    cmd.frame_id           = cmd_frame_id;
  end

  assign tm_req_valid = tm_req.valid;
  assign tm_req_slot  = tm_req.slot;
  assign tm_req_group = 9'(tm_req.group);
  assign nm_req_valid = nm_req.valid;
  assign nm_req_group = 9'(nm_req.group);

  // ---------------------------------------------------------------------------
  // MAPPER TO FFT
  // ---------------------------------------------------------------------------
  logic                         map_valid;
  logic                         map_ready;
  logic signed [          15:0] map_re;
  logic signed [          15:0] map_im;
  logic                         map_last;
  fft_tok_t                     map_tok;
  logic                         fft_drain;
  logic                         bank_ready;
  logic                         bank_take;
  logic        [FRAME_ID_W-1:0] deadline_frame_id;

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
      .out_valid        (map_valid),
      .out_ready        (map_ready),
      .out_re           (map_re),
      .out_im           (map_im),
      .out_last         (map_last),
      .out_tok          (map_tok),
      .fft_drain        (fft_drain),
      .status_valid     (status_valid),
      .status_frame_id  (status_frame_id),
      .status_underrun  (status_underrun),
      .status_reserved  (status_reserved)
  );

  // ---------------------------------------------------------------------------
  // FFT TO SHAPER
  // ---------------------------------------------------------------------------
  logic                       fft_valid;
  logic signed [        15:0] fft_re;
  logic signed [        15:0] fft_im;
  logic        [FFT_LOG2-1:0] fft_bin;
  logic                       fft_last;
  logic                       fft_sat;
  logic                       fft_idle;
  fft_tok_t                   fft_tok;

  nks_fft u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (map_valid),
      .in_ready (map_ready),
      .in_re    (map_re),
      .in_im    (map_im),
      .in_last  (map_last),
      .in_tok   (map_tok),
      .drain    (fft_drain),
      .idle     (fft_idle),
      .out_valid(fft_valid),
      .out_re   (fft_re),
      .out_im   (fft_im),
      .out_bin  (fft_bin),
      .out_last (fft_last),
      .out_sat  (fft_sat),
      .out_tok  (fft_tok)
  );

  assign fft_saturated   = fft_valid && fft_sat;
  assign fft_out_valid   = fft_valid;
  assign fft_out_re      = fft_re;
  assign fft_out_im      = fft_im;
  assign fft_out_bin     = fft_bin;
  assign fft_out_last    = fft_last;
  assign fft_out_inverse = fft_tok.inverse;
  assign map_fire        = map_valid && map_ready;
  assign map_out_re      = map_re;
  assign map_out_im      = map_im;

  logic [NUM_BINS/8-1:0][7:0] mask_groups;

  always_comb begin
    for (int g = 0; g < NUM_BINS / 8; g++) begin
      mask_groups[g] = {7'd0, mask_staged[g]};
    end
  end

  nks_shaper u_shaper (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready),
      .cmd              (cmd),
      .in_valid         (fft_valid),
      .in_re            (fft_re),
      .in_bin           (fft_bin),
      .in_last          (fft_last),
      .in_tok           (fft_tok),
      .bank_ready       (bank_ready),
      .bank_take        (bank_take),
      .sym_deadline     (sym_deadline),
      .deadline_frame_id(deadline_frame_id),
      .afe_tick         (afe_tick),
      .dac_data         (dac_data),
      .tx_active        (tx_active),
      .done             (done),
      .late_cut         (),
      .period_build     (period_build),
      .mask_staged      (mask_groups),
      .period_built     (period_built),
      .mask_swap        (mask_swap),
      .preamble_ready   (),
      .shaper_idle      (shaper_idle),
      .period_wr_valid  (),
      .period_wr_active (),
      .period_wr_addr   (),
      .period_wr_sample ()
  );

endmodule
