// Three PB buffers, each a natural-read and an interleaved-read copy of the same words.
module nks_tx_bits_buffers (
    input logic clk,
    input logic rst_n,

    input logic                                    write_en,
    input logic [     nks_tx_bits_pkg::SLOT_W-1:0] write_slot,
    input logic [nks_tx_bits_pkg::WORD_ADDR_W-1:0] write_addr,
    input logic [     nks_tx_bits_pkg::WORD_W-1:0] write_data,

    input  logic [     nks_tx_bits_pkg::SLOT_W-1:0] prepass_slot,
    input  logic                                    prepass_natural_en,
    input  logic [nks_tx_bits_pkg::WORD_ADDR_W-1:0] prepass_natural_addr,
    output logic [     nks_tx_bits_pkg::WORD_W-1:0] prepass_natural_word,
    input  logic                                    prepass_interleaved_en,
    input  logic [nks_tx_bits_pkg::WORD_ADDR_W-1:0] prepass_interleaved_addr,
    output logic [     nks_tx_bits_pkg::WORD_W-1:0] prepass_interleaved_word,

    input  logic [     nks_tx_bits_pkg::SLOT_W-1:0] encode_slot,
    input  logic                                    encode_natural_en,
    input  logic [nks_tx_bits_pkg::WORD_ADDR_W-1:0] encode_natural_addr,
    output logic [     nks_tx_bits_pkg::WORD_W-1:0] encode_natural_word,
    input  logic                                    encode_interleaved_en,
    input  logic [nks_tx_bits_pkg::WORD_ADDR_W-1:0] encode_interleaved_addr,
    output logic [     nks_tx_bits_pkg::WORD_W-1:0] encode_interleaved_word
);

  import nks_tx_bits_pkg::*;

  logic [NUM_SLOTS-1:0][WORD_W-1:0] natural_rdata;
  logic [NUM_SLOTS-1:0][WORD_W-1:0] interleaved_rdata;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic                   write_hit;
    logic                   prepass_natural_hit;
    logic                   prepass_interleaved_hit;
    logic                   encode_natural_hit;
    logic                   encode_interleaved_hit;
    logic [WORD_ADDR_W-1:0] natural_addr;
    logic [WORD_ADDR_W-1:0] interleaved_addr;

    assign write_hit = write_en && write_slot == SLOT_W'(s);
    assign prepass_natural_hit = prepass_natural_en && prepass_slot == SLOT_W'(s);
    assign prepass_interleaved_hit = prepass_interleaved_en && prepass_slot == SLOT_W'(s);
    assign encode_natural_hit = encode_natural_en && encode_slot == SLOT_W'(s);
    assign encode_interleaved_hit = encode_interleaved_en && encode_slot == SLOT_W'(s);

    assign natural_addr = write_hit ? write_addr :
        prepass_natural_hit ? prepass_natural_addr : encode_natural_addr;
    assign interleaved_addr = write_hit ? write_addr :
        prepass_interleaved_hit ? prepass_interleaved_addr : encode_interleaved_addr;

    nks_ram_1rw #(
        .DEPTH(PB_WORDS_MAX),
        .WIDTH(WORD_W)
    ) u_natural (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (write_hit || prepass_natural_hit || encode_natural_hit),
        .we   (write_hit),
        .addr (natural_addr),
        .wdata(write_data),
        .rdata(natural_rdata[s])
    );

    nks_ram_1rw #(
        .DEPTH(PB_WORDS_MAX),
        .WIDTH(WORD_W)
    ) u_interleaved (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (write_hit || prepass_interleaved_hit || encode_interleaved_hit),
        .we   (write_hit),
        .addr (interleaved_addr),
        .wdata(write_data),
        .rdata(interleaved_rdata[s])
    );

    // One owner a slot: the loader, the pre-pass or the encoder.
    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {
          write_hit,
          prepass_natural_hit || prepass_interleaved_hit,
          encode_natural_hit || encode_interleaved_hit
        }
    ));
  end

  always_comb begin
    prepass_natural_word     = '0;
    prepass_interleaved_word = '0;
    encode_natural_word      = '0;
    encode_interleaved_word  = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (prepass_slot == SLOT_W'(s)) begin
        prepass_natural_word     = natural_rdata[s];
        prepass_interleaved_word = interleaved_rdata[s];
      end
      if (encode_slot == SLOT_W'(s)) begin
        encode_natural_word     = natural_rdata[s];
        encode_interleaved_word = interleaved_rdata[s];
      end
    end
  end


  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The read words are selected by the slot in the cycle after the read, so a
  // reader keeps its slot for that cycle.
`ifndef SYNTHESIS
  logic prepass_read;
  logic encode_read;

  assign prepass_read = prepass_natural_en || prepass_interleaved_en;
  assign encode_read  = encode_natural_en || encode_interleaved_en;

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_en |-> 32'(write_slot) < NUM_SLOTS && 32'(write_addr) < PB_WORDS_MAX);

  a_prepass_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      prepass_read |-> 32'(prepass_slot) < NUM_SLOTS &&
      (!prepass_natural_en || 32'(prepass_natural_addr) < PB_WORDS_MAX) &&
      (!prepass_interleaved_en || 32'(prepass_interleaved_addr) < PB_WORDS_MAX));

  a_encode_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      encode_read |-> 32'(encode_slot) < NUM_SLOTS &&
      (!encode_natural_en || 32'(encode_natural_addr) < PB_WORDS_MAX) &&
      (!encode_interleaved_en || 32'(encode_interleaved_addr) < PB_WORDS_MAX));

  a_no_write_while_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_en |-> !(prepass_read && prepass_slot == write_slot) && !(encode_read && encode_slot == write_slot));

  a_readers_apart :
  assert property (@(posedge clk) disable iff (!rst_n) prepass_read && encode_read |-> prepass_slot != encode_slot);

  a_prepass_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) prepass_read |=> prepass_slot == $past(prepass_slot));

  a_encode_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) encode_read |=> encode_slot == $past(encode_slot));
`endif

endmodule
