// Ping-pong symbol buffer of the shaper: takes IFFT output into the free bank and serves two reads a cycle.
module nks_shaper_buffer #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    localparam int unsigned IN_W = CFG.fft_width,
    localparam int unsigned LEVEL_W = 16,
    localparam int unsigned ADDR_W = nks_pkg::FFT_LOG2
) (
    input logic clk,
    input logic rst_n,

    // IFFT output, never stalled
    input logic                     in_valid,
    input logic signed [  IN_W-1:0] in_re,
    input logic        [ADDR_W-1:0] in_bin,
    input logic                     in_last,
    input fft_tok_t                 in_tok,

    // Symbols held
    output logic [1:0] bank_full,
    output logic [1:0] bank_last,  // symbol is the last of its PPDU
    output logic [1:0][nks_pkg::GI_W-1:0] bank_gi,
    output logic [1:0][nks_pkg::FRAME_ID_W-1:0] bank_frame_id,
    input logic [1:0] bank_release,  // the symbol in the bank has been sent

    // Reads, one per bank, one-cycle latency
    input  logic [1:0]              read_en,
    input  logic [1:0][ ADDR_W-1:0] read_addr,
    output logic [1:0][LEVEL_W-1:0] read_data
);

  import nks_pkg::*;

  localparam int SHIFT_BIAS = 8;  // u = y * 2^(E + 8)
  localparam int WIDE_W = IN_W + 24;
  localparam logic signed [WIDE_W-1:0] LEVEL_MAX = WIDE_W'(32767);
  localparam logic signed [WIDE_W-1:0] LEVEL_MIN = -WIDE_W'(32768);

  // ---------------------------------------------------------------------------
  // INPUT REGISTER
  // ---------------------------------------------------------------------------
  logic                         take_valid;
  logic signed [      IN_W-1:0] take_re;
  logic        [    ADDR_W-1:0] take_bin;
  logic                         take_last;
  logic signed [ FFT_EXP_W-1:0] take_exponent;
  logic        [      GI_W-1:0] take_gi;
  logic                         take_sym_last;
  logic        [FRAME_ID_W-1:0] take_frame_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid <= 1'b0;
    end else begin
      take_valid <= in_valid && in_tok.inverse;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      take_re       <= in_re;
      take_bin      <= in_bin;
      take_last     <= in_last;
      take_exponent <= in_tok.exponent;
      take_gi       <= in_tok.sym.gi;
      take_sym_last <= in_tok.sym.last;
      take_frame_id <= in_tok.sym.frame_id;
    end
  end

  // ---------------------------------------------------------------------------
  // SCALE TO THE PRE-WINDOW LEVEL
  // ---------------------------------------------------------------------------
  logic signed [        6:0] shift;
  logic signed [ WIDE_W-1:0] widened;
  logic signed [ WIDE_W-1:0] scaled;
  logic        [LEVEL_W-1:0] level;

  assign shift   = 7'(take_exponent) + 7'(SHIFT_BIAS);
  assign widened = WIDE_W'(take_re);

  always_comb begin
    if (!shift[6]) begin
      scaled = widened <<< shift[4:0];
    end else begin
      // Right shift of 1 to 8 bits, halves rounded upwards
      scaled = (widened + (WIDE_W'(1) <<< (5'(-shift) - 5'd1))) >>> 5'(-shift);
    end
    if (scaled > LEVEL_MAX) begin
      level = LEVEL_W'(LEVEL_MAX);
    end else if (scaled < LEVEL_MIN) begin
      level = LEVEL_W'(LEVEL_MIN);
    end else begin
      level = LEVEL_W'(scaled);
    end
  end

  logic                  write_valid;
  logic [   LEVEL_W-1:0] write_level;
  logic [    ADDR_W-1:0] write_addr;
  logic                  write_last;
  logic [      GI_W-1:0] write_gi;
  logic                  write_sym_last;
  logic [FRAME_ID_W-1:0] write_frame_id;
  logic                  write_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= take_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      write_level    <= level;
      write_addr     <= take_bin;
      write_last     <= take_last;
      write_gi       <= take_gi;
      write_sym_last <= take_sym_last;
      write_frame_id <= take_frame_id;
    end
  end

  // ---------------------------------------------------------------------------
  // BANK STATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_bank    <= 1'b0;
      bank_full     <= '0;
      bank_last     <= '0;
      bank_gi       <= '0;
      bank_frame_id <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_release[b]) begin
          bank_full[b] <= 1'b0;
        end
      end
      if (write_valid && write_last) begin
        bank_full[write_bank]     <= 1'b1;
        bank_last[write_bank]     <= write_sym_last;
        bank_gi[write_bank]       <= write_gi;
        bank_frame_id[write_bank] <= write_frame_id;
        write_bank                <= !write_bank;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BANKS
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic              bank_write;
    logic              bank_en;
    logic [ADDR_W-1:0] bank_addr;

    assign bank_write = write_valid && write_bank == 1'(b);
    assign bank_en    = bank_write || read_en[b];
    assign bank_addr  = bank_write ? write_addr : read_addr[b];

    nks_ram_1rw #(
        .DEPTH(FFT_SIZE),
        .WIDTH(LEVEL_W)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (bank_en),
        .we   (bank_write),
        .addr (bank_addr),
        .wdata(write_level),
        .rdata(read_data[b])
    );

    a_no_read_while_written :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank_write && read_en[b]));

    a_no_write_to_full_bank :
    assert property (@(posedge clk) disable iff (!rst_n) bank_write |-> !bank_full[b]);
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_release_full_only :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_release & ~bank_full) == '0);

endmodule
