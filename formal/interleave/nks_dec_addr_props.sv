// Decoder read addresses of one half-iteration, checked against the turbo interleaver of the coding chapter.
module nks_dec_addr_props #(
    localparam int unsigned BANK_W = nks_turbo_dec_pkg::BANK_W,
    localparam int unsigned POS_W  = nks_turbo_dec_pkg::POS_W,
    localparam int unsigned SYM_W  = 12
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input nks_pkg::pb_size_e                         size,         // held over the half-iteration
    input logic                                      decoder,      // 1 for the interleaved pass
    input logic                                      setup,
    input logic                                      rd_valid,
    input logic              [POS_W-1:0]             rd_addr,
    input logic                                      s1_valid,
    input logic              [      7:0][BANK_W-1:0] window_bank,  // bank read by window w in S1
    input logic              [SYM_W-1:0]             target,       // taken at setup

    output logic addr_bad,
    output logic bank_bad,
    output logic once_bad
);

  import nks_pkg::*;

  // ---------------------------------------------------------------------------
  // INTERLEAVER TABLE
  // ---------------------------------------------------------------------------
  // pi(j) = (P0 j + Q[j mod 4]) mod N, from the coding chapter's table
  function automatic logic [SYM_W-1:0] pi(pb_size_e block, logic [SYM_W-1:0] j);
    logic [19:0] product;
    logic [19:0] q;
    unique case (block)
      PB_16: begin
        q = (j[1:0] == 2'd0) ? 20'd0 : (j[1:0] == 2'd1) ? 20'd20 : (j[1:0] == 2'd2) ? 20'd44 : 20'd12;
        product = 20'd23 * 20'(j) + q;
        return SYM_W'(product % 20'd64);
      end
      PB_136: begin
        q = (j[1:0] == 2'd0) ? 20'd0 : (j[1:0] == 2'd1) ? 20'd252 : (j[1:0] == 2'd2) ? 20'd136 : 20'd412;
        product = 20'd45 * 20'(j) + q;
        return SYM_W'(product % 20'd544);
      end
      default: begin
        q = (j[1:0] == 2'd0) ? 20'd0 : (j[1:0] == 2'd1) ? 20'd1044 : (j[1:0] == 2'd2) ? 20'd480 : 20'd1564;
        product = 20'd53 * 20'(j) + q;
        return SYM_W'(product % 20'd2080);
      end
    endcase
  endfunction

  function automatic logic [SYM_W-1:0] window_of(pb_size_e block);
    unique case (block)
      PB_16:   return SYM_W'(8);
      PB_136:  return SYM_W'(68);
      default: return SYM_W'(260);
    endcase
  endfunction

  function automatic logic [SYM_W-1:0] symbols_of(pb_size_e block);
    unique case (block)
      PB_16:   return SYM_W'(64);
      PB_136:  return SYM_W'(544);
      default: return SYM_W'(2080);
    endcase
  endfunction

  // P0 w W mod N. Because W is a multiple of 4, Q is the same for all eight
  // windows and pi(t + w W) = (pi(t) + P0 w W) mod N.
  function automatic logic [SYM_W-1:0] window_shift(pb_size_e block, int w);
    unique case (block)
      PB_16:   return SYM_W'((23 * 8 * w) % 64);
      PB_136:  return SYM_W'((45 * 68 * w) % 544);
      default: return SYM_W'((53 * 260 * w) % 2080);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // POSITION
  // ---------------------------------------------------------------------------
  logic [SYM_W-1:0] window;
  logic [SYM_W-1:0] position;  // reads issued since setup
  logic [SYM_W-1:0] s1_position;
  logic [POS_W-1:0] s1_addr;
  logic [SYM_W-1:0] held_target;

  assign window = window_of(size);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position    <= '0;
      s1_position <= '0;
      s1_addr     <= '0;
      held_target <= '0;
    end else begin
      if (setup) begin
        position    <= '0;
        held_target <= target;
      end else if (rd_valid) begin
        position <= position + 1'b1;
      end
      if (rd_valid) begin
        s1_position <= position;
        s1_addr     <= rd_addr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ADDRESSES AND BANKS
  // ---------------------------------------------------------------------------
  // Window w at position t reads symbol pi(t + w W) in the interleaved pass
  // and t + w W in the natural pass.
  logic [SYM_W-1:0]            symbols;
  logic [SYM_W-1:0]            pi_first;  // window 0
  logic [      7:0][SYM_W-1:0] symbol;
  logic [      7:0][SYM_W-1:0] expected;

  assign symbols  = symbols_of(size);
  assign pi_first = pi(size, s1_position);

  always_comb begin
    for (int w = 0; w < 8; w++) begin
      logic [SYM_W:0] shifted;
      shifted   = {1'b0, pi_first} + {1'b0, window_shift(size, w)};
      symbol[w] = SYM_W'(window_bank[w]) * window + SYM_W'(s1_addr);
      if (!decoder) begin
        expected[w] = s1_position + SYM_W'(w) * window;
      end else if (shifted >= {1'b0, symbols}) begin
        expected[w] = SYM_W'(shifted - {1'b0, symbols});
      end else begin
        expected[w] = SYM_W'(shifted);
      end
    end
  end

  always_comb begin
    addr_bad = 1'b0;
    bank_bad = 1'b0;
    for (int w = 0; w < 8; w++) begin
      if (s1_valid && (symbol[w] != expected[w] || SYM_W'(s1_addr) >= window)) begin
        addr_bad = 1'b1;
      end
      for (int v = 0; v < w; v++) begin
        if (s1_valid && window_bank[v] == window_bank[w]) begin
          bank_bad = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // EXACTLY ONCE
  // ---------------------------------------------------------------------------
  // The target symbol is read by exactly one window at exactly one position.
  logic [3:0] hits_now;
  logic [1:0] hits;  // stops at 2
  logic       last_position;
  logic       target_valid;

  always_comb begin
    hits_now = '0;
    for (int w = 0; w < 8; w++) begin
      hits_now = hits_now + 4'(s1_valid && symbol[w] == held_target);
    end
  end

  assign last_position = s1_valid && s1_position == window - 1'b1;
  assign target_valid  = held_target < 4'd8 * window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hits <= '0;
    end else if (setup) begin
      hits <= '0;
    end else if (s1_valid) begin
      hits <= (4'(hits) + hits_now >= 4'd2) ? 2'd2 : 2'(4'(hits) + hits_now);
    end
  end

  assign once_bad = (s1_valid && 4'(hits) + hits_now >= 4'd2) ||
      (last_position && target_valid && 4'(hits) + hits_now != 4'd1);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_addresses :
  assert property (@(posedge clk) disable iff (!rst_n) !addr_bad);

  a_banks :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_bad);

  a_once :
  assert property (@(posedge clk) disable iff (!rst_n) !once_bad);

endmodule
