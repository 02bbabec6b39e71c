module group_top (
    input clk
);
  reg started = 1'b0;
  wire read_bad;
  wire refine_bad;
  wire wait_bad;
  wire drain_bad;

  always @(posedge clk) started <= 1'b1;

  nks_chest_group_check u_check (
      .clk(clk),
      .rst_n(started),
      .read_bad(read_bad),
      .refine_bad(refine_bad),
      .wait_bad(wait_bad),
      .drain_bad(drain_bad)
  );

  always @* begin
    assert (!read_bad);
    assert (!refine_bad);
    assert (!wait_bad);
    assert (!drain_bad);
  end
endmodule
