// Testbench wrapper that gives the bit path's struct ports plain names.
module nks_tx_bits_tb_top (
    input logic clk,
    input logic rst_n,

    input  logic        frame_valid,
    output logic        frame_ready,
    input  logic [ 7:0] frame_id,
    input  logic [ 1:0] frame_type,
    input  logic [ 1:0] pb_size,
    input  logic [ 1:0] rate,
    input  logic [ 1:0] robo,
    input  logic [10:0] used_carriers,
    input  logic [ 5:0] pb_count,
    input  logic        discard,

    input  logic        fc_tvalid,
    output logic        fc_tready,
    input  logic [31:0] fc_tdata,
    input  logic        fc_tlast,

    input  logic        pb_tvalid,
    output logic        pb_tready,
    input  logic [31:0] pb_tdata,
    input  logic        pb_tlast,

    output logic       bits_valid,
    input  logic       bits_ready,
    output logic [3:0] bits_data,
    output logic [2:0] bits_count,
    output logic       bits_last,
    output logic [7:0] bits_frame_id,
    output logic       bits_is_fc,

    input  logic         reenc_req_valid,
    output logic         reenc_req_ready,
    input  logic [127:0] reenc_block,
    input  logic [ 10:0] reenc_used_carriers,
    input  logic [  7:0] reenc_frame_id,

    output logic       reenc_valid,
    input  logic       reenc_ready,
    output logic [3:0] reenc_data,
    output logic [2:0] reenc_count,
    output logic       reenc_last,
    output logic [7:0] reenc_beat_frame_id,
    output logic       reenc_is_fc,

    output logic pb_len_error,
    output logic idle
);

  import nks_pkg::*;

  frame_tok_t       frame_tok;
  axis_req_t        fc_req;
  axis_rsp_t        fc_rsp;
  axis_req_t        pb_req;
  axis_rsp_t        pb_rsp;
  bits_beat_t       bits_beat;
  bits_beat_t       reenc_beat;
  fc_reencode_req_t reenc_req;

  always_comb begin
    frame_tok               = '0;
    frame_tok.frame_id      = frame_id;
    frame_tok.frame_type    = frame_type_e'(frame_type);
    frame_tok.pb_size       = pb_size_e'(pb_size);
    frame_tok.rate          = code_rate_e'(rate);
    frame_tok.robo          = robo_mode_e'(robo);
    frame_tok.used_carriers = used_carriers;
    frame_tok.pb_count      = pb_count;
    frame_tok.discard       = discard;

    fc_req                  = '0;
    fc_req.tvalid           = fc_tvalid;
    fc_req.tdata            = fc_tdata;
    fc_req.tlast            = fc_tlast;

    pb_req                  = '0;
    pb_req.tvalid           = pb_tvalid;
    pb_req.tdata            = pb_tdata;
    pb_req.tlast            = pb_tlast;

    reenc_req               = '0;
    reenc_req.block         = reenc_block;
    reenc_req.used_carriers = reenc_used_carriers;
    reenc_req.frame_id      = reenc_frame_id;
  end

  assign fc_tready           = fc_rsp.tready;
  assign pb_tready           = pb_rsp.tready;
  assign bits_data           = bits_beat.data;
  assign bits_count          = bits_beat.count;
  assign bits_last           = bits_beat.last;
  assign bits_frame_id       = bits_beat.tok.frame_id;
  assign bits_is_fc          = bits_beat.tok.is_fc;
  assign reenc_data          = reenc_beat.data;
  assign reenc_count         = reenc_beat.count;
  assign reenc_last          = reenc_beat.last;
  assign reenc_beat_frame_id = reenc_beat.tok.frame_id;
  assign reenc_is_fc         = reenc_beat.tok.is_fc;

  nks_tx_bits u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_valid    (frame_valid),
      .frame_ready    (frame_ready),
      .frame_tok      (frame_tok),
      .s_axis_fc_req  (fc_req),
      .s_axis_fc_rsp  (fc_rsp),
      .s_axis_pb_req  (pb_req),
      .s_axis_pb_rsp  (pb_rsp),
      .bits_valid     (bits_valid),
      .bits_ready     (bits_ready),
      .bits_beat      (bits_beat),
      .reenc_req_valid(reenc_req_valid),
      .reenc_req_ready(reenc_req_ready),
      .reenc_req      (reenc_req),
      .reenc_valid    (reenc_valid),
      .reenc_ready    (reenc_ready),
      .reenc_beat     (reenc_beat),
      .pb_len_error   (pb_len_error),
      .idle           (idle)
  );

  // TEST PLAN COVER POINTS
  logic plan_data_frame;

  assign plan_data_frame = frame_valid && frame_ready && !discard && frame_type == 2'(nks_pkg::FRAME_DATA);

  c_plan_pb136_rate_1_2 :
  cover property (@(posedge clk) disable iff (!rst_n) plan_data_frame && robo == 2'd0 && pb_size == 2'd1 && rate == 2'd0);

  c_plan_pb136_rate_16_21 :
  cover property (@(posedge clk) disable iff (!rst_n) plan_data_frame && robo == 2'd0 && pb_size == 2'd1 && rate == 2'd1);

  c_plan_pb136_rate_8_9 :
  cover property (@(posedge clk) disable iff (!rst_n) plan_data_frame && robo == 2'd0 && pb_size == 2'd1 && rate == 2'd2);

  c_plan_pb520_rate_1_2 :
  cover property (@(posedge clk) disable iff (!rst_n) plan_data_frame && robo == 2'd0 && pb_size == 2'd2 && rate == 2'd0);

  c_plan_pb520_rate_16_21 :
  cover property (@(posedge clk) disable iff (!rst_n) plan_data_frame && robo == 2'd0 && pb_size == 2'd2 && rate == 2'd1);

  c_plan_pb520_rate_8_9 :
  cover property (@(posedge clk) disable iff (!rst_n) plan_data_frame && robo == 2'd0 && pb_size == 2'd2 && rate == 2'd2);

  c_plan_mini_robo :
  cover property (@(posedge clk) disable iff (!rst_n) plan_data_frame && robo == 2'd1);

  c_plan_std_robo :
  cover property (@(posedge clk) disable iff (!rst_n) plan_data_frame && robo == 2'd2);

  c_plan_hs_robo :
  cover property (@(posedge clk) disable iff (!rst_n) plan_data_frame && robo == 2'd3);

endmodule
