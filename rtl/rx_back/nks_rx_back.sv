// Receive back end: checksum verdicts, FC parsing and admission, PB status and the RX streams.
module nks_rx_back #(
    parameter nks_pkg::nks_cfg_t CFG               = nks_pkg::NKS_CFG,
    parameter type               hd_tok_t          = nks_pkg::hd_tok_t,
    parameter type               dec_tok_t         = nks_pkg::dec_tok_t,
    parameter type               frame_tok_t       = nks_pkg::frame_tok_t,
    parameter type               pb_status_t       = nks_pkg::pb_status_t,
    parameter type               fc_reencode_req_t = nks_pkg::fc_reencode_req_t,
    parameter type               map_query_req_t   = nks_pkg::map_query_req_t,
    parameter type               map_query_rsp_t   = nks_pkg::map_query_rsp_t,
    parameter type               axis_req_t        = nks_pkg::axis_req_t,
    parameter type               axis_rsp_t        = nks_pkg::axis_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input logic           hd_valid,
    input logic    [31:0] hd_data,
    input logic           hd_last,
    input hd_tok_t        hd_tok,

    output logic verdict_valid,
    output logic verdict_pass,

    input logic     done_valid,
    input dec_tok_t done_tok,

    input logic [nks_pkg::ITER_W-1:0] rx_iter_limit,

    output map_query_req_t map_query_req,
    input  map_query_rsp_t map_query_rsp,

    output logic               frame_valid,
    output frame_tok_t         frame_tok,
    output logic       [103:0] frame_fc,

    output logic             reenc_valid,
    input  logic             reenc_ready,
    output fc_reencode_req_t reenc_req,

    output logic       sack_valid,
    output pb_status_t sack_status,

    output axis_req_t m_axis_rxpb_req,
    input  axis_rsp_t m_axis_rxpb_rsp,
    output axis_req_t m_axis_rxfc_req,
    input  axis_rsp_t m_axis_rxfc_rsp,

    output logic missed,
    output logic dropped,
    output logic fc_failed
);

  localparam int unsigned FREE_W = $clog2(CFG.status_fifo_depth + 1);

  // ---------------------------------------------------------------------------
  // CHECKSUM
  // ---------------------------------------------------------------------------
  logic           word_valid;
  logic    [31:0] word_data;
  logic    [ 7:0] word_index;
  logic           word_first;
  logic           word_last;
  hd_tok_t        word_tok;
  logic           verdict_fc;

  nks_rx_back_check #(
      .hd_tok_t(hd_tok_t)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .hd_valid     (hd_valid),
      .hd_data      (hd_data),
      .hd_last      (hd_last),
      .hd_tok       (hd_tok),
      .verdict_valid(verdict_valid),
      .verdict_pass (verdict_pass),
      .verdict_fc   (verdict_fc),
      .word_valid   (word_valid),
      .word_data    (word_data),
      .word_index   (word_index),
      .word_first   (word_first),
      .word_last    (word_last),
      .word_tok     (word_tok)
  );

  // ---------------------------------------------------------------------------
  // FC
  // ---------------------------------------------------------------------------
  logic [             FREE_W-1:0] free_records;
  logic                           reserve_valid;
  logic [nks_pkg::PB_COUNT_W-1:0] reserve_count;

  nks_rx_back_fc #(
      .CFG              (CFG),
      .hd_tok_t         (hd_tok_t),
      .dec_tok_t        (dec_tok_t),
      .frame_tok_t      (frame_tok_t),
      .fc_reencode_req_t(fc_reencode_req_t),
      .map_query_req_t  (map_query_req_t),
      .map_query_rsp_t  (map_query_rsp_t),
      .axis_req_t       (axis_req_t),
      .axis_rsp_t       (axis_rsp_t)
  ) u_fc (
      .clk          (clk),
      .rst_n        (rst_n),
      .word_valid   (word_valid),
      .word_data    (word_data),
      .word_index   (word_index),
      .word_tok     (word_tok),
      .verdict_valid(verdict_valid),
      .verdict_pass (verdict_pass),
      .verdict_fc   (verdict_fc),
      .done_valid   (done_valid),
      .done_tok     (done_tok),
      .rx_iter_limit(rx_iter_limit),
      .free_records (free_records),
      .reserve_valid(reserve_valid),
      .reserve_count(reserve_count),
      .map_query_req(map_query_req),
      .map_query_rsp(map_query_rsp),
      .frame_valid  (frame_valid),
      .frame_tok    (frame_tok),
      .frame_fc     (frame_fc),
      .reenc_valid  (reenc_valid),
      .reenc_ready  (reenc_ready),
      .reenc_req    (reenc_req),
      .m_axis_req   (m_axis_rxfc_req),
      .m_axis_rsp   (m_axis_rxfc_rsp),
      .missed       (missed),
      .fc_failed    (fc_failed)
  );

  // ---------------------------------------------------------------------------
  // PBS
  // ---------------------------------------------------------------------------
  nks_rx_back_pb #(
      .CFG        (CFG),
      .hd_tok_t   (hd_tok_t),
      .dec_tok_t  (dec_tok_t),
      .pb_status_t(pb_status_t),
      .axis_req_t (axis_req_t),
      .axis_rsp_t (axis_rsp_t)
  ) u_pb (
      .clk          (clk),
      .rst_n        (rst_n),
      .word_valid   (word_valid),
      .word_data    (word_data),
      .word_index   (word_index),
      .word_first   (word_first),
      .word_last    (word_last),
      .word_tok     (word_tok),
      .verdict_valid(verdict_valid),
      .verdict_pass (verdict_pass),
      .verdict_fc   (verdict_fc),
      .done_valid   (done_valid),
      .done_tok     (done_tok),
      .reserve_valid(reserve_valid),
      .reserve_count(reserve_count),
      .reserve_index(frame_tok.frame_id[1:0]),
      .reserve_tag  (frame_fc[55:48]),
      .free_records (free_records),
      .sack_valid   (sack_valid),
      .sack_status  (sack_status),
      .dropped      (dropped),
      .m_axis_req   (m_axis_rxpb_req),
      .m_axis_rsp   (m_axis_rxpb_rsp)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_done_after_stream :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !hd_valid || hd_tok.pb != done_tok.pb);

  a_hd_token_known :
  assert property (@(posedge clk) disable iff (!rst_n) hd_valid |-> !$isunknown(hd_tok));

endmodule
