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
  localparam int unsigned ACC_IDX_W = (ACCESS_REGIONS > 1) ? $clog2(ACCESS_REGIONS) : 1;
  localparam int unsigned TM_IDX_W = (TM_REGIONS > 1) ? $clog2(TM_REGIONS) : 1;
  localparam int unsigned QCOUNT_W = $clog2(QUEUE_DEPTH + 1);

  localparam logic [1:0] KIND_BEACON = 2'd0;
  localparam logic [1:0] KIND_CSMA = 2'd1;
  localparam logic [1:0] KIND_TDMA = 2'd2;
  localparam logic [1:0] KIND_STAY_OUT = 2'd3;

  // ---------------------------------------------------------------------------
  // LINE TIMER
  // ---------------------------------------------------------------------------
  logic              line_running;
  logic [  BP_W-1:0] bp_pos;
  logic [  BP_W-1:0] bp_len;
  logic              bp_start;
  logic [  BP_W-1:0] line_pos;
  logic [  BP_W-1:0] line_len;
  logic              line_crossing;
  logic              line_locked;
  logic              line_free;
  logic [LINE_W-1:0] line_period;

  nks_cae_line #(
      .LINE_W       (LINE_W),
      .FILTER_CYCLES(FILTER_CYCLES),
      .PHASE_LIMIT  (PHASE_LIMIT)
  ) u_line (
      .clk         (clk),
      .rst_n       (rst_n),
      .mains_zc    (mains_zc),
      .line_cfg    (LINE_W'(cfg.line_cfg)),
      .running     (line_running),
      .bp_pos      (bp_pos),
      .bp_len      (bp_len),
      .bp_start    (bp_start),
      .line_pos    (line_pos),
      .line_len    (line_len),
      .line_start  (line_start),
      .crossing    (line_crossing),
      .locked      (line_locked),
      .free_running(line_free),
      .line_lost   (line_lost),
      .line_period (line_period)
  );

  // ---------------------------------------------------------------------------
  // REGIONS
  // ---------------------------------------------------------------------------
  logic [ACCESS_REGIONS-1:0]                 acc_valid_in;
  logic [ACCESS_REGIONS-1:0][          11:0] acc_start_in;
  logic [ACCESS_REGIONS-1:0][ACC_DATA_W-1:0] acc_data_in;
  logic [    TM_REGIONS-1:0]                 tm_valid_in;
  logic [    TM_REGIONS-1:0][          11:0] tm_start_in;
  logic [    TM_REGIONS-1:0][     MAP_W-1:0] tm_data_in;

  always_comb begin
    for (int i = 0; i < ACCESS_REGIONS; i++) begin
      acc_valid_in[i] = cfg.access_region[i].valid;
      acc_start_in[i] = cfg.access_region[i].start;
      acc_data_in[i]  = {cfg.access_region[i].link, cfg.access_region[i].kind};
    end
    for (int i = 0; i < TM_REGIONS; i++) begin
      tm_valid_in[i] = cfg.tm_region[i].valid;
      tm_start_in[i] = cfg.tm_region[i].start;
      tm_data_in[i]  = cfg.tm_region[i].map;
    end
  end

  logic                                      acc_in_region;
  logic [     ACC_IDX_W-1:0]                 acc_index;
  logic [    ACC_DATA_W-1:0]                 acc_data;
  logic [          BP_W-1:0]                 acc_left;
  logic [          BP_W-1:0]                 acc_seg_len;
  logic [ACCESS_REGIONS-1:0]                 acc_eff;
  logic [ACCESS_REGIONS-1:0][      BP_W-1:0] acc_table_start;
  logic [ACCESS_REGIONS-1:0][ACC_DATA_W-1:0] acc_table_data;
  logic [          1:0]                      acc_kind;
  logic [          7:0]                      acc_link;

  nks_cae_region #(
      .ENTRIES (ACCESS_REGIONS),
      .DATA_W  (ACC_DATA_W),
      .BP_W    (BP_W),
      .AU_SHIFT(AU_SHIFT)
  ) u_access (
      .clk        (clk),
      .rst_n      (rst_n),
      .running    (line_running),
      .pos        (bp_pos),
      .len        (bp_len),
      .entry_valid(acc_valid_in),
      .entry_start(acc_start_in),
      .entry_data (acc_data_in),
      .in_region  (acc_in_region),
      .index      (acc_index),
      .data       (acc_data),
      .left       (acc_left),
      .seg_len    (acc_seg_len),
      .table_eff  (acc_eff),
      .table_start(acc_table_start),
      .table_data (acc_table_data)
  );

  assign acc_kind = acc_in_region ? acc_data[1:0] : KIND_STAY_OUT;
  assign acc_link = acc_data[9:2];

  logic [    TM_REGIONS-1:0]                 tm_table_eff;
  logic [    TM_REGIONS-1:0][      BP_W-1:0] tm_table_start;
  logic [    TM_REGIONS-1:0][     MAP_W-1:0] tm_table_data;
  logic                  tm_in_region;
  logic [  TM_IDX_W-1:0] tm_index;
  logic [     MAP_W-1:0] tm_map;
  logic [      BP_W-1:0] tm_left;
  logic [      BP_W-1:0] tm_seg_len;

  nks_cae_region #(
      .ENTRIES (TM_REGIONS),
      .DATA_W  (MAP_W),
      .BP_W    (BP_W),
      .AU_SHIFT(AU_SHIFT)
  ) u_tone (
      .clk        (clk),
      .rst_n      (rst_n),
      .running    (line_running),
      .pos        (line_pos),
      .len        (line_len),
      .entry_valid(tm_valid_in),
      .entry_start(tm_start_in),
      .entry_data (tm_data_in),
      .in_region  (tm_in_region),
      .index      (tm_index),
      .data       (tm_map),
      .left       (tm_left),
      .seg_len    (tm_seg_len),
      .table_eff  (tm_table_eff),
      .table_start(tm_table_start),
      .table_data (tm_table_data)
  );

  assign tm_region_valid = tm_in_region;
  assign tm_region = $bits(tm_region)'(tm_index);

  // ---------------------------------------------------------------------------
  // DESCRIPTOR QUEUE
  // ---------------------------------------------------------------------------
  logic                head_valid;
  tx_desc_t            head_desc;
  logic                head_aborted;
  logic                head_pop;
  logic                head_locked;
  logic [QCOUNT_W-1:0] queue_count;

  nks_cae_queue #(
      .tx_desc_t(tx_desc_t),
      .DEPTH    (QUEUE_DEPTH)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (desc_valid),
      .in_ready    (desc_ready),
      .in_desc     (desc),
      .abort_valid (abort_valid),
      .abort_tag   (abort_tag),
      .head_locked (head_locked),
      .head_valid  (head_valid),
      .head_desc   (head_desc),
      .head_aborted(head_aborted),
      .pop         (head_pop),
      .count       (queue_count)
  );

  // Descriptor fields
  logic        [ FRAME_ID_W-1:0] head_tag;
  frame_type_e                   head_type;
  pb_size_e                      head_size;
  robo_mode_e                    head_robo;
  logic        [      MAP_W-1:0] head_map;
  logic        [ PB_COUNT_W-1:0] head_count;
  logic        [            1:0] head_prio;
  logic                          head_resp;
  logic                          head_tdma;
  logic                          head_region_map;
  logic        [            7:0] head_link;
  logic                          head_sound;
  logic                          head_bad;
  logic        [            1:0] head_kind;  // access region kind the frame needs

  assign head_tag = head_desc.word0[7:0];
  assign head_type = frame_type_e'(head_desc.word0[9:8]);
  assign head_size = pb_size_e'(head_desc.word0[11:10]);
  assign head_robo = robo_mode_e'(head_desc.word0[13:12]);
  assign head_map = head_desc.word0[17:14];
  assign head_count = head_desc.word0[23:18];
  assign head_prio = head_desc.word0[25:24];
  assign head_resp = head_desc.word0[26];
  assign head_tdma = head_desc.word0[27];
  assign head_region_map = head_desc.word0[28];
  assign head_link = head_desc.word1[15:8];
  assign head_sound = head_type == FRAME_SOUND;
  assign head_kind = head_type == FRAME_BEACON ? KIND_BEACON : head_tdma ? KIND_TDMA : KIND_CSMA;

  always_comb begin
    head_bad = 1'b0;
    if (head_type == FRAME_SACK) begin
      head_bad = 1'b1;
    end
    if (head_count == '0 || head_count > PB_COUNT_W'(MAX_PB_PER_FRAME)) begin
      head_bad = 1'b1;
    end
    // Only data frames are answered with a SACK
    if ((head_sound || head_type == FRAME_BEACON) && head_resp) begin
      head_bad = 1'b1;
    end
    if (!head_sound) begin
      unique case (head_robo)
        ROBO_MINI: head_bad = head_bad || head_size != PB_136;
        ROBO_STD, ROBO_HS: head_bad = head_bad || head_size != PB_520;
        default: head_bad = head_bad || (head_size != PB_136 && head_size != PB_520);
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // SIZING
  // ---------------------------------------------------------------------------
  // Sizing reads the committed map table in its first cycle, and the frame
  // counts as in flight from that cycle, so a commit can never meet it.
  logic                      size_start;
  logic                      size_busy;
  logic                      size_done;
  logic                      size_too_long;
  logic [   SYM_COUNT_W-1:0] size_syms;
  logic [         AIR_W-1:0] size_ppdu;
  logic [         AIR_W-1:0] size_air;
  logic [         MAP_W-1:0] pick_map;
  map_entry_t                pick_entry;
  code_rate_e                pick_rate;
  logic [BITS_PER_SYM_W-1:0] pick_bits;
  logic [          GI_W-1:0] pick_gi;
  logic                      pick_ok;

  assign pick_map = head_region_map ? tm_map : head_map;
  assign pick_entry = tm_table.maps[pick_map];
  // Nothing is probed before the first beacon period has captured the tables
  assign pick_ok = line_running && bp_pos != '0 && (!head_region_map || tm_in_region);

  always_comb begin
    if (head_robo != ROBO_OFF && !head_sound) begin
      pick_rate = RATE_1_2;
      pick_bits = BITS_PER_SYM_W'({tm_table.used_carriers, 1'b0});
      pick_gi   = cfg.robo_gi;
    end else begin
      pick_rate = pick_entry.rate;
      pick_bits = pick_entry.bits_per_sym;
      pick_gi   = pick_entry.gi;
    end
  end

