// ROM under test with a table built from a formula that the harness also evaluates.
module nks_rom_tb_top #(
    parameter  int unsigned DEPTH  = 40,
    parameter  int unsigned WIDTH  = 12,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              en,
    input  logic [ADDR_W-1:0] addr,
    output logic [ WIDTH-1:0] rdata
);

  typedef logic [WIDTH-1:0] table_t[DEPTH];

  function automatic table_t build_table();
    table_t values;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      values[ADDR_W'(i)] = WIDTH'(i * i * 37 + i * 11 + 5);
    end
    return values;
  endfunction

  localparam table_t TABLE = build_table();

  nks_rom #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .TABLE(TABLE)
  ) u_rom (
      .clk  (clk),
      .en   (en),
      .addr (addr),
      .rdata(rdata)
  );

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !en);

endmodule
