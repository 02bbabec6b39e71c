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
    parameter int unsigned SACK_SAMPLES    = nks_pkg::PREAMBLE_SAMPLES + nks_pkg::FFT_SIZE + nks_pkg::ROLLOFF / 2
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

    // AFE switch
    output logic afe_tx_en,
    output logic afe_rx_en
);

  import nks_pkg::*;

  localparam int unsigned BP_W = LINE_W + 2;
  localparam int unsigned AIR_W = 30;
  localparam int unsigned SACK_LATE = 4096;
  localparam int unsigned IDLE_W = 24;
  localparam int unsigned ACC_DATA_W = 10;
  localparam int unsigned ACC_IDX_W = (ACCESS_REGIONS > 1) ? $clog2(ACCESS_REGIONS) : 1;
  localparam int unsigned TM_IDX_W = (TM_REGIONS > 1) ? $clog2(TM_REGIONS) : 1;
  localparam int unsigned SLOT_W = $clog2(SLOT_CYCLES + 1);
  localparam int unsigned QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned PRS_LATEST = SLOT_CYCLES > 128 ? 64 : SLOT_CYCLES / 2;

  localparam logic [1:0] KIND_BEACON = 2'd0;
  localparam logic [1:0] KIND_CSMA = 2'd1;
  localparam logic [1:0] KIND_TDMA = 2'd2;
  localparam logic [1:0] KIND_STAY_OUT = 2'd3;

  // Priority table: bit s is set when priority p sends a PRS in slot s
  localparam logic [3:0][1:0] PRS_SEND = '{2'b11, 2'b01, 2'b10, 2'b00};

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PROBE,
    ST_DISCARD,
    ST_PRS,
    ST_BACKOFF,
    ST_LOST,
    ST_SIZE,
    ST_PREP,
    ST_AIR,
    ST_RESP,
    ST_STATUS
  } state_e;

  typedef enum logic [1:0] {
    TX_HOST,
    TX_SACK,
    TX_PRS
  } tx_kind_e;

  state_e state;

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
    if (head_robo != ROBO_OFF) begin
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
  logic                      sized;  // both results are in
  logic                      sized_fail;
  logic [          GI_W-1:0] sized_gi;
  logic [BITS_PER_SYM_W-1:0] sized_bits;
  code_rate_e                sized_rate;
  logic [     MAP_W-1:0]     sized_map;
  logic [ MAP_SLOT_W-1:0]    sized_slot;
  logic [  TM_IDX_W-1:0]     sized_tm_index;
  logic [         AIR_W-1:0] sized_check;  // window that must fit the regions
  logic [         AIR_W-1:0] sized_window;  // AFE window of the PPDU
  logic                      sizing;

  assign sizing = state == ST_PROBE || state == ST_SIZE;
  assign sized = sizing && !size_busy && !walk_busy && !size_start;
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
  logic                        claim;  // the engine holds the AFE for a transmission
  logic                        window;
  logic [           AIR_W-1:0] window_left;
  logic [                 4:0] tail_gap;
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
  logic                        sack_ready;
  logic                        sack_late;
  logic                        sack_issue;
  logic                        sack_fits;
  logic                        fc_ok;

  nks_cae_medium #(
      .frame_tok_t(frame_tok_t),
      .pb_status_t(pb_status_t),
      .AIR_W       (AIR_W),
      .IDLE_W      (IDLE_W),
      .SACK_SAMPLES(SACK_SAMPLES)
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
      .own_busy        (claim || window || tail_gap != '0),
      .contention_start(state == ST_PRS),
      .sack_done       (sack_issue || sack_late || (state == ST_IDLE && sack_ready && !sack_fits)),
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

  assign fc_ok = rx_frame_valid && !rx_frame_tok.fc_fail;
  assign sack_ready = sack_due && sack_timer >= AIR_W'(cfg.rifs);
  assign sack_late = sack_due && sack_timer > AIR_W'(cfg.rifs) + AIR_W'(SACK_LATE);

  // ---------------------------------------------------------------------------
  // BACK-OFF
  // ---------------------------------------------------------------------------
  logic [        1:0] prio;  // priority of the round in progress
  logic [ SLOT_W-1:0] slot_timer;
  logic               slot_end;
  logic               slot_index;
  logic               have_count;
  logic               count_zero;
  logic               defer;
  logic               outcome_valid;
  logic               outcome_success;

  assign slot_end = slot_timer == SLOT_W'(SLOT_CYCLES - 1);

  nks_cae_backoff #(
      .backoff_entry_t(backoff_entry_t)
  ) u_backoff (
      .clk            (clk),
      .rst_n          (rst_n),
      .table_in       (cfg.backoff),
      .lfsr_seed      (cfg.lfsr_seed),
      .prio           (prio),
      .active         (state == ST_BACKOFF),
      .medium_busy    (medium_busy),
      .slot_end       (slot_end),
      .outcome_valid  (outcome_valid),
      .outcome_success(outcome_success),
      .have_count     (have_count),
      .count_zero     (count_zero),
      .defer          (defer)
  );

  // ---------------------------------------------------------------------------
  // ACCESS DECISIONS
  // ---------------------------------------------------------------------------
  logic           [AIR_W-1:0] ifs;
  logic                       kind_ok;
  logic                       contend_ok;
  logic                       direct_ok;
  logic                       fits_now;  // the prepared window fits the regions
  logic           [AIR_W-1:0] prep_window;
  logic           [AIR_W-1:0] prep_check;
  logic                       prep_region_map;
  logic           [TM_IDX_W-1:0] prep_tm_index;
  tx_kind_e                   prep_kind;
  logic                       prep_host_kind_ok;
  logic           [      4:0] gap_count;
  logic                       gap_done;
  logic                       resources_ready;
  logic                       issue;
  logic                       prs_send;

  assign ifs = eifs_due ? AIR_W'(cfg.eifs) : AIR_W'(cfg.cifs);
  assign kind_ok = acc_kind == head_kind && (head_kind != KIND_TDMA || acc_link == head_link);
  assign contend_ok = cfg.tx_enable && kind_ok && head_kind == KIND_CSMA &&
      AIR_W'(idle_count) >= ifs && 32'(acc_left) > 2 * SLOT_CYCLES + 2;
  assign direct_ok = cfg.tx_enable && kind_ok && head_kind != KIND_CSMA && AIR_W'(idle_count) >= AIR_W'(cfg.bifs);
  assign sack_fits = acc_kind != KIND_STAY_OUT &&
      32'(sack_ppdu) + START_ALLOWANCE + 2 <= 32'(acc_left);
  assign prep_host_kind_ok = prep_kind != TX_HOST || kind_ok;

  // The window must end no later than the last cycle of both regions
  assign fits_now = acc_kind != KIND_STAY_OUT && prep_host_kind_ok && 33'(prep_check) < 33'(acc_left) &&
      (!prep_region_map || (tm_in_region && tm_index == prep_tm_index && 33'(prep_check) < 33'(tm_left)));

  // Receive stays off for 16 cycles before a transmission and after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_count <= '0;
      afe_rx_en <= 1'b0;
    end else begin
      if (claim || window) begin
        gap_count <= gap_count == 5'(GAP_CYCLES) ? gap_count : gap_count + 1'b1;
      end else begin
        gap_count <= '0;
      end
      afe_rx_en <= cfg.rx_enable && !claim && !window && !afe_tx_en && tail_gap == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_gap <= '0;
    end else if (window) begin
      tail_gap <= 5'(GAP_CYCLES);
    end else if (tail_gap != '0) begin
      tail_gap <= tail_gap - 1'b1;
    end
  end

  assign gap_done = gap_count == 5'(GAP_CYCLES) && !afe_rx_en && tail_gap == '0;
  assign resources_ready = shaper_cmd_ready &&
      (prep_kind == TX_PRS || (bits_frame_ready && map_frame_ready));
  assign issue = claim && !window && gap_done && fits_now && resources_ready;
  assign afe_tx_en = window && shaper_tx_active;

  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  logic [   FRAME_ID_W-1:0] cur_tag;
  logic                     cur_resp;
  logic                     cur_csma;
  logic                     cur_underrun;
  logic [AIR_W-1:0]         resp_timer;
  logic                     resp_match;
  logic                     head_probed;
  logic                     discard_bits_pending;
  logic                     discard_map_pending;
  tx_result_e               pending_result;
  logic                     pending_resp_ok;
  logic                     pending_collision;
  logic [MAX_PB_PER_FRAME-1:0] pending_bits;
  logic                     prs_heard;  // a PRS was heard in a listening slot of this round
  logic                     lost_busy;

  assign resp_match = fc_ok && rx_frame_tok.frame_type == FRAME_SACK && rx_frame_fc[71:64] == cfg.station &&
      rx_frame_fc[55:48] == cur_tag;
  assign prs_send = PRS_SEND[prio][slot_index];
  // A PRS that cannot start early in its slot is skipped
  assign claim = state == ST_PREP ||
      (state == ST_PRS && prs_send && 32'(slot_timer) < PRS_LATEST && !prs_heard);
  assign head_locked = size_start || sizing || state == ST_PREP;
  assign sack_issue = issue && prep_kind == TX_SACK;
  assign prs_slot = state == ST_PRS && !prs_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state                <= ST_IDLE;
      prio                 <= '0;
      slot_timer           <= '0;
      slot_index           <= 1'b0;
      prep_kind            <= TX_HOST;
      prep_window          <= '0;
      prep_check           <= '0;
      prep_region_map      <= 1'b0;
      prep_tm_index        <= '0;
      window               <= 1'b0;
      window_left          <= '0;
      cur_tag              <= '0;
      cur_resp             <= 1'b0;
      cur_csma             <= 1'b0;
      cur_underrun         <= 1'b0;
      resp_timer           <= '0;
      head_probed          <= 1'b0;
      discard_bits_pending <= 1'b0;
      discard_map_pending  <= 1'b0;
      pending_result       <= TX_SENT;
      pending_resp_ok      <= 1'b0;
      pending_collision    <= 1'b0;
      pending_bits         <= '0;
      prs_heard            <= 1'b0;
      lost_busy            <= 1'b0;
    end else begin
      // AFE window
      if (issue) begin
        window      <= 1'b1;
        window_left <= prep_window;
      end else if (window) begin
        window_left <= window_left - 1'b1;
        if (window_left == AIR_W'(1)) begin
          window <= 1'b0;
        end
      end

      if (bp_start || head_pop) begin
        head_probed <= 1'b0;
      end

      if (map_status_valid && map_status_frame_id == cur_tag && map_status_underrun) begin
        cur_underrun <= 1'b1;
      end

      if (state == ST_PRS && prs_slot && prs_detect) begin
        prs_heard <= 1'b1;
      end

      unique case (state)
        ST_IDLE: begin
          if (sack_ready && !sack_late && sack_fits) begin
            prep_kind       <= TX_SACK;
            prep_window     <= sack_ppdu + AIR_W'(START_ALLOWANCE);
            prep_check      <= sack_ppdu + AIR_W'(START_ALLOWANCE);
            prep_region_map <= 1'b0;
            state           <= ST_PREP;
          end else if (sack_collect) begin
            state <= ST_IDLE;
          end else if (head_valid && (head_aborted || head_bad)) begin
            pending_result       <= head_aborted ? TX_ABORTED : TX_REJECTED;
            discard_bits_pending <= 1'b1;
            discard_map_pending  <= 1'b1;
            state                <= ST_DISCARD;
          end else if (head_valid && !head_probed && pick_ok) begin
            state <= ST_PROBE;
          end else if (head_valid && head_probed && pick_ok && direct_ok) begin
            state <= ST_SIZE;
          end else if (head_valid && head_probed && pick_ok && contend_ok) begin
            prio            <= head_prio;
            prs_heard       <= 1'b0;
            slot_index      <= 1'b0;
            slot_timer      <= '0;
            prep_kind       <= TX_PRS;
            prep_window     <= AIR_W'(PRS_CYCLES + START_ALLOWANCE);
            prep_check      <= AIR_W'(PRS_CYCLES + START_ALLOWANCE);
            prep_region_map <= 1'b0;
            state           <= ST_PRS;
          end
        end

        ST_PROBE: begin
          if (sized) begin
            if (sized_fail) begin
              pending_result       <= TX_REJECTED;
              discard_bits_pending <= 1'b1;
              discard_map_pending  <= 1'b1;
              state                <= ST_DISCARD;
            end else begin
              head_probed <= 1'b1;
              state       <= ST_IDLE;
            end
          end
        end

        ST_DISCARD: begin
          if (bits_frame_ready) begin
            discard_bits_pending <= 1'b0;
          end
          if (map_frame_ready) begin
            discard_map_pending <= 1'b0;
          end
          if ((!discard_bits_pending || bits_frame_ready) && (!discard_map_pending || map_frame_ready)) begin
            cur_tag           <= head_tag;
            pending_resp_ok   <= 1'b0;
            pending_collision <= 1'b0;
            pending_bits      <= '0;
            state             <= ST_STATUS;
          end
        end

        ST_PRS: begin
          if (slot_end) begin
            slot_timer <= '0;
          end else begin
            slot_timer <= slot_timer + 1'b1;
          end
          if (prs_slot && prs_detect) begin
            state <= ST_LOST;
          end else if (rx_busy && !window) begin
            state <= ST_IDLE;
          end else if (slot_end && slot_index) begin
            slot_timer <= '0;
            state      <= ST_BACKOFF;
          end else if (slot_end) begin
            slot_index <= 1'b1;
          end
        end

        ST_BACKOFF: begin
          if (have_count) begin
            if (slot_end) begin
              slot_timer <= '0;
            end else begin
              slot_timer <= slot_timer + 1'b1;
            end
          end
          if (defer) begin
            state <= ST_IDLE;
          end else if (have_count && count_zero) begin
            state <= ST_SIZE;
          end else if (!kind_ok || !cfg.tx_enable) begin
            state <= ST_IDLE;
          end
        end

        ST_LOST: begin
          if (medium_busy) begin
            lost_busy <= 1'b1;
          end
          if ((lost_busy && !medium_busy) || AIR_W'(idle_count) >= AIR_W'(cfg.eifs)) begin
            lost_busy <= 1'b0;
            state     <= ST_IDLE;
          end
        end

        ST_SIZE: begin
          if (sized) begin
            if (sized_fail) begin
              pending_result       <= TX_REJECTED;
              discard_bits_pending <= 1'b1;
              discard_map_pending  <= 1'b1;
              state                <= ST_DISCARD;
            end else begin
              prep_kind       <= TX_HOST;
              prep_window     <= sized_window;
              prep_check      <= sized_check;
              prep_region_map <= head_region_map;
              prep_tm_index   <= sized_tm_index;
              state           <= ST_PREP;
            end
          end
        end

        ST_PREP: begin
          if (issue) begin
            if (prep_kind == TX_HOST) begin
              cur_tag      <= head_tag;
              cur_resp     <= head_resp;
              cur_csma     <= head_kind == KIND_CSMA;
              cur_underrun <= 1'b0;
            end
            state <= ST_AIR;
          end else if (gap_done && !fits_now) begin
            state <= ST_IDLE;
          end
        end

        ST_AIR: begin
          if (!window && !issue) begin
            if (prep_kind == TX_SACK) begin
              state <= ST_IDLE;
            end else if (cur_resp) begin
              resp_timer <= '0;
              state      <= ST_RESP;
            end else begin
              pending_result    <= cur_underrun ? TX_UNDERRUN : TX_SENT;
              pending_resp_ok   <= 1'b0;
              pending_collision <= 1'b0;
              pending_bits      <= '0;
              state             <= ST_STATUS;
            end
          end
        end

        ST_RESP: begin
          resp_timer <= resp_timer + 1'b1;
          if (resp_match) begin
            pending_result    <= cur_underrun ? TX_UNDERRUN : TX_SENT;
            pending_resp_ok   <= 1'b1;
            pending_collision <= 1'b0;
            pending_bits      <= rx_frame_fc[72+:MAX_PB_PER_FRAME];
            state             <= ST_STATUS;
          end else if (resp_timer >= AIR_W'(cfg.resp_wait)) begin
            pending_result    <= cur_underrun ? TX_UNDERRUN : TX_SENT;
            pending_resp_ok   <= 1'b0;
            pending_collision <= 1'b1;
            pending_bits      <= '0;
            state             <= ST_STATUS;
          end
        end

        ST_STATUS: begin
          if (!tx_status_valid) begin
            state <= ST_IDLE;
          end
        end

        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // Success and collision update the back-off state of CSMA frames only
  assign outcome_valid = state == ST_STATUS && !tx_status_valid && cur_csma &&
      pending_result != TX_REJECTED && pending_result != TX_ABORTED;
  assign outcome_success = !pending_collision;
  assign head_pop = (state == ST_PREP && issue && prep_kind == TX_HOST) ||
      (state == ST_DISCARD && (!discard_bits_pending || bits_frame_ready) &&
       (!discard_map_pending || map_frame_ready));
  assign size_start = (state == ST_IDLE && !sack_collect && head_valid && !head_aborted &&
                       !head_bad && pick_ok && (!head_probed || direct_ok)) ||
      (state == ST_BACKOFF && !defer && have_count && count_zero);

  // ---------------------------------------------------------------------------
  // FRAME TOKEN AND FC FIELDS
  // ---------------------------------------------------------------------------
  logic issue_frame;

  assign issue_frame = issue && prep_kind != TX_PRS;
  assign bits_frame_valid = issue_frame || (state == ST_DISCARD && discard_bits_pending);
  assign map_frame_valid = issue_frame || (state == ST_DISCARD && discard_map_pending);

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
      .discard      (state == ST_DISCARD),
      .sack_selected(prep_kind == TX_SACK && state == ST_PREP),
      .issue_frame  (issue_frame),
      .frame_tok    (frame_tok),
      .fc_req       (fc_req),
      .fc_rsp       (fc_rsp)
  );

  assign shaper_cmd_valid = issue;
  assign shaper_cmd.kind = prep_kind == TX_PRS ? SHAPER_PRS : SHAPER_PPDU;
  assign shaper_cmd.frame_id = prep_kind == TX_SACK ? sack_fc_id : head_tag;

  // ---------------------------------------------------------------------------
  // TX STATUS AND HOST STATUS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_status_valid <= 1'b0;
      tx_status       <= '0;
    end else if (state == ST_STATUS && !tx_status_valid) begin
      tx_status_valid      <= 1'b1;
      tx_status.tag        <= cur_tag;
      tx_status.result     <= pending_result;
      tx_status.resp_ok    <= pending_resp_ok;
      tx_status.collision  <= pending_collision;
      tx_status.pb_results <= pending_bits;
    end else if (tx_status_ready) begin
      tx_status_valid <= 1'b0;
    end
  end

  assign tx_underrun = state == ST_STATUS && !tx_status_valid && pending_result == TX_UNDERRUN;
  assign tx_in_flight = size_start || size_busy || (state == ST_SIZE) ||
      (state == ST_PREP) || (window && prep_kind != TX_PRS) || state == ST_AIR;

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
  // Stay-out reference, written from the region rule without the tracker:
  // the last entry of the captured table that starts at or before this cycle.
  logic       ref_allowed;
  logic [1:0] ref_kind;
  logic       ref_covered;

  always_comb begin
    ref_covered = 1'b0;
    ref_kind    = KIND_STAY_OUT;
    for (int i = 0; i < ACCESS_REGIONS; i++) begin
      if (acc_eff[i] && acc_table_start[i] <= bp_pos && acc_table_start[i] < bp_len) begin
        ref_covered = 1'b1;
        ref_kind    = acc_table_data[i][1:0];
      end
    end
    ref_allowed = line_running && bp_pos != '0 && ref_covered && ref_kind != KIND_STAY_OUT;
  end

  logic window_fits;
  logic host_csma_start;
  logic prs_start;

  assign window_fits = !window || (32'(window_left) <= 32'(acc_left) && acc_kind != KIND_STAY_OUT);
  assign host_csma_start = issue && prep_kind == TX_HOST && head_kind == KIND_CSMA;
  assign prs_start = issue && prep_kind == TX_PRS;

  // Priority table of the access chapter, written out again for the checks
  logic table_send;
  logic unused_checks;

  assign table_send = slot_index ? (prio == 2'd3 || prio == 2'd1) : (prio == 2'd3 || prio == 2'd2);
  assign unused_checks = ^{ref_allowed, window_fits, host_csma_start, prs_start, table_send};

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      // Helpers that keep the induction on reachable states
      assert (!window || !afe_rx_en);
      assert (state != ST_PRS || prep_kind == TX_PRS);
      assert (state != ST_PREP || prep_kind != TX_PRS);
      assert (!((state == ST_PRS || state == ST_BACKOFF) && prs_heard));
      assert (!((state == ST_SIZE || (state == ST_PREP && prep_kind == TX_HOST)) && head_kind == KIND_CSMA &&
                prs_heard));
      assert (prep_window <= prep_check);
      assert (window == (window_left != '0));
      assert (!(state == ST_PREP || state == ST_PRS) || prep_window != '0);
      assert (!(sizing || state == ST_DISCARD || state == ST_PRS || state == ST_BACKOFF ||
                (state == ST_PREP && prep_kind == TX_HOST)) || head_valid);
      assert (!head_pop || head_valid);

      // Properties
      assert (!afe_tx_en || ref_allowed);
      assert (!(issue && !ref_allowed));
      assert (!issue || 32'(prep_window) < 32'(acc_left));
      assert (window_fits);
      assert (!(afe_tx_en && afe_rx_en));
      assert (!(host_csma_start && prs_heard));
      assert (!(prs_start && prs_heard));
      assert (!(prs_start && !table_send));
      assert (!(prs_slot && table_send));

      // Reachability of the cases above
      cover (afe_tx_en);
      cover (host_csma_start);
      cover (issue && prep_kind == TX_HOST && head_kind != KIND_CSMA);
      cover (issue && prep_kind == TX_SACK);
      cover (prs_start);
      cover (state == ST_LOST);
    end
  end
`endif

`ifndef SYNTHESIS
`ifndef FORMAL
  // Cycles since each enable was last high, saturating
  logic [4:0] rx_low_cycles;
  logic [4:0] tx_low_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_low_cycles <= 5'(GAP_CYCLES);
      tx_low_cycles <= 5'(GAP_CYCLES);
    end else begin
      rx_low_cycles <= afe_rx_en ? '0 : (rx_low_cycles == '1 ? rx_low_cycles : rx_low_cycles + 1'b1);
      tx_low_cycles <= afe_tx_en ? '0 : (tx_low_cycles == '1 ? tx_low_cycles : tx_low_cycles + 1'b1);
    end
  end

  a_tx_not_in_stay_out :
  assert property (@(posedge clk) disable iff (!rst_n) afe_tx_en |-> ref_allowed);

  a_start_not_in_stay_out :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> ref_allowed && 32'(prep_window) < 32'(acc_left));

  a_window_fits_region :
  assert property (@(posedge clk) disable iff (!rst_n) window_fits);

  a_half_duplex :
  assert property (@(posedge clk) disable iff (!rst_n) !(afe_tx_en && afe_rx_en));

  a_rx_gap_before_tx :
  assert property (@(posedge clk) disable iff (!rst_n) afe_tx_en |-> rx_low_cycles >= 5'(GAP_CYCLES));

  a_rx_gap_after_tx :
  assert property (@(posedge clk) disable iff (!rst_n) afe_rx_en |-> tx_low_cycles >= 5'(GAP_CYCLES));

  a_window_count :
  assert property (@(posedge clk) disable iff (!rst_n) window == (window_left != '0));

  a_head_while_sizing :
  assert property (@(posedge clk) disable iff (!rst_n)
      sizing || state == ST_DISCARD || state == ST_PRS || state == ST_BACKOFF ||
      (state == ST_PREP && prep_kind == TX_HOST) |-> head_valid);

  a_loser_never_starts :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_csma_start && prs_heard));

  a_loser_sends_no_prs :
  assert property (@(posedge clk) disable iff (!rst_n) !(prs_start && prs_heard));

  a_prs_by_table :
  assert property (@(posedge clk) disable iff (!rst_n) prs_start |-> table_send);

  a_listen_by_table :
  assert property (@(posedge clk) disable iff (!rst_n) prs_slot |-> !table_send);

  a_frame_taken_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && prep_kind != TX_PRS |-> bits_frame_ready && map_frame_ready && shaper_cmd_ready);

  a_shaper_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n) !(shaper_tx_active && !window && $past(window)));

  a_status_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tx_status_valid && !tx_status_ready |=> $stable(tx_status));

  a_discard_token_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bits_frame_valid && !bits_frame_ready && state == ST_DISCARD |=> $stable(frame_tok) && bits_frame_valid);
`endif
`endif

endmodule
