// Host interface: registers, tone-map memory, stream ports and interrupt.
module nks_host #(
    parameter type axil_req_t       = nks_pkg::axil_req_t,
    parameter type axil_rsp_t       = nks_pkg::axil_rsp_t,
    parameter type axis_req_t       = nks_pkg::axis_req_t,
    parameter type axis_rsp_t       = nks_pkg::axis_rsp_t,
    parameter type tm_read_req_t    = nks_pkg::tm_read_req_t,
    parameter type tm_read_rsp_t    = nks_pkg::tm_read_rsp_t,
    parameter type nm_read_req_t    = nks_pkg::nm_read_req_t,
    parameter type nm_read_rsp_t    = nks_pkg::nm_read_rsp_t,
    parameter type map_query_req_t  = nks_pkg::map_query_req_t,
    parameter type map_query_rsp_t  = nks_pkg::map_query_rsp_t,
    parameter type host_cfg_t       = nks_pkg::host_cfg_t,
    parameter type tm_table_t       = nks_pkg::tm_table_t,
    parameter type cae_status_t     = nks_pkg::cae_status_t,
    parameter type host_events_t    = nks_pkg::host_events_t,
    parameter type tx_desc_t        = nks_pkg::tx_desc_t,
    parameter type tonemap_cfg_t    = nks_tonemap_pkg::tonemap_cfg_t,
    parameter type tonemap_cmd_t    = nks_tonemap_pkg::tonemap_cmd_t,
    parameter type tonemap_rd_req_t = nks_tonemap_pkg::tonemap_rd_req_t,
    parameter type tonemap_rd_rsp_t = nks_tonemap_pkg::tonemap_rd_rsp_t,
    parameter type tonemap_region_t = nks_tonemap_pkg::tonemap_region_t
) (
    input logic clk,
    input logic rst_n,

    // Host ports
    input  axil_req_t s_axil_req,
    output axil_rsp_t s_axil_rsp,
    input  axis_req_t s_axis_txfc_req,
    output axis_rsp_t s_axis_txfc_rsp,
    input  axis_req_t s_axis_txpb_req,
    output axis_rsp_t s_axis_txpb_rsp,
    output axis_req_t m_axis_rxfc_req,
    input  axis_rsp_t m_axis_rxfc_rsp,
    output axis_req_t m_axis_rxpb_req,
    input  axis_rsp_t m_axis_rxpb_rsp,
    output logic      irq,

    // Streams to and from the other units
    output logic      desc_valid,
    input  logic      desc_ready,
    output tx_desc_t  desc,
    output axis_req_t txpb_req,
    input  axis_rsp_t txpb_rsp,
    input  axis_req_t rxpb_req,
    output axis_rsp_t rxpb_rsp,
    input  axis_req_t rxfc_req,
    output axis_rsp_t rxfc_rsp,
    input  axis_req_t tx_status_req,
    output axis_rsp_t tx_status_rsp,

    // Tone-map, mask and query ports
    input  tm_read_req_t   tx_tm_req,
    output tm_read_rsp_t   tx_tm_rsp,
    input  tm_read_req_t   rx_tm_req,
    output tm_read_rsp_t   rx_tm_rsp,
    input  nm_read_req_t   tx_nm_req,
    output nm_read_rsp_t   tx_nm_rsp,
    input  nm_read_req_t   rx_nm_req,
    output nm_read_rsp_t   rx_nm_rsp,
    input  map_query_req_t map_query_req,
    output map_query_rsp_t map_query_rsp,

    // Settings, commits and events
    output host_cfg_t                              cfg,
    output tm_table_t                              tm_table,
    output logic                                   lfsr_load,
    output logic                                   abort_valid,
    output logic         [nks_pkg::FRAME_ID_W-1:0] abort_tag,
    input  cae_status_t                            cae_status,
    input  logic                                   tx_in_flight,
    input  logic                                   rx_in_flight,
    input  host_events_t                           events,

    // Back-off state and the demapper's orphan count, read only
    input logic [     nks_pkg::NUM_PRIORITIES-1:0][1:0] backoff_bpc,
    input logic [     nks_pkg::NUM_PRIORITIES-1:0][3:0] backoff_deferral,
    input logic [     nks_pkg::NUM_PRIORITIES-1:0][7:0] backoff_count,
    input logic [     nks_pkg::NUM_PRIORITIES-1:0]      backoff_held,
    input logic [nks_host_pkg::ORPHAN_COUNT_W-1:0]      orphan_count,

    // Preamble period of the notch mask
    output logic                                   period_build,
    output logic [   nks_pkg::NUM_BINS/8-1:0][7:0] mask_staged,
    input  logic                                   period_built,
    input  logic                                   shaper_idle,
    output logic                                   mask_swap,
    output logic [nks_pkg::SYNCP_LEVEL_W-1:0]      syncp_level,
    input  logic                                   preamble_ready,

    // Tone-map estimator
    output tonemap_cfg_t                                       tme_cfg,
    output logic            [nks_tonemap_pkg::NUM_REGIONS-1:0] tme_region_enable,
    output logic                                               tme_cmd_valid,
    input  logic                                               tme_cmd_ready,
    output tonemap_cmd_t                                       tme_cmd,
    input  logic                                               tme_busy,
    output tonemap_rd_req_t                                    tme_rd_req,
    input  logic                                               tme_rd_ready,
    input  tonemap_rd_rsp_t                                    tme_rd_rsp,
    input  tonemap_region_t [nks_tonemap_pkg::NUM_REGIONS-1:0] tme_region_result
);

  import nks_pkg::*;
  import nks_host_pkg::*;

  // ---------------------------------------------------------------------------
  // INTERCONNECT
  // ---------------------------------------------------------------------------
  logic                           stage_valid;
  logic                           stage_write;
  logic         [  TM_ADDR_W-1:0] stage_addr;
  logic         [  TM_WORD_W-1:0] stage_wdata;
  logic         [            3:0] stage_strb;
  logic                           stage_done;
  logic         [  TM_WORD_W-1:0] stage_rdata;
  logic                           mask_write;
  logic         [MASK_ADDR_W-1:0] mask_addr;
  logic         [           31:0] mask_wdata;
  logic         [            3:0] mask_strb;
  band_e                          band_staged;
  logic         [            1:0] stage_rate;
  logic         [       GI_W-1:0] stage_gi;
  logic                           commit_valid;
  logic         [      MAP_W-1:0] commit_map;
  commit_kind_e                   commit_kind;
  logic                           commit_pending;
  logic                           commit_done;
  logic                           commit_refused;
  logic                           last_refused;
  totals_t      [   NUM_MAPS-1:0] map_totals;
  logic         [   NUM_MAPS-1:0] map_committed;
  logic                           desc_error;
  logic                           fc_record;
  logic                           status_record;
  logic         [    NUM_IRQ-1:0] irq_events;
  logic         [           15:0] tme_read_addr;
  logic         [           32:0] tme_read_probe;
  logic                           tme_read_take;
  logic         [           15:0] tme_write_addr;
  logic         [           32:0] tme_write_probe;
  logic                           tme_write_error;
  logic                           tme_write_ok;
  logic         [           31:0] tme_write_merged;
  logic                           tme_done;
  logic                           tme_full;

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always_comb begin
    irq_events                     = '0;
    irq_events[IRQ_TX_STATUS]      = status_record;
    irq_events[IRQ_FC_RECORD]      = fc_record;
    irq_events[IRQ_PB_STATUS]      = events.pb_status;
    irq_events[IRQ_COMMIT_DONE]    = commit_done;
    irq_events[IRQ_COMMIT_REFUSED] = commit_refused;
    irq_events[IRQ_MISSED]         = events.missed;
    irq_events[IRQ_LINE_LOST]      = events.line_lost;
    irq_events[IRQ_LEN_ERROR]      = events.pb_len_error || desc_error;
    irq_events[IRQ_UNDERRUN]       = events.tx_underrun;
    irq_events[IRQ_TME_DONE]       = tme_done;
    irq_events[IRQ_TME_FULL]       = tme_full;
  end

  nks_host_regs #(
      .axil_req_t  (axil_req_t),
      .axil_rsp_t  (axil_rsp_t),
      .host_cfg_t  (host_cfg_t),
      .cae_status_t(cae_status_t),
      .tm_table_t  (tm_table_t)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_req      (s_axil_req),
      .s_axil_rsp      (s_axil_rsp),
      .cfg             (cfg),
      .lfsr_load       (lfsr_load),
      .abort_valid     (abort_valid),
      .abort_tag       (abort_tag),
      .cae_status      (cae_status),
      .tx_in_flight    (tx_in_flight),
      .rx_in_flight    (rx_in_flight),
      .preamble_ready  (preamble_ready),
      .backoff_bpc     (backoff_bpc),
      .backoff_deferral(backoff_deferral),
      .backoff_count   (backoff_count),
      .backoff_held    (backoff_held),
      .orphan_count    (orphan_count),
      .tme_read_addr   (tme_read_addr),
      .tme_read_probe  (tme_read_probe),
      .tme_read_take   (tme_read_take),
      .tme_write_addr  (tme_write_addr),
      .tme_write_probe (tme_write_probe),
      .tme_write_error (tme_write_error),
      .tme_write_ok    (tme_write_ok),
      .tme_write_merged(tme_write_merged),
      .irq_events      (irq_events),
      .count_missed    (events.missed),
      .count_dropped   (events.dropped),
      .count_fc_failed (events.fc_failed),
      .count_len_errors(2'(events.pb_len_error) + 2'(desc_error)),
      .irq             (irq),
      .stage_valid     (stage_valid),
      .stage_write     (stage_write),
      .stage_addr      (stage_addr),
      .stage_wdata     (stage_wdata),
      .stage_strb      (stage_strb),
      .stage_done      (stage_done),
      .stage_rdata     (stage_rdata),
      .mask_write      (mask_write),
      .mask_addr       (mask_addr),
      .mask_wdata      (mask_wdata),
      .mask_strb       (mask_strb),
      .mask_staged     (mask_staged),
      .band_staged     (band_staged),
      .stage_rate      (stage_rate),
      .stage_gi        (stage_gi),
      .commit_valid    (commit_valid),
      .commit_map      (commit_map),
      .commit_kind     (commit_kind),
      .commit_pending  (commit_pending),
      .last_refused    (last_refused),
      .tm_table        (tm_table),
      .map_totals      (map_totals),
      .map_committed   (map_committed)
  );

  // ---------------------------------------------------------------------------
  // TONE MAPS AND MASK
  // ---------------------------------------------------------------------------
  nks_host_maps #(
      .tm_read_req_t  (tm_read_req_t),
      .tm_read_rsp_t  (tm_read_rsp_t),
      .nm_read_req_t  (nm_read_req_t),
      .nm_read_rsp_t  (nm_read_rsp_t),
      .map_query_req_t(map_query_req_t),
      .map_query_rsp_t(map_query_rsp_t),
      .tm_table_t     (tm_table_t)
  ) u_maps (
      .clk           (clk),
      .rst_n         (rst_n),
      .stage_valid   (stage_valid),
      .stage_write   (stage_write),
      .stage_addr    (stage_addr),
      .stage_wdata   (stage_wdata),
      .stage_strb    (stage_strb),
      .stage_done    (stage_done),
      .stage_rdata   (stage_rdata),
      .mask_write    (mask_write),
      .mask_addr     (mask_addr),
      .mask_wdata    (mask_wdata),
      .mask_strb     (mask_strb),
      .mask_staged   (mask_staged),
      .band_staged   (band_staged),
      .stage_rate    (stage_rate),
      .stage_gi      (stage_gi),
      .commit_valid  (commit_valid),
      .commit_map    (commit_map),
      .commit_kind   (commit_kind),
      .commit_pending(commit_pending),
      .commit_done   (commit_done),
      .commit_refused(commit_refused),
      .last_refused  (last_refused),
      .tx_in_flight  (tx_in_flight),
      .rx_in_flight  (rx_in_flight),
      .period_build  (period_build),
      .period_built  (period_built),
      .shaper_idle   (shaper_idle),
      .mask_swap     (mask_swap),
      .syncp_level   (syncp_level),
      .tm_table      (tm_table),
      .map_totals    (map_totals),
      .map_committed (map_committed),
      .tx_tm_req     (tx_tm_req),
      .tx_tm_rsp     (tx_tm_rsp),
      .rx_tm_req     (rx_tm_req),
      .rx_tm_rsp     (rx_tm_rsp),
      .tx_nm_req     (tx_nm_req),
      .tx_nm_rsp     (tx_nm_rsp),
      .rx_nm_req     (rx_nm_req),
      .rx_nm_rsp     (rx_nm_rsp),
      .map_query_req (map_query_req),
      .map_query_rsp (map_query_rsp)
  );

  // ---------------------------------------------------------------------------
  // TONE-MAP ESTIMATOR
  // ---------------------------------------------------------------------------
  nks_host_tme #(
      .tonemap_cfg_t   (tonemap_cfg_t),
      .tonemap_cmd_t   (tonemap_cmd_t),
      .tonemap_rd_req_t(tonemap_rd_req_t),
      .tonemap_rd_rsp_t(tonemap_rd_rsp_t),
      .tonemap_region_t(tonemap_region_t)
  ) u_tme (
      .clk              (clk),
      .rst_n            (rst_n),
      .read_addr        (tme_read_addr),
      .read_probe       (tme_read_probe),
      .read_take        (tme_read_take),
      .write_addr       (tme_write_addr),
      .write_probe      (tme_write_probe),
      .write_error      (tme_write_error),
      .write_ok         (tme_write_ok),
      .write_merged     (tme_write_merged),
      .mask_swap        (mask_swap),
      .tme_cfg          (tme_cfg),
      .tme_region_enable(tme_region_enable),
      .tme_cmd_valid    (tme_cmd_valid),
      .tme_cmd_ready    (tme_cmd_ready),
      .tme_cmd          (tme_cmd),
      .tme_busy         (tme_busy),
      .tme_rd_req       (tme_rd_req),
      .tme_rd_ready     (tme_rd_ready),
      .tme_rd_rsp       (tme_rd_rsp),
      .tme_region_result(tme_region_result),
      .event_done       (tme_done),
      .event_full       (tme_full)
  );

  // ---------------------------------------------------------------------------
  // TX STREAMS
  // ---------------------------------------------------------------------------
  nks_host_txfc #(
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .tx_desc_t (tx_desc_t)
  ) u_txfc (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_axis_req  (s_axis_txfc_req),
      .s_axis_rsp  (s_axis_txfc_rsp),
      .desc_valid  (desc_valid),
      .desc_ready  (desc_ready),
      .desc        (desc),
      .length_error(desc_error)
  );

  axis_req_t txpb_in;
  // verilator lint_off UNUSEDSIGNAL
  axis_req_t txpb_out;  // its tvalid bit is the slice's out_valid
  axis_req_t rxpb_out;
  // verilator lint_on UNUSEDSIGNAL
  logic      txpb_in_ready;

  always_comb begin
    txpb_in       = s_axis_txpb_req;
    txpb_in.tuser = 1'b0;
  end

  nks_skid #(
      .T(axis_req_t)
  ) u_txpb_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axis_txpb_req.tvalid),
      .in_ready (txpb_in_ready),
      .in_data  (txpb_in),
      .out_valid(txpb_req.tvalid),
      .out_ready(txpb_rsp.tready),
      .out_data (txpb_out)
  );

  assign s_axis_txpb_rsp.tready = rst_n && txpb_in_ready;
  assign txpb_req.tdata = txpb_out.tdata;
  assign txpb_req.tuser = txpb_out.tuser;
  assign txpb_req.tlast = txpb_out.tlast;

  // ---------------------------------------------------------------------------
  // RX STREAMS
  // ---------------------------------------------------------------------------
  logic rxpb_in_ready;

  nks_skid #(
      .T(axis_req_t)
  ) u_rxpb_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rxpb_req.tvalid),
      .in_ready (rxpb_in_ready),
      .in_data  (rxpb_req),
      .out_valid(m_axis_rxpb_req.tvalid),
      .out_ready(m_axis_rxpb_rsp.tready),
      .out_data (rxpb_out)
  );

  assign rxpb_rsp.tready = rst_n && rxpb_in_ready;
  assign m_axis_rxpb_req.tdata = rxpb_out.tdata;
  assign m_axis_rxpb_req.tuser = rxpb_out.tuser;
  assign m_axis_rxpb_req.tlast = rxpb_out.tlast;

  nks_host_rxfc #(
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_rxfc (
      .clk          (clk),
      .rst_n        (rst_n),
      .fc_req       (rxfc_req),
      .fc_rsp       (rxfc_rsp),
      .status_req   (tx_status_req),
      .status_rsp   (tx_status_rsp),
      .m_axis_req   (m_axis_rxfc_req),
      .m_axis_rsp   (m_axis_rxfc_rsp),
      .fc_record    (fc_record),
      .status_record(status_record)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_txpb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_txpb_req.tvalid && !s_axis_txpb_rsp.tready |=>
      s_axis_txpb_req.tvalid && $stable(
      s_axis_txpb_req.tdata
  ) && $stable(
      s_axis_txpb_req.tlast
  ));

  a_txpb_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      txpb_req.tvalid && !txpb_rsp.tready |=> txpb_req.tvalid && $stable(
      txpb_req.tdata
  ));

  a_rxpb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxpb_req.tvalid && !rxpb_rsp.tready |=> rxpb_req.tvalid && $stable(
      rxpb_req.tdata
  ));

  a_rxpb_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_rxpb_req.tvalid && !m_axis_rxpb_rsp.tready |=>
      m_axis_rxpb_req.tvalid && $stable(
      m_axis_rxpb_req.tdata
  ) && $stable(
      m_axis_rxpb_req.tuser
  ) && $stable(
      m_axis_rxpb_req.tlast
  ));

  a_axil_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_req.awvalid && !s_axil_rsp.awready |=> s_axil_req.awvalid && $stable(
      s_axil_req.awaddr
  ));

  a_axil_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_req.wvalid && !s_axil_rsp.wready |=>
      s_axil_req.wvalid && $stable(
      s_axil_req.wdata
  ) && $stable(
      s_axil_req.wstrb
  ));

  a_axil_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_req.arvalid && !s_axil_rsp.arready |=> s_axil_req.arvalid && $stable(
      s_axil_req.araddr
  ));

endmodule
