// Window-deep RAM with one read and one write port, with the rows past the last power of two in flops.
module nks_turbo_dec_ram #(
    parameter  int unsigned DEPTH  = nks_turbo_dec_pkg::MAX_WINDOW,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              wen,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              ren,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata   // holds until the next read
);

  // A window of 260 rows would take a third row of macros for its last four
  // rows, so those rows are kept in a small array instead.
  localparam int unsigned MAIN_DEPTH = 2 ** (ADDR_W - 1);
  localparam int unsigned TAIL_DEPTH = DEPTH - MAIN_DEPTH;
  localparam int unsigned TAIL_ADDR_W = (TAIL_DEPTH > 1) ? $clog2(TAIL_DEPTH) : 1;

  // ---------------------------------------------------------------------------
  // MAIN ROWS
  // ---------------------------------------------------------------------------
  logic             main_wen;
  logic             main_ren;
  logic [WIDTH-1:0] main_rdata;

  assign main_wen = wen && !waddr[ADDR_W-1];
  assign main_ren = ren && !raddr[ADDR_W-1];

  nks_ram_1r1w #(
      .DEPTH(MAIN_DEPTH),
      .WIDTH(WIDTH)
  ) u_main (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (main_wen),
      .waddr(waddr[ADDR_W-2:0]),
      .wdata(wdata),
      .ren  (main_ren),
      .raddr(raddr[ADDR_W-2:0]),
      .rdata(main_rdata)
  );

  // ---------------------------------------------------------------------------
  // TAIL ROWS
  // ---------------------------------------------------------------------------
  logic             tail_wen;
  logic             tail_ren;
  logic [WIDTH-1:0] tail_rdata;

  assign tail_wen = wen && waddr[ADDR_W-1];
  assign tail_ren = ren && raddr[ADDR_W-1];

  nks_ram_1r1w #(
      .DEPTH(TAIL_DEPTH),
      .WIDTH(WIDTH)
  ) u_tail (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (tail_wen),
      .waddr(waddr[TAIL_ADDR_W-1:0]),
      .wdata(wdata),
      .ren  (tail_ren),
      .raddr(raddr[TAIL_ADDR_W-1:0]),
      .rdata(tail_rdata)
  );

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  logic tail_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_read_q <= 1'b0;
    end else if (ren) begin
      tail_read_q <= raddr[ADDR_W-1];
    end
  end

  assign rdata = tail_read_q ? tail_rdata : main_rdata;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  if (TAIL_DEPTH == 0 || TAIL_DEPTH * WIDTH > 4096) begin : g_shape_check
    $error("nks_turbo_dec_ram needs a depth just past a power of two");
  end

  a_waddr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) wen |-> waddr < ADDR_W'(DEPTH));

  a_raddr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) ren |-> raddr < ADDR_W'(DEPTH));

endmodule
