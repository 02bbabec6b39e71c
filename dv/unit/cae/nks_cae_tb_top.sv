// Testbench wrapper that gives the channel-access engine's struct ports plain names.
module nks_cae_tb_top (
    input logic clk,
    input logic rst_n,

    // Register settings
    input logic                   tx_enable,
    input logic                   rx_enable,
    input logic                   sack_enable,
    input logic [            7:0] station,
    input logic [           12:0] robo_gi,
    input logic [           19:0] rifs,
    input logic [           19:0] cifs,
    input logic [           23:0] eifs,
    input logic [           19:0] bifs,
    input logic [           19:0] resp_wait,
    input logic [           15:0] lfsr_seed,
    input logic                   lfsr_load,
    input logic [           23:0] line_cfg,
    input logic [15:0][     15:0] backoff_words,  // priority * 4 + BPC: [7:0] window, [11:8] deferral limit
    input logic [15:0][     31:0] access_words,  // ACCESS_REGION register format
    input logic [ 7:0][     31:0] tm_words,  // TM_REGION register format
    input logic [15:0][     31:0] map_words,  // [14:0] bits, [16:15] rate, [29:17] GI
    input logic [15:0][      7:0] map_slots,
    input logic [           10:0] used_carriers,
    input logic                   band,

    // Descriptors
    input  logic        desc_valid,
    output logic        desc_ready,
    input  logic [31:0] desc_w0,
    input  logic [31:0] desc_w1,
    input  logic [31:0] desc_w2,
    input  logic        abort_valid,
    input  logic [ 7:0] abort_tag,

    // Frame token
    output logic        bits_frame_valid,
    input  logic        bits_frame_ready,
    output logic        map_frame_valid,
    input  logic        map_frame_ready,
    output logic [ 7:0] tok_frame_id,
    output logic [ 1:0] tok_type,
    output logic [ 1:0] tok_pb_size,
    output logic [ 1:0] tok_rate,
    output logic [ 1:0] tok_robo,
    output logic        tok_band,
    output logic [ 4:0] tok_map_slot,
    output logic [12:0] tok_gi,
    output logic [ 5:0] tok_pb_count,
    output logic [11:0] tok_sym_count,
    output logic [14:0] tok_bits,
    output logic [10:0] tok_used,
    output logic        tok_resp,
    output logic        tok_discard,
    output logic [12:0] tok_fc_gi,

    // FC fields
    output logic        fc_tvalid,
    input  logic        fc_tready,
    output logic [31:0] fc_tdata,
    output logic        fc_tlast,

    // Shaper and mapper
    output logic       cmd_valid,
    input  logic       cmd_ready,
    output logic       cmd_kind,
    output logic [7:0] cmd_frame_id,
    input  logic       tx_active,
    input  logic       preamble_ready,
    input  logic       map_status_valid,
    input  logic [7:0] map_status_frame_id,
    input  logic       map_status_underrun,

    // Receiver
    input  logic         cs_busy,
    input  logic         prs_detect,
    output logic         prs_slot,
    output logic         fft_guard,
    input  logic         frame_end,
    input  logic [  7:0] frame_end_id,
    input  logic         rx_valid,
    input  logic [  7:0] rx_frame_id,
    input  logic [  1:0] rx_type,
    input  logic [ 11:0] rx_sym_count,
    input  logic [ 12:0] rx_gi,
    input  logic         rx_resp,
    input  logic         rx_fc_fail,
    input  logic         rx_refused,
    input  logic [103:0] rx_fc,
    input  logic         sack_valid,
    input  logic [  7:0] sack_frame_id,
    input  logic [  4:0] sack_pb_idx,
    input  logic [  1:0] sack_result,

    // TX status
    output logic        status_valid,
    input  logic        status_ready,
    output logic [ 7:0] status_tag,
    output logic [ 1:0] status_result,
    output logic        status_resp_ok,
    output logic        status_collision,
    output logic [31:0] status_pb_results,

    // Line and host status
    input  logic        mains_zc,
    output logic        line_start,
    output logic        tm_region_valid,
    output logic [ 2:0] tm_region,
    output logic        tx_in_flight,
    output logic        locked,
    output logic        free_running,
    output logic [ 5:0] tx_queued,
    output logic [ 7:0] head_tag,
    output logic [23:0] line_period,
    output logic        line_lost,
    output logic        tx_underrun,
    output logic        tx_sack,
    output logic [ 7:0] backoff_bpc,       // priority p in bits of index p
    output logic [15:0] backoff_deferral,
    output logic [31:0] backoff_count,
    output logic [ 3:0] backoff_held,
    output logic        afe_tx_en,
    output logic        afe_rx_en,

    // Beacon period, observed for the harness's region model
    output logic        bp_start,
    output logic [25:0] bp_len,
    output logic [ 3:0] engine_state
);

  import nks_pkg::*;

  host_cfg_t   cfg;
  tm_table_t   tm_table;
  tx_desc_t    desc;
  frame_tok_t  frame_tok;
  axis_req_t   fc_req;
  axis_rsp_t   fc_rsp;
  shaper_cmd_t shaper_cmd;
  frame_tok_t  rx_tok;
  pb_status_t  sack_status;
  tx_status_t  tx_status;
  cae_status_t status;

  always_comb begin
    cfg             = '0;
    cfg.tx_enable   = tx_enable;
    cfg.rx_enable   = rx_enable;
    cfg.sack_enable = sack_enable;
    cfg.station     = station;
    cfg.iter_limit  = ITER_W'(8);
    cfg.robo_gi     = robo_gi;
    cfg.rifs        = rifs;
    cfg.cifs        = cifs;
    cfg.eifs        = eifs;
    cfg.bifs        = bifs;
    cfg.resp_wait   = resp_wait;
    cfg.lfsr_seed   = lfsr_seed;
    cfg.line_cfg    = line_cfg;
    for (int p = 0; p < NUM_PRIORITIES; p++) begin
      for (int b = 0; b < NUM_BPC_LEVELS; b++) begin
        cfg.backoff[p][b].window   = backoff_words[p*4+b][7:0];
        cfg.backoff[p][b].deferral = backoff_words[p*4+b][11:8];
      end
    end
    for (int n = 0; n < NUM_ACCESS_REGIONS; n++) begin
      cfg.access_region[n].valid = access_words[n][31];
      cfg.access_region[n].link  = access_words[n][23:16];
      cfg.access_region[n].kind  = access_words[n][13:12];
      cfg.access_region[n].start = access_words[n][11:0];
    end
    for (int n = 0; n < NUM_TM_REGIONS; n++) begin
      cfg.tm_region[n].valid = tm_words[n][31];
      cfg.tm_region[n].map   = tm_words[n][19:16];
      cfg.tm_region[n].start = tm_words[n][11:0];
    end

    tm_table = '0;
    for (int m = 0; m < NUM_MAPS; m++) begin
      tm_table.maps[m].slot         = map_slots[m][4:0];
      tm_table.maps[m].bits_per_sym = map_words[m][14:0];
      tm_table.maps[m].rate         = code_rate_e'(map_words[m][16:15]);
      tm_table.maps[m].gi           = map_words[m][29:17];
    end
    tm_table.used_carriers = used_carriers;
    tm_table.band          = band_e'(band);
  end

  assign desc.word0 = desc_w0;
  assign desc.word1 = desc_w1;
  assign desc.word2 = desc_w2;
  assign fc_rsp.tready = fc_tready;

  always_comb begin
    rx_tok            = '0;
    rx_tok.frame_id   = rx_frame_id;
    rx_tok.frame_type = frame_type_e'(rx_type);
    rx_tok.sym_count  = rx_sym_count;
    rx_tok.gi         = rx_gi;
    rx_tok.resp_req   = rx_resp;
    rx_tok.fc_fail    = rx_fc_fail;
    rx_tok.refused    = rx_refused;

    sack_status          = '0;
    sack_status.frame_id = sack_frame_id;
    sack_status.pb_idx   = sack_pb_idx;
    sack_status.result   = pb_result_e'(sack_result);
  end

  nks_cae u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .tm_table           (tm_table),
      .lfsr_load          (lfsr_load),
      .desc_valid         (desc_valid),
      .desc_ready         (desc_ready),
      .desc               (desc),
      .abort_valid        (abort_valid),
      .abort_tag          (abort_tag),
      .bits_frame_valid   (bits_frame_valid),
      .bits_frame_ready   (bits_frame_ready),
      .map_frame_valid    (map_frame_valid),
      .map_frame_ready    (map_frame_ready),
      .frame_tok          (frame_tok),
      .fc_req             (fc_req),
      .fc_rsp             (fc_rsp),
      .shaper_cmd_valid   (cmd_valid),
      .shaper_cmd_ready   (cmd_ready),
      .shaper_cmd         (shaper_cmd),
      .shaper_tx_active   (tx_active),
      .preamble_ready     (preamble_ready),
      .map_status_valid   (map_status_valid),
      .map_status_frame_id(map_status_frame_id),
      .map_status_underrun(map_status_underrun),
      .cs_busy            (cs_busy),
      .prs_detect         (prs_detect),
      .prs_slot           (prs_slot),
      .fft_guard          (fft_guard),
      .rx_frame_end       (frame_end),
      .rx_frame_end_id    (frame_end_id),
      .rx_frame_valid     (rx_valid),
      .rx_frame_tok       (rx_tok),
      .rx_frame_fc        (rx_fc),
      .sack_valid         (sack_valid),
      .sack_status        (sack_status),
      .tx_status_valid    (status_valid),
      .tx_status_ready    (status_ready),
      .tx_status          (tx_status),
      .mains_zc           (mains_zc),
      .line_start         (line_start),
      .tm_region_valid    (tm_region_valid),
      .tm_region          (tm_region),
      .tx_in_flight       (tx_in_flight),
      .status             (status),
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

  assign tok_frame_id  = frame_tok.frame_id;
  assign tok_type      = frame_tok.frame_type;
  assign tok_pb_size   = frame_tok.pb_size;
  assign tok_rate      = frame_tok.rate;
  assign tok_robo      = frame_tok.robo;
  assign tok_band      = frame_tok.band;
  assign tok_map_slot  = frame_tok.map_slot;
  assign tok_gi        = frame_tok.gi;
  assign tok_pb_count  = frame_tok.pb_count;
  assign tok_sym_count = frame_tok.sym_count;
  assign tok_bits      = frame_tok.bits_per_sym;
  assign tok_used      = frame_tok.used_carriers;
  assign tok_resp      = frame_tok.resp_req;
  assign tok_discard   = frame_tok.discard;
  assign tok_fc_gi     = frame_tok.fc_gi;

  assign fc_tvalid = fc_req.tvalid;
  assign fc_tdata  = fc_req.tdata;
  assign fc_tlast  = fc_req.tlast;

  assign cmd_kind     = shaper_cmd.kind;
  assign cmd_frame_id = shaper_cmd.frame_id;

  assign status_tag        = tx_status.tag;
  assign status_result     = tx_status.result;
  assign status_resp_ok    = tx_status.resp_ok;
  assign status_collision  = tx_status.collision;
  assign status_pb_results = tx_status.pb_results;

  assign locked       = status.line_locked;
  assign free_running = status.line_free_running;
  assign tx_queued    = status.tx_queued;
  assign head_tag     = status.head_tag;
  assign line_period  = status.line_period;

  assign bp_start = u_dut.bp_start;
  assign bp_len   = u_dut.bp_len;
  assign engine_state = u_dut.u_seq.state;

endmodule
