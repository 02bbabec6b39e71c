module formal_top (
    input clk,
    input in_valid,
    input [3:0] in_data,
    input out_ready
);
  (* anyconst *) reg [3:0] tag;
  reg started = 1'b0;
  wire environment_ok;
  wire bad;

  always @(posedge clk) started <= 1'b1;

  nks_fifo_check u_check (
      .clk(clk),
      .rst_n(started),
      .in_valid(in_valid),
      .in_data(in_data),
      .out_ready(out_ready),
      .tag(tag),
      .environment_ok(environment_ok),
      .bad(bad)
  );

  always @* begin
    if (started) assume (environment_ok);
    assert (!bad);
  end
endmodule
