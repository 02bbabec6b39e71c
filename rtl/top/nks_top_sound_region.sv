// Tone-map region of each received frame, kept from its preamble block for its sound symbols.
module nks_top_sound_region (
    input logic clk,
    input logic rst_n,

    // Preamble block taken by the FFT, and the engine's region in that cycle
    input logic                                 frame_start,
    input logic [      nks_pkg::FRAME_ID_W-1:0] frame_start_id,
    input logic                                 tm_region_valid,
    input logic [nks_tonemap_pkg::REGION_W-1:0] tm_region,

    input logic [nks_tonemap_pkg::NUM_REGIONS-1:0] region_enable,

    // Region for the estimator, given the frame ID of the sound beat
    input  logic [      nks_pkg::FRAME_ID_W-1:0] sound_frame_id,
    output logic                                 sound_region_valid,
    output logic [nks_tonemap_pkg::REGION_W-1:0] sound_region
);

  // ---------------------------------------------------------------------------
  // CAPTURE
  // ---------------------------------------------------------------------------
  // The estimator takes the region at a symbol's first beat, about a symbol
  // after it was on air, which can be past the end of the frame's region. The
  // region in force at the preamble is the frame's own, because a frame never
  // spans two regions.
  logic                                 start_region_valid;
  logic [nks_tonemap_pkg::REGION_W-1:0] start_region;
  logic [      nks_pkg::FRAME_ID_W-1:0] start_frame_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_region_valid <= 1'b0;
      start_region       <= '0;
      start_frame_id     <= '0;
    end else if (frame_start) begin
      start_region_valid <= tm_region_valid;
      start_region       <= tm_region;
      start_frame_id     <= frame_start_id;
    end
  end

  // Beats of another frame, or of a region the host has not enabled, see no region
  assign sound_region_valid = start_region_valid && start_frame_id == sound_frame_id &&
      region_enable[start_region];
  assign sound_region = start_region;


  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_region_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_start && tm_region_valid |-> 32'(tm_region) < nks_tonemap_pkg::NUM_REGIONS);

  a_held_between_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !frame_start |=> $stable({start_region_valid, start_region, start_frame_id}));

  a_region_only_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      sound_region_valid |-> region_enable[sound_region] && start_frame_id == sound_frame_id);
`endif

endmodule
