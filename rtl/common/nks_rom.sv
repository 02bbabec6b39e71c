// Constant table with a registered read.
module nks_rom #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 16,
    parameter logic [WIDTH-1:0] TABLE[DEPTH] = '{default: '0},
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic [ADDR_W-1:0] addr,
    output logic [ WIDTH-1:0] rdata  // holds until the next read
);

  always_ff @(posedge clk) begin
    if (en) begin
      rdata <= TABLE[addr];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_controls_known :
  assert property (@(posedge clk) !$isunknown(en) && (!en || !$isunknown(addr)));

  // Only a depth short of a power of two leaves addresses out of range.
  if (DEPTH < 2 ** ADDR_W) begin : g_range_check
    a_addr_in_range :
    assert property (@(posedge clk) en |-> addr <= ADDR_W'(DEPTH - 1));
  end

endmodule
