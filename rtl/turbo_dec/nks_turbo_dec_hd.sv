// Hard-decision buffers of the eight windows and the 32-bit output stream.
module nks_turbo_dec_hd #(
    parameter type hd_tok_t = nks_pkg::hd_tok_t
) (
    input logic clk,
    input logic rst_n,

    // Decisions of a natural half-iteration (stage T9)
    input logic                                     write,
    input logic                                     write_half,
    input logic [nks_turbo_dec_pkg::POS_W-1:0]      write_pos,
    input logic [                         7:0][1:0] decision,    // {a, b} per window

    // Stream request, taken while idle
    input  logic              start,
    input  logic              start_half,
    input  nks_pkg::pb_size_e start_size,
    input  hd_tok_t           start_tok,
    output logic              busy,

    // Output stream
    output logic           hd_valid,
    output logic    [31:0] hd_data,
    output logic           hd_last,
    output hd_tok_t        hd_tok
);

  import nks_pkg::*;
  import nks_turbo_dec_pkg::*;

  // ---------------------------------------------------------------------------
  // WORD ASSEMBLY
  // ---------------------------------------------------------------------------
  // Positions arrive downwards within each 16-symbol word, so a word is complete
  // when its position 0 arrives. A short last word keeps stale upper bits,
  // which the stream never reads.
  logic [7:0][31:0] word;
  logic [7:0][31:0] word_next;
  logic [HD_ADDR_W-1:0] write_addr;
  logic word_done;

  assign word_done  = write && write_pos[3:0] == 4'd0;
  assign write_addr = (write_half ? HD_ADDR_W'(HD_WORDS) : '0) + HD_ADDR_W'(write_pos[POS_W-1:4]);

  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      word_next[w] = word[w];
      word_next[w][2*write_pos[3:0]+:2] = {decision[w][0], decision[w][1]};
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      word <= word_next;
    end
  end

  // ---------------------------------------------------------------------------
  // STREAM READS
  // ---------------------------------------------------------------------------
  logic                           reading;
  logic     [   BANK_W-1:0]       read_window;
  logic     [HD_ADDR_W-1:0]       read_word;
  logic                           read_half;
  pb_size_e                       size;
  logic     [HD_ADDR_W-1:0]       words_per_window;
  logic                           read_last_word;
  logic     [          7:0][31:0] rdata;
  logic     [HD_ADDR_W-1:0]       read_addr;

  assign words_per_window = window_words(size);
  assign read_last_word   = read_word == words_per_window - 1'b1;
  assign read_addr        = (read_half ? HD_ADDR_W'(HD_WORDS) : '0) + read_word;

  // All eight windows write at one address, so they share one wide word and
  // the stream picks its window from the word read.
  nks_ram_1r1w #(
      .DEPTH(HD_DEPTH),
      .WIDTH(NUM_WINDOWS * 32)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (word_done),
      .waddr(write_addr),
      .wdata(word_next),
      .ren  (reading),
      .raddr(read_addr),
      .rdata(rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading     <= 1'b0;
      read_window <= '0;
      read_word   <= '0;
      read_half   <= 1'b0;
      size        <= PB_16;
      hd_tok      <= '0;
    end else if (start) begin
      reading     <= 1'b1;
      read_window <= '0;
      read_word   <= '0;
      read_half   <= start_half;
      size        <= start_size;
      hd_tok      <= start_tok;
    end else if (reading) begin
      if (read_last_word) begin
        read_word   <= '0;
        read_window <= read_window + 1'b1;
        if (read_window == BANK_W'(NUM_WINDOWS - 1)) begin
          reading <= 1'b0;
        end
      end else begin
        read_word <= read_word + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // GEARBOX
  // ---------------------------------------------------------------------------
  // Chunks of 32, 16 or 8 bits join into words. The fill level never passes
  // 63 bits because a word leaves whenever 32 bits are held.
  logic                      chunk_valid;
  logic [        BANK_W-1:0] chunk_window;
  logic [               5:0] chunk_bits;
  logic [              31:0] chunk;
  logic [              63:0] held;
  logic [               6:0] fill;  // bits held
  logic [              63:0] held_after;
  logic [               6:0] fill_after;
  logic [STREAM_WORDS_W-1:0] words_left;
  logic                      emit;

  // A short last word is masked to its valid bits before it joins.
  assign chunk = (chunk_bits == 6'd32) ? rdata[chunk_window] :
      rdata[chunk_window] & ((32'd1 << chunk_bits[4:0]) - 32'd1);
  assign emit = fill >= 7'd32;

  always_comb begin
    held_after = emit ? {32'd0, held[63:32]} : held;
    fill_after = emit ? fill - 7'd32 : fill;
    if (chunk_valid) begin
      held_after = held_after | ({32'd0, chunk} << fill_after);
      fill_after = fill_after + 7'(chunk_bits);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid  <= 1'b0;
      chunk_window <= '0;
      chunk_bits   <= '0;
      held         <= '0;
      fill         <= '0;
      words_left   <= '0;
      hd_valid     <= 1'b0;
      hd_data      <= '0;
      hd_last      <= 1'b0;
    end else begin
      chunk_valid  <= reading && !start;
      chunk_window <= read_window;
      chunk_bits   <= read_last_word ? last_word_bits(size) : 6'd32;
      hd_valid     <= emit;
      hd_data      <= held[31:0];
      hd_last      <= emit && words_left == STREAM_WORDS_W'(1);
      if (start) begin
        held       <= '0;
        fill       <= '0;
        words_left <= stream_words(start_size);
      end else begin
        held <= held_after;
        fill <= fill_after;
        if (emit) begin
          words_left <= words_left - 1'b1;
        end
      end
    end
  end

  assign busy = reading || chunk_valid || fill != '0 || hd_valid;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_gearbox_fits :
  assert property (@(posedge clk) disable iff (!rst_n) fill_after <= 7'd64);

  // The half being streamed is never the half being written.
  a_halves_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading && write |-> read_half != write_half);

  a_stream_ends_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_valid && hd_last |-> fill == '0 && !reading && !chunk_valid);

endmodule
