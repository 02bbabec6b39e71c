// Receive synchronizer with the FFT behind it, tokens opened into plain fields for the C++ harness.
module nks_rx_sync_tb_top
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   afe_tick,
    input  logic signed [    11:0] adc_data,
    output logic        [     5:0] afe_gain,
    input  logic        [GI_W-1:0] fc_gi,

    input logic                   info_valid,
    input logic [ FRAME_ID_W-1:0] info_frame_id,
    input logic                   info_fc_fail,
    input logic [SYM_COUNT_W-1:0] info_sym_count,
    input logic [       GI_W-1:0] info_gi,
    input logic                   info_sound,

    input  logic fft_gnt,
    output logic fft_req,
    input  logic bank_ready,
    output logic bank_take,

    // Accepted FFT input samples and their token
    output logic                          fft_take,
    output logic signed [           15:0] fft_re,
    output logic signed [           15:0] fft_im,
    output logic                          fft_last,
    output logic                          fft_drain,
    output logic        [            2:0] tok_kind,
    output logic        [ FRAME_ID_W-1:0] tok_frame_id,
    output logic        [SYM_COUNT_W-1:0] tok_sym_idx,
    output logic        [       GI_W-1:0] tok_gi,
    output logic                          tok_last,
    output logic                          tok_erased,
    output logic signed [SAMPLE_OFFSET_W-1:0] tok_sample_offset,
    output logic signed [  FFT_EXP_W-1:0] tok_exponent,

    output logic               sco_valid,
    output logic signed [15:0] sco_q,

    input logic               period_wr_valid,
    input logic               period_wr_active,
    input logic        [ 8:0] period_wr_addr,
    input logic signed [15:0] period_wr_sample,
    input logic               mask_swap,
    input logic        [143:0] syncp_keep,
    input logic        [  3:0] syncp_level,
    input logic               preamble_ready,

    input  logic                  prs_slot,
    output logic                  prs_detect,
    output logic                  cs_busy,
    output logic                  frame_end,
    output logic [FRAME_ID_W-1:0] frame_end_id,
    output logic                  frame_drop,
    output logic [FRAME_ID_W-1:0] frame_drop_id,
    output logic                  fft_idle,
    output logic                  search_first  // the sample being written starts a search
);

  frame_tok_t         frame_tok;
  fft_tok_t           in_tok;
  fft_tok_t           out_tok;
  logic               in_valid;
  logic               in_ready;
  logic               out_valid;
  logic signed [15:0] out_re;
  logic signed [15:0] out_im;
  logic        [11:0] out_bin;
  logic               out_last;
  logic               unused_sat;
  logic               unused_sco_id;

  always_comb begin
    frame_tok            = '0;
    frame_tok.frame_id   = info_frame_id;
    frame_tok.fc_fail    = info_fc_fail;
    frame_tok.sym_count  = info_sym_count;
    frame_tok.gi         = info_gi;
    frame_tok.frame_type = info_sound ? FRAME_SOUND : FRAME_DATA;
    frame_tok.map_slot   = 5'd3;
    frame_tok.band       = BAND_30M;
  end

  nks_rx_sync u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .afe_tick     (afe_tick),
      .adc_data     (adc_data),
      .afe_gain     (afe_gain),
      .fc_gi        (fc_gi),
      .frame_valid  (info_valid),
      .frame_tok    (frame_tok),
      .fft_req      (fft_req),
      .fft_gnt      (fft_gnt),
      .fft_valid    (in_valid),
      .fft_ready    (in_ready),
      .fft_re       (fft_re),
      .fft_im       (fft_im),
      .fft_last     (fft_last),
      .fft_tok      (in_tok),
      .fft_drain    (fft_drain),
      .bank_ready   (bank_ready),
      .bank_take    (bank_take),
      .fft_out_valid(out_valid),
      .fft_out_re   (out_re),
      .fft_out_im   (out_im),
      .fft_out_bin  (out_bin),
      .fft_out_last (out_last),
      .fft_out_tok  (out_tok),
      .sco_valid    (sco_valid),
      .sco_q        (sco_q),
      .sco_frame_id (),
      .period_wr_valid (period_wr_valid),
      .period_wr_active(period_wr_active),
      .period_wr_addr  (period_wr_addr),
      .period_wr_sample(period_wr_sample),
      .mask_swap       (mask_swap),
      .syncp_keep      (syncp_keep),
      .syncp_level     (syncp_level),
      .preamble_ready  (preamble_ready),
      .prs_slot     (prs_slot),
      .prs_detect   (prs_detect),
      .cs_busy      (cs_busy),
      .frame_end    (frame_end),
      .frame_drop   (frame_drop),
      .frame_drop_id(frame_drop_id),
      .frame_end_id (frame_end_id)
  );

  nks_fft u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_re    (fft_re),
      .in_im    (fft_im),
      .in_last  (fft_last),
      .in_tok   (in_tok),
      .drain    (fft_drain),
      .idle     (fft_idle),
      .out_valid(out_valid),
      .out_re   (out_re),
      .out_im   (out_im),
      .out_bin  (out_bin),
      .out_last (out_last),
      .out_sat  (unused_sat),
      .out_tok  (out_tok)
  );

  assign fft_take          = in_valid && in_ready;
  assign tok_kind          = in_tok.sym.kind;
  assign tok_frame_id      = in_tok.sym.frame_id;
  assign tok_sym_idx       = in_tok.sym.sym_idx;
  assign tok_gi            = in_tok.sym.gi;
  assign tok_last          = in_tok.sym.last;
  assign tok_erased        = in_tok.sym.erased;
  assign tok_sample_offset = in_tok.sym.sample_offset;
  assign tok_exponent      = in_tok.exponent;
  assign unused_sco_id     = 1'b0;
  assign search_first      = u_dut.write_en && u_dut.write_first;

endmodule
