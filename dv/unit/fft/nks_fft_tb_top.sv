// FFT with its block token opened into plain fields for the C++ harness.
module nks_fft_tb_top
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                          in_valid,
    output logic                          in_ready,
    input  logic signed [           15:0] in_re,
    input  logic signed [           15:0] in_im,
    input  logic                          in_last,
    input  logic        [ FRAME_ID_W-1:0] in_frame_id,
    input  logic        [SYM_COUNT_W-1:0] in_sym_idx,
    input  logic        [       GI_W-1:0] in_gi,
    input  logic                          in_inverse,
    input  logic signed [  FFT_EXP_W-1:0] in_exponent,

    input  logic drain,
    output logic idle,

    output logic                          out_valid,
    output logic signed [           15:0] out_re,
    output logic signed [           15:0] out_im,
    output logic        [           11:0] out_bin,
    output logic                          out_last,
    output logic                          out_sat,
    output logic        [ FRAME_ID_W-1:0] out_frame_id,
    output logic        [SYM_COUNT_W-1:0] out_sym_idx,
    output logic        [       GI_W-1:0] out_gi,
    output logic                          out_inverse,
    output logic signed [  FFT_EXP_W-1:0] out_exponent
);

  fft_tok_t in_tok;
  fft_tok_t out_tok;

  always_comb begin
    in_tok              = '0;
    in_tok.sym.frame_id = in_frame_id;
    in_tok.sym.kind     = SYM_PAYLOAD;
    in_tok.sym.sym_idx  = in_sym_idx;
    in_tok.sym.gi       = in_gi;
    in_tok.inverse      = in_inverse;
    in_tok.exponent     = in_exponent;
  end

  nks_fft u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_re    (in_re),
      .in_im    (in_im),
      .in_last  (in_last),
      .in_tok   (in_tok),
      .drain    (drain),
      .idle     (idle),
      .out_valid(out_valid),
      .out_re   (out_re),
      .out_im   (out_im),
      .out_bin  (out_bin),
      .out_last (out_last),
      .out_sat  (out_sat),
      .out_tok  (out_tok)
  );

  assign out_frame_id = out_tok.sym.frame_id;
  assign out_sym_idx  = out_tok.sym.sym_idx;
  assign out_gi       = out_tok.sym.gi;
  assign out_inverse  = out_tok.inverse;
  assign out_exponent = out_tok.exponent;

  logic unused_tok;
  assign unused_tok = ^out_tok;

endmodule
