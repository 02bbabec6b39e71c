// Product and mutated frame-in-flight modules side by side on the same free inputs.
module nks_mutant_miter (
    input  logic clk,
    input  logic rst_n,
    output logic differ
);

  import nks_pkg::*;

  // ---------------------------------------------------------------------------
  // DESIGNS
  // ---------------------------------------------------------------------------
  // The inputs are never driven, so the proof script makes them free.
  logic                   frame_start;
  logic                   frame_valid;
  logic [FRAME_ID_W-1:0]  frame_id;
  logic [SYM_COUNT_W-1:0] frame_sym_count;
  logic                   frame_fc_fail;
  logic                   frame_done;
  logic                   frame_drop;
  logic [FRAME_ID_W-1:0]  frame_drop_id;
  logic                   gold_in_flight;
  logic                   gate_in_flight;

  nks_top_rx_flight u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .frame_valid    (frame_valid),
      .frame_id       (frame_id),
      .frame_sym_count(frame_sym_count),
      .frame_fc_fail  (frame_fc_fail),
      .frame_done     (frame_done),
      .frame_drop     (frame_drop),
      .frame_drop_id  (frame_drop_id),
      .rx_in_flight   (gold_in_flight)
  );

  nks_top_rx_flight_mutant u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .frame_valid    (frame_valid),
      .frame_id       (frame_id),
      .frame_sym_count(frame_sym_count),
      .frame_fc_fail  (frame_fc_fail),
      .frame_done     (frame_done),
      .frame_drop     (frame_drop),
      .frame_drop_id  (frame_drop_id),
      .rx_in_flight   (gate_in_flight)
  );

  // ---------------------------------------------------------------------------
  // OUTPUTS AND STATE
  // ---------------------------------------------------------------------------
  // The dropped frame ID must agree only while a drop is remembered.
  logic state_differs;

  assign state_differs = u_gold.open_frames != u_gate.open_frames ||
      u_gold.dropped_valid != u_gate.dropped_valid ||
      (u_gold.dropped_valid && u_gold.dropped_id != u_gate.dropped_id);
  assign differ = gold_in_flight != gate_in_flight || state_differs;

endmodule
