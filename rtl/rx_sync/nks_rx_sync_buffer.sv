// Sample buffer of the receive synchronizer, two single-port banks by sample parity.
module nks_rx_sync_buffer #(
    parameter  int unsigned DEPTH  = 8192,
    parameter  int unsigned WIDTH  = 13,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Sample write
    input logic              write_en,
    input logic [ADDR_W-1:0] write_addr,
    input logic [ WIDTH-1:0] write_data,

    // Block reads, taken when the bank is free. A pair reads an even address
    // and the next one, one from each bank.
    input  logic              block_en,
    input  logic              block_pair,
    output logic              block_grant,
    output logic              block_pair_grant,  // both samples of the pair were read
    input  logic [ADDR_W-1:0] block_addr,

    output logic [WIDTH-1:0] block_data,
    output logic [WIDTH-1:0] block_data_even,  // both halves of a pair
    output logic [WIDTH-1:0] block_data_odd,
    output logic             block_rvalid
);

  localparam int unsigned BANK_DEPTH = DEPTH / 2;
  localparam int unsigned BANK_ADDR_W = ADDR_W - 1;

  // ---------------------------------------------------------------------------
  // BANK ARBITRATION
  // ---------------------------------------------------------------------------
  logic [1:0] busy;
  logic [1:0] bank_en;
  logic [1:0] bank_we;
  logic [BANK_ADDR_W-1:0] bank_addr[2];
  logic [WIDTH-1:0] bank_rdata[2];
  logic block_bank;

  always_comb begin
    busy = '0;
    if (write_en) busy[write_addr[0]] = 1'b1;
  end

  // A pair that finds its odd bank busy is read as a single sample.
  assign block_grant = block_en && !busy[block_addr[0]];
  assign block_pair_grant = block_grant && block_pair && !busy[1];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      bank_en[b]   = 1'b0;
      bank_we[b]   = 1'b0;
      bank_addr[b] = block_addr[ADDR_W-1:1];
      if (write_en && write_addr[0] == 1'(b)) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = write_addr[ADDR_W-1:1];
      end else if (block_grant && (block_pair_grant || block_addr[0] == 1'(b))) begin
        bank_en[b] = 1'b1;
      end
    end

    nks_ram_1rw #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(write_data),
        .rdata(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // READ RETURN
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_bank   <= 1'b0;
      block_rvalid <= 1'b0;
    end else begin
      block_rvalid <= block_grant;
      if (block_grant) begin
        block_bank <= block_addr[0];
      end
    end
  end

  assign block_data = bank_rdata[block_bank];
  assign block_data_even = bank_rdata[0];
  assign block_data_odd = bank_rdata[1];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // A sample write always takes its bank, so the buffer never drops a sample.
  a_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_en |-> bank_en[write_addr[0]] && bank_we[write_addr[0]]);

  a_pair_even :
  assert property (@(posedge clk) disable iff (!rst_n) block_en && block_pair |-> !block_addr[0]);

  a_block_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_grant |-> !(write_en && write_addr[0] == block_addr[0]));

endmodule
