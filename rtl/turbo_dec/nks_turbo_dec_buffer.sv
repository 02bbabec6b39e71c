// One input LLR buffer: systematic A and B and both parities, eight window banks each.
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

    // Row pipeline read, data one cycle later
    input  logic                                       row_read,
    input  logic [nks_turbo_dec_pkg::MEM_W-1:0]        row_read_mem,
    input  logic                                       row_read_half,
    input  logic [nks_turbo_dec_pkg::POS_W-1:0]        row_read_addr,
    output logic [                         3:0][C-1:0] row_rdata,

    // Row pipeline write
    input logic                                       row_write,
    input logic [nks_turbo_dec_pkg::MEM_W-1:0]        row_write_mem,
    input logic                                       row_write_half,
    input logic [nks_turbo_dec_pkg::POS_W-1:0]        row_write_addr,
    input logic [                         3:0][C-1:0] row_wdata
);

  import nks_turbo_dec_pkg::*;

  // ---------------------------------------------------------------------------
  // BANKS
  // ---------------------------------------------------------------------------
  logic [C-1:0] rdata[NUM_MEMS][NUM_BANKS];
  logic [NUM_MEMS-1:0][NUM_BANKS-1:0] bank_ren;
  logic [NUM_MEMS-1:0][NUM_BANKS-1:0] bank_wen;

  for (genvar mem = 0; mem < NUM_MEMS; mem++) begin : g_mem
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      logic             dec_use;
      logic [POS_W-1:0] raddr;

      if (mem < 2) begin : g_systematic
        assign dec_use = 1'b1;
      end else begin : g_parity
        assign dec_use = dec_parity2 == (mem == 3);
      end

      assign bank_ren[mem][bank] = decoding ? dec_read && dec_use :
          row_read && row_read_mem == MEM_W'(mem) && row_read_half == bank[0];
      assign bank_wen[mem][bank] = !decoding && row_write && row_write_mem == MEM_W'(mem)
          && row_write_half == bank[0];

      if (mem < 2) begin : g_systematic_addr
        assign raddr = decoding ? dec_addr : row_read_addr;
      end else begin : g_parity_addr
        assign raddr = decoding ? dec_pos : row_read_addr;
      end

      nks_ram_1r1w #(
          .DEPTH(MAX_WINDOW),
          .WIDTH(C)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .wen  (bank_wen[mem][bank]),
          .waddr(row_write_addr),
          .wdata(row_wdata[bank/2]),
          .ren  (bank_ren[mem][bank]),
          .raddr(raddr),
          .rdata(rdata[mem][bank])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  logic             parity2_q;
  logic [MEM_W-1:0] row_mem_q;
  logic             row_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity2_q  <= 1'b0;
      row_mem_q  <= '0;
      row_half_q <= 1'b0;
    end else begin
      if (dec_read) begin
        parity2_q <= dec_parity2;
      end
      if (row_read) begin
        row_mem_q  <= row_read_mem;
        row_half_q <= row_read_half;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      sys_a[bank]  = rdata[MEM_SYS_A][bank];
      sys_b[bank]  = rdata[MEM_SYS_B][bank];
      parity[bank] = parity2_q ? rdata[MEM_PAR_2][bank] : rdata[MEM_PAR_1][bank];
    end
    for (int column = 0; column < 4; column++) begin
      row_rdata[column] = rdata[row_mem_q][2*column+int'(row_half_q)];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // DR-06: every bank sees at most one read and one write a cycle, and the row
  // pipeline never touches the buffer under decode.
  a_no_row_access_while_decoding :
  assert property (@(posedge clk) disable iff (!rst_n) decoding |-> !row_read && !row_write);

  a_no_decoder_read_while_filling :
  assert property (@(posedge clk) disable iff (!rst_n) !decoding |-> !dec_read);

  a_row_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_write |-> row_write_addr < POS_W'(MAX_WINDOW));

endmodule
