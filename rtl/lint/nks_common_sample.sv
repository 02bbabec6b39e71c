// Common library at sample sizes, so that lint and synthesis read both storage paths of every wrapper.
module nks_common_sample
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n_async,

    // FIFO in flops
    input  logic          small_in_valid,
    output logic          small_in_ready,
    input  pb_tok_t       small_in_data,
    output logic          small_out_valid,
    input  logic          small_out_ready,
    output pb_tok_t       small_out_data,
    output logic    [2:0] small_count,
    output logic          small_full,
    output logic          small_empty,

    // FIFO through the register files
    input  logic        large_in_valid,
    output logic        large_in_ready,
    input  logic [15:0] large_in_data,
    output logic        large_out_valid,
    input  logic        large_out_ready,
    output logic [15:0] large_out_data,
    output logic [ 9:0] large_count,
    output logic        large_full,
    output logic        large_empty,

    // Register slice
    input  logic    slice_in_valid,
    output logic    slice_in_ready,
    input  sym_tok_t slice_in_data,
    output logic    slice_out_valid,
    input  logic    slice_out_ready,
    output sym_tok_t slice_out_data,

    // Single-port RAMs
    input  logic        ram_en,
    input  logic        ram_we,
    input  logic [12:0] ram_addr,
    input  logic [23:0] ram_wdata,
    output logic [23:0] big_rdata,
    output logic [23:0] small_rdata,

    // Dual-port RAM
    input  logic        rf_wen,
    input  logic [ 8:0] rf_waddr,
    input  logic [79:0] rf_wdata,
    input  logic        rf_ren,
    input  logic [ 8:0] rf_raddr,
    output logic [79:0] rf_rdata,

    // ROM
    input  logic       rom_en,
    input  logic [3:0] rom_addr,
    output logic [7:0] rom_rdata,

    // Synchronizer
    input  logic [1:0] pins_async,
    output logic [1:0] pins_sync,
    output logic       rst_n
);

  localparam logic [7:0] SQUARES[16] = '{
      8'd0,
      8'd1,
      8'd4,
      8'd9,
      8'd16,
      8'd25,
      8'd36,
      8'd49,
      8'd64,
      8'd81,
      8'd100,
      8'd121,
      8'd144,
      8'd169,
      8'd196,
      8'd225
  };

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  nks_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n_async),
      .rst_n_out(rst_n)
  );

  nks_sync_cell #(
      .WIDTH      (2),
      .RESET_VALUE(2'b10)
  ) u_pins_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(pins_async),
      .sync_out(pins_sync)
  );

  // ---------------------------------------------------------------------------
  // QUEUES
  // ---------------------------------------------------------------------------
  nks_fifo #(
      .T    (pb_tok_t),
      .DEPTH(6)
  ) u_small_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (small_in_valid),
      .in_ready (small_in_ready),
      .in_data  (small_in_data),
      .out_valid(small_out_valid),
      .out_ready(small_out_ready),
      .out_data (small_out_data),
      .count    (small_count),
      .full     (small_full),
      .empty    (small_empty)
  );

  nks_fifo #(
      .T    (logic [15:0]),
      .DEPTH(512)
  ) u_large_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (large_in_valid),
      .in_ready (large_in_ready),
      .in_data  (large_in_data),
      .out_valid(large_out_valid),
      .out_ready(large_out_ready),
      .out_data (large_out_data),
      .count    (large_count),
      .full     (large_full),
      .empty    (large_empty)
  );

  nks_skid #(
      .T(sym_tok_t)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slice_in_valid),
      .in_ready (slice_in_ready),
      .in_data  (slice_in_data),
      .out_valid(slice_out_valid),
      .out_ready(slice_out_ready),
      .out_data (slice_out_data)
  );

  // ---------------------------------------------------------------------------
  // MEMORIES
  // ---------------------------------------------------------------------------
  nks_ram_1rw #(
      .DEPTH(6000),
      .WIDTH(24)
  ) u_big_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(big_rdata)
  );

  nks_ram_1rw #(
      .DEPTH(128),
      .WIDTH(24)
  ) u_small_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en && ram_addr[12:7] == '0),
      .we   (ram_we),
      .addr (ram_addr[6:0]),
      .wdata(ram_wdata),
      .rdata(small_rdata)
  );

  nks_ram_1r1w #(
      .DEPTH(300),
      .WIDTH(80)
  ) u_regfile (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (rf_wen),
      .waddr(rf_waddr),
      .wdata(rf_wdata),
      .ren  (rf_ren),
      .raddr(rf_raddr),
      .rdata(rf_rdata)
  );

  nks_rom #(
      .DEPTH(16),
      .WIDTH(8),
      .TABLE(SQUARES)
  ) u_rom (
      .clk  (clk),
      .en   (rom_en),
      .addr (rom_addr),
      .rdata(rom_rdata)
  );


  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Output handshakes
  a_small_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      small_out_valid && !small_out_ready |=> small_out_valid && $stable(small_out_data));

  a_large_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      large_out_valid && !large_out_ready |=> large_out_valid && $stable(large_out_data));

  a_slice_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_out_valid && !slice_out_ready |=> slice_out_valid && $stable(slice_out_data));

  // Queue levels
  a_small_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      small_count <= 3'd6 && small_in_ready == !small_full && (!small_empty || !small_out_valid));

  a_large_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      large_count <= 10'd512 && large_in_ready == !large_full && (!large_empty || !large_out_valid));

  // Memory addresses within each array
  a_ram_address :
  assert property (@(posedge clk) disable iff (!rst_n) ram_en |-> ram_addr < 13'd6000);

  a_regfile_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!rf_wen || rf_waddr < 9'd300) && (!rf_ren || rf_raddr < 9'd300));

  a_rom_square :
  assert property (@(posedge clk) disable iff (!rst_n) rom_en |=> rom_rdata == 8'($past(rom_addr) * $past(rom_addr)));
`endif

endmodule
