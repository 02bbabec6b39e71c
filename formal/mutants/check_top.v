module check_top (
    input clk,
    input rst_n_free
);
  reg started = 1'b0;
  wire rst_n = started && rst_n_free;
  wire bad;

  always @(posedge clk) started <= 1'b1;

  nks_mutant_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .bad(bad)
  );

  always @* begin
    assert (!bad);
  end
endmodule
