// Shared FFT input: grants the transform to the transmitter or the receiver.
module nks_top_fft_arb #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    localparam int unsigned WIDTH = CFG.fft_width
) (
    input logic clk,
    input logic rst_n,

    // Direction from the channel-access engine
    input logic tx_want,
    input logic rx_hold,  // a sizing is near, grant no new receive block

    // Mapper
    input  logic                    tx_valid,
    output logic                    tx_ready,
    input  logic signed [WIDTH-1:0] tx_re,
    input  logic signed [WIDTH-1:0] tx_im,
    input  logic                    tx_last,
    input  fft_tok_t                tx_tok,
    input  logic                    tx_drain,

    // Sync unit
    input  logic                    rx_req,
    output logic                    rx_gnt,
    input  logic                    rx_valid,
    output logic                    rx_ready,
    input  logic signed [WIDTH-1:0] rx_re,
    input  logic signed [WIDTH-1:0] rx_im,
    input  logic                    rx_last,
    input  fft_tok_t                rx_tok,
    input  logic                    rx_drain,

    // FFT input
    output logic                    fft_valid,
    input  logic                    fft_ready,
    output logic signed [WIDTH-1:0] fft_re,
    output logic signed [WIDTH-1:0] fft_im,
    output logic                    fft_last,
    output fft_tok_t                fft_tok,
    output logic                    fft_drain,
    input  logic                    fft_idle,

    output logic tx_owner
);

  // ---------------------------------------------------------------------------
  // OWNERSHIP
  // ---------------------------------------------------------------------------
  // The transmitter keeps the FFT from the first grant until the engine stops
  // asking and the last symbol has drained. The receiver keeps it while its
  // request is up. Neither side takes it from the other before fft_idle, so
  // no block ever changes direction inside the pipeline. A receive block that
  // is already granted when rx_hold rises runs to its end.
  logic rx_owner;
  logic tx_open;  // mapper block under way
  logic tx_busy;
  logic tx_take;
  logic tx_give;
  logic rx_take;

  assign tx_busy = tx_open || tx_valid;
  assign tx_take = !tx_owner && !rx_owner && tx_want && fft_idle;
  assign tx_give = tx_owner && !tx_want && !tx_busy && fft_idle;
  assign rx_take = !tx_owner && !rx_owner && !tx_want && !rx_hold && rx_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_owner <= 1'b0;
      rx_owner <= 1'b0;
    end else begin
      if (tx_take) begin
        tx_owner <= 1'b1;
      end else if (tx_give) begin
        tx_owner <= 1'b0;
      end

      if (rx_take) begin
        rx_owner <= 1'b1;
      end else if (!rx_req) begin
        rx_owner <= 1'b0;
      end
    end
  end

  assign rx_gnt = rx_owner;

  // ---------------------------------------------------------------------------
  // BLOCK TRACKING
  // ---------------------------------------------------------------------------
  logic tx_fire;
  logic rx_fire;

  assign tx_fire = tx_valid && tx_ready;
  assign rx_fire = rx_valid && rx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_open <= 1'b0;
    end else if (tx_fire) begin
      tx_open <= !tx_last;
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT MUX
  // ---------------------------------------------------------------------------
  assign tx_ready = tx_owner && fft_ready;
  assign rx_ready = rx_owner && fft_ready;

  always_comb begin
    if (tx_owner) begin
      fft_valid = tx_valid;
      fft_re    = tx_re;
      fft_im    = tx_im;
      fft_last  = tx_last;
      fft_tok   = tx_tok;
    end else begin
      fft_valid = rx_owner && rx_valid;
      fft_re    = rx_re;
      fft_im    = rx_im;
      fft_last  = rx_last;
      fft_tok   = rx_tok;
    end
  end

  assign fft_drain = (tx_owner && tx_drain) || (rx_owner && rx_drain);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(tx_owner && rx_owner));

  a_switch_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(tx_owner) |-> $past(fft_idle));

  a_rx_valid_with_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> rx_gnt);

  a_no_grant_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rx_hold && !rx_owner |=> !rx_owner);

  a_rx_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n) rx_owner && rx_req |=> rx_owner);

  a_rx_blocks_whole :
  assert property (@(posedge clk) disable iff (!rst_n) rx_fire && !rx_last |=> rx_owner);

  a_tx_drain_from_owner :
  assert property (@(posedge clk) disable iff (!rst_n) tx_drain |-> tx_owner);

  a_rx_drain_from_owner :
  assert property (@(posedge clk) disable iff (!rst_n) rx_drain |-> rx_owner);

  a_inverse_by_owner :
  assert property (@(posedge clk) disable iff (!rst_n) fft_valid |-> fft_tok.inverse == tx_owner);

  a_tx_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_re
  ) && $stable(
      tx_last
  ));

endmodule
