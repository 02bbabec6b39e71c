// Channel interleaver row sequence: which table row each output row of a block came from.
module nks_demapper_rowgen (
    input logic clk,
    input logic rst_n,

    input nks_demapper_pkg::block_format_t format,

    input logic                         restart,     // back to output row 0
    input logic                         load,        // resume from a saved state
    input nks_demapper_pkg::row_state_t load_state,
    input logic                         advance,     // current row emitted

    output nks_demapper_pkg::row_state_t                      state,
    output nks_pkg::row_kind_e                                kind,
    output logic                         [nks_pkg::ROW_W-1:0] row
);

  import nks_demapper_pkg::*;

  // ---------------------------------------------------------------------------
  // CURRENT ROW
  // ---------------------------------------------------------------------------
  logic [ACC_W-1:0] acc_added;
  logic             parity_now;
  logic [ ROWS_W:0] parity_shifted;

  assign acc_added      = state.acc + ACC_W'(format.parity_rows);
  assign parity_now     = acc_added >= ACC_W'(format.total_rows);
  assign parity_shifted = {1'b0, state.parity_seq} + {1'b0, format.offset};
  assign kind           = parity_now ? nks_pkg::ROW_PARITY : nks_pkg::ROW_INFO;

  always_comb begin
    if (!parity_now) begin
      row = state.info_row;
    end else if (parity_shifted >= {1'b0, format.parity_rows}) begin
      row = ROWS_W'(parity_shifted - {1'b0, format.parity_rows});
    end else begin
      row = ROWS_W'(parity_shifted);
    end
  end

  // ---------------------------------------------------------------------------
  // NEXT ROW
  // ---------------------------------------------------------------------------
  logic       [ROWS_W:0] info_stepped;
  logic       [ROWS_W:0] parity_stepped;
  row_state_t            next_state;

  assign info_stepped   = {1'b0, state.info_row} + (ROWS_W + 1)'(format.step);
  assign parity_stepped = {1'b0, state.parity_seq} + (ROWS_W + 1)'(format.step);

  always_comb begin
    next_state   = state;
    next_state.t = state.t + 1'b1;
    if (parity_now) begin
      next_state.acc = acc_added - ACC_W'(format.total_rows);
      if (parity_stepped >= {1'b0, format.parity_rows}) begin
        next_state.parity_base = state.parity_base + 1'b1;
        next_state.parity_seq  = state.parity_base + 1'b1;
      end else begin
        next_state.parity_seq = ROWS_W'(parity_stepped);
      end
    end else begin
      next_state.acc = acc_added;
      if (info_stepped >= {1'b0, format.info_rows}) begin
        next_state.info_base = state.info_base + 1'b1;
        next_state.info_row  = state.info_base + 1'b1;
      end else begin
        next_state.info_row = ROWS_W'(info_stepped);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= '0;
    end else if (restart) begin
      state <= '0;
    end else if (load) begin
      state <= load_state;
    end else if (advance) begin
      state <= next_state;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({restart, load, advance}));

  a_row_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> row < (parity_now ? format.parity_rows : format.info_rows));

  a_t_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> state.t < format.total_rows);

endmodule
