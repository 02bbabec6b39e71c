module rx_fc_top (
    input clk,
    input in_valid,
    input [5:0] in_llr_i,
    input [5:0] in_llr_q,
    input [10:0] in_index,
    input in_last,
    input out_ready
);
  (* anyconst *) reg target_parity;
  (* anyconst *) reg [10:0] target_row;
  reg started = 1'b0;
  wire in_ready;
  wire count_bad;
  wire once_bad;
  wire column_bad;
  wire hold_bad;
  wire restart_bad;

  always @(posedge clk) started <= 1'b1;

  nks_rx_fc_check u_check (
      .clk(clk),
      .rst_n(started),
      .in_valid(in_valid),
      .in_llr_i(in_llr_i),
      .in_llr_q(in_llr_q),
      .in_index(in_index),
      .in_last(in_last),
      .out_ready(out_ready),
      .target_parity(target_parity),
      .target_row(target_row),
      .in_ready(in_ready),
      .out_valid(),
      .count_bad(count_bad),
      .once_bad(once_bad),
      .column_bad(column_bad),
      .hold_bad(hold_bad),
      .restart_bad(restart_bad)
  );

  // The sequence task ends an FC symbol at its first carrier, so the
  // accumulators start from any values, and takes every beat. The induction
  // task leaves every input free.
  always @* begin
`ifdef SEQUENCE
    assume (in_valid && in_last && in_index == 11'd127 && out_ready);
    assert (!count_bad);
    assert (!once_bad);
    assert (!column_bad);
`else
    assert (!hold_bad);
    assert (!restart_bad);
`endif
  end
endmodule
