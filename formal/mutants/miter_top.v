module miter_top (
    input clk,
    input rst_n_free
);
  reg started = 1'b0;
  wire rst_n = started && rst_n_free;
  wire differ;

  always @(posedge clk) started <= 1'b1;

  nks_mutant_miter u_miter (
      .clk(clk),
      .rst_n(rst_n),
      .differ(differ)
  );

  always @* begin
    assert (!differ);
  end
endmodule
