// Channel estimator with every input free, checked on when its group noise count is read.
module nks_chest_group_check (
    input  logic clk,
    input  logic rst_n,
    output logic read_bad,
    output logic refine_bad,
    output logic wait_bad,
    output logic drain_bad
);

  import nks_pkg::*;
  import nks_chest_pkg::*;

  localparam int unsigned Y_W = NKS_CFG.fft_width;
  localparam int unsigned SCO_W = 16;
  localparam int unsigned STAGES = 21;
  localparam int unsigned COUNT_STAGE = 9;  // stage that adds to the group count

  // Codes of the walker's states, in the order of its state_e
  localparam logic [3:0] WALK_DRAIN = 4'd8;
  localparam logic [3:0] WALK_WAIT_REF = 4'd9;

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  // The inputs are never driven, so the proof script makes them free.
  logic                                 fft_valid;
  logic signed  [              Y_W-1:0] fft_re;
  logic signed  [              Y_W-1:0] fft_im;
  logic         [nks_pkg::FFT_LOG2-1:0] fft_bin;
  logic                                 fft_last;
  fft_tok_t                             fft_tok;
  logic                                 bank_take;
  logic                                 sco_valid;
  logic signed  [            SCO_W-1:0] sco_q;
  logic                                 frame_valid;
  frame_tok_t                           frame_tok;
  logic                                 reenc_valid;
  bits_beat_t                           reenc_beat;
  tm_read_rsp_t                         tm_rsp;
  nm_read_rsp_t                         nm_rsp;
  logic                                 out_ready;

  nks_chest u_chest (
      .clk          (clk),
      .rst_n        (rst_n),
      .fft_valid    (fft_valid),
      .fft_re       (fft_re),
      .fft_im       (fft_im),
      .fft_bin      (fft_bin),
      .fft_last     (fft_last),
      .fft_tok      (fft_tok),
      .bank_ready   (),
      .bank_take    (bank_take),
      .sco_valid    (sco_valid),
      .sco_q        (sco_q),
      .frame_valid  (frame_valid),
      .frame_tok    (frame_tok),
      .reenc_valid  (reenc_valid),
      .reenc_ready  (),
      .reenc_beat   (reenc_beat),
      .tm_req       (),
      .tm_rsp       (tm_rsp),
      .nm_req       (),
      .nm_rsp       (nm_rsp),
      .out_valid    (),
      .out_ready    (out_ready),
      .out_data     (),
      .out_last     (),
      .out_tok      (),
      .sound_valid  (),
      .sound_carrier(),
      .sound_error  (),
      .sound_last   (),
      .sound_tok    (),
      .idle         ()
  );

  // ---------------------------------------------------------------------------
  // GROUP COUNT CLEARED SINCE RESET
  // ---------------------------------------------------------------------------
  logic group_cleared;
  logic count_group_end;

  assign count_group_end = u_chest.valid[COUNT_STAGE] && u_chest.ctl[COUNT_STAGE].group_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_cleared <= 1'b0;
    end else if (count_group_end) begin
      group_cleared <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Group end still on its way to the count stage
  logic end_in_flight;

  always_comb begin
    end_in_flight = 1'b0;
    for (int s = 1; s <= COUNT_STAGE; s++) begin
      end_in_flight |= u_chest.valid[s] && u_chest.ctl[s].group_end;
    end
  end

  assign read_bad   = count_group_end && u_chest.refine && !group_cleared;
  assign refine_bad = u_chest.pass_kind == PASS_REFINE && !group_cleared;
  assign wait_bad   = u_chest.u_walk.state == WALK_WAIT_REF && !group_cleared;
  assign drain_bad  = u_chest.u_walk.state == WALK_DRAIN && !group_cleared && !end_in_flight;

endmodule
