// Receive frame in flight, from its preamble block to its last demapped symbol.
module nks_top_rx_flight (
    input logic clk,
    input logic rst_n,

    input logic frame_start,

    input logic                            frame_valid,
    input logic [nks_pkg::SYM_COUNT_W-1:0] frame_sym_count,
    input logic                            frame_fc_fail,

    input logic frame_done,

    output logic rx_in_flight
);

  // ---------------------------------------------------------------------------
  // FRAME COUNT
  // ---------------------------------------------------------------------------
  // A frame opens when the synchronizer hands its preamble block to the FFT,
  // before the channel estimator reads the mask and map for its FC symbol.
  // Every preamble block is followed by an FC block and so by a frame-info
  // token. A frame closes at that token when its FC failed or it has no
  // payload, and otherwise at the demapper's frame end. The demapper may
  // still finish one frame while the next one's FC is on its way, so two
  // frames can be open.
  localparam int COUNT_W = 2;
  localparam int MAX_OPEN = 2;

  logic               ends_at_info;
  logic [COUNT_W-1:0] closes;
  logic [COUNT_W-1:0] open_frames;

  assign ends_at_info = frame_valid && (frame_fc_fail || frame_sym_count == '0);
  assign closes = COUNT_W'(ends_at_info) + COUNT_W'(frame_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_frames <= '0;
    end else begin
      open_frames <= open_frames + COUNT_W'(frame_start) - closes;
    end
  end

  assign rx_in_flight = frame_start || open_frames != '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_info_for_open_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid |-> open_frames != '0);

  a_done_for_open_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> open_frames != '0);

  a_open_limit :
  assert property (@(posedge clk) disable iff (!rst_n) open_frames <= COUNT_W'(MAX_OPEN));

  a_closes_open :
  assert property (@(posedge clk) disable iff (!rst_n) closes <= open_frames);

endmodule
