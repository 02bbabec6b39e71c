// Sample intake of the receive synchronizer: counter, AGC, impulse marks and erasure flags.
module nks_rx_sync_front #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    localparam int unsigned ADC_W = CFG.adc_width,
    localparam int unsigned GAIN_W = CFG.gain_width,
    localparam int unsigned INDEX_W = 16,
    localparam int unsigned NUM_FLAGS = CFG.sample_buffer_depth / 64
) (
    input logic clk,
    input logic rst_n,

    input logic                    afe_tick,
    input logic signed [ADC_W-1:0] adc_data,

    input logic agc_run,  // AGC runs and blank bits stay clear, else the gain is frozen
    input logic agc_pause,  // with afe_tick: the AGC skips this sample (priority slots)
    input logic restart,  // the next sample starts a new search
    input logic detect,  // pulse, detection at detect_index
    input logic [INDEX_W-1:0] detect_index,

    input logic                              mask_swap,
    input logic [nks_pkg::SYNCP_LEVEL_W-1:0] syncp_level,  // target offset of the staged mask

    output logic [GAIN_W-1:0] afe_gain,
    output logic gain_changed,  // pulse, the block ending at change_index moved the gain
    output logic gain_kept,  // pulse, a block ended without a change
    output logic [INDEX_W-1:0] change_index,

    // Sample write, two cycles after its tick
    output logic                      write_en,
    output logic        [INDEX_W-1:0] write_index,
    output logic signed [  ADC_W-1:0] write_sample,
    output logic                      write_blank,
    output logic                      write_first,   // first sample of a search

    output logic [NUM_FLAGS-1:0] impulse_flags  // one per 64-sample block
);

  localparam int unsigned SQUARE_W = 2 * ADC_W - 1;  // (-2048)^2 needs 23 bits
  localparam int unsigned WINDOW = 16;
  localparam int unsigned SHORT_W = SQUARE_W + 4;
  localparam int unsigned AGC_BLOCK_W = 9;  // 512 samples, one SYNCP period
  localparam int unsigned POWER_W = SQUARE_W + AGC_BLOCK_W;
  localparam int unsigned LEVEL_W = 7;
  localparam logic [SHORT_W-1:0] IMPULSE_THRESHOLD = SHORT_W'(3 << 23);  // 13.8 dB over the target
  localparam int signed AGC_TARGET = 50;
  localparam int unsigned AGC_SETTLE = 16;
  localparam int unsigned AGC_ALIGN = 3;  // detection to the first block after it
  localparam logic [GAIN_W-1:0] GAIN_RESET = GAIN_W'(32);
  localparam int unsigned FLAG_W = $clog2(NUM_FLAGS);

  // ---------------------------------------------------------------------------
  // CAPTURE
  // ---------------------------------------------------------------------------
  logic                       stage1;
  logic                       pause1;
  logic                       pause2;
  logic signed [   ADC_W-1:0] sample1;
  logic        [SQUARE_W-1:0] square1;
  logic signed [ 2*ADC_W-1:0] product;

  assign product = adc_data * adc_data;

  // A square is never negative, so the top bit of the product is always clear.
  logic unused_product_sign;
  assign unused_product_sign = product[2*ADC_W-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1  <= 1'b0;
      pause1  <= 1'b0;
      sample1 <= '0;
      square1 <= '0;
    end else begin
      stage1 <= afe_tick;
      if (afe_tick) begin
        pause1  <= agc_pause;
        sample1 <= adc_data;
        square1 <= SQUARE_W'(product);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SHORT-WINDOW POWER
  // ---------------------------------------------------------------------------
  logic [SQUARE_W-1:0] history     [WINDOW];
  logic [ SHORT_W-1:0] short_power;
  logic [ SHORT_W-1:0] short_next;
  logic                mark2;

  assign short_next = short_power + SHORT_W'(square1) - SHORT_W'(history[WINDOW-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WINDOW; i++) history[i] <= '0;
      short_power <= '0;
      mark2 <= 1'b0;
    end else if (stage1) begin
      history[0] <= square1;
      for (int i = 1; i < WINDOW; i++) history[i] <= history[i-1];
      short_power <= short_next;
      mark2 <= short_next >= IMPULSE_THRESHOLD;
    end
  end

  // ---------------------------------------------------------------------------
  // SAMPLE WRITE
  // ---------------------------------------------------------------------------
  logic                      stage2;
  logic signed [  ADC_W-1:0] sample2;
  logic                      restart_pending;
  logic                      first2;
  logic        [INDEX_W-1:0] next_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2 <= 1'b0;
      pause2 <= 1'b0;
      sample2 <= '0;
      first2 <= 1'b0;
      restart_pending <= 1'b1;
    end else begin
      stage2 <= stage1;
      if (stage1) begin
        pause2 <= pause1;
        sample2 <= sample1;
        first2 <= restart_pending || restart;
        restart_pending <= 1'b0;
      end else if (restart) begin
        restart_pending <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index <= '0;
    end else if (stage2) begin
      next_index <= next_index + 1'b1;
    end
  end

  assign write_en     = stage2;
  assign write_index  = next_index;
  assign write_sample = sample2;
  assign write_blank  = mark2 && !agc_run;
  assign write_first  = first2;

  // ---------------------------------------------------------------------------
  // ERASURE FLAGS
  // ---------------------------------------------------------------------------
  logic [FLAG_W-1:0] flag_index;

  assign flag_index = next_index[6+:FLAG_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      impulse_flags <= '0;
    end else if (stage2) begin
      if (next_index[5:0] == 6'd0) begin
        impulse_flags[flag_index] <= mark2;
      end else begin
        impulse_flags[flag_index] <= impulse_flags[flag_index] || mark2;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AGC MEASUREMENT
  // ---------------------------------------------------------------------------
  logic [SQUARE_W-1:0] square_at_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_at_write <= '0;
    end else if (stage1) begin
      square_at_write <= square1;
    end
  end

  logic                   gain_step_valid;
  logic [    POWER_W-1:0] block_power;
  logic [AGC_BLOCK_W-1:0] block_count;
  logic [            4:0] settle;
  logic                   block_done;
  logic [    INDEX_W-1:0] block_end_index;

  // Block alignment after detection
  logic                   align_pending;
  logic [            1:0] align_count;  // writes before the alignment
  logic [    INDEX_W-1:0] align_distance;
  logic                   align_now;
  logic                   aligned;  // blocks from the alignment on only lower the gain

  assign align_distance = detect_index + INDEX_W'(AGC_ALIGN) - next_index;
  assign align_now = align_pending && align_count == 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_pending <= 1'b0;
      align_count <= '0;
      aligned <= 1'b0;
    end else if (restart) begin
      align_pending <= 1'b0;
      aligned <= 1'b0;
    end else if (detect) begin
      align_pending <= 1'b1;
      align_count   <= align_distance[1:0];
    end else if (stage2 && align_pending) begin
      if (align_now) begin
        align_pending <= 1'b0;
        aligned <= 1'b1;
      end else begin
        align_count <= align_count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_power <= '0;
      block_count <= '0;
      settle <= '0;
      block_done <= 1'b0;
      block_end_index <= '0;
    end else begin
      block_done <= 1'b0;
      if (stage2 && agc_run) begin
        if (first2) begin
          block_power <= pause2 ? '0 : POWER_W'(square_at_write);
          block_count <= AGC_BLOCK_W'(!pause2);
          settle <= '0;
        end else if (settle != 0) begin
          settle <= settle - 1'b1;
        end else if (align_now) begin
          // The block in progress may hold the idle medium before the preamble, so it is dropped.
          block_power <= pause2 ? '0 : POWER_W'(square_at_write);
          block_count <= AGC_BLOCK_W'(!pause2);
        end else if (!pause2) begin
          block_power <= (block_count == 0) ? POWER_W'(square_at_write)
                                            : block_power + POWER_W'(square_at_write);
          block_count <= block_count + 1'b1;
          if (block_count == '1) begin
            block_done <= 1'b1;
            block_end_index <= next_index;
          end
        end
      end
      if (gain_step_valid) begin
        settle <= 5'(AGC_SETTLE);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AGC TARGET
  // ---------------------------------------------------------------------------
  // A mask that notches more SYNCP carriers than payload carriers lowers the
  // target by its offset, so that the payload is not set louder than the preamble.
  logic [nks_pkg::SYNCP_LEVEL_W-1:0] target_offset;
  logic [               LEVEL_W-1:0] target;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_offset <= '0;
    end else if (mask_swap) begin
      target_offset <= syncp_level;
    end
  end

  assign target = LEVEL_W'(AGC_TARGET) - LEVEL_W'(target_offset);

  // ---------------------------------------------------------------------------
  // AGC DECISION
  // ---------------------------------------------------------------------------
  logic [LEVEL_W-1:0] level;
  logic signed [LEVEL_W+1:0] level_error;
  logic signed [LEVEL_W+2:0] step;
  logic signed [LEVEL_W+2:0] gain_sum;
  logic signed [LEVEL_W+2:0] step_reg;

  always_comb begin
    level = '0;
    for (int b = 1; b < POWER_W; b++) begin
      if (block_power[b]) level = LEVEL_W'(2 * b) + LEVEL_W'(block_power[b-1]);
    end
  end

  assign level_error = (LEVEL_W + 2)'(target) - (LEVEL_W + 2)'(level);

  // After detection the gain only comes down
  logic level_ok;
  assign level_ok = level_error >= -1 && (level_error <= 1 || aligned);

  // Far above the target the input is likely clipped and reads low, so the step
  // doubles. After detection the block is the preamble itself, and a doubled step
  // overshoots on a preamble that is barely clipped. The block can also hold the
  // crossfade, up to 5 dB weaker, so it never raises the gain.
  always_comb begin
    if (level_error < -4 && !aligned) begin
      step = (LEVEL_W + 3)'(level_error) * 3;
    end else begin
      step = ((LEVEL_W + 3)'(level_error) * 3) >>> 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_step_valid <= 1'b0;
      gain_kept <= 1'b0;
      step_reg <= '0;
    end else begin
      gain_step_valid <= block_done && !level_ok;
      gain_kept <= block_done && level_ok;
      step_reg <= step;
    end
  end

  assign gain_sum = $signed({{(LEVEL_W + 3 - GAIN_W) {1'b0}}, afe_gain}) + step_reg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      afe_gain <= GAIN_RESET;
      gain_changed <= 1'b0;
      change_index <= '0;
    end else begin
      gain_changed <= 1'b0;
      if (gain_step_valid) begin
        gain_changed <= 1'b1;
        change_index <= block_end_index;
        if (gain_sum < 0) begin
          afe_gain <= '0;
        end else if (gain_sum > (LEVEL_W + 3)'((1 << GAIN_W) - 1)) begin
          afe_gain <= '1;
        end else begin
          afe_gain <= GAIN_W'(gain_sum);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_tick_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) afe_tick |=> !afe_tick [* 3] ##1 afe_tick);

  // The sample input is never stalled: every tick is written two cycles later.
  // A tick on the edge that releases the reset meets flops still in reset, so
  // the antecedent takes the reset's sampled value as well.
  a_tick_written :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && afe_tick |-> ##2 write_en);

  a_write_from_tick :
  assert property (@(posedge clk) disable iff (!rst_n) write_en |-> $past(afe_tick, 2));

  // Detection is known between two writes and before its third sample is written
  a_align_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) detect |-> !stage2 && align_distance < INDEX_W'(AGC_ALIGN));

  a_detect_single :
  assert property (@(posedge clk) disable iff (!rst_n) detect |-> !align_pending && !restart);

  a_short_power_exact :
  assert property (@(posedge clk) disable iff (!rst_n) short_power < SHORT_W'(WINDOW << (SQUARE_W - 1)) + 1);

endmodule
