module first_top (
    input clk
);
  reg started = 1'b0;
  wire first_bad;

  always @(posedge clk) started <= 1'b1;

  nks_rx_sync_first_check u_check (
      .clk(clk),
      .rst_n(started),
      .first_bad(first_bad)
  );

  always @* begin
    assert (!first_bad);
  end
endmodule
