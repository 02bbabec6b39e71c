// Receive back end with its struct ports flattened for the C++ harness.
module nks_rx_back_tb_top
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  hd_valid,
    input logic [          31:0] hd_data,
    input logic                  hd_last,
    input logic [FRAME_ID_W-1:0] hd_frame_id,
    input logic [  PB_IDX_W-1:0] hd_pb_idx,
    input logic                  hd_is_fc,
    input logic [           1:0] hd_pb_size,
    input logic [    ITER_W-1:0] hd_half_iter,

    output logic verdict_valid,
    output logic verdict_pass,

    input logic                  done_valid,
    input logic [FRAME_ID_W-1:0] done_frame_id,
    input logic [  PB_IDX_W-1:0] done_pb_idx,
    input logic                  done_is_fc,
    input logic [           1:0] done_pb_size,
    input logic                  done_fail,
    input logic [    ITER_W-1:0] done_iterations,
    input logic [           7:0] done_mean_llr,

    input logic [ITER_W-1:0] rx_iter_limit,

    output logic                       mq_valid,
    output logic [                3:0] mq_map,
    input  logic                       mr_valid,
    input  logic [     MAP_SLOT_W-1:0] mr_slot,
    input  logic [ BITS_PER_SYM_W-1:0] mr_bits_per_sym,
    input  logic [USED_CARRIERS_W-1:0] mr_used_carriers,

    output logic                       frame_valid,
    output logic [     FRAME_ID_W-1:0] frame_id,
    output logic [                1:0] frame_type,
    output logic [                1:0] frame_pb_size,
    output logic [                1:0] frame_rate,
    output logic [                1:0] frame_robo,
    output logic                       frame_band,
    output logic [     MAP_SLOT_W-1:0] frame_map_slot,
    output logic [           GI_W-1:0] frame_gi,
    output logic [     PB_COUNT_W-1:0] frame_pb_count,
    output logic [    SYM_COUNT_W-1:0] frame_sym_count,
    output logic [ BITS_PER_SYM_W-1:0] frame_bits_per_sym,
    output logic [USED_CARRIERS_W-1:0] frame_used_carriers,
    output logic [         ITER_W-1:0] frame_iter_limit,
    output logic                       frame_resp_req,
    output logic                       frame_fc_fail,
    output logic                       frame_refused,
    output logic [              103:0] frame_fc,

    output logic                       reenc_valid,
    input  logic                       reenc_ready,
    output logic [     FRAME_ID_W-1:0] reenc_frame_id,
    output logic [USED_CARRIERS_W-1:0] reenc_used_carriers,
    output logic [              127:0] reenc_block,

    output logic                  sack_valid,
    output logic [FRAME_ID_W-1:0] sack_frame_id,
    output logic [  PB_IDX_W-1:0] sack_pb_idx,
    output logic [           1:0] sack_result,
    output logic [    ITER_W-1:0] sack_iterations,
    output logic [           7:0] sack_mean_llr,

    output logic        rxpb_tvalid,
    input  logic        rxpb_tready,
    output logic [31:0] rxpb_tdata,
    output logic        rxpb_tuser,
    output logic        rxpb_tlast,
    output logic        rxfc_tvalid,
    input  logic        rxfc_tready,
    output logic [31:0] rxfc_tdata,
    output logic        rxfc_tuser,
    output logic        rxfc_tlast,

    output logic missed,
    output logic dropped,
    output logic fc_failed
);

  hd_tok_t          hd_tok;
  dec_tok_t         done_tok;
  map_query_req_t   query_req;
  map_query_rsp_t   query_rsp;
  frame_tok_t       frame;
  fc_reencode_req_t reenc;
  pb_status_t       sack;
  axis_req_t        rxpb_req;
  axis_rsp_t        rxpb_rsp;
  axis_req_t        rxfc_req;
  axis_rsp_t        rxfc_rsp;

  always_comb begin
    hd_tok                  = '0;
    hd_tok.pb.frame_id      = hd_frame_id;
    hd_tok.pb.pb_idx        = hd_pb_idx;
    hd_tok.pb.is_fc         = hd_is_fc;
    hd_tok.pb.pb_size       = pb_size_e'(hd_pb_size);
    hd_tok.half_iter        = hd_half_iter;

    done_tok                = '0;
    done_tok.pb.frame_id    = done_frame_id;
    done_tok.pb.pb_idx      = done_pb_idx;
    done_tok.pb.is_fc       = done_is_fc;
    done_tok.pb.pb_size     = pb_size_e'(done_pb_size);
    done_tok.pb.fail        = done_fail;
    done_tok.iterations     = done_iterations;
    done_tok.mean_llr       = done_mean_llr;

    query_rsp               = '0;
    query_rsp.valid         = mr_valid;
    query_rsp.slot          = mr_slot;
    query_rsp.bits_per_sym  = mr_bits_per_sym;
    query_rsp.used_carriers = mr_used_carriers;

    rxpb_rsp.tready         = rxpb_tready;
    rxfc_rsp.tready         = rxfc_tready;
  end

  nks_rx_back u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .hd_valid       (hd_valid),
      .hd_data        (hd_data),
      .hd_last        (hd_last),
      .hd_tok         (hd_tok),
      .verdict_valid  (verdict_valid),
      .verdict_pass   (verdict_pass),
      .done_valid     (done_valid),
      .done_tok       (done_tok),
      .rx_iter_limit  (rx_iter_limit),
      .map_query_req  (query_req),
      .map_query_rsp  (query_rsp),
      .frame_valid    (frame_valid),
      .frame_tok      (frame),
      .frame_fc       (frame_fc),
      .reenc_valid    (reenc_valid),
      .reenc_ready    (reenc_ready),
      .reenc_req      (reenc),
      .sack_valid     (sack_valid),
      .sack_status    (sack),
      .m_axis_rxpb_req(rxpb_req),
      .m_axis_rxpb_rsp(rxpb_rsp),
      .m_axis_rxfc_req(rxfc_req),
      .m_axis_rxfc_rsp(rxfc_rsp),
      .missed         (missed),
      .dropped        (dropped),
      .fc_failed      (fc_failed)
  );

  assign mq_valid            = query_req.valid;
  assign mq_map              = query_req.map;

  assign frame_id            = frame.frame_id;
  assign frame_type          = frame.frame_type;
  assign frame_pb_size       = frame.pb_size;
  assign frame_rate          = frame.rate;
  assign frame_robo          = frame.robo;
  assign frame_band          = frame.band;
  assign frame_map_slot      = frame.map_slot;
  assign frame_gi            = frame.gi;
  assign frame_pb_count      = frame.pb_count;
  assign frame_sym_count     = frame.sym_count;
  assign frame_bits_per_sym  = frame.bits_per_sym;
  assign frame_used_carriers = frame.used_carriers;
  assign frame_iter_limit    = frame.iter_limit;
  assign frame_resp_req      = frame.resp_req;
  assign frame_fc_fail       = frame.fc_fail;
  assign frame_refused       = frame.refused;

  assign reenc_frame_id      = reenc.frame_id;
  assign reenc_used_carriers = reenc.used_carriers;
  assign reenc_block         = reenc.block;

  assign sack_frame_id       = sack.frame_id;
  assign sack_pb_idx         = sack.pb_idx;
  assign sack_result         = sack.result;
  assign sack_iterations     = sack.iterations;
  assign sack_mean_llr       = sack.mean_llr;

  assign rxpb_tvalid         = rxpb_req.tvalid;
  assign rxpb_tdata          = rxpb_req.tdata;
  assign rxpb_tuser          = rxpb_req.tuser;
  assign rxpb_tlast          = rxpb_req.tlast;
  assign rxfc_tvalid         = rxfc_req.tvalid;
  assign rxfc_tdata          = rxfc_req.tdata;
  assign rxfc_tuser          = rxfc_req.tuser;
  assign rxfc_tlast          = rxfc_req.tlast;

endmodule
