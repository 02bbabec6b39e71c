// Channel-access sequencer: access decisions, frame and PRS starts, response wait and TX status.
module nks_cae_seq #(
    parameter type         host_cfg_t      = nks_pkg::host_cfg_t,
    parameter type         frame_tok_t     = nks_pkg::frame_tok_t,
    parameter type         shaper_cmd_t    = nks_pkg::shaper_cmd_t,
    parameter type         tx_status_t     = nks_pkg::tx_status_t,
    parameter int unsigned ACCESS_REGIONS  = nks_pkg::NUM_ACCESS_REGIONS,
    parameter int unsigned TM_REGIONS      = nks_pkg::NUM_TM_REGIONS,
    parameter int unsigned BP_W            = 26,
    parameter int unsigned AIR_W           = 30,
    parameter int unsigned IDLE_W          = 24,
    parameter int unsigned ACC_DATA_W      = 10,
    parameter int unsigned SLOT_CYCLES     = nks_pkg::SLOT_CYCLES,
    parameter int unsigned PRS_CYCLES      = 4 * 2808,
    parameter int unsigned GAP_CYCLES      = 16,
    parameter int unsigned START_ALLOWANCE = 16
) (
    input logic clk,
    input logic rst_n,

    input host_cfg_t cfg,

    // Head of the descriptor queue
    input  logic                           head_valid,
    input  logic                           head_aborted,
    input  logic                           head_bad,
    input  logic [nks_pkg::FRAME_ID_W-1:0] head_tag,
    input  logic [                    1:0] head_kind,
    input  logic [                    7:0] head_link,
    input  logic [                    1:0] head_prio,
    input  logic                           head_resp,
    input  logic                           head_region_map,
    output logic                           head_pop,
    output logic                           head_locked,

    // Sizing
    input  logic                                                   pick_ok,        // the head frame can be sized now
    input  logic                                                   room_size,      // the region has room to size it now
    input  logic                                                   room_round,     // and to open a round for it now
    output logic                                                   size_start,
    input  logic                                                   size_busy,
    input  logic                                                   walk_busy,
    input  logic                                                   sized_fail,
    input  logic [                                      AIR_W-1:0] sized_check,
    input  logic [                                      AIR_W-1:0] sized_window,
    input  logic [((TM_REGIONS > 1) ? $clog2(TM_REGIONS) : 1)-1:0] sized_tm_index,

    // Beacon period and access region
    input logic                                      line_running,
    input logic                                      bp_start,
    input logic [          BP_W-1:0]                 bp_pos,
    input logic [          BP_W-1:0]                 bp_len,
    input logic [               1:0]                 acc_kind,
    input logic [               7:0]                 acc_link,
    input logic [          BP_W-1:0]                 acc_left,
    input logic [ACCESS_REGIONS-1:0]                 acc_eff,
    input logic [ACCESS_REGIONS-1:0][      BP_W-1:0] acc_table_start,
    input logic [ACCESS_REGIONS-1:0][ACC_DATA_W-1:0] acc_table_data,

    // Tone-map region
    input logic                                                   tm_in_region,
    input logic [((TM_REGIONS > 1) ? $clog2(TM_REGIONS) : 1)-1:0] tm_index,
    input logic [                                       BP_W-1:0] tm_left,

    // Medium and SACK owed
    input  logic                           medium_busy,
    input  logic                           rx_busy,
    input  logic [             IDLE_W-1:0] idle_count,
    input  logic                           eifs_due,
    input  logic [              AIR_W-1:0] sack_ppdu,
    input  logic                           sack_collect,
    input  logic                           sack_due,
    input  logic [              AIR_W-1:0] sack_timer,
    input  logic [nks_pkg::FRAME_ID_W-1:0] sack_fc_id,
    output logic                           own_busy,
    output logic                           contention_start,
    output logic                           sack_done,

    // Back-off
    output logic [1:0] prio,
    output logic       slot_end,
    output logic       backoff_active,
    input  logic       have_count,
    input  logic       count_zero,
    input  logic       defer,
    output logic       outcome_valid,
    output logic       outcome_success,

    // Frame token
    output logic issue_frame,
    output logic discard,  // the head frame is rejected or aborted
    output logic sack_selected,
    output logic bits_frame_valid,
    input logic bits_frame_ready,
    output logic map_frame_valid,
    input logic map_frame_ready,

    // Shaper and mapper
    output logic              shaper_cmd_valid,
    input  logic              shaper_cmd_ready,
    output shaper_cmd_t       shaper_cmd,
    input  logic              shaper_tx_active,
    input  logic              preamble_ready,
    input  logic              map_status_valid,
    input  logic        [7:0] map_status_frame_id,
    input  logic              map_status_underrun,

    // Receiver
    input  logic                                 prs_detect,
    output logic                                 prs_slot,
    output logic                                 fft_guard,  // no new receive block on the FFT
    input  logic                                 rx_frame_valid,
    input  frame_tok_t                           rx_frame_tok,
    input  logic       [nks_pkg::FC_FIELD_W-1:0] rx_frame_fc,

    // TX status
    output logic       tx_status_valid,
    input  logic       tx_status_ready,
    output tx_status_t tx_status,
    output logic       tx_underrun,
    output logic       tx_in_flight,
    output logic       tx_sack,  // the open window is a SACK's

    // AFE switch
    output logic afe_tx_en,
    output logic afe_rx_en
);

  import nks_pkg::*;

  localparam int unsigned SACK_LATE = 4096;
  localparam int unsigned TM_IDX_W = (TM_REGIONS > 1) ? $clog2(TM_REGIONS) : 1;
  localparam int unsigned SLOT_W = $clog2(SLOT_CYCLES + 1);
  localparam int unsigned PRS_LATEST = SLOT_CYCLES > 128 ? 64 : SLOT_CYCLES / 2;
  localparam int unsigned FFT_GUARD = SLOT_CYCLES > 8192 ? 2048 : SLOT_CYCLES / 4;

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

  state_e              state;
  state_e              sack_return;  // state resumed after a SACK

  // ---------------------------------------------------------------------------
  // MEDIUM, SACK AND BACK-OFF LINKS
  // ---------------------------------------------------------------------------
  logic                claim;  // the engine holds the AFE for a transmission
  logic                window;
  logic   [ AIR_W-1:0] window_left;
  logic   [       4:0] tail_gap;
  logic                sack_ready;
  logic                sack_late;
  logic                sack_issue;
  logic                sack_fits;
  logic                sack_state;  // a state in which an owed SACK is prepared
  logic                sack_start;
  logic                fc_ok;
  logic   [SLOT_W-1:0] slot_timer;
  logic                slot_index;
  logic                sizing;
  logic                sized;  // both sizing results are in

  assign own_busy = claim || window || tail_gap != '0;
  assign contention_start = state == ST_PRS;
  assign sack_done = sack_issue || sack_late || (sack_state && sack_ready && !sack_fits);
  assign backoff_active = state == ST_BACKOFF;

  assign fc_ok = rx_frame_valid && !rx_frame_tok.fc_fail;
  assign sack_ready = sack_due && sack_timer >= AIR_W'(cfg.rifs);
  assign sack_late = sack_due && sack_timer > AIR_W'(cfg.rifs) + AIR_W'(SACK_LATE);
  assign slot_end = slot_timer == SLOT_W'(SLOT_CYCLES - 1);

  assign sizing = state == ST_PROBE || state == ST_SIZE;
  assign sized = sizing && !size_busy && !walk_busy && !size_start;

  // ---------------------------------------------------------------------------
  // ACCESS DECISIONS
  // ---------------------------------------------------------------------------
  // A try without room in the region in force would cost an interframe space
  // of idle medium and push the start in the next region past its need, so a
  // final sizing and a round are only begun where the frame still fits.
  logic     [   AIR_W-1:0] ifs;
  logic                    kind_ok;
  logic                    contend_ok;
  logic                    direct_ok;
  logic                    backoff_end;  // the CSMA region ends or access stops
  logic                    fits_now;  // the prepared window fits the regions
  logic     [   AIR_W-1:0] prep_window;
  logic     [   AIR_W-1:0] prep_check;
  logic                    prep_region_map;
  logic     [TM_IDX_W-1:0] prep_tm_index;
  tx_kind_e                prep_kind;
  logic                    prep_host_kind_ok;
  logic     [         4:0] gap_count;
  logic                    gap_done;
  logic                    resources_ready;
  logic                    issue;
  logic                    host_held;  // an owed SACK holds back the host frame
  logic                    prs_send;
  logic                    region_first;  // first cycle of a region that can hold the head frame
  logic                    acc_turn;
  logic                    tm_turn;
  logic                    room_early;  // the head frame was at the head when a region began
  logic                    room_now;  // it has room in the region in force
  logic                    room_had;  // it has had room since its last miss
  logic                    room_missed;
  logic                    miss_taken;
  logic                    missed_before;  // a miss in an earlier beacon period
  logic                    missed_now;  // a miss in this beacon period
  logic                    miss_rejects;
  logic                    progressed;  // the back-off drew or counted down in this round
  logic                    slot_down;
  logic                    backoff_spent;  // the back-off ran out of room after it drew or counted down

  assign ifs = eifs_due ? AIR_W'(cfg.eifs) : AIR_W'(cfg.cifs);
  assign kind_ok = acc_kind == head_kind && (head_kind != KIND_TDMA || acc_link == head_link);
  assign contend_ok = cfg.tx_enable && kind_ok && head_kind == KIND_CSMA &&
      AIR_W'(idle_count) >= ifs && room_round;
  assign direct_ok = cfg.tx_enable && kind_ok && head_kind != KIND_CSMA && AIR_W'(idle_count) >= AIR_W'(cfg.bifs) &&
      room_size;

  // A back-off ends with its CSMA region, in the region's last cycle, and the
  // count is kept. The tracker shows the last region's kind until the first
  // cycle of the next period, so the kind alone would let it run on.
  assign backoff_end = !kind_ok || !cfg.tx_enable || 32'(acc_left) <= 1;
  assign sack_fits = acc_kind != KIND_STAY_OUT && 32'(sack_ppdu) + START_ALLOWANCE + 2 <= 32'(acc_left);
  assign prep_host_kind_ok = prep_kind != TX_HOST || kind_ok;

  // A SACK is a response and takes no part in contention, so a lost round does
  // not hold it back. The frame that asked for it brought the round's frame
  // information, so the idle state's wait for CIFS ends the round after the SACK.
  // A held TX status and a response wait resume after the SACK.
  assign sack_state = state == ST_IDLE || state == ST_LOST || state == ST_STATUS || state == ST_RESP;
  assign sack_start = sack_state && preamble_ready && sack_ready && !sack_late && sack_fits;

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
  assign resources_ready = shaper_cmd_ready && (prep_kind == TX_PRS || (bits_frame_ready && map_frame_ready));
  assign host_held = prep_kind == TX_HOST && sack_collect;
  assign issue = claim && !window && gap_done && fits_now && resources_ready && preamble_ready && !host_held;
  assign afe_tx_en = window && shaper_tx_active;


  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  logic       [      FRAME_ID_W-1:0] cur_tag;
  logic                              cur_resp;
  logic                              cur_csma;
  logic                              cur_underrun;
  logic       [           AIR_W-1:0] resp_timer;
  logic                              resp_open;  // the response window of the own frame runs
  logic                              resp_match;
  logic                              resp_end;
  logic                              head_probed;
  logic                              discard_bits_pending;
  logic                              discard_map_pending;
  tx_result_e                        pending_result;
  logic                              pending_resp_ok;
  logic                              pending_collision;
  logic       [MAX_PB_PER_FRAME-1:0] pending_bits;
  logic                              prs_heard;  // a PRS was heard in a listening slot of this round
  logic                              lost_heard;  // a frame-info token came since the round was lost
  logic       [          IDLE_W-1:0] lost_idle;  // idle cycles since the loss or the last busy cycle

  // A frame held off through its whole room would meet the same traffic in
  // every period, so a miss in a second beacon period rejects it. Only a room
  // whose region began with the frame at the head counts, because a frame
  // that comes to the head late in a region could not have used all of it.
  // The record outlives a period start, which only clears the probe.
  assign region_first = acc_turn || (head_region_map && tm_turn);
  assign room_now = cfg.tx_enable && kind_ok && head_valid && head_probed && (room_early || region_first) &&
      (head_kind == KIND_CSMA ? room_round : room_size);
  assign room_missed = cfg.tx_enable && room_had && !room_now && head_probed;
  assign miss_taken = state == ST_IDLE && !bp_start && !sack_start && !sack_collect && head_valid &&
      !head_aborted && !head_bad && room_missed;
  assign miss_rejects = room_missed && !bp_start && missed_before && !missed_now;

  // A back-off that drew or counted down before its room ran out has made
  // progress, and its kept count serves a later room, so that room is not missed.
  assign slot_down = state == ST_BACKOFF && have_count && !count_zero && slot_end && !defer;
  assign backoff_spent = state == ST_BACKOFF && (progressed || slot_down) && !defer && !head_aborted &&
      (backoff_end || (have_count && count_zero && !room_size));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_turn      <= 1'b0;
      tm_turn       <= 1'b0;
      progressed    <= 1'b0;
      room_early    <= 1'b0;
      room_had      <= 1'b0;
      missed_before <= 1'b0;
      missed_now    <= 1'b0;
    end else begin
      acc_turn <= 32'(acc_left) <= 1;
      tm_turn  <= 32'(tm_left) <= 1;
      if (state == ST_PRS) begin
        progressed <= 1'b0;
      end else if (slot_down || (state == ST_BACKOFF && !have_count)) begin
        progressed <= 1'b1;
      end
      if (head_pop) begin
        room_early <= 1'b0;
      end else if (region_first && head_valid) begin
        room_early <= 1'b1;
      end
      if (head_pop || !cfg.tx_enable) begin
        room_had      <= 1'b0;
        missed_before <= 1'b0;
        missed_now    <= 1'b0;
      end else begin
        if (miss_taken || backoff_spent) begin
          room_had <= 1'b0;
        end else if (room_now) begin
          room_had <= 1'b1;
        end
        if (miss_taken) begin
          missed_before <= 1'b1;
          missed_now    <= 1'b1;
        end else if (bp_start) begin
          missed_now <= 1'b0;
        end
      end
    end
  end

  assign resp_match = resp_open && fc_ok && rx_frame_tok.frame_type == FRAME_SACK &&
      rx_frame_fc[71:64] == cfg.station && rx_frame_fc[55:48] == cur_tag;
  assign resp_end = resp_match || (resp_open && resp_timer >= AIR_W'(cfg.resp_wait));
  assign prs_send = PRS_SEND[prio][slot_index];
  // A PRS that cannot start early in its slot is skipped
  assign claim = state == ST_PREP || (state == ST_PRS && prs_send && 32'(slot_timer) < PRS_LATEST && !prs_heard);
  assign head_locked = size_start || sizing || state == ST_PREP;
  assign sack_issue = issue && prep_kind == TX_SACK;
  assign prs_slot = state == ST_PRS && !prs_send;

  // Hold off new receive blocks near a contention sizing. A block granted less
  // than about 2,030 cycles before it holds the FFT when the FC symbol must start.
  assign fft_guard = (state == ST_PRS && slot_index && 32'(slot_timer) >= SLOT_CYCLES - FFT_GUARD) ||
      (state == ST_BACKOFF && (!have_count || 32'(slot_timer) >= SLOT_CYCLES - FFT_GUARD));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state                <= ST_IDLE;
      sack_return          <= ST_IDLE;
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
      resp_open            <= 1'b0;
      head_probed          <= 1'b0;
      discard_bits_pending <= 1'b0;
      discard_map_pending  <= 1'b0;
      pending_result       <= TX_SENT;
      pending_resp_ok      <= 1'b0;
      pending_collision    <= 1'b0;
      pending_bits         <= '0;
      prs_heard            <= 1'b0;
      lost_heard           <= 1'b0;
      lost_idle            <= '0;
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

      // A SACK's frame ID is the other station's, so its status can carry the
      // own frame's tag and is ignored.
      if (map_status_valid && map_status_frame_id == cur_tag && map_status_underrun && prep_kind == TX_HOST) begin
        cur_underrun <= 1'b1;
      end

      // Response window, which runs on while a SACK is sent
      if (resp_open) begin
        resp_timer <= resp_timer + 1'b1;
      end
      if (resp_end) begin
        resp_open         <= 1'b0;
        pending_result    <= cur_underrun ? TX_UNDERRUN : TX_SENT;
        pending_resp_ok   <= resp_match;
        pending_collision <= !resp_match;
        pending_bits      <= resp_match ? rx_frame_fc[72+:MAX_PB_PER_FRAME] : '0;
      end

      if (sack_start) begin
        if (state == ST_RESP || (state == ST_STATUS && tx_status_valid)) begin
          sack_return <= state;
        end else begin
          sack_return <= ST_IDLE;
        end
      end

      if (state == ST_PRS && prs_slot && prs_detect) begin
        prs_heard <= 1'b1;
      end

      unique case (state)
        ST_IDLE: begin
          if (sack_start) begin
            prep_kind       <= TX_SACK;
            prep_window     <= sack_ppdu + AIR_W'(START_ALLOWANCE);
            prep_check      <= sack_ppdu + AIR_W'(START_ALLOWANCE);
            prep_region_map <= 1'b0;
            state           <= ST_PREP;
          end else if (sack_collect) begin
            state <= ST_IDLE;
          end else if (head_valid && (head_aborted || head_bad || miss_rejects)) begin
            pending_result       <= head_aborted ? TX_ABORTED : TX_REJECTED;
            discard_bits_pending <= 1'b1;
            discard_map_pending  <= 1'b1;
            state                <= ST_DISCARD;
          end else if (!preamble_ready) begin
            state <= ST_IDLE;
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
            lost_idle <= '0;
            state     <= ST_LOST;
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
          // Without room the count of 0 is kept for the next round
          if (defer || head_aborted || backoff_end) begin
            state <= ST_IDLE;
          end else if (have_count && count_zero) begin
            state <= room_size ? ST_SIZE : ST_IDLE;
          end
        end

        // A detection that ends without frame information, such as a preamble
        // taken for a PRS or a false detection inside a payload, says nothing
        // about the winner's frame, so only a frame-info token ends the round.
        ST_LOST: begin
          if (rx_frame_valid) begin
            lost_heard <= 1'b1;
          end
          if (medium_busy) begin
            lost_idle <= '0;
          end else if (lost_idle != '1) begin
            lost_idle <= lost_idle + 1'b1;
          end
          if (sack_start) begin
            prep_kind       <= TX_SACK;
            prep_window     <= sack_ppdu + AIR_W'(START_ALLOWANCE);
            prep_check      <= sack_ppdu + AIR_W'(START_ALLOWANCE);
            prep_region_map <= 1'b0;
            lost_heard      <= 1'b0;
            state           <= ST_PREP;
          end else if ((lost_heard && !medium_busy) || AIR_W'(lost_idle) >= AIR_W'(cfg.eifs)) begin
            lost_heard <= 1'b0;
            state      <= ST_IDLE;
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
          end else if (host_held || (gap_done && !fits_now) || (prep_kind == TX_SACK && sack_late)) begin
            state <= prep_kind == TX_SACK ? sack_return : ST_IDLE;
          end
        end

        ST_AIR: begin
          if (!window && !issue) begin
            if (prep_kind == TX_SACK) begin
              state <= sack_return;
            end else if (cur_resp) begin
              resp_timer <= '0;
              resp_open  <= 1'b1;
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

        // The window may have closed while a SACK was sent
        ST_RESP: begin
          if (sack_start) begin
            prep_kind       <= TX_SACK;
            prep_window     <= sack_ppdu + AIR_W'(START_ALLOWANCE);
            prep_check      <= sack_ppdu + AIR_W'(START_ALLOWANCE);
            prep_region_map <= 1'b0;
            state           <= ST_PREP;
          end else if (resp_end || !resp_open) begin
            state <= ST_STATUS;
          end
        end

        ST_STATUS: begin
          if (sack_start) begin
            prep_kind       <= TX_SACK;
            prep_window     <= sack_ppdu + AIR_W'(START_ALLOWANCE);
            prep_check      <= sack_ppdu + AIR_W'(START_ALLOWANCE);
            prep_region_map <= 1'b0;
            state           <= ST_PREP;
          end else if (!tx_status_valid) begin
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
  assign size_start = (state == ST_IDLE && preamble_ready && !sack_collect && head_valid && !head_aborted &&
                       !head_bad && pick_ok && (!head_probed || direct_ok)) ||
      (state == ST_BACKOFF && !defer && !head_aborted && !backoff_end && have_count && count_zero && room_size);

  // ---------------------------------------------------------------------------
  // FRAME TOKEN AND SHAPER COMMAND
  // ---------------------------------------------------------------------------
  assign issue_frame = issue && prep_kind != TX_PRS;
  assign bits_frame_valid = issue_frame || (state == ST_DISCARD && discard_bits_pending);
  assign map_frame_valid = issue_frame || (state == ST_DISCARD && discard_map_pending);
  assign discard = state == ST_DISCARD;
  assign sack_selected = prep_kind == TX_SACK && state == ST_PREP;

  assign shaper_cmd_valid = issue;
  assign shaper_cmd.kind = prep_kind == TX_PRS ? SHAPER_PRS : SHAPER_PPDU;
  assign shaper_cmd.frame_id = prep_kind == TX_SACK ? sack_fc_id : head_tag;

  // ---------------------------------------------------------------------------
  // TX STATUS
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
  assign tx_sack = window && prep_kind == TX_SACK;
  assign tx_in_flight = size_start || size_busy || (state == ST_SIZE) ||
      (state == ST_PREP) || (window && prep_kind != TX_PRS) || state == ST_AIR;

  // Fields that this part does not use
  logic unused;

  assign unused = ^{rx_frame_tok, rx_frame_fc, acc_table_data, cfg};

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
  // Missed-room shadow, kept apart from the record it checks
  logic       shadow_early;  // the head frame was at the head when a region began
  logic       shadow_room;  // room recorded since its last miss
  logic [1:0] shadow_periods;  // beacon periods with a miss, saturating at 2
  logic       shadow_this;  // a miss in this beacon period
  logic       shadow_progress;  // the back-off drew or counted down in this round
  logic       past_region_end;
  logic       past_tm_end;
  logic       past_idle;
  logic       past_aborted;
  logic       past_bad;
  logic       past_miss;
  logic       past_reject;
  logic       past_spent;  // the back-off ran out of room after it drew or counted down
  logic       rule_first;
  logic       rule_room;  // room in this cycle by the chapter's list
  logic       rule_down;
  logic       rule_spent;
  logic       rule_had;
  logic       rule_miss;
  logic       rule_reject;

  // A region begins in the cycle after the last one of the region before
  assign rule_first = past_region_end || (head_region_map && past_tm_end);
  assign rule_room = cfg.tx_enable && kind_ok && head_valid && head_probed && (shadow_early || rule_first) &&
      (head_kind == KIND_CSMA ? room_round : room_size);

  // A back-off cycle without a count is a draw step. It counts as progress
  // from the next cycle, so a draw in the last cycle of a back-off does not.
  assign rule_down = state == ST_BACKOFF && have_count && !count_zero && slot_end && !medium_busy;
  assign rule_spent = past_spent;

  // A spent back-off is seen in the idle cycle after it, so the shadow's room
  // is masked there to match a record cleared at the back-off's last edge
  assign rule_had = shadow_room && !rule_spent;
  assign rule_miss = state == ST_IDLE && !bp_start && !sack_start && !sack_collect && head_valid && !head_aborted &&
      !head_bad && cfg.tx_enable && head_probed && rule_had && !rule_room;
  assign rule_reject = rule_miss && shadow_periods != 2'd0 && !shadow_this;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_early    <= 1'b0;
      shadow_room     <= 1'b0;
      shadow_periods  <= '0;
      shadow_this     <= 1'b0;
      shadow_progress <= 1'b0;
      past_region_end <= 1'b0;
      past_tm_end     <= 1'b0;
      past_idle       <= 1'b0;
      past_aborted    <= 1'b0;
      past_bad        <= 1'b0;
      past_miss       <= 1'b0;
      past_reject     <= 1'b0;
      past_spent      <= 1'b0;
    end else begin
      past_region_end <= 32'(acc_left) <= 1;
      past_tm_end     <= 32'(tm_left) <= 1;
      past_idle       <= state == ST_IDLE;
      past_aborted    <= head_aborted;
      past_bad        <= head_bad;
      past_miss       <= rule_miss;
      past_reject     <= rule_reject;
      past_spent      <= state == ST_BACKOFF && (shadow_progress || rule_down) && !defer && !head_aborted &&
          (backoff_end || (have_count && count_zero && !room_size));

      if (state == ST_PRS) begin
        shadow_progress <= 1'b0;
      end else if (rule_down || (state == ST_BACKOFF && !have_count)) begin
        shadow_progress <= 1'b1;
      end

      if (head_pop) begin
        shadow_early <= 1'b0;
      end else if (rule_first && head_valid) begin
        shadow_early <= 1'b1;
      end

      if (head_pop || !cfg.tx_enable) begin
        shadow_room    <= 1'b0;
        shadow_periods <= '0;
        shadow_this    <= 1'b0;
      end else begin
        if (rule_miss) begin
          shadow_room <= 1'b0;
        end else if (rule_spent) begin
          shadow_room <= rule_room;
        end else if (rule_room) begin
          shadow_room <= 1'b1;
        end
        if (rule_miss) begin
          shadow_this <= 1'b1;
          if (!shadow_this && shadow_periods != 2'd2) begin
            shadow_periods <= shadow_periods + 1'b1;
          end
        end else if (bp_start) begin
          shadow_this <= 1'b0;
        end
      end
    end
  end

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
      assert (sack_return == ST_IDLE || sack_return == ST_STATUS || sack_return == ST_RESP);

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
      assert (!(issue && !preamble_ready));
      assert (!(size_start && head_probed && !room_size));

      // Missed room
      assert (room_early == shadow_early);
      assert (!shadow_room || shadow_early);
      assert (!past_miss || past_idle);
      assert (progressed == shadow_progress);
      assert (room_now == rule_room);
      assert (room_had == rule_had);
      assert (miss_taken == rule_miss);
      assert (missed_before == (shadow_periods != 2'd0));
      assert (missed_now == shadow_this);
      assert (!shadow_this || shadow_periods != 2'd0);
      assert (shadow_periods != 2'd3);
      assert (shadow_periods != 2'd2 || state == ST_DISCARD);
      assert (!(shadow_early || shadow_room || shadow_periods != 2'd0) || head_valid);
      assert (!(past_idle && state == ST_DISCARD) || past_aborted || past_bad || past_reject);
      assert (!(past_idle && state == ST_DISCARD) || pending_result == (past_aborted ? TX_ABORTED : TX_REJECTED));
      assert (!past_reject || (state == ST_DISCARD && pending_result == TX_REJECTED));
      assert (!(past_miss && !past_reject) || state == ST_IDLE);
      assert (!(miss_taken && !shadow_room));
      assert (!(miss_taken && !cfg.tx_enable));
      assert (!(miss_taken && bp_start));
      assert (!(rule_spent && (miss_taken || room_had)));

      // Reachability of the cases above
      cover (afe_tx_en);
      cover (host_csma_start);
      cover (issue && prep_kind == TX_HOST && head_kind != KIND_CSMA);
      cover (issue && prep_kind == TX_SACK);
      cover (prs_start);
      cover (state == ST_LOST);
      cover (rule_reject && cfg.tx_enable);
      cover (rule_spent && shadow_room);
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

  a_no_start_before_preamble :
  assert property (@(posedge clk) disable iff (!rst_n) !preamble_ready |-> !issue);

  a_frame_taken_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && prep_kind != TX_PRS |-> bits_frame_ready && map_frame_ready && shaper_cmd_ready);

  a_shaper_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n) !(shaper_tx_active && !window && $past(window)));

  a_size_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) size_start && head_probed |-> room_size);

  a_round_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_IDLE ##1 state == ST_PRS |-> $past(room_round));

  a_second_period_miss_rejects :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_taken && miss_rejects |=> state == ST_DISCARD && pending_result == TX_REJECTED);

  a_first_period_miss_waits :
  assert property (@(posedge clk) disable iff (!rst_n) miss_taken && !miss_rejects |=> state == ST_IDLE);

  a_status_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tx_status_valid && !tx_status_ready |=> $stable(tx_status));
`endif
`endif

endmodule
