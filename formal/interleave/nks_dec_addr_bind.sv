// Interleaver checks bound into the turbo decoder, on the banks its read rotation selects.
module nks_dec_addr_bind (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input nks_pkg::pb_size_e                                     size,
    input logic                                                  decoder,
    input logic                                                  setup,
    input logic                                                  rd_valid,
    input logic              [nks_turbo_dec_pkg::POS_W-1:0]      rd_addr,
    input logic                                                  s1_valid,
    input logic              [                         7:0][2:0] window_bank
);

  // A new target symbol every half-iteration
  logic [11:0] target;
  logic        addr_bad;
  logic        bank_bad;
  logic        once_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target <= '0;
    end else if (setup) begin
      target <= (target >= 12'd2079) ? '0 : target + 12'd37;
    end
  end

  nks_dec_addr_props u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .size       (size),
      .decoder    (decoder),
      .setup      (setup),
      .rd_valid   (rd_valid),
      .rd_addr    (rd_addr),
      .s1_valid   (s1_valid),
      .window_bank(window_bank),
      .target     (target),
      .addr_bad   (addr_bad),
      .bank_bad   (bank_bad),
      .once_bad   (once_bad)
  );

endmodule

bind nks_turbo_dec nks_dec_addr_bind u_interleave_check (
    .clk(clk),
    .rst_n(rst_n),
    .size(active_size),
    .decoder(decoder),
    .setup(setup),
    .rd_valid(rd_valid),
    .rd_addr(rd_addr),
    .s1_valid(s1_valid),
    .window_bank({
      g_steer[7].bank,
      g_steer[6].bank,
      g_steer[5].bank,
      g_steer[4].bank,
      g_steer[3].bank,
      g_steer[2].bank,
      g_steer[1].bank,
      g_steer[0].bank
    })
);
