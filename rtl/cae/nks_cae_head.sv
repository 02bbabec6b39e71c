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
    parameter  int unsigned SLOT_CYCLES     = nks_pkg::SLOT_CYCLES,
    parameter  int unsigned GAP_CYCLES      = 16,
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
    input logic [          BP_W-1:0]                 acc_left,
    input logic                                      tm_in_region,
    input logic [      TM_IDX_W-1:0]                 tm_index,
    input logic [nks_pkg::MAP_W-1:0]                 tm_map,
    input logic [          BP_W-1:0]                 tm_left,
    input logic [ACCESS_REGIONS-1:0]                 acc_eff,
    input logic [ACCESS_REGIONS-1:0][      BP_W-1:0] acc_table_start,
    input logic [ACCESS_REGIONS-1:0][ACC_DATA_W-1:0] acc_table_data,
    input logic [    TM_REGIONS-1:0]                 tone_eff,
    input logic [    TM_REGIONS-1:0][      BP_W-1:0] tone_table_start,
    input logic [    TM_REGIONS-1:0][nks_pkg::MAP_W-1:0] tone_table_data,

    // Sizing of the head frame
    output logic pick_ok,
    output logic room_size,  // the region in force has room to size the frame now
    output logic room_round,  // and to open a contention round for it now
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
  localparam int unsigned TM_COUNT_W = $clog2(TM_REGIONS + 1);

  // Sequencer timing of the best start, from the first cycle of sizing. Sizing
  // ends when both the divider and the walk over the access table are done.
  localparam int unsigned WALK_CYCLES = ACCESS_REGIONS + 3;
  localparam int unsigned DIVIDE_CYCLES = 27;  // product, 22 quotient bits, symbols, air time, done
  localparam int unsigned SOUND_DIVIDE_CYCLES = 5;
  localparam int unsigned SIZE_CYCLES = WALK_CYCLES > DIVIDE_CYCLES ? WALK_CYCLES : DIVIDE_CYCLES;
  localparam int unsigned SOUND_SIZE_CYCLES = WALK_CYCLES > SOUND_DIVIDE_CYCLES ? WALK_CYCLES : SOUND_DIVIDE_CYCLES;
  localparam int unsigned START_CYCLES = SIZE_CYCLES + GAP_CYCLES + 2;  // to the issue, and one for the end
  localparam int unsigned SOUND_START_CYCLES = SOUND_SIZE_CYCLES + GAP_CYCLES + 2;
  localparam int unsigned CONTEND_CYCLES = 2 * SLOT_CYCLES + 1;  // priority slots, then a kept count of 0
  // A probe starts in cycle 1 of the period, so the sequencer can act again
  // only this many cycles into it.
  localparam int unsigned SETTLE = SIZE_CYCLES + 2;
  localparam int unsigned SOUND_SETTLE = SOUND_SIZE_CYCLES + 2;
  localparam int unsigned WALK_SETTLE = TM_REGIONS * (SIZE_CYCLES + 1) + 2;
  localparam int unsigned SOUND_WALK_SETTLE = TM_REGIONS * (SOUND_SIZE_CYCLES + 1) + 2;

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
  logic                         judged;  // the head frame passed its walk in this period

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
  // counts as in flight from that cycle, so a commit can never meet it. The
  // region walk reads it again for each tone-map entry and keeps the frame in
  // flight throughout.
  logic                            divide_start;
  logic                            divide_busy;
  logic                            size_done;
  logic                            size_too_long;
  logic       [         AIR_W-1:0] size_ppdu;
  logic       [         AIR_W-1:0] size_air;
  logic       [         MAP_W-1:0] pick_map;
  map_entry_t                      pick_entry;
  code_rate_e                      pick_rate;
  logic       [BITS_PER_SYM_W-1:0] pick_bits;
  logic       [          GI_W-1:0] pick_gi;
  logic       [         MAP_W-1:0] run_map;
  map_entry_t                      run_entry;
  code_rate_e                      run_rate;
  logic       [BITS_PER_SYM_W-1:0] run_bits;
  logic       [          GI_W-1:0] run_gi;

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

  // ---------------------------------------------------------------------------
  // REGION WALK
  // ---------------------------------------------------------------------------
  // A region-map frame is sized once for each tone-map entry, with that
  // entry's map, and each result is compared with the longest overlap of the
  // entry with a usable access region in either line cycle. The entry in force
  // comes last, so the divider ends on the results that a start uses. Later
  // sizings in the same beacon period skip the walk. The judged flag follows
  // the sequencer's probed state: both clear at the period start and when the
  // head leaves, and both set when a judgement passes.
  logic                    walk_first;  // this sizing judges a region-map frame
  logic                    region_walk;
  logic                    run_kick;  // start the next entry's run
  logic                    run_done;
  logic [    TM_IDX_W-1:0] tone;
  logic [    TM_IDX_W-1:0] run_tone;
  logic [  TM_COUNT_W-1:0] tones_left;
  logic                    tone_fits;
  logic                    region_fit;
  logic                    sized_by_walk;
  logic                    longest_busy;
  logic [        BP_W-1:0] walk_longest;
  logic [TM_REGIONS-1:0][BP_W-1:0] tone_check;  // checked air time on each entry's map
  logic [        BP_W-1:0] tone_value;

  function automatic logic [TM_IDX_W-1:0] next_tone(logic [TM_IDX_W-1:0] at);
    return 32'(at) + 1 == TM_REGIONS ? '0 : TM_IDX_W'(32'(at) + 1);
  endfunction

  // Start need
  logic [BP_W-1:0] start_settle;
  logic [BP_W-1:0] start_lead;  // contention ahead of a CSMA start
  logic [AIR_W-1:0] start_need;  // air time to add before the comparison

