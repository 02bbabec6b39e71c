// Receive frame in flight, from its frame-info token to the demapper's frame end.
module nks_top_rx_flight (
    input logic clk,
    input logic rst_n,

    input logic                            frame_valid,
    input logic [ nks_pkg::FRAME_ID_W-1:0] frame_id,
    input logic [nks_pkg::SYM_COUNT_W-1:0] frame_sym_count,
    input logic                            frame_fc_fail,

    input logic                           frame_done,
    input logic [nks_pkg::FRAME_ID_W-1:0] frame_done_id,

    output logic rx_in_flight
);

  // ---------------------------------------------------------------------------
  // FRAME COUNT
  // ---------------------------------------------------------------------------
  // Every frame whose FC passed was queried, so rx_in_flight rises with its
  // token to release the host's query hold. Frames with payload symbols stay
  // in flight until the demapper has taken their last symbol. A frame without
  // payload (a SACK) reaches no demapper end, so it is in flight for the
  // token's cycle only. The demapper holds the next FC until the previous
  // frame is done, so at most one frame is counted at a time.
  localparam int COUNT_W = 2;

  logic                           parsed;
  logic                           opens;
  logic [            COUNT_W-1:0] open_frames;
  logic [nks_pkg::FRAME_ID_W-1:0] open_id;

  assign parsed = frame_valid && !frame_fc_fail;
  assign opens  = parsed && frame_sym_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_frames <= '0;
      open_id     <= '0;
    end else begin
      open_frames <= open_frames + COUNT_W'(opens) - COUNT_W'(frame_done);
      if (opens) begin
        open_id <= frame_id;
      end
    end
  end

  assign rx_in_flight = parsed || open_frames != '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_done_for_open_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> open_frames != '0 || opens);

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_done && open_frames == COUNT_W'(1) |-> frame_done_id == open_id);

  a_one_frame_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_frames <= COUNT_W'(1));

endmodule
