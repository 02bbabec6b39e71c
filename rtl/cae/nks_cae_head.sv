// Channel-access head frame: descriptor queue, head decode, map pick and sizing.
module nks_cae_head #(
    parameter  type         host_cfg_t      = nks_pkg::host_cfg_t,
    parameter  type         tm_table_t      = nks_pkg::tm_table_t,
    parameter  type         tx_desc_t       = nks_pkg::tx_desc_t,
    parameter  int unsigned ACCESS_REGIONS  = nks_pkg::NUM_ACCESS_REGIONS,
    parameter  int unsigned TM_REGIONS      = nks_pkg::NUM_TM_REGIONS,
    parameter  int unsigned BP_W            = 26,
    parameter  int unsigned AIR_W           = 30,
    parameter  int unsigned ACC_DATA_W      = 10,
    parameter  int unsigned QUEUE_DEPTH     = 8,
    parameter  int unsigned START_ALLOWANCE = 16,
    localparam int unsigned TM_IDX_W        = (TM_REGIONS > 1) ? $clog2(TM_REGIONS) : 1,
    localparam int unsigned QCOUNT_W        = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Host settings and committed tone maps
    input host_cfg_t cfg,
    input tm_table_t tm_table,

    // TX descriptors and aborts
    input  logic                    desc_valid,
    output logic                    desc_ready,
    input  tx_desc_t                desc,
    input  logic                    abort_valid,
    input  logic     [         7:0] abort_tag,
    output logic     [QCOUNT_W-1:0] queue_count,

    // Head descriptor to the sequencer
    output logic head_valid,
    output tx_desc_t head_desc,
    output logic head_aborted,
    output logic head_bad,
    output logic [nks_pkg::FRAME_ID_W-1:0] head_tag,
    output logic [1:0] head_kind,  // access region kind the frame needs
    output logic [7:0] head_link,
    output logic [1:0] head_prio,
    output logic head_resp,
    output logic head_region_map,
    input logic head_pop,
    input logic head_locked,

    // Line timer and regions
    input logic                                      running,
    input logic [          BP_W-1:0]                 bp_pos,
    input logic [          BP_W-1:0]                 bp_len,
    input logic                                      tm_in_region,
    input logic [      TM_IDX_W-1:0]                 tm_index,
    input logic [nks_pkg::MAP_W-1:0]                 tm_map,
    input logic [ACCESS_REGIONS-1:0]                 acc_eff,
    input logic [ACCESS_REGIONS-1:0][      BP_W-1:0] acc_table_start,
    input logic [ACCESS_REGIONS-1:0][ACC_DATA_W-1:0] acc_table_data,

    // Sizing of the head frame
    output logic pick_ok,
    input logic size_start,
    output logic size_busy,
    output logic walk_busy,
    output logic sized_fail,
    output logic [AIR_W-1:0] sized_check,  // window that must fit the regions
    output logic [AIR_W-1:0] sized_window,  // AFE window of the PPDU
    output logic [TM_IDX_W-1:0] sized_tm_index,
    output logic [nks_pkg::GI_W-1:0] sized_gi,
    output logic [nks_pkg::BITS_PER_SYM_W-1:0] sized_bits,
    output nks_pkg::code_rate_e sized_rate,
    output logic [nks_pkg::MAP_W-1:0] sized_map,
    output logic [nks_pkg::MAP_SLOT_W-1:0] sized_slot,
    output logic [nks_pkg::SYM_COUNT_W-1:0] sized_syms
);

  import nks_pkg::*;

  localparam logic [1:0] KIND_BEACON = 2'd0;
  localparam logic [1:0] KIND_CSMA = 2'd1;
  localparam logic [1:0] KIND_TDMA = 2'd2;

  // ---------------------------------------------------------------------------
  // DESCRIPTOR QUEUE
  // ---------------------------------------------------------------------------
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
  frame_type_e                  head_type;
  pb_size_e                     head_size;
  robo_mode_e                   head_robo;
  logic        [     MAP_W-1:0] head_map;
  logic        [PB_COUNT_W-1:0] head_count;
  logic                         head_tdma;
  logic                         head_sound;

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
  logic                            size_done;
  logic                            size_too_long;
  logic       [         AIR_W-1:0] size_ppdu;
  logic       [         AIR_W-1:0] size_air;
  logic       [         MAP_W-1:0] pick_map;
  map_entry_t                      pick_entry;
  code_rate_e                      pick_rate;
  logic       [BITS_PER_SYM_W-1:0] pick_bits;
  logic       [          GI_W-1:0] pick_gi;

  assign pick_map = head_region_map ? tm_map : head_map;
  assign pick_entry = tm_table.maps[pick_map];
  // Nothing is probed before the first beacon period has captured the tables
  assign pick_ok = running && bp_pos != '0 && (!head_region_map || tm_in_region);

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
      .sym_count   (sized_syms),
      .ppdu_cycles (size_ppdu),
      .air_cycles  (size_air)
  );
`else
  // The proofs take any sizing result and any sizing time, with the PPDU
  // never longer than the checked air time.
  (* anyseq *)logic                   free_done;
  (* anyseq *)logic                   free_too_long;
  (* anyseq *)logic [SYM_COUNT_W-1:0] free_syms;
  (* anyseq *)logic [      AIR_W-1:0] free_ppdu;
  (* anyseq *)logic [      AIR_W-1:0] free_air;
  logic                   free_busy;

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
  assign sized_syms = free_syms;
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

  assign sized_check  = size_air + AIR_W'(START_ALLOWANCE);
  assign sized_window = size_ppdu + AIR_W'(START_ALLOWANCE);

  // Fields that this part does not use
  logic unused;

  assign unused = ^{size_done, cfg, tm_table};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
`ifndef FORMAL
  a_size_start_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) size_start |-> head_valid && pick_ok && !size_busy);

  a_queue_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= QUEUE_DEPTH);

  a_sized_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !size_start |=> $stable(
      {sized_gi, sized_bits, sized_rate, sized_map, sized_slot, sized_tm_index}
  ));
`endif
`endif

endmodule
