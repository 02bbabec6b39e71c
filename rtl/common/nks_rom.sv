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

  // The table is padded with zeros to a power of two, so that no address reads
  // past its end in synthesis.
  localparam int unsigned SLOTS = 2 ** ADDR_W;

  typedef logic [WIDTH-1:0] padded_t[SLOTS];

  // Evaluated at elaboration only, so it has no run-time coverage
  // verilator coverage_off
  function automatic padded_t pad_table();
    padded_t padded;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      padded[ADDR_W'(i)] = (i < DEPTH) ? TABLE[ADDR_W'(i)] : '0;
    end
    return padded;
  endfunction
  // verilator coverage_on

  localparam padded_t PADDED = pad_table();

  always_ff @(posedge clk) begin
    if (en) begin
      rdata <= PADDED[addr];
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
