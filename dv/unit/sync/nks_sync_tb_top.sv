// Synchronizer cells under test, sharing the bench's reset.
module nks_sync_tb_top (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [2:0] async_in,
    output logic [2:0] sync_out,
    output logic       rst_n_out
);

  nks_sync_cell #(
      .WIDTH      (3),
      .RESET_VALUE(3'b101)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(async_in),
      .sync_out(sync_out)
  );

  nks_reset_sync #(
      .STAGES(3)
  ) u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_out)
  );

endmodule
