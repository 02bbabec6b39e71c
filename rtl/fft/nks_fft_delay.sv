// Feedback delay line of one FFT butterfly stage, moved once per advance.
module nks_fft_delay #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 33,
    parameter int unsigned RAM_MIN_DEPTH = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              advance,
    input  logic [ADDR_W-1:0] addr,     // position modulo DEPTH
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata     // word written DEPTH advances ago
);

  if (DEPTH >= RAM_MIN_DEPTH) begin : g_ram

    // -------------------------------------------------------------------------
    // EVEN AND ODD BANKS
    // -------------------------------------------------------------------------
    // Each advance writes the bank of the current address and reads the other
    // bank one address ahead. The read data waits in the bank's output register
    // until the next advance uses it, because a bank is read only every second
    // advance.
    localparam int unsigned BANK_DEPTH = DEPTH / 2;
    localparam int unsigned BANK_ADDR_W = ADDR_W - 1;

    logic [BANK_ADDR_W-1:0] write_row;
    logic [BANK_ADDR_W-1:0] read_row;
    logic [      WIDTH-1:0] bank_rdata[2];

    assign write_row = addr[ADDR_W-1:1];
    assign read_row  = write_row + BANK_ADDR_W'(addr[0]);

    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic                   bank_write;
      logic [BANK_ADDR_W-1:0] bank_addr;

      assign bank_write = addr[0] == 1'(b);
      assign bank_addr  = bank_write ? write_row : read_row;

      nks_ram_1rw #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WIDTH)
      ) u_bank (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (advance),
          .we   (bank_write),
          .addr (bank_addr),
          .wdata(wdata),
          .rdata(bank_rdata[b])
      );
    end

    assign rdata = bank_rdata[addr[0]];

  end else begin : g_flops

    // -------------------------------------------------------------------------
    // SHIFT REGISTER
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] line[DEPTH];

    always_ff @(posedge clk) begin
      if (advance) begin
        line[0] <= wdata;
        for (int i = 1; i < DEPTH; i++) begin
          line[i] <= line[i-1];
        end
      end
    end

    assign rdata = line[DEPTH-1];

    logic unused_addr;
    assign unused_addr = ^addr;

  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("nks_fft_delay needs a power-of-two DEPTH");
  end

  a_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> !$isunknown(addr));

endmodule