`ifndef FORMAL
  assign start_settle = walk_first ? BP_W'(head_sound ? SOUND_WALK_SETTLE : WALK_SETTLE) :
      BP_W'(head_sound ? SOUND_SETTLE : SETTLE);
  assign start_lead = head_kind == KIND_CSMA ? BP_W'(CONTEND_CYCLES) : '0;
  assign start_need = AIR_W'(START_ALLOWANCE) + AIR_W'(head_sound ? SOUND_START_CYCLES : START_CYCLES) +
      AIR_W'(start_lead);
`else
  // The proofs take any sizing time, so no cycle count holds there and a
  // frame is judged by its checked air time alone. Every judgement of the
  // full rule is one that the proofs also allow.
  assign start_settle = '0;
  assign start_lead = '0;
  assign start_need = AIR_W'(START_ALLOWANCE);
`endif

  assign walk_first = head_region_map && !judged;
  assign run_tone = region_walk ? tone : next_tone(tm_index);
  assign divide_start = size_start || run_kick;
  assign run_done = region_walk && !run_kick && !divide_busy && !longest_busy;
  assign tone_fits = !size_too_long && AIR_W'(size_air) + start_need <= AIR_W'(walk_longest);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_walk   <= 1'b0;
      run_kick      <= 1'b0;
      tone          <= '0;
      tones_left    <= '0;
      region_fit    <= 1'b0;
      tone_check    <= '1;
      judged        <= 1'b0;
      sized_by_walk <= 1'b0;
    end else begin
      run_kick <= 1'b0;
      if ((running && bp_pos == '0) || head_pop) begin
        judged <= 1'b0;
      end
      if (size_start) begin
        sized_by_walk <= walk_first;
        region_walk   <= walk_first;
        tone          <= next_tone(tm_index);
        tones_left    <= TM_COUNT_W'(TM_REGIONS - 1);
        region_fit    <= 1'b0;
      end else if (run_done) begin
        region_fit       <= region_fit || tone_fits;
        tone_check[tone] <= tone_value;
        if (tones_left == '0) begin
          region_walk <= 1'b0;
          judged      <= region_fit || tone_fits;
        end else begin
          tone       <= next_tone(tone);
          tones_left <= tones_left - 1'b1;
          run_kick   <= 1'b1;
        end
      end
    end
  end

  // Map of the run: the entry being judged, or the pick
  assign run_map = (region_walk || (size_start && walk_first)) ? tone_table_data[run_tone] : pick_map;
  assign run_entry = tm_table.maps[run_map];

  always_comb begin
    if (head_robo != ROBO_OFF && !head_sound) begin
      run_rate = RATE_1_2;
      run_bits = BITS_PER_SYM_W'({tm_table.used_carriers, 1'b0});
      run_gi   = cfg.robo_gi;
    end else begin
      run_rate = run_entry.rate;
      run_bits = run_entry.bits_per_sym;
      run_gi   = run_entry.gi;
    end
  end

  // Windows of the run's entry in both line cycles, or the whole period
  logic [           1:0]           window_valid;
  logic [           1:0][BP_W-1:0] window_first;
  logic [           1:0][BP_W-1:0] window_last;
  logic [      BP_W-1:0]           half;

  assign half = bp_len >> 1;

  always_comb begin
    logic [BP_W-1:0] base;
    logic [BP_W-1:0] line_len;
    logic [BP_W-1:0] tone_start;
    logic            next_in;
    for (int c = 0; c < 2; c++) begin
      base       = c == 0 ? '0 : half;
      line_len   = c == 0 ? half : bp_len - half;
      tone_start = tone_table_start[run_tone];
      next_in    = 32'(run_tone) + 1 < TM_REGIONS && tone_eff[next_tone(run_tone)] &&
          tone_table_start[next_tone(run_tone)] < line_len;
      window_valid[c] = tone_eff[run_tone] && tone_start < line_len;
      window_first[c] = base + (tone_start == '0 ? BP_W'(1) : tone_start);
      window_last[c]  = base + (next_in ? tone_table_start[next_tone(run_tone)] : line_len);
    end
    if (!(region_walk || (size_start && walk_first))) begin
      window_valid = 2'b01;
      window_first = '0;
      window_last  = {BP_W'(0), bp_len};
    end
  end

`ifndef FORMAL
  nks_cae_size #(
      .AIR_W(AIR_W)
  ) u_size (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (divide_start),
      .sound       (head_sound),
      .pb_size     (head_size),
      .rate        (run_rate),
      .robo        (head_robo),
      .pb_count    (head_count),
      .bits_per_sym(run_bits),
      .gi          (run_gi),
      .fc_gi       (cfg.robo_gi),
      .resp        (head_resp),
      .rifs        (cfg.rifs),
      .busy        (divide_busy),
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
    end else if (divide_start) begin
      free_busy <= 1'b1;
    end else if (free_done) begin
      free_busy <= 1'b0;
    end
  end

  assign divide_busy = free_busy;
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

  // Longest usable region of the head frame's kind, or overlap for the walk
  nks_cae_longest #(
      .ENTRIES(ACCESS_REGIONS),
      .BP_W   (BP_W)
  ) u_longest (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (divide_start),
      .kind        (head_kind),
      .link        (head_link),
      .window_valid(window_valid),
      .window_first(window_first),
      .window_last (window_last),
      .settle      (start_settle),
      .table_eff   (acc_eff),
      .table_start (acc_table_start),
      .table_data  (acc_table_data),
      .len         (bp_len),
      .busy        (longest_busy),
      .longest     (walk_longest)
  );

  assign size_busy = divide_busy || region_walk;
  assign walk_busy = longest_busy || region_walk;

  // A region-map frame is rejected only by its walk. At a later sizing it
  // waits for another tone-map region instead, and a symbol count that does
  // not fit the token keeps it from starting there.
  always_comb begin
    if (sized_by_walk) begin
      sized_fail = !region_fit;
    end else if (head_region_map) begin
      sized_fail = 1'b0;
    end else begin
      sized_fail = size_too_long || AIR_W'(size_air) + start_need > AIR_W'(walk_longest);
    end
  end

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

  assign sized_check  = head_region_map && size_too_long ? '1 : size_air + AIR_W'(START_ALLOWANCE);
  assign sized_window = size_ppdu + AIR_W'(START_ALLOWANCE);

  // A check of a whole beacon period or more never fits, so the walk keeps it
  // as all ones in the width of a period.
  assign tone_value = sized_check >= AIR_W'({BP_W{1'b1}}) ? '1 : BP_W'(sized_check);

  // ---------------------------------------------------------------------------
  // ROOM TO TRY
  // ---------------------------------------------------------------------------
  // The need matches the walk's comparison, so at a region's earliest cycle the
  // gates give exactly the room rule.
  logic [AIR_W-1:0] try_check;  // checked air time on the map in force
  logic [ BP_W-1:0] try_left;
  logic [     31:0] size_need;
  logic [     31:0] round_need;

  assign try_check = head_region_map ? AIR_W'(tone_check[tm_index]) : sized_check;
  assign try_left  = head_region_map && tm_left < acc_left ? tm_left : acc_left;

`ifndef FORMAL
  assign size_need  = 32'(try_check) + (head_sound ? SOUND_START_CYCLES : START_CYCLES);
  assign round_need = size_need + CONTEND_CYCLES;
`else
  assign size_need  = 32'(try_check);
  assign round_need = 32'(try_check);
`endif

  assign room_size  = (!head_region_map || tm_in_region) && size_need <= 32'(try_left);
  assign room_round = (!head_region_map || tm_in_region) && round_need <= 32'(try_left);

  // Fields that this part does not use
  logic unused;

  assign unused = ^{size_done, run_entry.slot, cfg, tm_table};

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
