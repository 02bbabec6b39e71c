// Channel-access engine: line timer, regions, CSMA and TDMA access, sizing, SACK and the AFE switch.
module nks_cae #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type host_cfg_t   = nks_pkg::host_cfg_t,
    parameter type tm_table_t   = nks_pkg::tm_table_t,
    parameter type tx_desc_t    = nks_pkg::tx_desc_t,
    parameter type frame_tok_t  = nks_pkg::frame_tok_t,
    parameter type axis_req_t   = nks_pkg::axis_req_t,
    parameter type axis_rsp_t   = nks_pkg::axis_rsp_t,
    parameter type shaper_cmd_t = nks_pkg::shaper_cmd_t,
    parameter type pb_status_t  = nks_pkg::pb_status_t,
    parameter type tx_status_t  = nks_pkg::tx_status_t,
    parameter type cae_status_t = nks_pkg::cae_status_t,
    parameter int unsigned ACCESS_REGIONS = nks_pkg::NUM_ACCESS_REGIONS,
    parameter int unsigned TM_REGIONS     = nks_pkg::NUM_TM_REGIONS,
    parameter int unsigned LINE_W         = 24,
    parameter int unsigned AU_SHIFT       = 12,
    parameter int unsigned FILTER_CYCLES  = 4096,
    parameter int unsigned PHASE_LIMIT    = 4096,
    parameter int unsigned SLOT_CYCLES    = nks_pkg::SLOT_CYCLES,
    parameter int unsigned PRS_CYCLES     = 4 * 2808,
    parameter int unsigned QUEUE_DEPTH    = 8,
    parameter int unsigned GAP_CYCLES     = 16,  // receive off before and after a transmission
    parameter int unsigned START_ALLOWANCE = 16,  // shaper command to sample 0, with margin
    parameter int unsigned SACK_SAMPLES    = nks_pkg::PREAMBLE_SAMPLES + nks_pkg::FFT_SIZE + nks_pkg::ROLLOFF / 2,
    parameter int unsigned END_LEAD        = 128  // receiver's frame_end ahead of the last sample
) (
    input logic clk,
    input logic rst_n,

    // Host settings and committed tone maps
    input host_cfg_t cfg,
    input tm_table_t tm_table,
    input logic      lfsr_load,  // LFSR_SEED written (pulse)

    // TX descriptors and aborts
    input  logic       desc_valid,
    output logic       desc_ready,
    input  tx_desc_t   desc,
    input  logic       abort_valid,
    input  logic [7:0] abort_tag,

    // Frame start to the bit path and the mapper
    output logic       bits_frame_valid,
    input  logic       bits_frame_ready,
    output logic       map_frame_valid,
    input  logic       map_frame_ready,
    output frame_tok_t frame_tok,

    // FC fields to the bit path
    output axis_req_t fc_req,
    input  axis_rsp_t fc_rsp,

    // Shaper
    output logic        shaper_cmd_valid,
    input  logic        shaper_cmd_ready,
    output shaper_cmd_t shaper_cmd,
    input  logic        shaper_tx_active,
    input  logic        preamble_ready,  // the shaper's preamble period is built

    // Mapper frame status
    input logic       map_status_valid,
    input logic [7:0] map_status_frame_id,
    input logic       map_status_underrun,

    // Receive synchronizer
    input  logic       cs_busy,
    input  logic       prs_detect,
    output logic       prs_slot,
    output logic       fft_guard,  // grant no new receive block on the FFT
    input  logic       rx_frame_end,
    input  logic [7:0] rx_frame_end_id,

    // Receive back end
    input logic                                 rx_frame_valid,
    input frame_tok_t                           rx_frame_tok,
    input logic       [nks_pkg::FC_FIELD_W-1:0] rx_frame_fc,
    input logic                                 sack_valid,
    input pb_status_t                           sack_status,

    // TX status records
    output logic       tx_status_valid,
    input  logic       tx_status_ready,
    output tx_status_t tx_status,

    // Line timing for the tone-map estimator
    input  logic                                            mains_zc,
    output logic                                            line_start,
    output logic                                            tm_region_valid,
    output logic [((TM_REGIONS > 1) ? $clog2(TM_REGIONS) : 1)-1:0] tm_region,

    // Host status and events
    output logic        tx_in_flight,
    output cae_status_t status,
    output logic        line_lost,
    output logic        tx_underrun,
    output logic        tx_sack,  // the open transmit window is a SACK's

    // Back-off state of every priority
    output logic [nks_pkg::NUM_PRIORITIES-1:0][1:0] backoff_bpc,
    output logic [nks_pkg::NUM_PRIORITIES-1:0][3:0] backoff_deferral,
    output logic [nks_pkg::NUM_PRIORITIES-1:0][7:0] backoff_count,
    output logic [nks_pkg::NUM_PRIORITIES-1:0]      backoff_held,

    // AFE switch
    output logic afe_tx_en,
    output logic afe_rx_en
);

  import nks_pkg::*;

  localparam int unsigned BP_W = LINE_W + 2;
  localparam int unsigned AIR_W = 30;
  localparam int unsigned IDLE_W = 24;
  localparam int unsigned ACC_DATA_W = 10;
  localparam int unsigned TM_IDX_W = (TM_REGIONS > 1) ? $clog2(TM_REGIONS) : 1;
  localparam int unsigned QCOUNT_W = $clog2(QUEUE_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // LINE TIMER AND REGIONS
  // ---------------------------------------------------------------------------
  logic                                      line_running;
  logic [          BP_W-1:0]                 bp_pos;
  logic [          BP_W-1:0]                 bp_len;
  logic                                      bp_start;
  logic                                      line_locked;
  logic                                      line_free;
  logic [        LINE_W-1:0]                 line_period;
  logic [               1:0]                 acc_kind;
  logic [               7:0]                 acc_link;
  logic [          BP_W-1:0]                 acc_left;
  logic [ACCESS_REGIONS-1:0]                 acc_eff;
  logic [ACCESS_REGIONS-1:0][      BP_W-1:0] acc_table_start;
  logic [ACCESS_REGIONS-1:0][ACC_DATA_W-1:0] acc_table_data;
  logic                                      tm_in_region;
  logic [      TM_IDX_W-1:0]                 tm_index;
  logic [         MAP_W-1:0]                 tm_map;
  logic [          BP_W-1:0]                 tm_left;
  logic [    TM_REGIONS-1:0]                 tone_eff;
  logic [    TM_REGIONS-1:0][      BP_W-1:0] tone_table_start;
  logic [    TM_REGIONS-1:0][     MAP_W-1:0] tone_table_data;

  nks_cae_timing #(
      .host_cfg_t    (host_cfg_t),
      .ACCESS_REGIONS(ACCESS_REGIONS),
      .TM_REGIONS    (TM_REGIONS),
      .LINE_W        (LINE_W),
      .BP_W          (BP_W),
      .ACC_DATA_W    (ACC_DATA_W),
      .AU_SHIFT      (AU_SHIFT),
      .FILTER_CYCLES (FILTER_CYCLES),
      .PHASE_LIMIT   (PHASE_LIMIT)
  ) u_timing (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .mains_zc       (mains_zc),
      .running        (line_running),
      .bp_pos         (bp_pos),
      .bp_len         (bp_len),
      .bp_start       (bp_start),
      .line_start     (line_start),
      .line_locked    (line_locked),
      .line_free      (line_free),
      .line_lost      (line_lost),
      .line_period    (line_period),
      .acc_kind       (acc_kind),
      .acc_link       (acc_link),
      .acc_left       (acc_left),
      .acc_eff        (acc_eff),
      .acc_table_start(acc_table_start),
      .acc_table_data (acc_table_data),
      .tm_in_region   (tm_in_region),
      .tm_index       (tm_index),
      .tm_map         (tm_map),
      .tm_left        (tm_left),
      .tone_eff        (tone_eff),
      .tone_table_start(tone_table_start),
      .tone_table_data (tone_table_data)
  );

  assign tm_region_valid = tm_in_region;
  assign tm_region = $bits(tm_region)'(tm_index);

  // ---------------------------------------------------------------------------
  // HEAD FRAME AND SIZING
  // ---------------------------------------------------------------------------
  logic                            head_valid;
  tx_desc_t                        head_desc;
  logic                            head_aborted;
  logic                            head_bad;
  logic [        FRAME_ID_W-1:0]   head_tag;
  logic [                   1:0]   head_kind;
  logic [                   7:0]   head_link;
  logic [                   1:0]   head_prio;
  logic                            head_resp;
  logic                            head_region_map;
  logic                            head_pop;
  logic                            head_locked;
  logic [          QCOUNT_W-1:0]   queue_count;
  logic                            pick_ok;
  logic                            room_size;
  logic                            room_round;
  logic                            size_start;
  logic                            size_busy;
  logic                            walk_busy;
  logic                            sized_fail;
  logic [             AIR_W-1:0]   sized_check;
  logic [             AIR_W-1:0]   sized_window;
  logic [          TM_IDX_W-1:0]   sized_tm_index;
  logic [              GI_W-1:0]   sized_gi;
  logic [    BITS_PER_SYM_W-1:0]   sized_bits;
  code_rate_e                      sized_rate;
  logic [             MAP_W-1:0]   sized_map;
  logic [        MAP_SLOT_W-1:0]   sized_slot;
  logic [       SYM_COUNT_W-1:0]   sized_syms;

  nks_cae_head #(
      .host_cfg_t     (host_cfg_t),
      .tm_table_t     (tm_table_t),
      .tx_desc_t      (tx_desc_t),
      .ACCESS_REGIONS (ACCESS_REGIONS),
      .TM_REGIONS     (TM_REGIONS),
      .BP_W           (BP_W),
      .AIR_W          (AIR_W),
      .ACC_DATA_W     (ACC_DATA_W),
      .QUEUE_DEPTH    (QUEUE_DEPTH),
      .START_ALLOWANCE(START_ALLOWANCE),
      .SLOT_CYCLES    (SLOT_CYCLES),
      .GAP_CYCLES     (GAP_CYCLES)
  ) u_head (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .tm_table       (tm_table),
      .desc_valid     (desc_valid),
      .desc_ready     (desc_ready),
      .desc           (desc),
      .abort_valid    (abort_valid),
      .abort_tag      (abort_tag),
      .queue_count    (queue_count),
      .head_valid     (head_valid),
      .head_desc      (head_desc),
      .head_aborted   (head_aborted),
      .head_bad       (head_bad),
      .head_tag       (head_tag),
      .head_kind      (head_kind),
      .head_link      (head_link),
      .head_prio      (head_prio),
      .head_resp      (head_resp),
      .head_region_map(head_region_map),
      .head_pop       (head_pop),
      .head_locked    (head_locked),
      .running        (line_running),
      .bp_pos         (bp_pos),
      .bp_len         (bp_len),
      .acc_left       (acc_left),
      .tm_in_region   (tm_in_region),
      .tm_index       (tm_index),
      .tm_map         (tm_map),
      .tm_left        (tm_left),
      .acc_eff        (acc_eff),
      .acc_table_start(acc_table_start),
      .acc_table_data (acc_table_data),
      .tone_eff        (tone_eff),
      .tone_table_start(tone_table_start),
      .tone_table_data (tone_table_data),
      .pick_ok        (pick_ok),
      .room_size      (room_size),
      .room_round     (room_round),
      .size_start     (size_start),
      .size_busy      (size_busy),
      .walk_busy      (walk_busy),
      .sized_fail     (sized_fail),
      .sized_check    (sized_check),
      .sized_window   (sized_window),
      .sized_tm_index (sized_tm_index),
      .sized_gi       (sized_gi),
      .sized_bits     (sized_bits),
      .sized_rate     (sized_rate),
      .sized_map      (sized_map),
      .sized_slot     (sized_slot),
      .sized_syms     (sized_syms)
  );

  // ---------------------------------------------------------------------------
  // MEDIUM AND SACK
  // ---------------------------------------------------------------------------
  logic                        own_busy;  // the engine transmits or holds the AFE
  logic                        contention_start;
  logic                        sack_done;
  logic                        medium_busy;
  logic                        rx_busy;
  logic [          IDLE_W-1:0] idle_count;
  logic                        eifs_due;
  logic [           AIR_W-1:0] sack_ppdu;
  logic                        sack_collect;
  logic                        sack_due;
  logic [           AIR_W-1:0] sack_timer;
  logic [      FRAME_ID_W-1:0] sack_fc_id;
  logic [                 7:0] sack_to;
  logic [MAX_PB_PER_FRAME-1:0] sack_bits;

  nks_cae_medium #(
      .frame_tok_t(frame_tok_t),
      .pb_status_t(pb_status_t),
      .AIR_W       (AIR_W),
      .IDLE_W      (IDLE_W),
      .SACK_SAMPLES(SACK_SAMPLES),
      .END_LEAD    (END_LEAD)
  ) u_medium (
      .clk             (clk),
      .rst_n           (rst_n),
      .sack_enable     (cfg.sack_enable),
      .station         (cfg.station),
      .robo_gi         (cfg.robo_gi),
      .rifs            (cfg.rifs),
      .cs_busy         (cs_busy),
      .rx_frame_valid  (rx_frame_valid),
      .rx_frame_tok    (rx_frame_tok),
      .rx_frame_fc     (rx_frame_fc),
      .rx_frame_end    (rx_frame_end),
      .rx_frame_end_id (rx_frame_end_id),
      .sack_valid      (sack_valid),
      .sack_status     (sack_status),
      .own_busy        (own_busy),
      .contention_start(contention_start),
      .sack_done       (sack_done),
      .medium_busy     (medium_busy),
      .rx_busy         (rx_busy),
      .idle_count      (idle_count),
      .eifs_due        (eifs_due),
      .sack_ppdu       (sack_ppdu),
      .sack_collect    (sack_collect),
      .sack_due        (sack_due),
      .sack_timer      (sack_timer),
      .sack_fc_id      (sack_fc_id),
      .sack_to         (sack_to),
      .sack_bits       (sack_bits)
  );

  // ---------------------------------------------------------------------------
  // BACK-OFF
  // ---------------------------------------------------------------------------
  logic [        1:0] prio;  // priority of the round in progress
  logic               slot_end;
  logic               backoff_active;
  logic               have_count;
  logic               count_zero;
  logic               defer;
  logic               outcome_valid;
  logic               outcome_success;

  nks_cae_backoff #(
      .backoff_entry_t(backoff_entry_t)
  ) u_backoff (
      .clk            (clk),
      .rst_n          (rst_n),
      .table_in       (cfg.backoff),
      .lfsr_seed      (cfg.lfsr_seed),
      .lfsr_load      (lfsr_load),
      .prio           (prio),
      .active         (backoff_active),
      .medium_busy    (medium_busy),
      .slot_end       (slot_end),
      .outcome_valid  (outcome_valid),
      .outcome_success(outcome_success),
      .have_count     (have_count),
      .count_zero     (count_zero),
      .defer          (defer),
      .bpc            (backoff_bpc),
      .deferral       (backoff_deferral),
      .count          (backoff_count),
      .have           (backoff_held)
  );

  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  logic issue_frame;
  logic discard;
  logic sack_selected;

  nks_cae_seq #(
      .host_cfg_t     (host_cfg_t),
      .frame_tok_t    (frame_tok_t),
      .shaper_cmd_t   (shaper_cmd_t),
      .tx_status_t    (tx_status_t),
      .ACCESS_REGIONS (ACCESS_REGIONS),
      .TM_REGIONS     (TM_REGIONS),
      .BP_W           (BP_W),
      .AIR_W          (AIR_W),
      .IDLE_W         (IDLE_W),
      .ACC_DATA_W     (ACC_DATA_W),
      .SLOT_CYCLES    (SLOT_CYCLES),
      .PRS_CYCLES     (PRS_CYCLES),
      .GAP_CYCLES     (GAP_CYCLES),
      .START_ALLOWANCE(START_ALLOWANCE)
  ) u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .head_valid         (head_valid),
      .head_aborted       (head_aborted),
      .head_bad           (head_bad),
      .head_tag           (head_tag),
      .head_kind          (head_kind),
      .head_link          (head_link),
      .head_prio          (head_prio),
      .head_resp          (head_resp),
      .head_region_map    (head_region_map),
      .head_pop           (head_pop),
      .head_locked        (head_locked),
      .pick_ok            (pick_ok),
      .room_size          (room_size),
      .room_round         (room_round),
      .size_start         (size_start),
      .size_busy          (size_busy),
      .walk_busy          (walk_busy),
      .sized_fail         (sized_fail),
      .sized_check        (sized_check),
      .sized_window       (sized_window),
      .sized_tm_index     (sized_tm_index),
      .line_running       (line_running),
      .bp_start           (bp_start),
      .bp_pos             (bp_pos),
      .bp_len             (bp_len),
      .acc_kind           (acc_kind),
      .acc_link           (acc_link),
      .acc_left           (acc_left),
      .acc_eff            (acc_eff),
      .acc_table_start    (acc_table_start),
      .acc_table_data     (acc_table_data),
      .tm_in_region       (tm_in_region),
      .tm_index           (tm_index),
      .tm_left            (tm_left),
      .medium_busy        (medium_busy),
      .rx_busy            (rx_busy),
      .idle_count         (idle_count),
      .eifs_due           (eifs_due),
      .sack_ppdu          (sack_ppdu),
      .sack_collect       (sack_collect),
      .sack_due           (sack_due),
      .sack_timer         (sack_timer),
      .sack_fc_id         (sack_fc_id),
      .own_busy           (own_busy),
      .contention_start   (contention_start),
      .sack_done          (sack_done),
      .prio               (prio),
      .slot_end           (slot_end),
      .backoff_active     (backoff_active),
      .have_count         (have_count),
      .count_zero         (count_zero),
      .defer              (defer),
      .outcome_valid      (outcome_valid),
      .outcome_success    (outcome_success),
      .issue_frame        (issue_frame),
      .discard            (discard),
      .sack_selected      (sack_selected),
      .bits_frame_valid   (bits_frame_valid),
      .bits_frame_ready   (bits_frame_ready),
      .map_frame_valid    (map_frame_valid),
      .map_frame_ready    (map_frame_ready),
      .shaper_cmd_valid   (shaper_cmd_valid),
      .shaper_cmd_ready   (shaper_cmd_ready),
      .shaper_cmd         (shaper_cmd),
      .shaper_tx_active   (shaper_tx_active),
      .preamble_ready     (preamble_ready),
      .map_status_valid   (map_status_valid),
      .map_status_frame_id(map_status_frame_id),
      .map_status_underrun(map_status_underrun),
      .prs_detect         (prs_detect),
      .prs_slot           (prs_slot),
      .fft_guard          (fft_guard),
      .rx_frame_valid     (rx_frame_valid),
      .rx_frame_tok       (rx_frame_tok),
      .rx_frame_fc        (rx_frame_fc),
      .tx_status_valid    (tx_status_valid),
      .tx_status_ready    (tx_status_ready),
      .tx_status          (tx_status),
      .tx_underrun        (tx_underrun),
      .tx_in_flight       (tx_in_flight),
      .tx_sack            (tx_sack),
      .afe_tx_en          (afe_tx_en),
      .afe_rx_en          (afe_rx_en)
  );

  // ---------------------------------------------------------------------------
  // FRAME TOKEN AND FC FIELDS
  // ---------------------------------------------------------------------------
  nks_cae_frame #(
      .tx_desc_t  (tx_desc_t),
      .frame_tok_t(frame_tok_t),
      .axis_req_t (axis_req_t),
      .axis_rsp_t (axis_rsp_t)
  ) u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .head_desc    (head_desc),
      .sized_rate   (sized_rate),
      .sized_slot   (sized_slot),
      .sized_gi     (sized_gi),
      .sized_bits   (sized_bits),
      .sized_map    (sized_map),
      .sized_syms   (sized_syms),
      .sack_fc_id   (sack_fc_id),
      .sack_to      (sack_to),
      .sack_bits    (sack_bits),
      .band         (tm_table.band),
      .used_carriers(tm_table.used_carriers),
      .station      (cfg.station),
      .iter_limit   (cfg.iter_limit),
      .robo_gi      (cfg.robo_gi),
      .discard      (discard),
      .sack_selected(sack_selected),
      .issue_frame  (issue_frame),
      .frame_tok    (frame_tok),
      .fc_req       (fc_req),
      .fc_rsp       (fc_rsp)
  );

  // ---------------------------------------------------------------------------
  // HOST STATUS
  // ---------------------------------------------------------------------------
  always_comb begin
    status                   = '0;
    status.line_locked       = line_locked;
    status.line_free_running = line_free;
    status.tx_queued         = 6'(queue_count);
    status.head_tag          = head_valid ? head_tag : '0;
    status.line_period       = 24'(line_period);
  end

  // Fields and outputs that this unit does not use
  logic unused;

  assign unused = ^{
      rx_frame_tok,
      rx_frame_fc,
      sack_status,
      cfg,
      tm_table,
      head_desc,
      CFG
  };

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
`ifndef FORMAL
  a_discard_token_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bits_frame_valid && !bits_frame_ready && discard |=> $stable(frame_tok) && bits_frame_valid);
`endif
`endif

endmodule
