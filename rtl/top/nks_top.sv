// Nooksack-BPL baseband and low MAC: every unit, the shared FFT and the block's ports.
module nks_top #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type axil_req_t = nks_pkg::axil_req_t,
    parameter type axil_rsp_t = nks_pkg::axil_rsp_t,
    parameter type axis_req_t = nks_pkg::axis_req_t,
    parameter type axis_rsp_t = nks_pkg::axis_rsp_t,
    localparam int unsigned ADDR_W = nks_pkg::AXIL_ADDR_W,
    localparam int unsigned DATA_W = nks_pkg::AXIL_DATA_W,
    localparam int unsigned STREAM_W = nks_pkg::AXIS_DATA_W,
    localparam int unsigned ADC_W = CFG.adc_width,
    localparam int unsigned DAC_W = CFG.dac_width,
    localparam int unsigned GAIN_W = CFG.gain_width,
    localparam int unsigned FFT_W = CFG.fft_width,
    localparam int unsigned LLR_W = CFG.llr_acc_width
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic [  ADDR_W-1:0] s_axil_awaddr,
    input  logic                s_axil_wvalid,
    output logic                s_axil_wready,
    input  logic [  DATA_W-1:0] s_axil_wdata,
    input  logic [DATA_W/8-1:0] s_axil_wstrb,
    output logic                s_axil_bvalid,
    input  logic                s_axil_bready,
    output logic [         1:0] s_axil_bresp,
    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    input  logic [  ADDR_W-1:0] s_axil_araddr,
    output logic                s_axil_rvalid,
    input  logic                s_axil_rready,
    output logic [  DATA_W-1:0] s_axil_rdata,
    output logic [         1:0] s_axil_rresp,

    // TX descriptors
    input  logic                s_axis_txfc_tvalid,
    output logic                s_axis_txfc_tready,
    input  logic [STREAM_W-1:0] s_axis_txfc_tdata,
    input  logic                s_axis_txfc_tlast,

    // TX PB bodies
    input  logic                s_axis_txpb_tvalid,
    output logic                s_axis_txpb_tready,
    input  logic [STREAM_W-1:0] s_axis_txpb_tdata,
    input  logic                s_axis_txpb_tlast,

    // RX FC and TX status records
    output logic                m_axis_rxfc_tvalid,
    input  logic                m_axis_rxfc_tready,
    output logic [STREAM_W-1:0] m_axis_rxfc_tdata,
    output logic                m_axis_rxfc_tuser,
    output logic                m_axis_rxfc_tlast,

    // RX PB bodies and status beats
    output logic                m_axis_rxpb_tvalid,
    input  logic                m_axis_rxpb_tready,
    output logic [STREAM_W-1:0] m_axis_rxpb_tdata,
    output logic                m_axis_rxpb_tuser,
    output logic                m_axis_rxpb_tlast,

    // Analog front end
    input  logic                     afe_tick,
    input  logic signed [ ADC_W-1:0] adc_data,
    output logic signed [ DAC_W-1:0] dac_data,
    output logic        [GAIN_W-1:0] afe_gain,
    output logic                     afe_tx_en,
    output logic                     afe_rx_en,

    // Mains zero-cross, asynchronous
    input logic mains_zc,

    output logic irq
);

  import nks_pkg::*;

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  // The synchronizer flops this net and every unit takes it as its
  // asynchronous reset, which the linter reports as a mixed use. Keeping the
  // net by name puts the waiver here rather than on the shared synchronizer.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n_core  /* verilator public_flat_rd */;
  /* verilator lint_on SYNCASYNCNET */

  nks_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_core)
  );

  // ---------------------------------------------------------------------------
  // PORT PACKING
  // ---------------------------------------------------------------------------
  axil_req_t host_axil_req;
  axil_rsp_t host_axil_rsp;
  axis_req_t host_txfc_req;
  axis_rsp_t host_txfc_rsp;
  axis_req_t host_txpb_req;
  axis_rsp_t host_txpb_rsp;
  axis_req_t host_rxfc_req;
  axis_rsp_t host_rxfc_rsp;
  axis_req_t host_rxpb_req;
  axis_rsp_t host_rxpb_rsp;

  always_comb begin
    host_axil_req         = '0;
    host_axil_req.awvalid = s_axil_awvalid;
    host_axil_req.awaddr  = s_axil_awaddr;
    host_axil_req.wvalid  = s_axil_wvalid;
    host_axil_req.wdata   = s_axil_wdata;
    host_axil_req.wstrb   = s_axil_wstrb;
    host_axil_req.bready  = s_axil_bready;
    host_axil_req.arvalid = s_axil_arvalid;
    host_axil_req.araddr  = s_axil_araddr;
    host_axil_req.rready  = s_axil_rready;

    host_txfc_req         = '0;
    host_txfc_req.tvalid  = s_axis_txfc_tvalid;
    host_txfc_req.tdata   = s_axis_txfc_tdata;
    host_txfc_req.tlast   = s_axis_txfc_tlast;

    host_txpb_req         = '0;
    host_txpb_req.tvalid  = s_axis_txpb_tvalid;
    host_txpb_req.tdata   = s_axis_txpb_tdata;
    host_txpb_req.tlast   = s_axis_txpb_tlast;

    host_rxfc_rsp         = '0;
    host_rxfc_rsp.tready  = m_axis_rxfc_tready;

    host_rxpb_rsp         = '0;
    host_rxpb_rsp.tready  = m_axis_rxpb_tready;
  end

  assign s_axil_awready     = host_axil_rsp.awready;
  assign s_axil_wready      = host_axil_rsp.wready;
  assign s_axil_bvalid      = host_axil_rsp.bvalid;
  assign s_axil_bresp       = host_axil_rsp.bresp;
  assign s_axil_arready     = host_axil_rsp.arready;
  assign s_axil_rvalid      = host_axil_rsp.rvalid;
  assign s_axil_rdata       = host_axil_rsp.rdata;
  assign s_axil_rresp       = host_axil_rsp.rresp;

  assign s_axis_txfc_tready = host_txfc_rsp.tready;
  assign s_axis_txpb_tready = host_txpb_rsp.tready;

  assign m_axis_rxfc_tvalid = host_rxfc_req.tvalid;
  assign m_axis_rxfc_tdata  = host_rxfc_req.tdata;
  assign m_axis_rxfc_tuser  = host_rxfc_req.tuser;
  assign m_axis_rxfc_tlast  = host_rxfc_req.tlast;

  assign m_axis_rxpb_tvalid = host_rxpb_req.tvalid;
  assign m_axis_rxpb_tdata  = host_rxpb_req.tdata;
  assign m_axis_rxpb_tuser  = host_rxpb_req.tuser;
  assign m_axis_rxpb_tlast  = host_rxpb_req.tlast;

  // ---------------------------------------------------------------------------
  // INTERCONNECT
  // ---------------------------------------------------------------------------
  typedef logic [3:0][LLR_W-1:0] llr_row_t;  // four LLRs, column 0 low

  // Register settings, committed tables and host events
  host_cfg_t                                     host_cfg;
  tm_table_t                                     tm_table;
  logic                                          lfsr_load;
  logic                                          abort_valid;
  logic             [            FRAME_ID_W-1:0] abort_tag;
  cae_status_t                                   cae_status;
  host_events_t                                  host_events;
  logic                                          rx_in_flight;
  logic                                          desc_valid;
  logic                                          desc_ready;
  tx_desc_t                                      tx_desc;
  axis_req_t                                     tx_status_req;
  axis_rsp_t                                     tx_status_rsp;
  logic                                          line_lost;
  logic                                          tx_underrun;
  logic                                          tx_status_valid;
  logic                                          tx_status_ready;
  tx_status_t                                    tx_status;
  logic                                          line_start;
  logic                                          tm_region_valid;
  logic             [$clog2(NUM_TM_REGIONS)-1:0] tm_region;
  tm_read_req_t                                  tx_tm_req;
  tm_read_rsp_t                                  tx_tm_rsp;
  nm_read_req_t                                  tx_nm_req;
  nm_read_rsp_t                                  tx_nm_rsp;
  tm_read_req_t                                  rx_tm_req;
  tm_read_rsp_t                                  rx_tm_rsp;
  nm_read_req_t                                  rx_nm_req;
  nm_read_rsp_t                                  rx_nm_rsp;
  map_query_req_t                                map_query_req;
  map_query_rsp_t                                map_query_rsp;

  // Frame start, channel-access engine to the transmit units
  logic                                          bits_frame_valid;
  logic                                          bits_frame_ready;
  logic                                          map_frame_valid;
  logic                                          map_frame_ready;
  frame_tok_t                                    tx_frame_tok;
  logic                                          shaper_cmd_valid;
  logic                                          shaper_cmd_ready;
  shaper_cmd_t                                   shaper_cmd;
  logic                                          tx_in_flight;
  logic                                          prs_slot;
  logic                                          fft_guard;

  // Transmit streams, host to bit path
  axis_req_t                                     bits_fc_req;
  axis_rsp_t                                     bits_fc_rsp;
  axis_req_t                                     bits_pb_req;
  axis_rsp_t                                     bits_pb_rsp;
  logic                                          pb_len_error;
  logic                                          bits_idle;

  // Coded bits, bit path to mapper
  logic                                          bits_valid;
  logic                                          bits_ready;
  bits_beat_t                                    bits_beat;

  // Mapper
  logic                                          map_valid;
  logic                                          map_ready;
  logic signed      [                 FFT_W-1:0] map_re;
  logic signed      [                 FFT_W-1:0] map_im;
  logic                                          map_last;
  fft_tok_t                                      map_tok;
  logic                                          map_drain;
  logic                                          map_status_valid;
  logic             [            FRAME_ID_W-1:0] map_status_frame_id;
  logic                                          map_status_underrun;
  logic                                          map_status_reserved;

  // Shaper
  logic                                          shaper_bank_ready;
  logic                                          shaper_bank_take;
  logic                                          sym_deadline;
  logic             [            FRAME_ID_W-1:0] deadline_frame_id;
  logic                                          shaper_tx_active;
  logic                                          shaper_done;
  logic                                          shaper_late_cut;
  logic                                          shaper_period_built;
  logic                                          preamble_ready;
  logic                                          shaper_idle;
  logic                                          period_wr_valid;
  logic                                          period_wr_active;
  logic             [                       8:0] period_wr_addr;
  logic signed      [                      15:0] period_wr_sample;

  // Sync unit
  logic                                          sync_fft_req;
  logic                                          sync_fft_gnt;
  logic                                          sync_valid;
  logic                                          sync_ready;
  logic signed      [                 FFT_W-1:0] sync_re;
  logic signed      [                 FFT_W-1:0] sync_im;
  logic                                          sync_last;
  fft_tok_t                                      sync_tok;
  logic                                          sync_drain;
  logic                                          sco_valid;
  logic signed      [                      15:0] sco_q;
  logic             [            FRAME_ID_W-1:0] sco_frame_id;
  logic                                          prs_detect;
  logic                                          cs_busy;
  logic                                          sync_frame_end;
  logic             [            FRAME_ID_W-1:0] sync_frame_end_id;
  logic                                          sync_frame_drop;
  logic             [            FRAME_ID_W-1:0] sync_frame_drop_id;

  // Shared FFT
  logic                                          fft_in_valid;
  logic                                          fft_in_ready;
  logic signed      [                 FFT_W-1:0] fft_in_re;
  logic signed      [                 FFT_W-1:0] fft_in_im;
  logic                                          fft_in_last;
  fft_tok_t                                      fft_in_tok;
  logic                                          fft_drain;
  logic                                          fft_idle;
  logic                                          fft_tx_owner;
  logic                                          fft_tx_want;
  logic                                          fft_out_valid;
  logic signed      [                 FFT_W-1:0] fft_out_re;
  logic signed      [                 FFT_W-1:0] fft_out_im;
  logic             [              FFT_LOG2-1:0] fft_out_bin;
  logic                                          fft_out_last;
  logic                                          fft_out_sat;
  fft_tok_t                                      fft_out_tok;
  logic                                          shaper_in_valid;
  logic                                          chest_in_valid;
  logic                                          sync_out_valid;
  logic                                          chest_bank_ready;
  logic                                          chest_bank_take;

  // Channel estimator
  logic                                          eq_valid;
  logic                                          eq_ready;
  eq_carrier_t                                   eq_data;
  logic                                          eq_last;
  sym_tok_t                                      eq_tok;
  logic                                          sound_valid;
  logic             [             CARRIER_W-1:0] sound_carrier;
  logic             [                       7:0] sound_error;
  logic                                          sound_last;
  sym_tok_t                                      sound_tok;
  logic                                          chest_idle;

  // FC re-encode, back end to bit path to estimator
  logic                                          reenc_req_valid;
  logic                                          reenc_req_ready;
  fc_reencode_req_t                              reenc_req;
  logic                                          reenc_valid;
  logic                                          reenc_ready;
  bits_beat_t                                    reenc_beat;

  // Demapper
  logic                                          row_valid;
  logic                                          row_ready;
  llr_row_t                                      row_data;
  logic                                          row_last;
  llr_row_tok_t                                  row_tok;
  logic                                          demap_frame_done;
  logic             [            FRAME_ID_W-1:0] demap_frame_done_id;
  logic             [                      15:0] demap_orphan_count;

  // Decoder and back end
  logic                                          hd_valid;
  logic             [                      31:0] hd_data;
  logic                                          hd_last;
  hd_tok_t                                       hd_tok;
  logic                                          verdict_valid;
  logic                                          verdict_pass;
  logic                                          done_valid;
  dec_tok_t                                      done_tok;
  logic                                          rx_frame_valid;
  frame_tok_t                                    rx_frame_tok;
  logic             [                     103:0] rx_frame_fc;
  logic                                          sack_valid;
  pb_status_t                                    sack_status;

  // Preamble period and receive frame start
  logic                                          period_build;
  logic                                          mask_swap;
  logic                                          rx_frame_start;

  axis_req_t                                     back_rxfc_req;
  axis_rsp_t                                     back_rxfc_rsp;
  axis_req_t                                     back_rxpb_req;
  axis_rsp_t                                     back_rxpb_rsp;
  logic                                          rx_missed;
  logic                                          rx_dropped;
  logic                                          rx_fc_failed;

  // Tone-map estimator
  typedef logic [nks_tonemap_pkg::REGION_W-1:0] tme_region_t;
  typedef logic [nks_tonemap_pkg::NUM_REGIONS-1:0] tme_regions_t;
  typedef nks_tonemap_pkg::tonemap_region_t [nks_tonemap_pkg::NUM_REGIONS-1:0] tme_results_t;
  typedef logic [NUM_BINS/8-1:0][7:0] mask_groups_t;

  mask_groups_t                     mask_staged;
  logic [nks_preamble_pkg::NUM_SYNCP-1:0] syncp_keep;
  logic [nks_pkg::SYNCP_LEVEL_W-1:0]      syncp_level;

  // The staged mask holds still from the build to the swap, because staging
  // writes are refused while a commit is pending.
  always_comb begin
    for (int m = 0; m < nks_preamble_pkg::NUM_SYNCP; m++) begin
      syncp_keep[m] = !mask_staged[nks_preamble_pkg::FIRST_SYNCP_M+m][0];
    end
  end

  nks_tonemap_pkg::tonemap_cfg_t    tme_cfg;
  tme_regions_t                     tme_region_enable;
  logic                             tme_cmd_valid;
  logic                             tme_cmd_ready;
  nks_tonemap_pkg::tonemap_cmd_t    tme_cmd;
  logic                             tme_busy;
  nks_tonemap_pkg::tonemap_rd_req_t tme_rd_req;
  logic                             tme_rd_ready;
  nks_tonemap_pkg::tonemap_rd_rsp_t tme_rd_rsp;
  tme_results_t                     tme_region_result;
  logic                             sound_region_valid;
  tme_region_t                      sound_region;

  // ---------------------------------------------------------------------------
  // HOST INTERFACE
  // ---------------------------------------------------------------------------
  logic [NUM_PRIORITIES-1:0][1:0] backoff_bpc;
  logic [NUM_PRIORITIES-1:0][3:0] backoff_deferral;
  logic [NUM_PRIORITIES-1:0][7:0] backoff_count;
  logic [NUM_PRIORITIES-1:0]      backoff_held;
  logic                           tx_sack;  // a SACK is on air
  logic                           frame_late_cut;

  nks_host #(
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_host (
      .clk              (clk),
      .rst_n            (rst_n_core),
      .s_axil_req       (host_axil_req),
      .s_axil_rsp       (host_axil_rsp),
      .s_axis_txfc_req  (host_txfc_req),
      .s_axis_txfc_rsp  (host_txfc_rsp),
      .s_axis_txpb_req  (host_txpb_req),
      .s_axis_txpb_rsp  (host_txpb_rsp),
      .m_axis_rxfc_req  (host_rxfc_req),
      .m_axis_rxfc_rsp  (host_rxfc_rsp),
      .m_axis_rxpb_req  (host_rxpb_req),
      .m_axis_rxpb_rsp  (host_rxpb_rsp),
      .irq              (irq),
      .desc_valid       (desc_valid),
      .desc_ready       (desc_ready),
      .desc             (tx_desc),
      .txpb_req         (bits_pb_req),
      .txpb_rsp         (bits_pb_rsp),
      .rxpb_req         (back_rxpb_req),
      .rxpb_rsp         (back_rxpb_rsp),
      .rxfc_req         (back_rxfc_req),
      .rxfc_rsp         (back_rxfc_rsp),
      .tx_status_req    (tx_status_req),
      .tx_status_rsp    (tx_status_rsp),
      .tx_tm_req        (tx_tm_req),
      .tx_tm_rsp        (tx_tm_rsp),
      .rx_tm_req        (rx_tm_req),
      .rx_tm_rsp        (rx_tm_rsp),
      .tx_nm_req        (tx_nm_req),
      .tx_nm_rsp        (tx_nm_rsp),
      .rx_nm_req        (rx_nm_req),
      .rx_nm_rsp        (rx_nm_rsp),
      .map_query_req    (map_query_req),
      .map_query_rsp    (map_query_rsp),
      .cfg              (host_cfg),
      .tm_table         (tm_table),
      .lfsr_load        (lfsr_load),
      .abort_valid      (abort_valid),
      .abort_tag        (abort_tag),
      .cae_status       (cae_status),
      .tx_in_flight     (tx_in_flight),
      .rx_in_flight     (rx_in_flight),
      .events           (host_events),
      .backoff_bpc      (backoff_bpc),
      .backoff_deferral (backoff_deferral),
      .backoff_count    (backoff_count),
      .backoff_held     (backoff_held),
      .orphan_count     (demap_orphan_count),
      .period_build     (period_build),
      .mask_staged      (mask_staged),
      .period_built     (shaper_period_built),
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


  always_comb begin
    host_events              = '0;
    host_events.pb_status    = sack_valid;
    host_events.missed       = rx_missed;
    host_events.dropped      = rx_dropped;
    host_events.fc_failed    = rx_fc_failed;
    host_events.pb_len_error = pb_len_error;
    host_events.line_lost    = line_lost;
    host_events.tx_underrun  = tx_underrun;
  end

  // A receive frame starts when the last sample of its preamble block enters
  // the FFT. Probe blocks carry the PRS kind and are not frame starts.
  assign rx_frame_start = sync_valid && sync_ready && sync_last && !sync_tok.inverse &&
      sync_tok.sym.kind == SYM_PREAMBLE;

  nks_top_rx_flight u_rx_flight (
      .clk            (clk),
      .rst_n          (rst_n_core),
      .frame_start    (rx_frame_start),
      .frame_valid    (rx_frame_valid),
      .frame_id       (rx_frame_tok.frame_id),
      .frame_sym_count(rx_frame_tok.sym_count),
      .frame_fc_fail  (rx_frame_tok.fc_fail),
      .frame_done     (demap_frame_done),
      .frame_drop     (sync_frame_drop),
      .frame_drop_id  (sync_frame_drop_id),
      .rx_in_flight   (rx_in_flight)
  );

  // ---------------------------------------------------------------------------
  // CHANNEL-ACCESS ENGINE
  // ---------------------------------------------------------------------------
  nks_cae #(
      .CFG       (CFG),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_cae (
      .clk                (clk),
      .rst_n              (rst_n_core),
      .cfg                (host_cfg),
      .tm_table           (tm_table),
      .lfsr_load          (lfsr_load),
      .desc_valid         (desc_valid),
      .desc_ready         (desc_ready),
      .desc               (tx_desc),
      .abort_valid        (abort_valid),
      .abort_tag          (abort_tag),
      .bits_frame_valid   (bits_frame_valid),
      .bits_frame_ready   (bits_frame_ready),
      .map_frame_valid    (map_frame_valid),
      .map_frame_ready    (map_frame_ready),
      .frame_tok          (tx_frame_tok),
      .fc_req             (bits_fc_req),
      .fc_rsp             (bits_fc_rsp),
      .shaper_cmd_valid   (shaper_cmd_valid),
      .shaper_cmd_ready   (shaper_cmd_ready),
      .shaper_cmd         (shaper_cmd),
      .shaper_tx_active   (shaper_tx_active),
      .preamble_ready     (preamble_ready),
      .map_status_valid   (map_status_valid),
      .map_status_frame_id(map_status_frame_id),
      .map_status_underrun(map_status_underrun),
      .cs_busy            (cs_busy),
      .prs_detect         (prs_detect),
      .prs_slot           (prs_slot),
      .fft_guard          (fft_guard),
      .rx_frame_end       (sync_frame_end),
      .rx_frame_end_id    (sync_frame_end_id),
      .rx_frame_valid     (rx_frame_valid),
      .rx_frame_tok       (rx_frame_tok),
      .rx_frame_fc        (rx_frame_fc),
      .sack_valid         (sack_valid),
      .sack_status        (sack_status),
      .tx_status_valid    (tx_status_valid),
      .tx_status_ready    (tx_status_ready),
      .tx_status          (tx_status),
      .mains_zc           (mains_zc),
      .line_start         (line_start),
      .tm_region_valid    (tm_region_valid),
      .tm_region          (tm_region),
      .tx_in_flight       (tx_in_flight),
      .status             (cae_status),
      .line_lost          (line_lost),
      .tx_underrun        (tx_underrun),
      .tx_sack            (tx_sack),
      .backoff_bpc        (backoff_bpc),
      .backoff_deferral   (backoff_deferral),
      .backoff_count      (backoff_count),
      .backoff_held       (backoff_held),
      .afe_tx_en          (afe_tx_en),
      .afe_rx_en          (afe_rx_en)
  );

  // A SACK has no TX status record, so its cut is not held for one
  assign frame_late_cut = shaper_late_cut && !tx_sack;

  nks_top_tx_status #(
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_tx_status (
      .clk          (clk),
      .rst_n        (rst_n_core),
      .status_valid (tx_status_valid),
      .status_ready (tx_status_ready),
      .status       (tx_status),
      .late_cut     (frame_late_cut),
      .late_frame_id(deadline_frame_id),
      .record_req   (tx_status_req),
      .record_rsp   (tx_status_rsp)
  );

  // ---------------------------------------------------------------------------
  // TRANSMIT BIT PATH
  // ---------------------------------------------------------------------------
  nks_tx_bits #(
      .CFG(CFG),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_tx_bits (
      .clk            (clk),
      .rst_n          (rst_n_core),
      .frame_valid    (bits_frame_valid),
      .frame_ready    (bits_frame_ready),
      .frame_tok      (tx_frame_tok),
      .s_axis_fc_req  (bits_fc_req),
      .s_axis_fc_rsp  (bits_fc_rsp),
      .s_axis_pb_req  (bits_pb_req),
      .s_axis_pb_rsp  (bits_pb_rsp),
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
      .idle           (bits_idle)
  );

  // ---------------------------------------------------------------------------
  // MAPPER
  // ---------------------------------------------------------------------------
  nks_mapper #(
      .CFG(CFG)
  ) u_mapper (
      .clk              (clk),
      .rst_n            (rst_n_core),
      .frame_valid      (map_frame_valid),
      .frame_ready      (map_frame_ready),
      .frame_tok        (tx_frame_tok),
      .bits_valid       (bits_valid),
      .bits_ready       (bits_ready),
      .bits_beat        (bits_beat),
      .tm_req           (tx_tm_req),
      .tm_rsp           (tx_tm_rsp),
      .nm_req           (tx_nm_req),
      .nm_rsp           (tx_nm_rsp),
      .sym_deadline     (sym_deadline),
      .deadline_frame_id(deadline_frame_id),
      .bank_ready       (shaper_bank_ready),
      .bank_take        (shaper_bank_take),
      .out_valid        (map_valid),
      .out_ready        (map_ready),
      .out_re           (map_re),
      .out_im           (map_im),
      .out_last         (map_last),
      .out_tok          (map_tok),
      .fft_drain        (map_drain),
      .status_valid     (map_status_valid),
      .status_frame_id  (map_status_frame_id),
      .status_underrun  (map_status_underrun),
      .status_reserved  (map_status_reserved)
  );

  // ---------------------------------------------------------------------------
  // SHARED FFT
  // ---------------------------------------------------------------------------
  // Transmit while the engine drives the AFE or has a frame in flight
  assign fft_tx_want = afe_tx_en || tx_in_flight;

  nks_top_fft_arb #(
      .CFG(CFG)
  ) u_fft_arb (
      .clk      (clk),
      .rst_n    (rst_n_core),
      .tx_want  (fft_tx_want),
      .rx_hold  (fft_guard),
      .tx_valid (map_valid),
      .tx_ready (map_ready),
      .tx_re    (map_re),
      .tx_im    (map_im),
      .tx_last  (map_last),
      .tx_tok   (map_tok),
      .tx_drain (map_drain),
      .rx_req   (sync_fft_req),
      .rx_gnt   (sync_fft_gnt),
      .rx_valid (sync_valid),
      .rx_ready (sync_ready),
      .rx_re    (sync_re),
      .rx_im    (sync_im),
      .rx_last  (sync_last),
      .rx_tok   (sync_tok),
      .rx_drain (sync_drain),
      .fft_valid(fft_in_valid),
      .fft_ready(fft_in_ready),
      .fft_re   (fft_in_re),
      .fft_im   (fft_in_im),
      .fft_last (fft_in_last),
      .fft_tok  (fft_in_tok),
      .fft_drain(fft_drain),
      .fft_idle (fft_idle),
      .tx_owner (fft_tx_owner)
  );

  nks_fft #(
      .CFG(CFG)
  ) u_fft (
      .clk      (clk),
      .rst_n    (rst_n_core),
      .in_valid (fft_in_valid),
      .in_ready (fft_in_ready),
      .in_re    (fft_in_re),
      .in_im    (fft_in_im),
      .in_last  (fft_in_last),
      .in_tok   (fft_in_tok),
      .drain    (fft_drain),
      .idle     (fft_idle),
      .out_valid(fft_out_valid),
      .out_re   (fft_out_re),
      .out_im   (fft_out_im),
      .out_bin  (fft_out_bin),
      .out_last (fft_out_last),
      .out_sat  (fft_out_sat),
      .out_tok  (fft_out_tok)
  );

  nks_top_fft_route u_fft_route (
      .clk         (clk),
      .rst_n       (rst_n_core),
      .fft_valid   (fft_out_valid),
      .fft_last    (fft_out_last),
      .fft_inverse (fft_out_tok.inverse),
      .fft_kind    (fft_out_tok.sym.kind),
      .shaper_valid(shaper_in_valid),
      .chest_valid (chest_in_valid),
      .sync_valid  (sync_out_valid)
  );

  // ---------------------------------------------------------------------------
  // SHAPER
  // ---------------------------------------------------------------------------
  nks_shaper #(
      .CFG(CFG)
  ) u_shaper (
      .clk              (clk),
      .rst_n            (rst_n_core),
      .cmd_valid        (shaper_cmd_valid),
      .cmd_ready        (shaper_cmd_ready),
      .cmd              (shaper_cmd),
      .in_valid         (shaper_in_valid),
      .in_re            (fft_out_re),
      .in_bin           (fft_out_bin),
      .in_last          (fft_out_last),
      .in_tok           (fft_out_tok),
      .bank_ready       (shaper_bank_ready),
      .bank_take        (shaper_bank_take),
      .sym_deadline     (sym_deadline),
      .deadline_frame_id(deadline_frame_id),
      .afe_tick         (afe_tick),
      .dac_data         (dac_data),
      .tx_active        (shaper_tx_active),
      .done             (shaper_done),
      .late_cut         (shaper_late_cut),
      .period_build     (period_build),
      .mask_staged      (mask_staged),
      .period_built     (shaper_period_built),
      .mask_swap        (mask_swap),
      .preamble_ready   (preamble_ready),
      .shaper_idle      (shaper_idle),
      .period_wr_valid  (period_wr_valid),
      .period_wr_active (period_wr_active),
      .period_wr_addr   (period_wr_addr),
      .period_wr_sample (period_wr_sample)
  );

  // ---------------------------------------------------------------------------
  // RECEIVE SYNCHRONIZER
  // ---------------------------------------------------------------------------
  nks_rx_sync #(
      .CFG(CFG)
  ) u_rx_sync (
      .clk          (clk),
      .rst_n        (rst_n_core),
      .afe_tick     (afe_tick),
      .adc_data     (adc_data),
      .afe_gain     (afe_gain),
      .fc_gi        (host_cfg.robo_gi),
      .frame_valid  (rx_frame_valid),
      .frame_tok    (rx_frame_tok),
      .fft_req      (sync_fft_req),
      .fft_gnt      (sync_fft_gnt),
      .fft_valid    (sync_valid),
      .fft_ready    (sync_ready),
      .fft_re       (sync_re),
      .fft_im       (sync_im),
      .fft_last     (sync_last),
      .fft_tok      (sync_tok),
      .fft_drain    (sync_drain),
      .bank_ready   (chest_bank_ready),
      .bank_take    (chest_bank_take),
      .fft_out_valid(sync_out_valid),
      .fft_out_re   (fft_out_re),
      .fft_out_im   (fft_out_im),
      .fft_out_bin  (fft_out_bin),
      .fft_out_last (fft_out_last),
      .fft_out_tok  (fft_out_tok),
      .sco_valid    (sco_valid),
      .sco_q        (sco_q),
      .sco_frame_id (sco_frame_id),
      .period_wr_valid (period_wr_valid),
      .period_wr_active(period_wr_active),
      .period_wr_addr  (period_wr_addr),
      .period_wr_sample(period_wr_sample),
      .mask_swap       (mask_swap),
      .syncp_keep      (syncp_keep),
      .syncp_level     (syncp_level),
      .preamble_ready  (preamble_ready),
      .prs_slot     (prs_slot),
      .prs_detect   (prs_detect),
      .cs_busy      (cs_busy),
      .frame_end    (sync_frame_end),
      .frame_end_id (sync_frame_end_id),
      .frame_drop   (sync_frame_drop),
      .frame_drop_id(sync_frame_drop_id)
  );

  // ---------------------------------------------------------------------------
  // CHANNEL ESTIMATOR
  // ---------------------------------------------------------------------------
  nks_chest #(
      .CFG(CFG)
  ) u_chest (
      .clk          (clk),
      .rst_n        (rst_n_core),
      .fft_valid    (chest_in_valid),
      .fft_re       (fft_out_re),
      .fft_im       (fft_out_im),
      .fft_bin      (fft_out_bin),
      .fft_last     (fft_out_last),
      .fft_tok      (fft_out_tok),
      .bank_ready   (chest_bank_ready),
      .bank_take    (chest_bank_take),
      .sco_valid    (sco_valid),
      .sco_q        (sco_q),
      .frame_valid  (rx_frame_valid),
      .frame_tok    (rx_frame_tok),
      .reenc_valid  (reenc_valid),
      .reenc_ready  (reenc_ready),
      .reenc_beat   (reenc_beat),
      .tm_req       (rx_tm_req),
      .tm_rsp       (rx_tm_rsp),
      .nm_req       (rx_nm_req),
      .nm_rsp       (rx_nm_rsp),
      .out_valid    (eq_valid),
      .out_ready    (eq_ready),
      .out_data     (eq_data),
      .out_last     (eq_last),
      .out_tok      (eq_tok),
      .sound_valid  (sound_valid),
      .sound_carrier(sound_carrier),
      .sound_error  (sound_error),
      .sound_last   (sound_last),
      .sound_tok    (sound_tok),
      .idle         (chest_idle)
  );

  // ---------------------------------------------------------------------------
  // TONE-MAP ESTIMATOR
  // ---------------------------------------------------------------------------
  nks_top_sound_region u_sound_region (
      .clk               (clk),
      .rst_n             (rst_n_core),
      .frame_start       (rx_frame_start),
      .frame_start_id    (sync_tok.sym.frame_id),
      .tm_region_valid   (tm_region_valid),
      .tm_region         (tm_region),
      .region_enable     (tme_region_enable),
      .sound_frame_id    (sound_tok.frame_id),
      .sound_region_valid(sound_region_valid),
      .sound_region      (sound_region)
  );

  nks_tonemap u_tonemap (
      .clk            (clk),
      .rst_n          (rst_n_core),
      .cfg            (tme_cfg),
      .sound_valid    (sound_valid),
      .sound_carrier  (sound_carrier),
      .sound_error    (sound_error),
      .sound_last     (sound_last),
      .sound_tok      (sound_tok),
      .tm_region_valid(sound_region_valid),
      .tm_region      (sound_region),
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
  // DEMAPPER
  // ---------------------------------------------------------------------------
  nks_demapper #(
      .CFG(CFG)
  ) u_demapper (
      .clk          (clk),
      .rst_n        (rst_n_core),
      .in_valid     (eq_valid),
      .in_ready     (eq_ready),
      .in_data      (eq_data),
      .in_last      (eq_last),
      .in_tok       (eq_tok),
      .frame_valid  (rx_frame_valid),
      .frame_tok    (rx_frame_tok),
      .fc_iter_limit(host_cfg.iter_limit),
      .frame_end    (sync_frame_end),
      .frame_end_id (sync_frame_end_id),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_data     (row_data),
      .row_last     (row_last),
      .row_tok      (row_tok),
      .frame_done   (demap_frame_done),
      .frame_done_id(demap_frame_done_id),
      .orphan_count (demap_orphan_count)
  );

  // ---------------------------------------------------------------------------
  // TURBO DECODER
  // ---------------------------------------------------------------------------
  nks_turbo_dec #(
      .CFG(CFG)
  ) u_turbo_dec (
      .clk          (clk),
      .rst_n        (rst_n_core),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_tok      (row_tok),
      .row_data     (row_data),
      .row_last     (row_last),
      .frame_end    (sync_frame_end),
      .frame_end_id (sync_frame_end_id),
      .early_stop   (host_cfg.rx_early_stop),
      .hd_valid     (hd_valid),
      .hd_data      (hd_data),
      .hd_last      (hd_last),
      .hd_tok       (hd_tok),
      .verdict_valid(verdict_valid),
      .verdict_pass (verdict_pass),
      .done_valid   (done_valid),
      .done_tok     (done_tok)
  );

  // ---------------------------------------------------------------------------
  // RECEIVE BACK END
  // ---------------------------------------------------------------------------
  nks_rx_back #(
      .CFG(CFG),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_rx_back (
      .clk            (clk),
      .rst_n          (rst_n_core),
      .hd_valid       (hd_valid),
      .hd_data        (hd_data),
      .hd_last        (hd_last),
      .hd_tok         (hd_tok),
      .verdict_valid  (verdict_valid),
      .verdict_pass   (verdict_pass),
      .done_valid     (done_valid),
      .done_tok       (done_tok),
      .rx_iter_limit  (host_cfg.iter_limit),
      .map_query_req  (map_query_req),
      .map_query_rsp  (map_query_rsp),
      .frame_valid    (rx_frame_valid),
      .frame_tok      (rx_frame_tok),
      .frame_fc       (rx_frame_fc),
      .reenc_valid    (reenc_req_valid),
      .reenc_ready    (reenc_req_ready),
      .reenc_req      (reenc_req),
      .sack_valid     (sack_valid),
      .sack_status    (sack_status),
      .m_axis_rxpb_req(back_rxpb_req),
      .m_axis_rxpb_rsp(back_rxpb_rsp),
      .m_axis_rxfc_req(back_rxfc_req),
      .m_axis_rxfc_rsp(back_rxfc_rsp),
      .missed         (rx_missed),
      .dropped        (rx_dropped),
      .fc_failed      (rx_fc_failed)
  );

  // ---------------------------------------------------------------------------
  // OUTPUTS WITHOUT A CONSUMER
  // ---------------------------------------------------------------------------
  // The line start has no consumer, and nks_top_rx_flight counts frames
  // without their IDs. The host flags reserved codes at commit, and the engine
  // follows the shaper's tx_active rather than its done strobe. The
  // saturation flag, the estimate's frame ID and the idle flags are for
  // observation only.
  logic unused_observed;

  assign unused_observed = ^{
      line_start,
      demap_frame_done_id,
      map_status_reserved,
      bits_idle,
      shaper_done,
      fft_out_sat,
      sco_frame_id,
      chest_idle,
      fft_tx_owner
  };

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The host counts SYNCP carriers at the preamble's positions
  if (nks_host_pkg::FIRST_SYNCP_GROUP != nks_preamble_pkg::FIRST_SYNCP_M ||
      nks_host_pkg::NUM_SYNCP != nks_preamble_pkg::NUM_SYNCP) begin : g_syncp_mismatch
    $error("SYNCP carriers of the host and the preamble differ");
  end

  a_afe_half_duplex :
  assert property (@(posedge clk) disable iff (!rst_n_core) !(afe_tx_en && afe_rx_en));

  // Checked from the second edge of a reset, because the simulator applies
  // a reset that is low from time zero only at the first edge.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_axil_awready && !s_axil_wready &&
      !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !s_axis_txfc_tready &&
      !s_axis_txpb_tready && !m_axis_rxfc_tvalid && !m_axis_rxpb_tvalid && !irq &&
      !afe_tx_en && !afe_rx_en && dac_data == '0);

endmodule