`ifndef FORMAL
  nks_cae_size #(
      .AIR_W(AIR_W)
  ) u_size (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (size_start),
      .sound       (head_sound),
      .pb_size     (head_size),
      .rate        (pick_rate),
      .robo        (head_robo),
      .pb_count    (head_count),
      .bits_per_sym(pick_bits),
      .gi          (pick_gi),
      .fc_gi       (cfg.robo_gi),
      .resp        (head_resp),
      .rifs        (cfg.rifs),
      .busy        (size_busy),
      .done        (size_done),
      .too_long    (size_too_long),
      .sym_count   (size_syms),
      .ppdu_cycles (size_ppdu),
      .air_cycles  (size_air)
  );
`else
  // The proofs take any sizing result and any sizing time, with the PPDU
  // never longer than the checked air time.
  (* anyseq *) logic                   free_done;
  (* anyseq *) logic                   free_too_long;
  (* anyseq *) logic [SYM_COUNT_W-1:0] free_syms;
  (* anyseq *) logic [      AIR_W-1:0] free_ppdu;
  (* anyseq *) logic [      AIR_W-1:0] free_air;
  logic free_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_busy <= 1'b0;
    end else if (size_start) begin
      free_busy <= 1'b1;
    end else if (free_done) begin
      free_busy <= 1'b0;
    end
  end

  assign size_busy = free_busy;
  assign size_done = free_busy && free_done;
  assign size_too_long = free_too_long;
  assign size_syms = free_syms;
  assign size_ppdu = free_ppdu;
  assign size_air = free_air;

  always_comb begin
    if (rst_n) begin
      assume (free_ppdu <= free_air);
      assume (free_air < AIR_W'(1) << (AIR_W - 1));
    end
  end
`endif

  // Longest usable region of the head frame's kind
  logic            walk_busy;
  logic [BP_W-1:0] walk_longest;

  nks_cae_longest #(
      .ENTRIES(ACCESS_REGIONS),
      .BP_W   (BP_W)
  ) u_longest (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (size_start),
      .kind       (head_kind),
      .link       (head_link),
      .table_eff  (acc_eff),
      .table_start(acc_table_start),
      .table_data (acc_table_data),
      .len        (bp_len),
      .busy       (walk_busy),
      .longest    (walk_longest)
  );

  // Sizing results of the head frame
  logic                      sized_fail;
  logic [          GI_W-1:0] sized_gi;
  logic [BITS_PER_SYM_W-1:0] sized_bits;
  code_rate_e                sized_rate;
  logic [     MAP_W-1:0]     sized_map;
  logic [ MAP_SLOT_W-1:0]    sized_slot;
  logic [  TM_IDX_W-1:0]     sized_tm_index;
  logic [         AIR_W-1:0] sized_check;  // window that must fit the regions
  logic [         AIR_W-1:0] sized_window;  // AFE window of the PPDU

  // A region-map frame that misses its tone-map region waits for another one
  assign sized_fail = size_too_long || AIR_W'(size_air) + AIR_W'(START_ALLOWANCE) > AIR_W'(walk_longest);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sized_gi       <= '0;
      sized_bits     <= '0;
      sized_rate     <= RATE_1_2;
      sized_map      <= '0;
      sized_slot     <= '0;
      sized_tm_index <= '0;
    end else if (size_start) begin
      sized_gi       <= pick_gi;
      sized_bits     <= pick_bits;
      sized_rate     <= pick_rate;
      sized_map      <= pick_map;
      sized_slot     <= pick_entry.slot;
      sized_tm_index <= tm_index;
    end
  end

  assign sized_check = size_air + AIR_W'(START_ALLOWANCE);
  assign sized_window = size_ppdu + AIR_W'(START_ALLOWANCE);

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
      .sized_syms   (size_syms),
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
      line_crossing,
      acc_index,
      size_done,
      acc_seg_len,
      tm_table_eff,
      tm_table_start,
      tm_table_data,
      tm_seg_len,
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
