module tx_rows_top (
    input clk,
    input out_ready
);
  (* anyconst *) reg target_parity;
  (* anyconst *) reg [10:0] target_row;
  reg started = 1'b0;
  wire count_bad;
  wire once_bad;
  wire rotate_bad;
  wire hold_bad;
  wire restart_bad;

  always @(posedge clk) started <= 1'b1;

  nks_tx_rows_check u_check (
      .clk(clk),
      .rst_n(started),
      .out_ready(out_ready),
      .target_parity(target_parity),
      .target_row(target_row),
      .count_bad(count_bad),
      .once_bad(once_bad),
      .rotate_bad(rotate_bad),
      .out_valid(),
      .hold_bad(hold_bad),
      .restart_bad(restart_bad)
  );

  // The sequence tasks run the read-out without stalls, the induction task with
  // any.
  always @* begin
`ifdef SEQUENCE
    assume (out_ready);
    assert (!count_bad);
    assert (!once_bad);
    assert (!rotate_bad);
`else
    assert (!hold_bad);
    assert (!restart_bad);
`endif
  end
endmodule
