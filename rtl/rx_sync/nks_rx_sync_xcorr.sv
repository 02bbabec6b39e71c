// Cross-correlation of the received samples with the sign of the SYNCP period.
module nks_rx_sync_xcorr #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    localparam int unsigned ADC_W = CFG.adc_width,
    localparam int unsigned INDEX_W = 16,
    localparam int unsigned PERIOD = 512,
    localparam int unsigned PERIOD_ADDR_W = $clog2(PERIOD),
    localparam int unsigned CORR_W = ADC_W + PERIOD_ADDR_W + 2  // two periods, signed
) (
    input logic clk,
    input logic rst_n,

    input logic enable,

    // Sample write from the front end
    input logic                      write_en,
    input logic        [INDEX_W-1:0] write_index,
    input logic signed [  ADC_W-1:0] write_sample,
    input logic                      write_blank,
    input logic                      write_first,

    // Period port of the shaper and the mask swap
    input logic                            period_wr_valid,
    input logic                            period_wr_active,
    input logic        [PERIOD_ADDR_W-1:0] period_wr_addr,
    input logic signed [             15:0] period_wr_sample,
    input logic                            mask_swap,

    // Results after sample `out_index`
    output logic                      out_valid,
    output logic        [INDEX_W-1:0] out_index,
    output logic signed [  ADC_W-1:0] out_sample,    // y[out_index]
    output logic signed [ CORR_W-1:0] out_corr,      // X
    output logic                      out_positive,  // X > 0
    output logic                      out_strong,    // X^2 >= 32 E2 and E2 above the floor
    output logic                      out_detect     // positive and strong, full history
);

  localparam int unsigned LANES = PERIOD / 4;  // taps a cycle
  localparam int unsigned LANE_ADDR_W = $clog2(LANES);
  localparam int unsigned RING = PERIOD + 1;  // the window and one spare slot
  localparam int unsigned NEW_SLOT = 0;  // y[n] in step 0
  localparam int unsigned OLD_SLOT = PERIOD;  // y[n - 512] in step 0
  localparam int unsigned SAMPLE_SLOT = RING - 3 * LANES;  // y[n] in step 3
  localparam int unsigned GROUP = 8;  // taps in one first-stage sum
  localparam int unsigned GROUPS = LANES / GROUP;
  localparam int unsigned GROUP_W = ADC_W + 1 + $clog2(GROUP);
  localparam int unsigned LANE_SUM_W = ADC_W + 1 + $clog2(LANES);
  localparam int unsigned PERIOD_W = CORR_W - 1;  // one period, signed
  localparam int unsigned ENERGY_W = 2 * ADC_W + PERIOD_ADDR_W - 1;  // one period, unsigned
  localparam int unsigned POWER_W = ENERGY_W + 1;  // two periods
  localparam int unsigned SQUARE_W = 2 * CORR_W;
  localparam int unsigned FILL_W = 11;
  localparam int unsigned RAM_W = PERIOD_W + ENERGY_W;
  localparam int unsigned STEPS = 9;
  localparam logic [POWER_W-1:0] DETECT_FLOOR = POWER_W'(65536);
  localparam int unsigned DETECT_SHIFT = 5;  // X^2 against 32 E2

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  // One sign bit a period sample, 1 for a negative sample, in two copies. A
  // swap only changes which copy is active. Both start as the sign of the
  // SYNCP table, which the reset mask plays.
  logic [PERIOD-1:0] reference[2];
  logic active_copy;
  logic write_copy;
  logic unused_sample_bits;  // only the sign is kept

  assign unused_sample_bits = ^period_wr_sample[14:0];
  assign write_copy = period_wr_active ? active_copy : !active_copy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference[0] <= nks_rx_sync_ref_pkg::REFERENCE_SIGN;
      reference[1] <= nks_rx_sync_ref_pkg::REFERENCE_SIGN;
      active_copy  <= 1'b0;
    end else if (mask_swap) begin
      active_copy <= !active_copy;
    end else if (period_wr_valid) begin
      reference[write_copy][period_wr_addr] <= period_wr_sample[15];
    end
  end

  // ---------------------------------------------------------------------------
  // SAMPLE RING
  // ---------------------------------------------------------------------------
  // Every cycle each slot takes the slot LANES above it. Four cycles move a
  // sample 512 slots down, which is one slot up in a ring of 513, so a sample
  // written to slot 0 is in slot i when it is i samples old. In step s the
  // lanes, slots 0 to 127, hold y[n - 128s - j], and slot 512 holds y[n - 512]
  // in step 0. Each write replaces the one sample that has left the window.
  //
  // The ring is not reset and not cleared when a search starts. The taps and
  // the energy leave out every sample from before n0 by the fill count instead.
  logic signed [ADC_W-1:0] ring[RING];  // sample in each slot
  logic [ADC_W-1:0] ring_bits[RING];  // as stored
  logic tick;
  logic signed [ADC_W-1:0] y_new;
  logic [INDEX_W-1:0] index_a;
  logic first_a;
  logic [FILL_W-1:0] fill;  // samples since the first of the search, saturating
  logic [FILL_W-1:0] fill_a;  // y[n - i] belongs to the search for i up to fill_a

  // The kit's small flip-flops have only an inverted output, and synthesis
  // keeps every register's polarity, so slots alternate in polarity along the
  // path of a sample to save about 6,000 inverters. A sample reaches slot p
  // 4p mod 513 cycles after it leaves slot 0, and ring[] gives its value.
  function automatic logic slot_inverted(int unsigned slot);
    return ((4 * slot) % RING) % 2 == 1;
  endfunction

  assign tick  = write_en && enable;
  assign y_new = write_blank ? '0 : write_sample;

  always_ff @(posedge clk) begin
    for (int p = 0; p < RING; p++) begin
      ring_bits[p] <= ring_bits[(p+LANES)%RING] ^
          {ADC_W{slot_inverted(p) ^ slot_inverted((p + LANES) % RING)}};
    end
    if (tick) ring_bits[NEW_SLOT] <= y_new;
  end

  always_comb begin
    for (int p = 0; p < RING; p++) ring[p] = ring_bits[p] ^ {ADC_W{slot_inverted(p)}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_a <= '0;
      first_a <= 1'b0;
      fill <= '0;
      fill_a <= '0;
    end else if (tick) begin
      index_a <= write_index;
      first_a <= write_first;
      fill_a  <= write_first ? '0 : fill;
      if (write_first) begin
        fill <= FILL_W'(1);
      end else if (fill != FILL_W'(1535)) begin
        fill <= fill + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SCHEDULE
  // ---------------------------------------------------------------------------
  // step[k] is high k + 1 cycles after the write. Samples 128c to 128c + 127
  // back are summed in step c, and the next write comes with step 3.
  logic [STEPS-1:0] step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= '0;
    end else begin
      step <= {step[STEPS-2:0], tick};
    end
  end

  // ---------------------------------------------------------------------------
  // TAPS
  // ---------------------------------------------------------------------------
  logic [1:0] phase;
  logic phase_valid;
  logic [FILL_W-1:0] phase_base;
  logic [FILL_W-1:0] phase_span;
  logic phase_any;  // lane 0 is in the search
  logic phase_all;  // every lane is in the search
  logic [LANES-1:0] lane_live;
  logic [LANES-1:0] lane_sign;
  logic signed [ADC_W-1:0] lane_term[LANES];  // the sample, inverted for a negative sign

  // A sample's taps all weigh with the copy that is active after the cycle of
  // its write, so a swap never splits a sum.
  logic tap_copy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_copy <= 1'b0;
    end else if (tick) begin
      tap_copy <= mask_swap ? !active_copy : active_copy;
    end
  end

  assign phase_valid = |step[3:0];
  always_comb begin
    priority case (1'b1)
      step[0]: phase = 2'd0;
      step[1]: phase = 2'd1;
      step[2]: phase = 2'd2;
      default: phase = 2'd3;
    endcase
  end

  assign phase_base = FILL_W'({phase, LANE_ADDR_W'(0)});
  assign phase_span = fill_a - phase_base;
  assign phase_any  = fill_a >= phase_base;
  assign phase_all  = phase_any && phase_span >= FILL_W'(LANES - 1);

  // Lane j holds y[n - 128 phase - j], which tap k = 511 - 128 phase - j weighs.
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      lane_live[j] = phase_all || (phase_any && LANE_ADDR_W'(j) <= phase_span[LANE_ADDR_W-1:0]);
      lane_sign[j] = reference[tap_copy][PERIOD-1-(int'(phase)*LANES+j)];
      lane_term[j] = (lane_live[j] ? ring[j] : '0) ^ {ADC_W{lane_sign[j]}};
    end
  end

  // -y is ~y + 1, so each group adds one for every negative sign in it.
  logic signed [GROUP_W-1:0] group_total[GROUPS];
  logic signed [GROUP_W-1:0] group_sum[GROUPS];
  logic group_valid;
  logic [1:0] group_phase;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_total[g] = '0;
      for (int t = 0; t < GROUP; t++) begin
        group_total[g] = group_total[g] + GROUP_W'(lane_term[g*GROUP+t]) +
            GROUP_W'(lane_sign[g*GROUP+t]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < GROUPS; g++) group_sum[g] <= '0;
      group_valid <= 1'b0;
      group_phase <= '0;
    end else begin
      group_valid <= phase_valid;
      if (phase_valid) begin
        group_phase <= phase;
        for (int g = 0; g < GROUPS; g++) group_sum[g] <= group_total[g];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PERIOD SUM
  // ---------------------------------------------------------------------------
  logic signed [LANE_SUM_W-1:0] lane_total;
  logic signed [LANE_SUM_W-1:0] lane_sum;
  logic lane_valid;
  logic [1:0] lane_phase;
  logic signed [PERIOD_W-1:0] period_sum;  // P[n] once step 6 comes

  always_comb begin
    lane_total = '0;
    for (int g = 0; g < GROUPS; g++) lane_total = lane_total + LANE_SUM_W'(group_sum[g]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_sum   <= '0;
      lane_valid <= 1'b0;
      lane_phase <= '0;
      period_sum <= '0;
    end else begin
      lane_valid <= group_valid;
      if (group_valid) begin
        lane_sum   <= lane_total;
        lane_phase <= group_phase;
      end
      if (lane_valid) begin
        period_sum <= (lane_phase == 2'd0 ? '0 : period_sum) + PERIOD_W'(lane_sum);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ENERGY
  // ---------------------------------------------------------------------------
  logic [2*ADC_W-1:0] square_new;
  logic [2*ADC_W-1:0] square_old;
  logic [ENERGY_W-1:0] energy;  // E1[n], one period
  logic signed [ADC_W-1:0] y_new_step;
  logic signed [ADC_W-1:0] y_old_step;

  assign y_new_step = ring[NEW_SLOT];
  assign y_old_step = fill_a >= FILL_W'(PERIOD) ? ring[OLD_SLOT] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_new <= '0;
      square_old <= '0;
      energy <= '0;
    end else begin
      if (step[0]) begin
        square_new <= $unsigned((2 * ADC_W)'(y_new_step) * (2 * ADC_W)'(y_new_step));
        square_old <= $unsigned((2 * ADC_W)'(y_old_step) * (2 * ADC_W)'(y_old_step));
      end
      if (step[1]) begin
        energy <= (first_a ? '0 : energy) + ENERGY_W'(square_new) - ENERGY_W'(square_old);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ONE PERIOD BACK
  // ---------------------------------------------------------------------------
  // P and E1 of sample n - 512 are read from the address that sample n then
  // overwrites. Before n0 + 512 they count as zero.
  logic [RAM_W-1:0] delay_rdata;
  logic [RAM_W-1:0] delay_held;
  logic [RAM_W-1:0] delay_b;
  logic [ENERGY_W-1:0] energy_b;
  logic [INDEX_W-1:0] index_b;
  logic signed [ADC_W-1:0] sample_b;
  logic back_ok_b;
  logic full_b;

  nks_ram_1r1w #(
      .DEPTH(PERIOD),
      .WIDTH(RAM_W)
  ) u_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (step[6]),
      .waddr(index_b[PERIOD_ADDR_W-1:0]),
      .wdata({period_sum, energy_b}),
      .ren  (step[0]),
      .raddr(index_a[PERIOD_ADDR_W-1:0]),
      .rdata(delay_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_held <= '0;
      delay_b <= '0;
      energy_b <= '0;
      index_b <= '0;
      sample_b <= '0;
      back_ok_b <= 1'b0;
      full_b <= 1'b0;
    end else begin
      if (step[1]) delay_held <= delay_rdata;
      if (step[3]) begin
        delay_b <= delay_held;
        energy_b <= energy;
        index_b <= index_a;
        sample_b <= ring[SAMPLE_SLOT];
        back_ok_b <= fill_a >= FILL_W'(PERIOD);
        full_b <= fill_a >= FILL_W'(1535);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TEST
  // ---------------------------------------------------------------------------
  logic signed [PERIOD_W-1:0] period_back;
  logic [ENERGY_W-1:0] energy_back;
  logic signed [CORR_W-1:0] corr_c;
  logic [POWER_W-1:0] power_c;
  logic [INDEX_W-1:0] index_c;
  logic signed [ADC_W-1:0] sample_c;
  logic full_c;
  logic [SQUARE_W-1:0] square_d;
  logic [POWER_W+DETECT_SHIFT-1:0] scaled_d;
  logic floor_d;
  logic positive_d;
  logic signed [CORR_W-1:0] corr_d;

  // The next sample's read replaces the RAM word and the energy from step 5 on,
  // so both are taken over with step 3. Each stage holds a sample's fields for
  // four cycles, so they pass on to the next stage with step 3 and step 6.
  assign period_back = back_ok_b ? $signed(delay_b[RAM_W-1-:PERIOD_W]) : '0;
  assign energy_back = back_ok_b ? delay_b[ENERGY_W-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_c <= '0;
      power_c <= '0;
      index_c <= '0;
      sample_c <= '0;
      full_c <= 1'b0;
      square_d <= '0;
      scaled_d <= '0;
      floor_d <= 1'b0;
      positive_d <= 1'b0;
      corr_d <= '0;
      out_valid <= 1'b0;
      out_index <= '0;
      out_sample <= '0;
      out_corr <= '0;
      out_positive <= 1'b0;
      out_strong <= 1'b0;
      out_detect <= 1'b0;
    end else begin
      if (step[6]) begin
        corr_c   <= CORR_W'(period_sum) + CORR_W'(period_back);
        power_c  <= POWER_W'(energy_b) + POWER_W'(energy_back);
        index_c  <= index_b;
        sample_c <= sample_b;
        full_c   <= full_b;
      end
      if (step[7]) begin
        square_d <= $unsigned(SQUARE_W'(corr_c) * SQUARE_W'(corr_c));
        scaled_d <= (POWER_W + DETECT_SHIFT)'(power_c) << DETECT_SHIFT;
        floor_d <= power_c >= DETECT_FLOOR;
        positive_d <= corr_c > 0;
        corr_d <= corr_c;
      end
      out_valid <= step[8];
      if (step[8]) begin
        out_index <= index_c;
        out_sample <= sample_c;
        out_corr <= corr_d;
        out_positive <= positive_d;
        out_strong <= floor_d && square_d >= SQUARE_W'(scaled_d);
        out_detect <= full_c && positive_d && floor_d && square_d >= SQUARE_W'(scaled_d);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_tick_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tick |-> !(|step[2:0]));

  // The ring keeps its order only while ticks come exactly four cycles apart.
  // A sample that comes while the unit is disabled breaks it until the next
  // search starts.
  logic ticks_steady;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ticks_steady <= 1'b0;
    end else if (write_en && !enable) begin
      ticks_steady <= 1'b0;
    end else if (tick && write_first) begin
      ticks_steady <= 1'b1;
    end
  end

  a_tick_period :
  assert property (@(posedge clk) disable iff (!rst_n) tick && !write_first && ticks_steady |-> step[3]);

  a_swap_alone :
  assert property (@(posedge clk) disable iff (!rst_n) mask_swap |-> !period_wr_valid);

endmodule
