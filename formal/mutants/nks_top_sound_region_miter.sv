// Product and mutated sound-region modules side by side on the same free inputs.
module nks_mutant_miter (
    input  logic clk,
    input  logic rst_n,
    output logic differ
);

  import nks_pkg::*;
  import nks_tonemap_pkg::*;

  // ---------------------------------------------------------------------------
  // DESIGNS
  // ---------------------------------------------------------------------------
  // The inputs are never driven, so the proof script makes them free.
  logic                   frame_start;
  logic [FRAME_ID_W-1:0]  frame_start_id;
  logic                   tm_region_valid;
  logic [REGION_W-1:0]    tm_region;
  logic [NUM_REGIONS-1:0] region_enable;
  logic [FRAME_ID_W-1:0]  sound_frame_id;
  logic                   gold_valid;
  logic                   gate_valid;
  logic [REGION_W-1:0]    gold_region;
  logic [REGION_W-1:0]    gate_region;

  nks_top_sound_region u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_start       (frame_start),
      .frame_start_id    (frame_start_id),
      .tm_region_valid   (tm_region_valid),
      .tm_region         (tm_region),
      .region_enable     (region_enable),
      .sound_frame_id    (sound_frame_id),
      .sound_region_valid(gold_valid),
      .sound_region      (gold_region)
  );

  nks_top_sound_region_mutant u_gate (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_start       (frame_start),
      .frame_start_id    (frame_start_id),
      .tm_region_valid   (tm_region_valid),
      .tm_region         (tm_region),
      .region_enable     (region_enable),
      .sound_frame_id    (sound_frame_id),
      .sound_region_valid(gate_valid),
      .sound_region      (gate_region)
  );

  // ---------------------------------------------------------------------------
  // FRAME SEEN SINCE RESET
  // ---------------------------------------------------------------------------
  logic started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (frame_start) begin
      started <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS AND STATE
  // ---------------------------------------------------------------------------
  // Before the first preamble block the product gives no region. After it
  // both give the same valid, and the same region with it. The held region
  // and frame ID must agree only while the held valid is set.
  logic outputs_differ;
  logic state_differs;

  assign outputs_differ = started ? gold_valid != gate_valid || (gold_valid && gold_region != gate_region) :
      gold_valid;
  assign state_differs = started ? u_gold.start_region_valid != u_gate.start_region_valid ||
      (u_gold.start_region_valid && (u_gold.start_region != u_gate.start_region ||
      u_gold.start_frame_id != u_gate.start_frame_id)) : u_gold.start_region_valid;
  assign differ = outputs_differ || state_differs;

endmodule
