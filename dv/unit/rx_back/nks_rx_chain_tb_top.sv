// Demapper, turbo decoder and receive back end in a chain, flattened for the C++ harness.
module nks_rx_chain_tb_top
  import nks_pkg::*;
#(
    parameter int METRIC_WIDTH = NKS_CFG.metric_width
) (
    input logic clk,
    input logic rst_n,

    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic signed [   13:0] in_point_i,
    input  logic signed [   13:0] in_point_q,
    input  logic        [    7:0] in_weight,
    input  logic        [    3:0] in_code,
    input  logic                  in_last,
    input  logic [FRAME_ID_W-1:0] in_frame_id,
    input  logic [           2:0] in_kind,
    input  logic                  in_sym_last,

    input logic [ITER_W-1:0] iter_limit,

    output logic                        mq_valid,
    input  logic                        mr_valid,
    input  logic [BITS_PER_SYM_W-1:0]   mr_bits_per_sym,
    input  logic [USED_CARRIERS_W-1:0]  mr_used_carriers,

    output logic                  frame_done,
    output logic [FRAME_ID_W-1:0] frame_done_id,

    output logic        rxpb_tvalid,
    input  logic        rxpb_tready,
    output logic [31:0] rxpb_tdata,
    output logic        rxpb_tuser,
    output logic        rxpb_tlast,
    output logic        rxfc_tvalid,
    input  logic        rxfc_tready,
    output logic [31:0] rxfc_tdata,
    output logic        rxfc_tlast
);

  function automatic nks_cfg_t decoder_cfg();
    nks_cfg_t cfg;
    cfg              = NKS_CFG;
    cfg.metric_width = METRIC_WIDTH;
    return cfg;
  endfunction

  localparam nks_cfg_t DECODER_CFG = decoder_cfg();

  eq_carrier_t      carrier;
  sym_tok_t         sym;
  frame_tok_t       frame;
  logic             frame_valid;
  logic             row_valid;
  logic             row_ready;
  logic [3:0][7:0]  row_data;
  logic             row_last;
  llr_row_tok_t     row_tok;
  logic             hd_valid;
  logic [31:0]      hd_data;
  logic             hd_last;
  hd_tok_t          hd_tok;
  logic             verdict_valid;
  logic             verdict_pass;
  logic             done_valid;
  dec_tok_t         done_tok;
  map_query_req_t   query_req;
  map_query_rsp_t   query_rsp;
  axis_req_t        rxpb_req;
  axis_rsp_t        rxpb_rsp;
  axis_req_t        rxfc_req;
  axis_rsp_t        rxfc_rsp;

  always_comb begin
    carrier         = '0;
    carrier.point_i = in_point_i;
    carrier.point_q = in_point_q;
    carrier.weight  = in_weight;
    carrier.code    = in_code;

    sym          = '0;
    sym.frame_id = in_frame_id;
    sym.kind     = sym_kind_e'(in_kind);
    sym.last     = in_sym_last;

    query_rsp               = '0;
    query_rsp.valid         = mr_valid;
    query_rsp.bits_per_sym  = mr_bits_per_sym;
    query_rsp.used_carriers = mr_used_carriers;

    rxpb_rsp.tready = rxpb_tready;
    rxfc_rsp.tready = rxfc_tready;
  end

  nks_demapper u_demapper (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_data      (carrier),
      .in_last      (in_last),
      .in_tok       (sym),
      .frame_valid  (frame_valid),
      .frame_tok    (frame),
      .fc_iter_limit(iter_limit),
      .frame_end    (1'b0),
      .frame_end_id ('0),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_data     (row_data),
      .row_last     (row_last),
      .row_tok      (row_tok),
      .frame_done   (frame_done),
      .frame_done_id(frame_done_id),
      .orphan_count ()
  );

  nks_turbo_dec #(
      .CFG(DECODER_CFG)
  ) u_decoder (
      .clk          (clk),
      .rst_n        (rst_n),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_tok      (row_tok),
      .row_data     (row_data),
      .row_last     (row_last),
      .frame_end    (1'b0),
      .frame_end_id ('0),
      .early_stop   (1'b0),
      .hd_valid     (hd_valid),
      .hd_data      (hd_data),
      .hd_last      (hd_last),
      .hd_tok       (hd_tok),
      .verdict_valid(verdict_valid),
      .verdict_pass (verdict_pass),
      .done_valid   (done_valid),
      .done_tok     (done_tok)
  );

  nks_rx_back u_back (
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
      .rx_iter_limit  (iter_limit),
      .map_query_req  (query_req),
      .map_query_rsp  (query_rsp),
      .frame_valid    (frame_valid),
      .frame_tok      (frame),
      .frame_fc       (),
      .reenc_valid    (),
      .reenc_ready    (1'b1),
      .reenc_req      (),
      .sack_valid     (),
      .sack_status    (),
      .m_axis_rxpb_req(rxpb_req),
      .m_axis_rxpb_rsp(rxpb_rsp),
      .m_axis_rxfc_req(rxfc_req),
      .m_axis_rxfc_rsp(rxfc_rsp),
      .missed         (),
      .dropped        (),
      .fc_failed      ()
  );

  assign mq_valid    = query_req.valid;
  assign rxpb_tvalid = rxpb_req.tvalid;
  assign rxpb_tdata  = rxpb_req.tdata;
  assign rxpb_tuser  = rxpb_req.tuser;
  assign rxpb_tlast  = rxpb_req.tlast;
  assign rxfc_tvalid = rxfc_req.tvalid;
  assign rxfc_tdata  = rxfc_req.tdata;
  assign rxfc_tlast  = rxfc_req.tlast;

endmodule
