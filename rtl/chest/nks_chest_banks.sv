// Two-symbol frequency-domain buffer written by the FFT in bit-reversed order.
module nks_chest_banks #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    localparam int unsigned Y_W = CFG.fft_width,
    localparam int unsigned WORD_W = 2 * Y_W,
    localparam int unsigned ADDR_W = nks_pkg::CARRIER_W
) (
    input logic clk,
    input logic rst_n,

    // FFT output
    input logic                                fft_valid,
    input logic signed [              Y_W-1:0] fft_re,
    input logic signed [              Y_W-1:0] fft_im,
    input logic        [nks_pkg::FFT_LOG2-1:0] fft_bin,
    input logic                                fft_last,
    input fft_tok_t                            fft_tok,

    // Claims by the sync unit
    output logic bank_ready,
    input  logic bank_take,

    // Preamble estimate current when a bank fills
    input logic preamble_half,

    // Oldest full bank
    output logic                  head_valid,
    output fft_tok_t              head_tok,
    output logic                  head_half,
    input  logic                  head_release,
    input  logic                  read_en,
    input  logic     [ADDR_W-1:0] read_addr,
    output logic     [WORD_W-1:0] read_data,

    output logic empty
);

  import nks_pkg::*;

  // ---------------------------------------------------------------------------
  // BANK STATE
  // ---------------------------------------------------------------------------
  logic           started;
  logic     [1:0] credits;
  logic     [1:0] full;
  logic           fill_bank;
  logic           head_bank;
  fft_tok_t       bank_tok     [2];
  logic     [1:0] bank_half;
  logic           receive;
  logic           write_sample;
  logic           fill_done;

  assign receive = fft_valid && !fft_tok.inverse && fft_tok.sym.kind != SYM_PREAMBLE;
  assign write_sample = receive && !fft_bin[FFT_LOG2-1];
  assign fill_done = receive && fft_last;

  assign bank_ready = started && credits != 2'd0;
  assign head_valid = full[head_bank];
  assign head_tok = bank_tok[head_bank];
  assign head_half = bank_half[head_bank];
  assign empty = full == 2'b00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      credits <= 2'd2;
      full <= 2'b00;
      fill_bank <= 1'b0;
      head_bank <= 1'b0;
    end else begin
      started <= 1'b1;
      credits <= credits - 2'(bank_take) + 2'(head_release);
      if (fill_done) begin
        full[fill_bank] <= 1'b1;
        fill_bank <= !fill_bank;
      end
      if (head_release) begin
        full[head_bank] <= 1'b0;
        head_bank <= !head_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_done) begin
      bank_tok[fill_bank]  <= fft_tok;
      bank_half[fill_bank] <= preamble_half;
    end
  end

  // ---------------------------------------------------------------------------
  // BANK MEMORIES
  // ---------------------------------------------------------------------------
  logic [WORD_W-1:0] bank_rdata[2];
  logic              read_bank;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic write_here;
    logic read_here;

    assign write_here = write_sample && fill_bank == 1'(b);
    assign read_here  = read_en && head_bank == 1'(b);

    nks_ram_1rw #(
        .DEPTH(NUM_BINS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (write_here || read_here),
        .we   (write_here),
        .addr (write_here ? fft_bin[ADDR_W-1:0] : read_addr),
        .wdata({fft_im, fft_re}),
        .rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank <= 1'b0;
    end else if (read_en) begin
      read_bank <= head_bank;
    end
  end

  assign read_data = bank_rdata[read_bank];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_take_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) bank_take |-> bank_ready);

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= 2'd2);

  a_fill_into_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) receive |-> !full[fill_bank]);

  a_release_full_bank :
  assert property (@(posedge clk) disable iff (!rst_n) head_release |-> head_valid);

  a_read_full_bank :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> head_valid);

  a_no_port_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_sample && read_en |-> fill_bank != head_bank);

  a_claims_cover_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(credits) + 32'(full[0]) + 32'(full[1]) <= 32'd2);

endmodule
