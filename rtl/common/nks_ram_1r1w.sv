// RAM with one read and one write port and one-cycle read latency, mapped onto platform register files in synthesis.
module nks_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

  // ---------------------------------------------------------------------------
  // MACRO CHOICE
  // ---------------------------------------------------------------------------
  // Arrays over 4,096 bits are tiled from the platform's register files. The
  // tile is the one with the smallest total footprint, counted with the 2 um
  // placement halo on every side, in units of 0.01 um^2.
  localparam int unsigned NUM_MACROS = 3;
  localparam int unsigned MACRO_DEPTH[NUM_MACROS] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTH[NUM_MACROS] = '{64, 64, 46};
  localparam int unsigned MACRO_AREA[NUM_MACROS] = '{46474, 39552, 20966};

  localparam int unsigned SEL_W = $clog2(NUM_MACROS);

`ifdef SYNTHESIS
  localparam bit USE_MACROS = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // Evaluated during elaboration only, never in simulation, so kept out of coverage
  // verilator coverage_off
  function automatic int unsigned pick_macro();
    int unsigned best_cost = 0;
    int unsigned best = 0;
    for (int unsigned i = 0; i < NUM_MACROS; i++) begin
      logic [SEL_W-1:0] index = SEL_W'(i);
      int unsigned rows = (DEPTH + MACRO_DEPTH[index] - 1) / MACRO_DEPTH[index];
      int unsigned columns = (WIDTH + MACRO_WIDTH[index] - 1) / MACRO_WIDTH[index];
      int unsigned cost = rows * columns * MACRO_AREA[index];
      if (i == 0 || cost < best_cost) begin
        best_cost = cost;
        best = i;
      end
    end
    return best;
  endfunction
  // verilator coverage_on

  if (!USE_MACROS) begin : g_array

    // -------------------------------------------------------------------------
    // BEHAVIOURAL ARRAY
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wen) begin
        mem[waddr] <= wdata;
      end
      if (ren) begin
        rdata <= mem[raddr];
      end
    end

  end else begin : g_macros

    // -------------------------------------------------------------------------
    // MACRO TILES
    // -------------------------------------------------------------------------
    localparam int unsigned SEL = pick_macro();
    localparam int unsigned TILE_DEPTH = MACRO_DEPTH[SEL];
    localparam int unsigned TILE_WIDTH = MACRO_WIDTH[SEL];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_W = COLUMNS * TILE_WIDTH;
    localparam int unsigned ROW_SLOTS = 2 ** ROW_W;  // unused rows read as zero

    logic [     WIDE_W-1:0] wdata_wide;
    logic [     WIDE_W-1:0] row_rdata  [ROW_SLOTS];
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [      ROW_W-1:0] write_row;
    logic [      ROW_W-1:0] read_row;
    logic [       ROWS-1:0] row_wen;
    logic [       ROWS-1:0] row_ren;

    assign wdata_wide = WIDE_W'(wdata);

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] last_read_row;  // steers rdata

      assign tile_waddr = waddr[TILE_ADDR_W-1:0];
      assign tile_raddr = raddr[TILE_ADDR_W-1:0];
      assign write_row  = waddr[ADDR_W-1:TILE_ADDR_W];
      assign read_row   = raddr[ADDR_W-1:TILE_ADDR_W];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_read_row <= '0;
        end else if (ren) begin
          last_read_row <= read_row;
        end
      end

      assign rdata = row_rdata[last_read_row][WIDTH-1:0];
    end else begin : g_one_row
      assign tile_waddr = TILE_ADDR_W'(waddr);
      assign tile_raddr = TILE_ADDR_W'(raddr);
      assign write_row = '0;
      assign read_row = '0;
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_spare_row
      assign row_rdata[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_wen[r] = wen && (write_row == ROW_W'(r));
      assign row_ren[r] = ren && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_wide[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (SEL)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_ren[r]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (row_wen[r]),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_ren[r]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (row_wen[r]),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_ren[r]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (row_wen[r]),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wen, ren}
  ) && (!wen || !$isunknown(
      waddr
  )) && (!ren || !$isunknown(
      raddr
  )));

  // A read of the address being written gets old data from the array and is
  // undefined on the register files, so callers must keep the two apart.
  a_no_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(wen && ren && waddr == raddr));

  // Only a depth short of a power of two leaves addresses out of range.
  if (DEPTH < 2 ** ADDR_W) begin : g_range_check
    a_waddr_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) wen |-> waddr <= ADDR_W'(DEPTH - 1));

    a_raddr_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) ren |-> raddr <= ADDR_W'(DEPTH - 1));
  end

endmodule
