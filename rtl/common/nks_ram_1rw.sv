// Single-port RAM with one-cycle read latency, mapped onto platform macros in synthesis.
module nks_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata   // holds until the next read
);

  // ---------------------------------------------------------------------------
  // MACRO CHOICE
  // ---------------------------------------------------------------------------
  // Arrays over 4,096 bits are tiled from the platform's single-port macros.
  // The tile is the one with the smallest total footprint, counted with the
  // 2 um placement halo on every side, in units of 0.01 um^2.
  localparam int unsigned NUM_MACROS = 6;
  localparam int unsigned MACRO_DEPTH[NUM_MACROS] = '{2048, 256, 64, 256, 256, 128};
  localparam int unsigned MACRO_WIDTH[NUM_MACROS] = '{39, 256, 256, 32, 34, 64};
  localparam int unsigned MACRO_AREA[NUM_MACROS] = '{415070, 327800, 189230, 56856, 59478, 53043};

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
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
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
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [      ROW_W-1:0] row;
    logic [       ROWS-1:0] row_en;

    assign wdata_wide = WIDE_W'(wdata);

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row;  // row of the last read, steers rdata

      assign tile_addr = addr[TILE_ADDR_W-1:0];
      assign row = addr[ADDR_W-1:TILE_ADDR_W];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_row <= '0;
        end else if (en && !we) begin
          read_row <= row;
        end
      end

      assign rdata = row_rdata[read_row][WIDTH-1:0];
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_W'(addr);
      assign row = '0;
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_spare_row
      assign row_rdata[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_en[r] = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_wide[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (SEL)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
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
      en
  ) && (!en || !$isunknown(
      {we, addr}
  )));

  // Only a depth short of a power of two leaves addresses out of range.
  if (DEPTH < 2 ** ADDR_W) begin : g_range_check
    a_addr_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) en |-> addr <= ADDR_W'(DEPTH - 1));
  end

endmodule
