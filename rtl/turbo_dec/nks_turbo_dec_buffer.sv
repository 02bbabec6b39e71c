// One input LLR buffer: systematic A and B and both parities, each a RAM of eight-bank words.
module nks_turbo_dec_buffer #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    localparam int unsigned C = CFG.llr_acc_width
) (
    input logic clk,
    input logic rst_n,

    input logic decoding,  // read by the decoder, otherwise owned by the row pipeline

    // Decoder reads, data one cycle later
    input  logic                                       dec_read,
    input  logic                                       dec_parity2,
    input  logic [nks_turbo_dec_pkg::POS_W-1:0]        dec_addr,
    input  logic [nks_turbo_dec_pkg::POS_W-1:0]        dec_pos,
    output logic [                         7:0][C-1:0] sys_a,
    output logic [                         7:0][C-1:0] sys_b,
    output logic [                         7:0][C-1:0] parity,

    // Row pipeline word read, data one cycle later
    input  logic                                       row_read,
    input  logic [nks_turbo_dec_pkg::MEM_W-1:0]        row_read_mem,
    input  logic [nks_turbo_dec_pkg::POS_W-1:0]        row_read_addr,
    output logic [                         7:0][C-1:0] row_rdata,

    // Row pipeline word write
    input logic                                       row_write,
    input logic [nks_turbo_dec_pkg::MEM_W-1:0]        row_write_mem,
    input logic [nks_turbo_dec_pkg::POS_W-1:0]        row_write_addr,
    input logic [                         7:0][C-1:0] row_wdata
);

  import nks_turbo_dec_pkg::*;

  // ---------------------------------------------------------------------------
  // WORD RAMS
  // ---------------------------------------------------------------------------
  // Bank b of a word is window b. The decoder reads all eight banks of a RAM at
  // one address, and a table row writes four of them, so the row pipeline
  // writes whole words after reading them.
  logic [NUM_BANKS-1:0][C-1:0] rdata   [NUM_MEMS];
  logic [ NUM_MEMS-1:0]        mem_ren;
  logic [ NUM_MEMS-1:0]        mem_wen;

  for (genvar mem = 0; mem < NUM_MEMS; mem++) begin : g_mem
    logic             dec_use;
    logic [POS_W-1:0] raddr;

    if (mem < 2) begin : g_systematic
      assign dec_use = 1'b1;
      assign raddr   = decoding ? dec_addr : row_read_addr;
    end else begin : g_parity
      assign dec_use = dec_parity2 == (mem == 3);
      assign raddr   = decoding ? dec_pos : row_read_addr;
    end

    assign mem_ren[mem] = decoding ? dec_read && dec_use : row_read && row_read_mem == MEM_W'(mem);
    assign mem_wen[mem] = !decoding && row_write && row_write_mem == MEM_W'(mem);

    nks_turbo_dec_ram #(
        .DEPTH(MAX_WINDOW),
        .WIDTH(NUM_BANKS * C)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .wen  (mem_wen[mem]),
        .waddr(row_write_addr),
        .wdata(row_wdata),
        .ren  (mem_ren[mem]),
        .raddr(raddr),
        .rdata(rdata[mem])
    );
  end

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  logic             parity2_q;
  logic [MEM_W-1:0] row_mem_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity2_q <= 1'b0;
      row_mem_q <= '0;
    end else begin
      if (dec_read) begin
        parity2_q <= dec_parity2;
      end
      if (row_read) begin
        row_mem_q <= row_read_mem;
      end
    end
  end

  assign sys_a     = rdata[MEM_SYS_A];
  assign sys_b     = rdata[MEM_SYS_B];
  assign parity    = parity2_q ? rdata[MEM_PAR_2] : rdata[MEM_PAR_1];
  assign row_rdata = rdata[row_mem_q];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // DR-06: every RAM sees at most one read and one write a cycle, and the row
  // pipeline never touches the buffer under decode.
  a_no_row_access_while_decoding :
  assert property (@(posedge clk) disable iff (!rst_n) decoding |-> !row_read && !row_write);

  a_no_decoder_read_while_filling :
  assert property (@(posedge clk) disable iff (!rst_n) !decoding |-> !dec_read);

  a_row_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_write |-> row_write_addr < POS_W'(MAX_WINDOW));

endmodule
