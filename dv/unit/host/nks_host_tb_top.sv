// Host interface with its struct ports flattened for the C++ harness.
module nks_host_tb_top
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    input  logic        txfc_tvalid,
    output logic        txfc_tready,
    input  logic [31:0] txfc_tdata,
    input  logic        txfc_tlast,
    input  logic        txpb_tvalid,
    output logic        txpb_tready,
    input  logic [31:0] txpb_tdata,
    input  logic        txpb_tlast,
    output logic        rxfc_tvalid,
    input  logic        rxfc_tready,
    output logic [31:0] rxfc_tdata,
    output logic        rxfc_tuser,
    output logic        rxfc_tlast,
    output logic        rxpb_tvalid,
    input  logic        rxpb_tready,
    output logic [31:0] rxpb_tdata,
    output logic        rxpb_tuser,
    output logic        rxpb_tlast,
    output logic        irq,

    output logic        desc_valid,
    input  logic        desc_ready,
    output logic [31:0] desc_word0,
    output logic [31:0] desc_word1,
    output logic [31:0] desc_word2,
    output logic        unit_txpb_tvalid,
    input  logic        unit_txpb_tready,
    output logic [31:0] unit_txpb_tdata,
    output logic        unit_txpb_tlast,
    input  logic        unit_rxpb_tvalid,
    output logic        unit_rxpb_tready,
    input  logic [31:0] unit_rxpb_tdata,
    input  logic        unit_rxpb_tuser,
    input  logic        unit_rxpb_tlast,
    input  logic        unit_rxfc_tvalid,
    output logic        unit_rxfc_tready,
    input  logic [31:0] unit_rxfc_tdata,
    input  logic        unit_rxfc_tlast,
    input  logic        unit_status_tvalid,
    output logic        unit_status_tready,
    input  logic [31:0] unit_status_tdata,
    input  logic        unit_status_tlast,

    input  logic                  tx_tm_valid,
    input  logic [MAP_SLOT_W-1:0] tx_tm_slot,
    input  logic [           8:0] tx_tm_group,
    output logic                  tx_tm_rsp_valid,
    output logic [          31:0] tx_tm_codes,
    input  logic                  rx_tm_valid,
    input  logic [MAP_SLOT_W-1:0] rx_tm_slot,
    input  logic [           8:0] rx_tm_group,
    output logic                  rx_tm_rsp_valid,
    output logic [          31:0] rx_tm_codes,
    input  logic                  tx_nm_valid,
    input  logic [           8:0] tx_nm_group,
    output logic                  tx_nm_rsp_valid,
    output logic [           7:0] tx_nm_mask,
    input  logic                  rx_nm_valid,
    input  logic [           8:0] rx_nm_group,
    output logic                  rx_nm_rsp_valid,
    output logic [           7:0] rx_nm_mask,
    input  logic                  query_valid,
    input  logic [     MAP_W-1:0] query_map,
    output logic                  query_rsp_valid,
    output logic [MAP_SLOT_W-1:0] query_slot,
    output logic [          14:0] query_bits,
    output logic [          10:0] query_used,

    // One entry of the tables, chosen by the harness
    input  logic [           3:0] table_map,
    output logic [MAP_SLOT_W-1:0] table_slot,
    output logic [          14:0] table_bits,
    output logic [           1:0] table_rate,
    output logic [          12:0] table_gi,
    output logic [          10:0] table_used,
    output logic                  table_band,
    input  logic [           1:0] select_priority,
    input  logic [           1:0] select_level,
    output logic [          11:0] cfg_backoff,
    output logic [          31:0] cfg_access_region,
    output logic [          31:0] cfg_tm_region,
    output logic [           2:0] cfg_ctrl,
    output logic [           7:0] cfg_station,
    output logic [           4:0] cfg_iter_limit,
    output logic                  cfg_rx_early_stop,
    output logic [          12:0] cfg_robo_gi,
    output logic [          19:0] cfg_rifs,
    output logic [          19:0] cfg_cifs,
    output logic [          23:0] cfg_eifs,
    output logic [          19:0] cfg_bifs,
    output logic [          19:0] cfg_resp_wait,
    output logic [          15:0] cfg_lfsr_seed,
    output logic [          23:0] cfg_line_cfg,
    output logic                  lfsr_load,
    output logic                  abort_valid,
    output logic [           7:0] abort_tag,

    input logic        line_locked,
    input logic        line_free_running,
    input logic [ 5:0] tx_queued,
    input logic [ 7:0] head_tag,
    input logic [23:0] line_period,
    input logic        tx_in_flight,
    input logic        rx_in_flight,
    input logic        ev_pb_status,
    input logic        ev_missed,
    input logic        ev_dropped,
    input logic        ev_fc_failed,
    input logic        ev_pb_len_error,
    input logic        ev_line_lost,
    input logic        ev_tx_underrun,

    // Back-off state and orphan count, priority p in bits of index p
    input logic [ 7:0] backoff_bpc,
    input logic [15:0] backoff_deferral,
    input logic [31:0] backoff_count,
    input logic [ 3:0] backoff_held,
    input logic [15:0] orphan_count,

    output logic commit_pending,  // testbench view of TM_COMMIT[31]
    input  logic preset_counters, // loads the event counters near their limit

    // Preamble period
    output logic          period_build,
    output logic [2047:0] mask_staged,    // bit c for carrier c
    input  logic          period_built,
    input  logic          shaper_idle,
    output logic          mask_swap,
    output logic [   3:0] syncp_level,
    input  logic          preamble_ready,

    // Receive frame in flight, ORed with rx_in_flight
    input  logic        flight_start,
    input  logic        flight_info,
    input  logic [ 7:0] flight_frame_id,
    input  logic [11:0] flight_sym_count,
    input  logic        flight_fc_fail,
    input  logic        flight_done,
    input  logic        flight_drop,
    input  logic [ 7:0] flight_drop_id,
    output logic        flight_rx_in_flight,

    // Tone-map estimator behind the host's ports
    input  logic        sound_valid,
    input  logic [10:0] sound_carrier,
    input  logic [ 7:0] sound_error,
    input  logic        sound_last,
    input  logic [ 7:0] sound_frame_id,
    input  logic [11:0] sound_sym_idx,
    input  logic        sound_kind_sound,
    input  logic        sound_erased,
    input  logic        frame_start,          // preamble block of frame_start_id
    input  logic [ 7:0] frame_start_id,
    input  logic        engine_region_valid,  // the channel-access engine's region
    input  logic [ 2:0] engine_region,
    output logic        tme_region_valid,     // kept from the frame start, after the enables
    output logic [ 2:0] tme_region,
    output logic        tme_busy,
    output logic        tme_cmd_valid,
    output logic        tme_cmd_ready,
    output logic        tme_cmd_kind,
    output logic [ 7:0] tme_cmd_regions,
    output logic        tme_rd_valid,
    output logic        tme_rd_ready,
    output logic [ 2:0] tme_rd_region,
    output logic [ 8:0] tme_rd_group
);

  axil_req_t                                                           axil_req;
  axil_rsp_t                                                           axil_rsp;
  axis_req_t                                                           txfc_req;
  axis_rsp_t                                                           txfc_rsp;
  axis_req_t                                                           txpb_req;
  axis_rsp_t                                                           txpb_rsp;
  axis_req_t                                                           rxfc_req;
  axis_rsp_t                                                           rxfc_rsp;
  axis_req_t                                                           rxpb_req;
  axis_rsp_t                                                           rxpb_rsp;
  tx_desc_t                                                            desc;
  axis_req_t                                                           unit_txpb_req;
  axis_rsp_t                                                           unit_txpb_rsp;
  axis_req_t                                                           unit_rxpb_req;
  axis_rsp_t                                                           unit_rxpb_rsp;
  axis_req_t                                                           unit_rxfc_req;
  axis_rsp_t                                                           unit_rxfc_rsp;
  axis_req_t                                                           unit_status_req;
  axis_rsp_t                                                           unit_status_rsp;
  tm_read_req_t                                                        tx_tm_req;
  tm_read_rsp_t                                                        tx_tm_rsp;
  tm_read_req_t                                                        rx_tm_req;
  tm_read_rsp_t                                                        rx_tm_rsp;
  nm_read_req_t                                                        tx_nm_req;
  nm_read_rsp_t                                                        tx_nm_rsp;
  nm_read_req_t                                                        rx_nm_req;
  nm_read_rsp_t                                                        rx_nm_rsp;
  map_query_req_t                                                      query_req;
  map_query_rsp_t                                                      query_rsp;
  host_cfg_t                                                           cfg;
  tm_table_t                                                           tm_table;
  cae_status_t                                                         cae_status;
  host_events_t                                                        events;
  logic                                                                rx_flight;

  nks_tonemap_pkg::tonemap_cfg_t                                       tme_cfg;
  logic                             [nks_tonemap_pkg::NUM_REGIONS-1:0] tme_region_enable;
  nks_tonemap_pkg::tonemap_cmd_t                                       tme_cmd;
  nks_tonemap_pkg::tonemap_rd_req_t                                    tme_rd_req;
  nks_tonemap_pkg::tonemap_rd_rsp_t                                    tme_rd_rsp;
  nks_tonemap_pkg::tonemap_region_t [nks_tonemap_pkg::NUM_REGIONS-1:0] tme_region_result;
  sym_tok_t                                                            sound_tok;

  // ---------------------------------------------------------------------------
  // INPUTS
  // ---------------------------------------------------------------------------
  always_comb begin
    axil_req.awvalid = s_axil_awvalid;
    axil_req.awaddr = s_axil_awaddr;
    axil_req.wvalid = s_axil_wvalid;
    axil_req.wdata = s_axil_wdata;
    axil_req.wstrb = s_axil_wstrb;
    axil_req.bready = s_axil_bready;
    axil_req.arvalid = s_axil_arvalid;
    axil_req.araddr = s_axil_araddr;
    axil_req.rready = s_axil_rready;

    txfc_req = '{tvalid: txfc_tvalid, tdata: txfc_tdata, tuser: 1'b0, tlast: txfc_tlast};
    txpb_req = '{tvalid: txpb_tvalid, tdata: txpb_tdata, tuser: 1'b0, tlast: txpb_tlast};
    rxfc_rsp.tready = rxfc_tready;
    rxpb_rsp.tready = rxpb_tready;
    unit_txpb_rsp.tready = unit_txpb_tready;
    unit_rxpb_req = '{
        tvalid: unit_rxpb_tvalid,
        tdata: unit_rxpb_tdata,
        tuser: unit_rxpb_tuser,
        tlast: unit_rxpb_tlast
    };
    unit_rxfc_req = '{
        tvalid: unit_rxfc_tvalid,
        tdata: unit_rxfc_tdata,
        tuser: 1'b0,
        tlast: unit_rxfc_tlast
    };
    unit_status_req = '{
        tvalid: unit_status_tvalid,
        tdata: unit_status_tdata,
        tuser: 1'b0,
        tlast: unit_status_tlast
    };

    tx_tm_req = '{valid: tx_tm_valid, slot: tx_tm_slot, group: tx_tm_group};
    rx_tm_req = '{valid: rx_tm_valid, slot: rx_tm_slot, group: rx_tm_group};
    tx_nm_req = '{valid: tx_nm_valid, group: tx_nm_group};
    rx_nm_req = '{valid: rx_nm_valid, group: rx_nm_group};
    query_req = '{valid: query_valid, map: query_map};

    cae_status = '{
        line_locked: line_locked,
        line_free_running: line_free_running,
        tx_queued: tx_queued,
        head_tag: head_tag,
        line_period: line_period
    };
    events = '{
        pb_status: ev_pb_status,
        missed: ev_missed,
        dropped: ev_dropped,
        fc_failed: ev_fc_failed,
        pb_len_error: ev_pb_len_error,
        line_lost: ev_line_lost,
        tx_underrun: ev_tx_underrun
    };
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  nks_host u_host (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_req       (axil_req),
      .s_axil_rsp       (axil_rsp),
      .s_axis_txfc_req  (txfc_req),
      .s_axis_txfc_rsp  (txfc_rsp),
      .s_axis_txpb_req  (txpb_req),
      .s_axis_txpb_rsp  (txpb_rsp),
      .m_axis_rxfc_req  (rxfc_req),
      .m_axis_rxfc_rsp  (rxfc_rsp),
      .m_axis_rxpb_req  (rxpb_req),
      .m_axis_rxpb_rsp  (rxpb_rsp),
      .irq              (irq),
      .desc_valid       (desc_valid),
      .desc_ready       (desc_ready),
      .desc             (desc),
      .txpb_req         (unit_txpb_req),
      .txpb_rsp         (unit_txpb_rsp),
      .rxpb_req         (unit_rxpb_req),
      .rxpb_rsp         (unit_rxpb_rsp),
      .rxfc_req         (unit_rxfc_req),
      .rxfc_rsp         (unit_rxfc_rsp),
      .tx_status_req    (unit_status_req),
      .tx_status_rsp    (unit_status_rsp),
      .tx_tm_req        (tx_tm_req),
      .tx_tm_rsp        (tx_tm_rsp),
      .rx_tm_req        (rx_tm_req),
      .rx_tm_rsp        (rx_tm_rsp),
      .tx_nm_req        (tx_nm_req),
      .tx_nm_rsp        (tx_nm_rsp),
      .rx_nm_req        (rx_nm_req),
      .rx_nm_rsp        (rx_nm_rsp),
      .map_query_req    (query_req),
      .map_query_rsp    (query_rsp),
      .cfg              (cfg),
      .tm_table         (tm_table),
      .lfsr_load        (lfsr_load),
      .abort_valid      (abort_valid),
      .abort_tag        (abort_tag),
      .cae_status       (cae_status),
      .tx_in_flight     (tx_in_flight),
      .rx_in_flight     (rx_in_flight || rx_flight),
      .events           (events),
      .backoff_bpc      (backoff_bpc),
      .backoff_deferral (backoff_deferral),
      .backoff_count    (backoff_count),
      .backoff_held     (backoff_held),
      .orphan_count     (orphan_count),
      .period_build     (period_build),
      .mask_staged      (mask_staged),
      .period_built     (period_built),
      .shaper_idle      (shaper_idle),
      .mask_swap        (mask_swap),
      .syncp_level      (syncp_level),
      .preamble_ready   (preamble_ready),
      .tme_cfg          (tme_cfg),
      .tme_region_enable(tme_region_enable),
      .tme_cmd_valid    (tme_cmd_valid),
      .tme_cmd_ready    (tme_cmd_ready),
      .tme_cmd          (tme_cmd),
      .tme_busy         (tme_busy),
      .tme_rd_req       (tme_rd_req),
      .tme_rd_ready     (tme_rd_ready),
      .tme_rd_rsp       (tme_rd_rsp),
      .tme_region_result(tme_region_result)
  );

  nks_top_rx_flight u_rx_flight (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (flight_start),
      .frame_valid    (flight_info),
      .frame_id       (flight_frame_id),
      .frame_sym_count(flight_sym_count),
      .frame_fc_fail  (flight_fc_fail),
      .frame_done     (flight_done),
      .frame_drop     (flight_drop),
      .frame_drop_id  (flight_drop_id),
      .rx_in_flight   (rx_flight)
  );

  always_comb begin
    sound_tok          = '0;
    sound_tok.frame_id = sound_frame_id;
    sound_tok.sym_idx  = sound_sym_idx;
    sound_tok.kind     = sound_kind_sound ? SYM_SOUND : SYM_PAYLOAD;
    sound_tok.erased   = sound_erased;
  end

  nks_top_sound_region u_sound_region (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_start       (frame_start),
      .frame_start_id    (frame_start_id),
      .tm_region_valid   (engine_region_valid),
      .tm_region         (engine_region),
      .region_enable     (tme_region_enable),
      .sound_frame_id    (sound_frame_id),
      .sound_region_valid(tme_region_valid),
      .sound_region      (tme_region)
  );

  nks_tonemap u_tonemap (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (tme_cfg),
      .sound_valid    (sound_valid),
      .sound_carrier  (sound_carrier),
      .sound_error    (sound_error),
      .sound_last     (sound_last),
      .sound_tok      (sound_tok),
      .tm_region_valid(tme_region_valid),
      .tm_region      (tme_region),
      .cmd_valid      (tme_cmd_valid),
      .cmd_ready      (tme_cmd_ready),
      .cmd            (tme_cmd),
      .busy           (tme_busy),
      .rd_req         (tme_rd_req),
      .rd_ready       (tme_rd_ready),
      .rd_rsp         (tme_rd_rsp),
      .region_result  (tme_region_result)
  );

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  always_comb begin
    s_axil_awready           = axil_rsp.awready;
    s_axil_wready            = axil_rsp.wready;
    s_axil_bvalid            = axil_rsp.bvalid;
    s_axil_bresp             = axil_rsp.bresp;
    s_axil_arready           = axil_rsp.arready;
    s_axil_rvalid            = axil_rsp.rvalid;
    s_axil_rdata             = axil_rsp.rdata;
    s_axil_rresp             = axil_rsp.rresp;
    txfc_tready              = txfc_rsp.tready;
    txpb_tready              = txpb_rsp.tready;
    rxfc_tvalid              = rxfc_req.tvalid;
    rxfc_tdata               = rxfc_req.tdata;
    rxfc_tuser               = rxfc_req.tuser;
    rxfc_tlast               = rxfc_req.tlast;
    rxpb_tvalid              = rxpb_req.tvalid;
    rxpb_tdata               = rxpb_req.tdata;
    rxpb_tuser               = rxpb_req.tuser;
    rxpb_tlast               = rxpb_req.tlast;
    desc_word0               = desc.word0;
    desc_word1               = desc.word1;
    desc_word2               = desc.word2;
    unit_txpb_tvalid         = unit_txpb_req.tvalid;
    unit_txpb_tdata          = unit_txpb_req.tdata;
    unit_txpb_tlast          = unit_txpb_req.tlast;
    unit_rxpb_tready         = unit_rxpb_rsp.tready;
    unit_rxfc_tready         = unit_rxfc_rsp.tready;
    unit_status_tready       = unit_status_rsp.tready;
    tx_tm_rsp_valid          = tx_tm_rsp.valid;
    tx_tm_codes              = tx_tm_rsp.codes;
    rx_tm_rsp_valid          = rx_tm_rsp.valid;
    rx_tm_codes              = rx_tm_rsp.codes;
    tx_nm_rsp_valid          = tx_nm_rsp.valid;
    tx_nm_mask               = tx_nm_rsp.mask;
    rx_nm_rsp_valid          = rx_nm_rsp.valid;
    rx_nm_mask               = rx_nm_rsp.mask;
    query_rsp_valid          = query_rsp.valid;
    query_slot               = query_rsp.slot;
    query_bits               = query_rsp.bits_per_sym;
    query_used               = query_rsp.used_carriers;

    table_slot               = tm_table.maps[table_map].slot;
    table_bits               = tm_table.maps[table_map].bits_per_sym;
    table_rate               = tm_table.maps[table_map].rate;
    table_gi                 = tm_table.maps[table_map].gi;
    table_used               = tm_table.used_carriers;
    table_band               = tm_table.band;
    cfg_backoff              = cfg.backoff[select_priority][select_level];
    cfg_access_region        = '0;
    cfg_access_region[11:0]  = cfg.access_region[table_map].start;
    cfg_access_region[13:12] = cfg.access_region[table_map].kind;
    cfg_access_region[23:16] = cfg.access_region[table_map].link;
    cfg_access_region[31]    = cfg.access_region[table_map].valid;
    cfg_tm_region            = '0;
    cfg_tm_region[11:0]      = cfg.tm_region[table_map[2:0]].start;
    cfg_tm_region[19:16]     = cfg.tm_region[table_map[2:0]].map;
    cfg_tm_region[31]        = cfg.tm_region[table_map[2:0]].valid;
    cfg_ctrl                 = {cfg.sack_enable, cfg.rx_enable, cfg.tx_enable};
    cfg_station              = cfg.station;
    cfg_iter_limit           = cfg.iter_limit;
    cfg_rx_early_stop        = cfg.rx_early_stop;
    cfg_robo_gi              = cfg.robo_gi;
    cfg_rifs                 = cfg.rifs;
    cfg_cifs                 = cfg.cifs;
    cfg_eifs                 = cfg.eifs;
    cfg_bifs                 = cfg.bifs;
    cfg_resp_wait            = cfg.resp_wait;
    cfg_lfsr_seed            = cfg.lfsr_seed;
    cfg_line_cfg             = cfg.line_cfg;
    commit_pending           = u_host.commit_pending;
    flight_rx_in_flight      = rx_flight;
    tme_cmd_kind             = tme_cmd.kind;
    tme_cmd_regions          = tme_cmd.regions;
    tme_rd_valid             = tme_rd_req.valid;
    tme_rd_region            = tme_rd_req.region;
    tme_rd_group             = tme_rd_req.group;
  end

  // ---------------------------------------------------------------------------
  // COUNTER PRESET
  // ---------------------------------------------------------------------------
  // Saturation needs 2^32 events, so the testbench loads the counters 16 below
  // it for one cycle and lets them count from there.
  always @(posedge clk) begin
    if (preset_counters) begin
      force u_host.u_regs.missed_count = 32'hFFFF_FFF0;
      force u_host.u_regs.dropped_count = 32'hFFFF_FFF0;
      force u_host.u_regs.fc_fail_count = 32'hFFFF_FFF0;
      force u_host.u_regs.len_err_count = 32'hFFFF_FFF0;
    end else begin
      release u_host.u_regs.missed_count;
      release u_host.u_regs.dropped_count;
      release u_host.u_regs.fc_fail_count;
      release u_host.u_regs.len_err_count;
    end
  end

endmodule
