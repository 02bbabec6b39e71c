// Receive frame in flight, from its preamble block to its last demapped symbol.
module nks_top_rx_flight (
    input logic clk,
    input logic rst_n,

    input logic frame_start,

    input logic                            frame_valid,
    input logic [ nks_pkg::FRAME_ID_W-1:0] frame_id,
    input logic [nks_pkg::SYM_COUNT_W-1:0] frame_sym_count,
    input logic                            frame_fc_fail,

    input logic frame_done,

    // The synchronizer gave up waiting for a frame's information
    input logic                           frame_drop,
    input logic [nks_pkg::FRAME_ID_W-1:0] frame_drop_id,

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
  //
  // A frame whose token has not come by the synchronizer's deadline gets no
  // payload windows, so it closes at the synchronizer's drop instead. Its
  // token can still come later, and it is then ignored. Only the latest
  // dropped frame is remembered.
  localparam int COUNT_W = 2;
  localparam int MAX_OPEN = 2;

  logic                           ends_at_info;
  logic                           late_info;
  logic                           dropped_valid;
  logic [nks_pkg::FRAME_ID_W-1:0] dropped_id;
  logic [            COUNT_W-1:0] closes;
  logic [            COUNT_W-1:0] open_frames;

  assign late_info = frame_valid && dropped_valid && frame_id == dropped_id;
  assign ends_at_info = frame_valid && !late_info && (frame_fc_fail || frame_sym_count == '0);
  assign closes = COUNT_W'(ends_at_info) + COUNT_W'(frame_done) + COUNT_W'(frame_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_valid <= 1'b0;
      dropped_id <= '0;
    end else if (frame_drop) begin
      dropped_valid <= 1'b1;
      dropped_id <= frame_drop_id;
    end else if (late_info) begin
      dropped_valid <= 1'b0;
    end
  end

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
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid && !late_info |-> open_frames != '0);

  a_drop_for_open_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_drop |-> open_frames != '0);

  a_done_for_open_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> open_frames != '0);

  a_open_limit :
  assert property (@(posedge clk) disable iff (!rst_n) open_frames <= COUNT_W'(MAX_OPEN));

  a_closes_open :
  assert property (@(posedge clk) disable iff (!rst_n) closes <= open_frames);

endmodule
