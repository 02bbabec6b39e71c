// Descrambles each hard-decision stream, runs its checksum and answers with a verdict.
module nks_rx_back_check #(
    parameter type hd_tok_t = nks_pkg::hd_tok_t
) (
    input logic clk,
    input logic rst_n,

    input logic           hd_valid,
    input logic    [31:0] hd_data,
    input logic           hd_last,
    input hd_tok_t        hd_tok,

    output logic verdict_valid,
    output logic verdict_pass,
    output logic verdict_fc,

    output logic           word_valid,
    output logic    [31:0] word_data,   // descrambled for PBs, as received for the FC
    output logic    [ 7:0] word_index,  // word of the stream
    output logic           word_first,
    output logic           word_last,
    output hd_tok_t        word_tok
);

  localparam logic [31:0] CRC32_POLY = 32'h04C1_1DB7;
  localparam logic [23:0] CRC24_POLY = 24'h80_0063;
  localparam logic [7:0] FC_CRC_WORD = 8'd3;

  // ---------------------------------------------------------------------------
  // BIT-SERIAL DEFINITIONS, UNROLLED
  // ---------------------------------------------------------------------------
  // Scrambler state r[1..10] is held in bits 0 to 9.
  function automatic logic [9:0] scramble_state(logic [9:0] state);
    logic [9:0] r;
    r = state;
    for (int unsigned k = 0; k < 32; k++) begin
      r = {r[8:0], r[9] ^ r[2]};
    end
    return r;
  endfunction

  function automatic logic [31:0] scramble_mask(logic [9:0] state);
    logic [ 9:0] r;
    logic [31:0] mask;
    r = state;
    for (int unsigned k = 0; k < 32; k++) begin
      mask[k] = r[9] ^ r[2];
      r = {r[8:0], r[9] ^ r[2]};
    end
    return mask;
  endfunction

  function automatic logic [31:0] crc32_step(logic [31:0] crc, logic [31:0] data);
    logic [31:0] c;
    c = crc;
    for (int unsigned k = 0; k < 32; k++) begin
      c = (c[31] ^ data[k]) ? ({c[30:0], 1'b0} ^ CRC32_POLY) : {c[30:0], 1'b0};
    end
    return c;
  endfunction

  function automatic logic [23:0] crc24_step(logic [23:0] crc, logic [31:0] data, logic [5:0] bits);
    logic [23:0] c;
    c = crc;
    for (int unsigned k = 0; k < 32; k++) begin
      if (6'(k) < bits) begin
        c = (c[23] ^ data[k]) ? ({c[22:0], 1'b0} ^ CRC24_POLY) : {c[22:0], 1'b0};
      end
    end
    return c;
  endfunction

  function automatic logic [31:0] reverse32(logic [31:0] value);
    logic [31:0] reversed;
    for (int unsigned k = 0; k < 32; k++) begin
      reversed[k] = value[31-k];
    end
    return reversed;
  endfunction

  function automatic logic [23:0] reverse24(logic [23:0] value);
    logic [23:0] reversed;
    for (int unsigned k = 0; k < 24; k++) begin
      reversed[k] = value[23-k];
    end
    return reversed;
  endfunction

  // ---------------------------------------------------------------------------
  // INPUT REGISTER
  // ---------------------------------------------------------------------------
  logic           in_valid;
  logic    [31:0] in_data;
  logic           in_last;
  logic           in_first;
  hd_tok_t        in_tok;
  logic           between;  // the next word starts a stream
  logic    [ 7:0] index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_last  <= 1'b0;
      in_first <= 1'b0;
      between  <= 1'b1;
      index    <= '0;
    end else begin
      in_valid <= hd_valid;
      if (hd_valid) begin
        in_last  <= hd_last;
        in_first <= between;
        between  <= hd_last;
        index    <= between ? 8'd0 : index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hd_valid) begin
      in_data <= hd_data;
      in_tok  <= hd_tok;
    end
  end

  // ---------------------------------------------------------------------------
  // DESCRAMBLE AND CHECKSUM
  // ---------------------------------------------------------------------------
  logic [ 9:0] scrambler;
  logic [ 9:0] scrambler_now;
  logic [31:0] crc32;
  logic [31:0] crc32_now;
  logic [23:0] crc24;
  logic [23:0] crc24_now;
  logic [31:0] clear;
  logic        is_fc;

  assign is_fc         = in_tok.pb.is_fc;
  assign scrambler_now = in_first ? 10'h3FF : scrambler;
  assign crc32_now     = in_first ? '1 : crc32;
  assign crc24_now     = in_first ? '1 : crc24;
  assign clear         = is_fc ? in_data : in_data ^ scramble_mask(scrambler_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrambler <= '1;
      crc32     <= '1;
      crc24     <= '1;
    end else if (in_valid) begin
      scrambler <= scramble_state(scrambler_now);
      if (!in_last) begin
        crc32 <= crc32_step(crc32_now, clear);
      end
      crc24 <= crc24_step(crc24_now, clear, (index == FC_CRC_WORD) ? 6'd8 : 6'd32);
    end
  end

  // ---------------------------------------------------------------------------
  // VERDICT
  // ---------------------------------------------------------------------------
  // A PB's CRC word is compared and never fed in. The FC's last word holds 8
  // data bits, which are fed in, and the CRC-24 above them.
  logic        check_valid;
  logic        check_fc;
  logic [31:0] check_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid   <= 1'b0;
      verdict_valid <= 1'b0;
      verdict_pass  <= 1'b0;
      verdict_fc    <= 1'b0;
    end else begin
      check_valid   <= in_valid && in_last;
      verdict_valid <= check_valid;
      if (check_valid) begin
        verdict_fc <= check_fc;
        verdict_pass <= check_fc ? (~crc24 == reverse24(
            check_word[31:8]
        )) : (~crc32 == reverse32(
            check_word
        ));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_last) begin
      check_fc   <= is_fc;
      check_word <= clear;
    end
  end

  // ---------------------------------------------------------------------------
  // WORD OUTPUT
  // ---------------------------------------------------------------------------
  assign word_valid = in_valid;
  assign word_data  = clear;
  assign word_index = index;
  assign word_first = in_first;
  assign word_last  = in_last;
  assign word_tok   = in_tok;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_stream_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_last |-> index == (is_fc ? 8'd3 : (in_tok.pb.pb_size == nks_pkg::PB_136) ? 8'd33 : 8'd129));

  a_token_held :
  assert property (@(posedge clk) disable iff (!rst_n) hd_valid && !between |-> hd_tok == in_tok);

endmodule
