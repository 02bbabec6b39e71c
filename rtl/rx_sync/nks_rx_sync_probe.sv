// Reference-phase probe of the receive synchronizer on the FFT output of a probe block.
module nks_rx_sync_probe #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    localparam int unsigned FFT_W = CFG.fft_width,
    localparam int unsigned NUM_SYNCP = 144
) (
    input logic clk,
    input logic rst_n,

    input logic                                fft_out_valid,
    input logic signed [            FFT_W-1:0] fft_out_re,
    input logic signed [            FFT_W-1:0] fft_out_im,
    input logic        [nks_pkg::FFT_LOG2-1:0] fft_out_bin,
    input logic                                fft_out_last,
    input fft_tok_t                            fft_out_tok,

    // Kept SYNCP carriers of the staged mask, taken at the swap
    input logic [NUM_SYNCP-1:0] syncp_keep,
    input logic                 mask_swap,

    // Sample writes and the correlator results of the probe's period
    input logic write_en,
    input logic capture_en,

    output logic result_valid,  // pulse
    output logic result_pass
);

  localparam int unsigned FIRST_M = 10;
  localparam int unsigned LAST_M = 153;
  localparam int unsigned NUM_M = LAST_M - FIRST_M + 1;
  localparam int unsigned NUM_B = NUM_M - 2;  // second differences
  localparam int unsigned COUNT_W = $clog2(NUM_B + 1);
  localparam int unsigned PROBE_OFFSET = 16;  // 3 G >= 2 U + 16 below 64 usable
  localparam int unsigned CORR_LATENCY = 10;  // sample write to its correlator result

  // Reference phases of carriers 8m by the modulation chapter's law, padded to 256 entries
  localparam int unsigned TABLE_SIZE = 256;
  localparam int unsigned POSITION_W = $clog2(3 * TABLE_SIZE);  // bit position in the table

  function automatic logic [3*TABLE_SIZE-1:0] phase_table();
    logic [3*TABLE_SIZE-1:0] table_bits;
    table_bits = '0;
    for (int unsigned m = FIRST_M; m <= LAST_M; m++) begin
      table_bits[POSITION_W'(3*(m-FIRST_M))+:3] = 3'((((8 * m - 80) * (8 * m - 80)) + 1152) / 2304);
    end
    return table_bits;
  endfunction

  localparam logic [3*TABLE_SIZE-1:0] SYNCP_PHASE = phase_table();

  localparam int unsigned SMALL_W = 6;  // rails after normalization
  localparam int unsigned CROSS_W = 2 * SMALL_W + 1;  // first-difference products
  localparam int unsigned SECOND_W = 2 * CROSS_W + 1;  // second-difference products

  // Second difference of the reference phase at m, in eighths of a turn
  function automatic logic [2:0] phase_turn(logic [7:0] index);
    logic [7:0] one_back, two_back;
    one_back = index - 8'd1;
    two_back = index - 8'd2;
    return SYNCP_PHASE[POSITION_W'(3*index)+:3] - 3'(2 * SYNCP_PHASE[POSITION_W'(3*one_back)+:3]) +
        SYNCP_PHASE[POSITION_W'(3*two_back)+:3];
  endfunction

  // ---------------------------------------------------------------------------
  // CAPTURE AND NORMALIZATION
  // ---------------------------------------------------------------------------
  logic                        probe_block;
  logic        [          8:0] carrier_m;
  logic                        carrier_hit;
  logic                        hit_reg;
  logic        [          7:0] index_reg;
  logic signed [    FFT_W-1:0] re_reg;
  logic signed [    FFT_W-1:0] im_reg;
  logic        [      FFT_W:0] magnitude;
  logic        [          4:0] shift;
  logic signed [    FFT_W-1:0] re_shifted;
  logic signed [    FFT_W-1:0] im_shifted;
  logic        [2*SMALL_W-1:0] carrier_store   [NUM_M];  // {re, im} of each SYNCP carrier

  logic                        unused_exponent;
  assign unused_exponent = ^fft_out_tok.exponent;

  assign probe_block = fft_out_tok.sym.kind == nks_pkg::SYM_PRS && !fft_out_tok.inverse;
  assign carrier_m = fft_out_bin[nks_pkg::FFT_LOG2-1:3];
  assign carrier_hit = fft_out_valid && probe_block && fft_out_bin[2:0] == 3'd0 &&
      carrier_m >= 9'(FIRST_M) && carrier_m <= 9'(LAST_M);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_reg <= 1'b0;
      index_reg <= '0;
      re_reg <= '0;
      im_reg <= '0;
    end else begin
      hit_reg <= carrier_hit;
      if (carrier_hit) begin
        index_reg <= 8'(carrier_m - 9'(FIRST_M));
        re_reg <= fft_out_re;
        im_reg <= fft_out_im;
      end
    end
  end

  // Both rails shift by the same amount, so the phase survives in six bits.
  always_comb begin
    logic [FFT_W:0] abs_re;
    logic [FFT_W:0] abs_im;
    abs_re = re_reg[FFT_W-1] ? (FFT_W + 1)'(-re_reg) : (FFT_W + 1)'(re_reg);
    abs_im = im_reg[FFT_W-1] ? (FFT_W + 1)'(-im_reg) : (FFT_W + 1)'(im_reg);
    magnitude = (abs_re > abs_im) ? abs_re : abs_im;
    shift = '0;
    for (int b = SMALL_W - 1; b <= FFT_W; b++) begin
      if (magnitude[b]) shift = 5'(b - SMALL_W + 2);
    end
  end

  assign re_shifted = re_reg >>> shift;
  assign im_shifted = im_reg >>> shift;

  always_ff @(posedge clk) begin
    if (hit_reg) begin
      carrier_store[(index_reg<8'(NUM_M))?index_reg : 8'(NUM_M-1)] <= {
        re_shifted[SMALL_W-1:0], im_shifted[SMALL_W-1:0]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // KEPT SET
  // ---------------------------------------------------------------------------
  // The probe counts under the set that is active after the write of its last
  // sample, y[nd + 512], as the reference does for that sample. Its correlator
  // result, the last capture, comes CORR_LATENCY cycles after the write, so a
  // swap in the cycles between means that the set before the swap applies.
  logic [   NUM_SYNCP-1:0] keep_active;
  logic [   NUM_SYNCP-1:0] keep_before;  // the set before the last swap
  logic [   NUM_SYNCP-1:0] probe_keep;
  logic [CORR_LATENCY-2:0] swap_recent;  // bit i: a swap i + 1 cycles ago
  logic [  TABLE_SIZE-1:0] usable;  // carriers m, m - 1 and m - 2 all kept, by m - FIRST_M - 2

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_active <= '1;
      keep_before <= '1;
      probe_keep  <= '1;
      swap_recent <= '0;
    end else begin
      swap_recent <= {swap_recent[CORR_LATENCY-3:0], mask_swap};
      if (mask_swap) begin
        keep_active <= syncp_keep;
        keep_before <= keep_active;
      end
      if (capture_en) begin
        probe_keep <= (|swap_recent) ? keep_before : keep_active;
      end
    end
  end

  always_comb begin
    usable = '0;
    for (int b = 0; b < NUM_B; b++) begin
      usable[b] = probe_keep[b] && probe_keep[b+1] && probe_keep[b+2];
    end
  end

  // ---------------------------------------------------------------------------
  // SECOND DIFFERENCES
  // ---------------------------------------------------------------------------
  logic                       counting;
  logic        [         7:0] index;  // m - FIRST_M of the carrier being read
  logic signed [ SMALL_W-1:0] now_re;
  logic signed [ SMALL_W-1:0] now_im;
  logic signed [ SMALL_W-1:0] prev_re;
  logic signed [ SMALL_W-1:0] prev_im;
  logic signed [ CROSS_W-1:0] cross_re;  // A of the carrier read last cycle
  logic signed [ CROSS_W-1:0] cross_im;
  logic signed [ CROSS_W-1:0] cross_prev_re;
  logic signed [ CROSS_W-1:0] cross_prev_im;
  logic                       cross_valid;
  logic        [         7:0] cross_index;
  logic signed [SECOND_W-1:0] second_re;
  logic signed [SECOND_W-1:0] second_im;
  logic                       second_valid;
  logic        [         2:0] second_turn;
  logic                       second_usable;
  logic signed [  SECOND_W:0] rotated;
  logic                       second_last;

  assign {now_re, now_im} = carrier_store[(index<8'(NUM_M))?index : 8'(NUM_M-1)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting <= 1'b0;
      index <= '0;
      prev_re <= '0;
      prev_im <= '0;
      cross_re <= '0;
      cross_im <= '0;
      cross_prev_re <= '0;
      cross_prev_im <= '0;
      cross_valid <= 1'b0;
      cross_index <= '0;
      second_re <= '0;
      second_im <= '0;
      second_valid <= 1'b0;
      second_last <= 1'b0;
      second_turn <= '0;
      second_usable <= 1'b0;
    end else begin
      cross_valid  <= 1'b0;
      second_valid <= 1'b0;
      second_last  <= 1'b0;
      if (fft_out_valid && probe_block && fft_out_last) begin
        counting <= 1'b1;
        index <= '0;
      end else if (counting) begin
        // A = Y(m) conj(Y(m-1))
        prev_re <= now_re;
        prev_im <= now_im;
        cross_re <= CROSS_W'(now_re * prev_re) + CROSS_W'(now_im * prev_im);
        cross_im <= CROSS_W'(now_im * prev_re) - CROSS_W'(now_re * prev_im);
        cross_valid <= index >= 8'd1;
        cross_index <= index;
        index <= index + 1'b1;
        if (index == 8'(NUM_M - 1)) counting <= 1'b0;
      end

      // B = A(m) conj(A(m-1))
      if (cross_valid) begin
        cross_prev_re <= cross_re;
        cross_prev_im <= cross_im;
        second_re <= SECOND_W'(cross_re * cross_prev_re) + SECOND_W'(cross_im * cross_prev_im);
        second_im <= SECOND_W'(cross_im * cross_prev_re) - SECOND_W'(cross_re * cross_prev_im);
        second_valid <= cross_index >= 8'd2;
        second_last <= cross_index == 8'(NUM_M - 1);
        second_turn <= phase_turn(cross_index);
        second_usable <= cross_index >= 8'd2 && usable[cross_index-8'd2];
      end
    end
  end

  // Real part of B turned back by the reference phase's second difference, up to a
  // positive factor
  always_comb begin
    unique case (second_turn)
      3'd0: rotated = (SECOND_W + 1)'(second_re);
      3'd1: rotated = (SECOND_W + 1)'(second_re) + (SECOND_W + 1)'(second_im);
      3'd2: rotated = (SECOND_W + 1)'(second_im);
      3'd3: rotated = (SECOND_W + 1)'(second_im) - (SECOND_W + 1)'(second_re);
      3'd4: rotated = -(SECOND_W + 1)'(second_re);
      3'd5: rotated = -(SECOND_W + 1)'(second_re) - (SECOND_W + 1)'(second_im);
      3'd6: rotated = -(SECOND_W + 1)'(second_im);
      default: rotated = (SECOND_W + 1)'(second_re) - (SECOND_W + 1)'(second_im);
    endcase
  end

  // ---------------------------------------------------------------------------
  // COUNT AND DECISION
  // ---------------------------------------------------------------------------
  // Pass when 4 G >= 3 U and 3 G >= 2 U + 16 with U at least PROBE_FLOOR
  logic [COUNT_W-1:0] agree;  // G, usable second differences that agree
  logic [COUNT_W-1:0] usable_count;  // U
  logic               count_done;
  logic [COUNT_W+1:0] agree_times_four;
  logic [COUNT_W+1:0] usable_times_three;
  logic [COUNT_W+1:0] agree_times_three;
  logic [COUNT_W+1:0] usable_times_two;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agree <= '0;
      usable_count <= '0;
      count_done <= 1'b0;
    end else begin
      count_done <= second_valid && second_last;
      if (fft_out_valid && probe_block && fft_out_last) begin
        agree <= '0;
        usable_count <= '0;
      end else if (second_valid && second_usable) begin
        usable_count <= usable_count + 1'b1;
        if (rotated > 0) agree <= agree + 1'b1;
      end
    end
  end

  assign agree_times_four   = {agree, 2'b00};
  assign usable_times_three = {1'b0, usable_count, 1'b0} + (COUNT_W + 2)'(usable_count);
  assign agree_times_three  = {1'b0, agree, 1'b0} + (COUNT_W + 2)'(agree);
  assign usable_times_two   = {1'b0, usable_count, 1'b0} + (COUNT_W + 2)'(PROBE_OFFSET);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result_pass  <= 1'b0;
    end else begin
      result_valid <= count_done;
      if (count_done) begin
        result_pass <= usable_count >= COUNT_W'(nks_pkg::PROBE_FLOOR) && agree_times_four >= usable_times_three &&
            agree_times_three >= usable_times_two;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_no_probe_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      counting || cross_valid || second_valid |-> !(fft_out_valid && probe_block));

  a_normalized :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_reg |-> re_shifted >= -(FFT_W'(32)) && re_shifted < FFT_W'(32) &&
      im_shifted >= -(FFT_W'(32)) && im_shifted < FFT_W'(32));

  // Two swaps closer than the correlator's latency would need a second older set.
  a_swaps_apart :
  assert property (@(posedge clk) disable iff (!rst_n) mask_swap |-> !(|swap_recent));

  a_capture_latency :
  assert property (@(posedge clk) disable iff (!rst_n) capture_en |-> $past(
      write_en, CORR_LATENCY
  ));

  a_counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) agree <= usable_count && usable_count <= COUNT_W'(NUM_B));

endmodule
