// Shared FFT with its arbiter and output router, struct ports flattened for the C++ harness.
module nks_top_fft_tb_top
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic tx_want,
    input logic rx_hold,

    input  logic                   tx_valid,
    output logic                   tx_ready,
    input  logic                   tx_last,
    input  logic [SYM_COUNT_W-1:0] tx_seq,
    input  logic                   tx_drain,

    input  logic                   rx_req,
    output logic                   rx_gnt,
    input  logic                   rx_valid,
    output logic                   rx_ready,
    input  logic                   rx_last,
    input  logic [SYM_COUNT_W-1:0] rx_seq,
    input  logic [            2:0] rx_kind,
    input  logic                   rx_drain,

    output logic                   fft_idle,
    output logic                   tx_owner,
    output logic                   shaper_valid,
    output logic                   chest_valid,
    output logic                   sync_valid,
    output logic                   out_last,
    output logic                   out_inverse,
    output logic [SYM_COUNT_W-1:0] out_seq,
    output logic [            2:0] out_kind
);

  fft_tok_t tx_tok;
  fft_tok_t rx_tok;

  always_comb begin
    tx_tok             = '0;
    tx_tok.inverse     = 1'b1;
    tx_tok.exponent    = -5'sd7;
    tx_tok.sym.kind    = SYM_PAYLOAD;
    tx_tok.sym.sym_idx = tx_seq;

    rx_tok             = '0;
    rx_tok.exponent    = -5'sd4;
    rx_tok.sym.kind    = sym_kind_e'(rx_kind);
    rx_tok.sym.sym_idx = rx_seq;
  end

  logic                                fft_valid;
  logic                                fft_ready;
  logic signed [NKS_CFG.fft_width-1:0] fft_re;
  logic signed [NKS_CFG.fft_width-1:0] fft_im;
  logic                                fft_last;
  fft_tok_t                            fft_tok;
  logic                                fft_drain;
  logic                                out_valid;
  logic signed [NKS_CFG.fft_width-1:0] unused_out_re;
  logic signed [NKS_CFG.fft_width-1:0] unused_out_im;
  logic        [         FFT_LOG2-1:0] unused_out_bin;
  logic                                unused_out_sat;
  fft_tok_t                            out_tok;

  nks_top_fft_arb u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .tx_want  (tx_want),
      .rx_hold  (rx_hold),
      .tx_valid (tx_valid),
      .tx_ready (tx_ready),
      .tx_re    ('0),
      .tx_im    ('0),
      .tx_last  (tx_last),
      .tx_tok   (tx_tok),
      .tx_drain (tx_drain),
      .rx_req   (rx_req),
      .rx_gnt   (rx_gnt),
      .rx_valid (rx_valid),
      .rx_ready (rx_ready),
      .rx_re    ('0),
      .rx_im    ('0),
      .rx_last  (rx_last),
      .rx_tok   (rx_tok),
      .rx_drain (rx_drain),
      .fft_valid(fft_valid),
      .fft_ready(fft_ready),
      .fft_re   (fft_re),
      .fft_im   (fft_im),
      .fft_last (fft_last),
      .fft_tok  (fft_tok),
      .fft_drain(fft_drain),
      .fft_idle (fft_idle),
      .tx_owner (tx_owner)
  );

  nks_fft u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fft_valid),
      .in_ready (fft_ready),
      .in_re    (fft_re),
      .in_im    (fft_im),
      .in_last  (fft_last),
      .in_tok   (fft_tok),
      .drain    (fft_drain),
      .idle     (fft_idle),
      .out_valid(out_valid),
      .out_re   (unused_out_re),
      .out_im   (unused_out_im),
      .out_bin  (unused_out_bin),
      .out_last (out_last),
      .out_sat  (unused_out_sat),
      .out_tok  (out_tok)
  );

  nks_top_fft_route u_route (
      .clk         (clk),
      .rst_n       (rst_n),
      .fft_valid   (out_valid),
      .fft_last    (out_last),
      .fft_inverse (out_tok.inverse),
      .fft_kind    (out_tok.sym.kind),
      .shaper_valid(shaper_valid),
      .chest_valid (chest_valid),
      .sync_valid  (sync_valid)
  );

  assign out_inverse = out_tok.inverse;
  assign out_seq     = out_tok.sym.sym_idx;
  assign out_kind    = out_tok.sym.kind;

endmodule
