module rx_rows_top (
    input clk,
    input in_valid,
    input [23:0] in_llr,
    input in_end,
    input out_ready
);
  (* anyconst *) reg target_parity;
  (* anyconst *) reg [10:0] target_row;
  reg started = 1'b0;
  wire in_ready;
  wire environment_ok;
  wire count_bad;
  wire once_bad;
  wire column_bad;
  wire hold_bad;
  wire restart_bad;

  always @(posedge clk) started <= 1'b1;

  nks_rx_rows_check u_check (
      .clk(clk),
      .rst_n(started),
      .in_valid(in_valid),
      .in_llr(in_llr),
      .in_end(in_end),
      .out_ready(out_ready),
      .target_parity(target_parity),
      .target_row(target_row),
      .in_ready(in_ready),
      .out_valid(),
      .environment_ok(environment_ok),
      .count_bad(count_bad),
      .once_bad(once_bad),
      .column_bad(column_bad),
      .hold_bad(hold_bad),
      .restart_bad(restart_bad)
  );

  // The sequence tasks offer a group every cycle and take every beat, the
  // induction task leaves both sides free.
  always @* begin
    if (started) assume (environment_ok);
`ifdef SEQUENCE
    assume (in_valid && !in_end && out_ready);
    assert (!count_bad);
    assert (!once_bad);
    assert (!column_bad);
`else
    assert (!hold_bad);
    assert (!restart_bad);
`endif
  end
endmodule
