// Product and mutated TX status modules side by side on the same free inputs.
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
  logic                   status_valid;
  tx_status_t             status;
  logic                   late_cut;
  logic [FRAME_ID_W-1:0]  late_frame_id;
  axis_rsp_t              record_rsp;
  logic                   gold_ready;
  logic                   gate_ready;
  axis_req_t              gold_req;
  axis_req_t              gate_req;

  nks_top_tx_status u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .status_valid (status_valid),
      .status_ready (gold_ready),
      .status       (status),
      .late_cut     (late_cut),
      .late_frame_id(late_frame_id),
      .record_req   (gold_req),
      .record_rsp   (record_rsp)
  );

  nks_top_tx_status_mutant u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .status_valid (status_valid),
      .status_ready (gate_ready),
      .status       (status),
      .late_cut     (late_cut),
      .late_frame_id(late_frame_id),
      .record_req   (gate_req),
      .record_rsp   (record_rsp)
  );

  // ---------------------------------------------------------------------------
  // OUTPUTS AND STATE
  // ---------------------------------------------------------------------------
  // The held tag must agree only while a cut is held, which is what lets the
  // induction step close.
  logic outputs_differ;
  logic state_differs;

  assign outputs_differ = gold_ready != gate_ready || gold_req != gate_req;
  assign state_differs = u_gold.second_word != u_gate.second_word ||
      u_gold.late_held != u_gate.late_held || (u_gold.late_held && u_gold.late_tag != u_gate.late_tag);
  assign differ = outputs_differ || state_differs;

endmodule
