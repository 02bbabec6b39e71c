// Symbol shaper: prefix, roll-off window, overlap, preamble and PRS, one DAC sample per tick.
module nks_shaper #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    parameter type shaper_cmd_t = nks_pkg::shaper_cmd_t,
    localparam int unsigned IN_W = CFG.fft_width,
    localparam int unsigned DAC_W = CFG.dac_width,
    localparam int unsigned PERIOD_ADDR_W = $clog2(nks_preamble_pkg::SYNCP_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Commands from the channel-access engine
    input  logic        cmd_valid,
    output logic        cmd_ready,
    input  shaper_cmd_t cmd,

    // IFFT output
    input logic                                in_valid,
    input logic signed [             IN_W-1:0] in_re,
    input logic        [nks_pkg::FFT_LOG2-1:0] in_bin,
    input logic                                in_last,
    input fft_tok_t                            in_tok,

    // Bank credits and deadlines to the mapper
    output logic bank_ready,
    input logic bank_take,
    output logic sym_deadline,
    output logic [nks_pkg::FRAME_ID_W-1:0] deadline_frame_id,

    // DAC
    input  logic                    afe_tick,
    output logic signed [DAC_W-1:0] dac_data,
    output logic                    tx_active,
    output logic                    done,
    output logic                    late_cut,   // strobe, the PPDU ended before a late symbol

    // SYNCP period under the notch mask
    input  logic                                             period_build,
    input  logic        [      nks_pkg::NUM_BINS/8-1:0][7:0] mask_staged,
    output logic                                             period_built,
    input  logic                                             mask_swap,
    output logic                                             preamble_ready,
    output logic                                             shaper_idle,
    output logic                                             period_wr_valid,
    output logic                                             period_wr_active,
    output logic        [            PERIOD_ADDR_W-1:0]      period_wr_addr,
    output logic signed [nks_preamble_pkg::SYNCP_W-1:0]      period_wr_sample
);

  import nks_pkg::*;
  import nks_preamble_pkg::*;

  // ---------------------------------------------------------------------------
  // CONSTANTS
  // ---------------------------------------------------------------------------
  localparam int ADDR_W = FFT_LOG2;
  localparam int POS_W = 14;  // extended symbols up to 9,056 samples
  localparam int LEVEL_W = 16;
  localparam int ROM_W = PERIOD_ADDR_W;
  localparam int RAMP_W = $clog2(WINDOW_DEPTH);
  localparam int PRODUCT_W = LEVEL_W + WINDOW_W + 1;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int ROUND_SHIFT = 19;

  localparam int HALF_RAMP = ROLLOFF / 2;  // 248, the overlap
  localparam logic [POS_W-1:0] SYNCP_LENGTH = POS_W'(7 * SHORT_SYMBOL + SHORT_SYMBOL / 2 + HALF_RAMP);
  localparam logic [POS_W-1:0] SYNCM_LENGTH = POS_W'(2 * SHORT_SYMBOL + SHORT_SYMBOL / 2 + HALF_RAMP);
  localparam logic [POS_W-1:0] PRS_LENGTH = POS_W'(5 * SHORT_SYMBOL + HALF_RAMP);
  localparam logic [ROM_W-1:0] SYNCP_PHASE = ROM_W'(SHORT_SYMBOL / 2);
  localparam logic [POS_W-1:0] FC_DEADLINE = POS_W'(PREAMBLE_SAMPLES - 2560);
  localparam logic [POS_W-1:0] DEADLINE_LEAD = POS_W'(2560);
  localparam logic [ADDR_W-1:0] TAIL_ADDR = ADDR_W'(FFT_SIZE - HALF_RAMP);
  localparam logic [WINDOW_W:0] WINDOW_ONE = 17'd32768;

  typedef enum logic [1:0] {
    SEG_SYNCP,
    SEG_SYNCM,
    SEG_SYMBOL
  } segment_e;

  // ---------------------------------------------------------------------------
  // BUFFER AND CREDITS
  // ---------------------------------------------------------------------------
  logic [1:0]                 bank_full;
  logic [1:0]                 bank_last;
  logic [1:0][      GI_W-1:0] bank_gi;
  logic [1:0][FRAME_ID_W-1:0] bank_frame_id;
  logic [1:0]                 bank_release;
  logic [1:0]                 read_en;
  logic [1:0][    ADDR_W-1:0] read_addr;
  logic [1:0][   LEVEL_W-1:0] read_data;
  logic [1:0]                 claimed;  // banks claimed and not yet sent
  logic                       alive;

  nks_shaper_buffer #(
      .CFG      (CFG),
      .fft_tok_t(fft_tok_t)
  ) u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_re        (in_re),
      .in_bin       (in_bin),
      .in_last      (in_last),
      .in_tok       (in_tok),
      .bank_full    (bank_full),
      .bank_last    (bank_last),
      .bank_gi      (bank_gi),
      .bank_frame_id(bank_frame_id),
      .bank_release (bank_release),
      .read_en      (read_en),
      .read_addr    (read_addr),
      .read_data    (read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  assign bank_ready = alive && claimed != 2'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed <= '0;
    end else begin
      claimed <= claimed + 2'(bank_take) - 2'(bank_release[0]) - 2'(bank_release[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // SEGMENT ENGINE
  // ---------------------------------------------------------------------------
  // The current segment is the one started last. The previous one is still
  // adding its falling tail during the current one's first 248 samples.
  logic                      running;  // a sample is due at the next tick
  logic                      ppdu;  // preamble and symbols, not a PRS
  logic     [FRAME_ID_W-1:0] ppdu_frame_id;
  segment_e                  cur_kind;
  logic     [     POS_W-1:0] cur_length;
  logic     [     POS_W-1:0] cur_pos;
  logic     [     ROM_W-1:0] cur_rom;
  logic     [    ADDR_W-1:0] cur_addr;
  logic                      cur_bank;
  logic                      play_bank;  // bank of the next symbol to play
  logic     [      GI_W-1:0] cur_gi;
  logic                      cur_is_last;
  logic                      prev_valid;
  segment_e                  prev_kind;
  logic                      prev_bank;

  logic                      cmd_fire;
  logic                      tick_sample;
  logic                      at_successor;
  logic                      has_successor;
  logic                      at_end;
  logic                      next_bank;
  logic     [      GI_W-1:0] next_gi;

  logic                      pipe_busy;
  logic                      symbol_due;  // a symbol of the banks starts at this sample
  logic                      symbol_late;
  logic                      start_successor;
  logic                      draining;  // dropping the rest of a cut PPDU
  logic                      drain_release;

  assign cmd_ready   = alive && preamble_ready && !running && !pipe_busy && !draining;
  assign cmd_fire    = cmd_valid && cmd_ready;
  assign tick_sample = afe_tick && running;

  assign next_bank = play_bank;
  assign next_gi = bank_gi[next_bank];
  assign at_successor = cur_pos == cur_length - POS_W'(HALF_RAMP + 1);
  assign at_end = cur_pos == cur_length - 1'b1;

  // A symbol that is not complete in its bank when its extended start comes
  // ends the PPDU there, with the falling ramp of the segment already playing.
  assign symbol_due = tick_sample && at_successor && has_successor && cur_kind != SEG_SYNCP;
  assign symbol_late = symbol_due && !bank_full[next_bank];
  assign start_successor = at_successor && has_successor && !symbol_late;

  always_comb begin
    unique case (cur_kind)
      SEG_SYNCP: has_successor = ppdu;
      SEG_SYNCM: has_successor = 1'b1;
      default:   has_successor = !cur_is_last;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running       <= 1'b0;
      ppdu          <= 1'b0;
      ppdu_frame_id <= '0;
      cur_kind      <= SEG_SYNCP;
      cur_length    <= '0;
      cur_pos       <= '0;
      cur_rom       <= '0;
      cur_addr      <= '0;
      cur_bank      <= 1'b0;
      play_bank     <= 1'b0;
      cur_gi        <= '0;
      cur_is_last   <= 1'b0;
      prev_valid    <= 1'b0;
      prev_kind     <= SEG_SYNCP;
      prev_bank     <= 1'b0;
    end else if (cmd_fire) begin
      running       <= 1'b1;
      ppdu          <= cmd.kind == SHAPER_PPDU;
      ppdu_frame_id <= cmd.frame_id;
      cur_kind      <= SEG_SYNCP;
      cur_length    <= cmd.kind == SHAPER_PPDU ? SYNCP_LENGTH : PRS_LENGTH;
      cur_pos       <= '0;
      cur_rom       <= SYNCP_PHASE;
      prev_valid    <= 1'b0;
    end else if (drain_release) begin
      play_bank <= !play_bank;
    end else if (tick_sample) begin
      if (start_successor) begin
        prev_valid <= 1'b1;
        prev_kind  <= cur_kind;
        prev_bank  <= cur_bank;
        cur_pos    <= '0;
        unique case (cur_kind)
          SEG_SYNCP: begin
            cur_kind   <= SEG_SYNCM;
            cur_length <= SYNCM_LENGTH;
            cur_rom    <= '0;
          end
          default: begin
            cur_kind    <= SEG_SYMBOL;
            cur_bank    <= next_bank;
            play_bank   <= !next_bank;
            cur_gi      <= next_gi;
            cur_is_last <= bank_last[next_bank];
            cur_length  <= POS_W'(FFT_SIZE + HALF_RAMP) + POS_W'(next_gi);
            // First prefix sample is body sample (-G - 248) mod 4096
            cur_addr    <= ADDR_W'(2 * FFT_SIZE - HALF_RAMP) - ADDR_W'(next_gi);
          end
        endcase
      end else begin
        cur_pos  <= cur_pos + 1'b1;
        cur_rom  <= cur_rom + 1'b1;
        cur_addr <= cur_addr + 1'b1;
        if (cur_pos == POS_W'(HALF_RAMP - 1)) begin
          prev_valid <= 1'b0;
        end
        if (at_end) begin
          running <= 1'b0;
        end
      end
    end
  end

  // Symbols go back to the mapper as credits once their tail has been sent.
  always_comb begin
    bank_release = '0;
    if (tick_sample && prev_valid && prev_kind == SEG_SYMBOL && cur_pos == POS_W'(HALF_RAMP - 1)) begin
      bank_release[prev_bank] = 1'b1;
    end
    if (tick_sample && at_end && cur_kind == SEG_SYMBOL) begin
      bank_release[cur_bank] = 1'b1;
    end
    if (drain_release) begin
      bank_release[play_bank] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // LATE SYMBOL
  // ---------------------------------------------------------------------------
  // The cut PPDU's remaining symbols still arrive from the FFT. Each is dropped
  // as soon as its bank is full, up to the PPDU's last symbol, and no command
  // is taken until then so that the next PPDU finds its own FC symbol first.
  // The drain waits for the segment engine to stop, so that it never moves
  // play_bank under a playing segment.
  assign drain_release = draining && !running && bank_full[play_bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining <= 1'b0;
      late_cut <= 1'b0;
    end else begin
      late_cut <= symbol_late;
      if (symbol_late) begin
        draining <= 1'b1;
      end else if (drain_release && bank_last[play_bank]) begin
        draining <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DEADLINES
  // ---------------------------------------------------------------------------
  assign deadline_frame_id = ppdu_frame_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_deadline <= 1'b0;
    end else begin
      sym_deadline <= 1'b0;
      if (tick_sample && ppdu && cur_kind == SEG_SYNCP && cur_pos == FC_DEADLINE) begin
        sym_deadline <= 1'b1;
      end
      if (tick_sample && cur_kind == SEG_SYMBOL && !cur_is_last &&
          cur_pos == POS_W'(FFT_SIZE) - DEADLINE_LEAD + POS_W'(cur_gi)) begin
        sym_deadline <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SAMPLE DESCRIPTOR
  // ---------------------------------------------------------------------------
  // Latched at the tick. Phase 1 reads, phase 2 registers the reads, phase 3
  // multiplies, and the next tick adds, rounds and drives the DAC.
  logic                  tick_1;
  logic                  tick_2;
  logic                  tick_3;
  logic                  sample_valid;
  segment_e              sample_kind;
  logic     [ ROM_W-1:0] sample_rom;
  logic     [ADDR_W-1:0] sample_addr;
  logic                  sample_bank;
  logic                  sample_ramp;
  logic     [RAMP_W-1:0] sample_ramp_index;
  logic                  sample_prev;
  segment_e              sample_prev_kind;
  logic                  sample_prev_bank;
  logic     [RAMP_W-1:0] sample_tail_index;  // position in the previous segment's tail, 0 to 247

  logic                  rising;
  logic                  falling;
  logic     [RAMP_W-1:0] falling_index;

  assign rising        = cur_pos < POS_W'(ROLLOFF);
  assign falling       = cur_pos >= cur_length - POS_W'(ROLLOFF);
  assign falling_index = RAMP_W'(cur_length - 1'b1 - cur_pos);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_1       <= 1'b0;
      tick_2       <= 1'b0;
      tick_3       <= 1'b0;
      sample_valid <= 1'b0;
    end else begin
      tick_1 <= afe_tick;
      tick_2 <= tick_1;
      tick_3 <= tick_2;
      if (afe_tick) begin
        sample_valid <= running;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tick_sample) begin
      sample_kind       <= cur_kind;
      sample_rom        <= cur_rom;
      sample_addr       <= cur_addr;
      sample_bank       <= cur_bank;
      sample_ramp       <= rising || falling;
      sample_ramp_index <= rising ? RAMP_W'(cur_pos) : falling_index;
      sample_prev       <= prev_valid;
      sample_prev_kind  <= prev_kind;
      sample_prev_bank  <= prev_bank;
      sample_tail_index <= RAMP_W'(cur_pos);
    end
  end

  // ---------------------------------------------------------------------------
  // READS
  // ---------------------------------------------------------------------------
  logic                read_phase;
  logic [   ROM_W-1:0] syncp_addr_cur;
  logic [   ROM_W-1:0] syncp_addr_prev;
  logic                period_read;
  logic [   ROM_W-1:0] period_addr;
  logic [ LEVEL_W-1:0] period_level;
  logic [WINDOW_W-1:0] window_cur;
  logic [WINDOW_W-1:0] window_prev;
  logic [  RAMP_W-1:0] tail_window_index;

  assign read_phase = tick_1 && sample_valid;
  assign syncp_addr_cur = sample_rom;
  // SYNCP's tail repeats R[j]; SYNCM's tail is -R[256 + j]
  assign syncp_addr_prev   = sample_prev_kind == SEG_SYNCP ? ROM_W'(sample_tail_index) :
                             ROM_W'(sample_tail_index) + SYNCP_PHASE;
  assign tail_window_index = RAMP_W'(HALF_RAMP - 1) - sample_tail_index;

  // One period read serves both segments. Only the SYNCM's first 248 samples
  // have a period segment on both sides, and there the SYNCP's tail and the
  // SYNCM read the same sample.
  assign period_read = read_phase && (sample_kind != SEG_SYMBOL || sample_prev && sample_prev_kind != SEG_SYMBOL);
  assign period_addr = sample_kind != SEG_SYMBOL ? syncp_addr_cur : syncp_addr_prev;

  always_comb begin
    read_en   = '0;
    read_addr = '0;
    if (read_phase && sample_kind == SEG_SYMBOL) begin
      read_en[sample_bank]   = 1'b1;
      read_addr[sample_bank] = sample_addr;
    end
    if (read_phase && sample_prev && sample_prev_kind == SEG_SYMBOL) begin
      read_en[sample_prev_bank]   = 1'b1;
      read_addr[sample_prev_bank] = TAIL_ADDR + ADDR_W'(sample_tail_index);
    end
  end

  nks_shaper_period u_period (
      .clk             (clk),
      .rst_n           (rst_n),
      .period_build    (period_build),
      .mask_staged     (mask_staged),
      .period_built    (period_built),
      .mask_swap       (mask_swap),
      .preamble_ready  (preamble_ready),
      .read_en         (period_read),
      .read_addr       (period_addr),
      .read_data       (period_level),
      .period_wr_valid (period_wr_valid),
      .period_wr_active(period_wr_active),
      .period_wr_addr  (period_wr_addr),
      .period_wr_sample(period_wr_sample)
  );

  nks_rom #(
      .DEPTH(WINDOW_DEPTH),
      .WIDTH(WINDOW_W),
      .TABLE(WINDOW)
  ) u_window_cur (
      .clk  (clk),
      .en   (read_phase),
      .addr (sample_ramp_index),
      .rdata(window_cur)
  );

  nks_rom #(
      .DEPTH(WINDOW_DEPTH),
      .WIDTH(WINDOW_W),
      .TABLE(WINDOW)
  ) u_window_prev (
      .clk  (clk),
      .en   (read_phase),
      .addr (tail_window_index),
      .rdata(window_prev)
  );

  // ---------------------------------------------------------------------------
  // LEVELS AND PRODUCTS
  // ---------------------------------------------------------------------------
  logic signed [  LEVEL_W-1:0] level_cur;
  logic signed [  LEVEL_W-1:0] level_prev;
  logic signed [   WINDOW_W:0] weight_cur;
  logic signed [   WINDOW_W:0] weight_prev;
  logic signed [PRODUCT_W-1:0] product_cur;
  logic signed [PRODUCT_W-1:0] product_prev;
  logic signed [    SUM_W-1:0] sum;
  logic signed [    SUM_W-1:0] rounded;

  always_ff @(posedge clk) begin
    if (tick_2) begin
      unique case (sample_kind)
        SEG_SYNCP: level_cur <= period_level;
        SEG_SYNCM: level_cur <= -period_level;
        default:   level_cur <= read_data[sample_bank];
      endcase
      unique case (sample_prev_kind)
        SEG_SYNCP: level_prev <= period_level;
        SEG_SYNCM: level_prev <= -period_level;
        default:   level_prev <= read_data[sample_prev_bank];
      endcase
      weight_cur  <= sample_ramp ? {1'b0, window_cur} : WINDOW_ONE;
      weight_prev <= sample_prev ? {1'b0, window_prev} : '0;
    end
    if (tick_3) begin
      product_cur  <= PRODUCT_W'(level_cur) * PRODUCT_W'(weight_cur);
      product_prev <= PRODUCT_W'(level_prev) * PRODUCT_W'(weight_prev);
    end
  end

  assign sum     = SUM_W'(product_cur) + SUM_W'(product_prev);
  assign rounded = (sum + SUM_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;

  // ---------------------------------------------------------------------------
  // DAC
  // ---------------------------------------------------------------------------
  localparam logic signed [SUM_W-1:0] DAC_MAX = SUM_W'((1 << (DAC_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] DAC_MIN = -SUM_W'(1 << (DAC_W - 1));

  logic output_due;  // the sample computed since the last tick goes out at this one

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_due <= 1'b0;
      dac_data   <= '0;
      tx_active  <= 1'b0;
      done       <= 1'b0;
    end else begin
      done <= 1'b0;
      if (afe_tick) begin
        output_due <= tick_sample;
        tx_active  <= output_due;
        done       <= tx_active && !output_due;
        // Saturate at the top only. The active weights add up to at most 1.0, so the
        // sum stays within +/-2^30 and only +2,048 can come out of the rounding.
        if (!output_due) begin
          dac_data <= '0;
        end else if (rounded > DAC_MAX) begin
          dac_data <= DAC_W'(DAC_MAX);
        end else begin
          dac_data <= DAC_W'(rounded);
        end
      end
    end
  end

  assign pipe_busy   = output_due || tx_active;

  // Idle for a mask swap: nothing playing, nothing claimed and no command waiting
  assign shaper_idle = alive && !running && !pipe_busy && !draining && claimed == '0 && !cmd_valid;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_dac_floor :
  assert property (@(posedge clk) disable iff (!rst_n) afe_tick && output_due |-> rounded >= DAC_MIN);

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));

  a_tick_period :
  assert property (@(posedge clk) disable iff (!rst_n) afe_tick |=> !afe_tick [* 3] ##1 afe_tick);

  a_take_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) bank_take |-> bank_ready);

  a_claims_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) claimed <= 2'd2);

  a_fc_of_this_ppdu :
  assert property (@(posedge clk) disable iff (!rst_n)
                   symbol_due && bank_full[next_bank] && cur_kind == SEG_SYNCM |->
                   bank_frame_id[next_bank] == ppdu_frame_id);

  a_gi_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   symbol_due && bank_full[next_bank] |->
                   next_gi >= GI_W'(MIN_GI) && next_gi <= GI_W'(MAX_GI));

  a_drain_this_ppdu :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_release |-> bank_frame_id[play_bank] == ppdu_frame_id);

  a_one_period_address :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_phase && sample_kind != SEG_SYMBOL && sample_prev && sample_prev_kind != SEG_SYMBOL |->
                   syncp_addr_cur == syncp_addr_prev);

  a_commands_after_build :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fire |-> preamble_ready);

  a_ramps_apart :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> !(rising && falling));

  a_in_last_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && in_last |-> in_bin == ADDR_W'(FFT_SIZE - 1));

endmodule
