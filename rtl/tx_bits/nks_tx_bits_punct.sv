// Puncturing and column-order writes of one coded block into the coded store.
module nks_tx_bits_punct (
    input logic clk,
    input logic rst_n,

    input logic                          start,
    input nks_tx_bits_pkg::code_params_t params,
    input nks_pkg::code_rate_e           rate,
    input logic                          half,

    input logic sym_valid,
    input logic sym_a,
    input logic sym_b,
    input logic sym_y1,
    input logic sym_y2,

    output logic                                    info_en,
    output logic [                             1:0] info_bank,
    output logic [nks_tx_bits_pkg::BANK_ADDR_W-1:0] info_addr,
    output logic [                             1:0] info_data,
    output logic                                    parity_en,
    output logic [                             1:0] parity_bank,
    output logic [nks_tx_bits_pkg::BANK_ADDR_W-1:0] parity_addr,
    output logic [                             1:0] parity_data
);

  import nks_pkg::*;
  import nks_tx_bits_pkg::*;

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  logic [      SYM_W-1:0] info_word;  // symbol within its table column
  logic [            1:0] info_column;
  logic [            2:0] phase;  // symbol index mod 8
  logic [TABLE_ROW_W-1:0] parity_row;
  logic [            1:0] parity_column;
  logic                   pending;  // kept bit of an even row, waiting for its pair
  logic [BANK_ADDR_W-1:0] half_base;
  logic [            1:0] keep;
  logic                   kept_bit;
  logic                   full_rate;
  logic                   last_row;
  logic                   unused_params;

  assign half_base     = half ? BANK_ADDR_W'(BANK_HALF_WORDS) : '0;
  assign full_rate     = rate == RATE_1_2;
  assign keep          = parity_keep(rate, phase);
  assign kept_bit      = keep[0] ? sym_y1 : sym_y2;
  assign last_row      = parity_row == params.parity_rows - 1'b1;

  // Only the column lengths of the code parameters are needed here.
  assign unused_params = ^params;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_word     <= '0;
      info_column   <= '0;
      phase         <= '0;
      parity_row    <= '0;
      parity_column <= '0;
      pending       <= 1'b0;
    end else if (start) begin
      info_word     <= '0;
      info_column   <= '0;
      phase         <= '0;
      parity_row    <= '0;
      parity_column <= '0;
      pending       <= 1'b0;
    end else if (sym_valid) begin
      phase <= phase + 1'b1;
      if (info_word == params.quarter - 1'b1) begin
        info_word   <= '0;
        info_column <= info_column + 1'b1;
      end else begin
        info_word <= info_word + 1'b1;
      end

      if (!full_rate && keep != 2'b00) begin
        pending <= kept_bit;
        if (last_row) begin
          parity_row    <= '0;
          parity_column <= parity_column + 1'b1;
        end else begin
          parity_row <= parity_row + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITES
  // ---------------------------------------------------------------------------
  // Word bit 0 holds the even row and bit 1 the odd row. An even last row of a
  // column (odd Rp) is written alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_en   <= 1'b0;
      parity_en <= 1'b0;
    end else begin
      info_en   <= sym_valid;
      parity_en <= sym_valid && (full_rate || (keep != 2'b00 && (parity_row[0] || last_row)));
    end
  end

  always_ff @(posedge clk) begin
    if (sym_valid) begin
      info_bank <= info_column;
      info_addr <= half_base + BANK_ADDR_W'(info_word);
      info_data <= {sym_b, sym_a};
      if (full_rate) begin
        parity_bank <= info_column;
        parity_addr <= half_base + BANK_ADDR_W'(info_word);
        parity_data <= {sym_y2, sym_y1};
      end else begin
        parity_bank <= parity_column;
        parity_addr <= half_base + BANK_ADDR_W'(parity_row >> 1);
        parity_data <= parity_row[0] ? {kept_bit, pending} : {1'b0, kept_bit};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_info_in_half :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid |-> info_word < params.quarter);

  a_parity_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_valid && !full_rate |-> parity_row < params.parity_rows);

  // Every quarter of the kept parity comes from one quarter of the symbols.
  a_parity_quarter :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_valid && !full_rate && keep != 2'b00 |-> parity_column == info_column);

endmodule
