// Start rows of the ROBO copies for the transmit bit path, searched once per frame.
module nks_tx_bits_robo (
    input logic clk,
    input logic rst_n,

    input logic start,
    input nks_pkg::robo_mode_e robo,
    input logic [nks_pkg::USED_CARRIERS_W-1:0] used_carriers,
    output logic busy,
    output logic [nks_tx_bits_pkg::MAX_COPIES-1:0][nks_tx_bits_pkg::OUT_ROW_W-1:0] start_row
);

  import nks_pkg::*;
  import nks_tx_bits_pkg::*;

  logic [MAX_COPIES-2:0][OUT_ROW_W-1:0] later_rows;

  nks_robo_search #(
      .ROW_W(OUT_ROW_W)
  ) u_search (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .robo         (robo),
      .used_carriers(used_carriers),
      .busy         (busy),
      .start_row    (later_rows)
  );

  // Copy 0 always starts at row 0
  assign start_row = {later_rows, OUT_ROW_W'(0)};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  if (MAX_COPIES != 5) begin : g_copies_check
    $error("the search is written for five copies");
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_robo_mode :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> robo != ROBO_OFF);

  a_inputs_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> $stable({robo, used_carriers}));

endmodule
