// Shaper with its struct ports flattened for the C++ harness.
module nks_shaper_tb_top
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  cmd_valid,
    output logic                  cmd_ready,
    input  logic                  cmd_prs,
    input  logic [FRAME_ID_W-1:0] cmd_frame_id,

    input logic                         in_valid,
    input logic signed [          15:0] in_re,
    input logic        [  FFT_LOG2-1:0] in_bin,
    input logic                         in_last,
    input logic                         in_inverse,
    input logic signed [ FFT_EXP_W-1:0] in_exponent,
    input logic        [FRAME_ID_W-1:0] in_frame_id,
    input logic        [      GI_W-1:0] in_gi,
    input logic                         in_sym_last,

    output logic bank_ready,
    input logic bank_take,
    output logic sym_deadline,
    output logic [FRAME_ID_W-1:0] deadline_frame_id,

    input  logic               afe_tick,
    output logic signed [11:0] dac_data,
    output logic               tx_active,
    output logic               done,
    output logic               late_cut,

    input logic period_build,
    input logic [NUM_BINS/8-1:0] mask_staged,  // bit 0 of each group, the SYNCP carrier 8g
    output logic period_built,
    input logic mask_swap,
    output logic preamble_ready,
    output logic shaper_idle,
    output logic period_wr_valid,
    output logic period_wr_active,
    output logic [8:0] period_wr_addr,
    output logic signed [15:0] period_wr_sample
);

  shaper_cmd_t                       cmd;
  fft_tok_t                          in_tok;
  logic        [NUM_BINS/8-1:0][7:0] mask_groups;

  always_comb begin
    cmd                 = '0;
    cmd.kind            = cmd_prs ? SHAPER_PRS : SHAPER_PPDU;
    cmd.frame_id        = cmd_frame_id;
    in_tok              = '0;
    in_tok.inverse      = in_inverse;
    in_tok.exponent     = in_exponent;
    in_tok.sym.frame_id = in_frame_id;
    in_tok.sym.gi       = in_gi;
    in_tok.sym.last     = in_sym_last;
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
      .in_valid         (in_valid),
      .in_re            (in_re),
      .in_bin           (in_bin),
      .in_last          (in_last),
      .in_tok           (in_tok),
      .bank_ready       (bank_ready),
      .bank_take        (bank_take),
      .sym_deadline     (sym_deadline),
      .deadline_frame_id(deadline_frame_id),
      .afe_tick         (afe_tick),
      .dac_data         (dac_data),
      .tx_active        (tx_active),
      .done             (done),
      .late_cut         (late_cut),
      .period_build     (period_build),
      .mask_staged      (mask_groups),
      .period_built     (period_built),
      .mask_swap        (mask_swap),
      .preamble_ready   (preamble_ready),
      .shaper_idle      (shaper_idle),
      .period_wr_valid  (period_wr_valid),
      .period_wr_active (period_wr_active),
      .period_wr_addr   (period_wr_addr),
      .period_wr_sample (period_wr_sample)
  );

endmodule
