// FFT feeder of the receive synchronizer: one interpolated 4,096-sample block from the average memory or the buffer.
module nks_rx_sync_feed #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    localparam int unsigned ADC_W = CFG.adc_width,
    localparam int unsigned ADDR_W = $clog2(CFG.sample_buffer_depth),
    localparam int unsigned AVG_W = 16,
    localparam int unsigned FFT_W = CFG.fft_width
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic from_buffer,  // else from the average memory
    input logic [ADDR_W-1:0] start_addr,  // first sample of the read range, buffer or average memory
    input logic signed [15:0] q,  // clock-offset estimate for the interpolator
    input logic signed [12:0] distance,  // interpolator distance of the first block sample
    input logic period,  // the block repeats the average memory
    input logic [2:0] shift,  // left shift of the average memory's words
    input fft_tok_t tok,
    output logic busy,

    // Sources. Buffer reads come in pairs from both banks where they can.
    output logic              buffer_en,
    output logic              buffer_pair,
    input  logic              buffer_grant,
    input  logic              buffer_pair_grant,
    output logic [ADDR_W-1:0] buffer_addr,
    input  logic [   ADC_W:0] buffer_data,
    input  logic [   ADC_W:0] buffer_data_even,
    input  logic [   ADC_W:0] buffer_data_odd,
    input  logic              buffer_valid,

    output logic                    avg_en,
    output logic        [      8:0] avg_addr,
    input  logic signed [AVG_W-1:0] avg_data,

    // FFT input
    output logic                    fft_req,
    input  logic                    fft_gnt,
    output logic                    fft_valid,
    input  logic                    fft_ready,
    output logic signed [FFT_W-1:0] fft_re,
    output logic signed [FFT_W-1:0] fft_im,
    output logic                    fft_last,
    output fft_tok_t                fft_tok,
    output logic                    fft_drain
);

  localparam int unsigned LANE_DEPTH = 4;
  localparam logic [12:0] READ_COUNT = 13'd4112;  // 4,096 samples and the taps' reach either side
  localparam int unsigned COUNT_W = $clog2(LANE_DEPTH + 1);

  typedef struct packed {
    logic signed [FFT_W-1:0] re;
    logic last;
  } fft_word_t;

  // ---------------------------------------------------------------------------
  // READ ISSUE
  // ---------------------------------------------------------------------------
  // Samples of even block index t go to lane 0 and odd ones to lane 1, so a
  // pair read pushes once into each lane and the FFT pops them in turn.
  logic               active;
  logic               source_buffer;
  logic [ ADDR_W-1:0] base;
  logic [        2:0] left_shift;
  logic [       12:0] issue_count;  // samples of the read range issued
  logic               issue_done;
  logic [ ADDR_W-1:0] next_addr;
  logic               want_pair;
  logic [        1:0] room;
  logic [        2:0] in_flight                                        [2];
  logic [COUNT_W-1:0] lane_count                                       [2];
  logic               issue;
  logic               issue_pair;
  logic               return_pair;
  logic               return_lane;  // lane of a single return
  logic               return_last;  // the return holds sample 4,095
  logic               avg_pending;

  assign next_addr = base + ADDR_W'(issue_count);
  assign want_pair = source_buffer && !next_addr[0] && issue_count < READ_COUNT - 1'b1;
  for (genvar l = 0; l < 2; l++) begin : g_room
    assign room[l] = (32'(lane_count[l]) + 32'(in_flight[l])) < LANE_DEPTH;
  end

  assign buffer_en = source_buffer && !issue_done && (want_pair ? &room : room[issue_count[0]]);
  assign buffer_pair = want_pair;
  assign buffer_addr = next_addr;
  assign avg_en = !source_buffer && !issue_done && room[issue_count[0]];
  assign avg_addr = base[8:0] + issue_count[8:0];
  assign issue = source_buffer ? buffer_grant : avg_en;
  assign issue_pair = source_buffer && buffer_pair_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_buffer <= 1'b0;
      base <= '0;
      left_shift <= '0;
      issue_count <= '0;
      issue_done <= 1'b1;
      fft_tok <= '0;
    end else if (start && !busy) begin
      source_buffer <= from_buffer;
      base <= start_addr;
      left_shift <= shift;
      issue_count <= '0;
      issue_done <= 1'b0;
      fft_tok <= tok;
    end else if (issue) begin
      issue_count <= issue_count + (issue_pair ? 13'd2 : 13'd1);
      if (issue_count + (issue_pair ? 13'd2 : 13'd1) == READ_COUNT) issue_done <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_pending <= 1'b0;
      return_pair <= 1'b0;
      return_lane <= 1'b0;
      return_last <= 1'b0;
    end else begin
      avg_pending <= avg_en;
      return_pair <= issue_pair;
      return_lane <= issue_count[0];
      return_last <= issue && (issue_count + (issue_pair ? 13'd2 : 13'd1) == READ_COUNT);
    end
  end

  // ---------------------------------------------------------------------------
  // LANES
  // ---------------------------------------------------------------------------
  logic returned;
  logic lane_push[2];
  fft_word_t lane_word[2];
  logic lane_valid[2];
  logic lane_pop[2];
  fft_word_t lane_head[2];
  logic unused_lane_ready[2];
  logic unused_lane_full[2];
  logic unused_lane_empty[2];
  logic unused_blank;
  logic pop_lane;  // lane of the next sample to the FFT
  logic signed [FFT_W-1:0] single_re;
  logic first_lane_buffer;  // lane of the even buffer address in a pair
  logic raw_pop;  // the lanes' next sample leaves for the FFT or the interpolator

  assign unused_blank = buffer_data[ADC_W] ^ buffer_data_even[ADC_W] ^ buffer_data_odd[ADC_W];
  assign returned = source_buffer ? buffer_valid : avg_pending;
  assign single_re = source_buffer ? $signed(
      {buffer_data[ADC_W-1:0], 4'b0000}
  ) : FFT_W'(avg_data) <<< left_shift;
  assign first_lane_buffer = base[0];  // t = address - base, so the even address has t parity base[0]

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      lane_push[l] = 1'b0;
      lane_word[l] = '0;
    end
    if (returned && return_pair) begin
      lane_push[0] = 1'b1;
      lane_push[1] = 1'b1;
      lane_word[first_lane_buffer].re = $signed({buffer_data_even[ADC_W-1:0], 4'b0000});
      lane_word[!first_lane_buffer].re = $signed({buffer_data_odd[ADC_W-1:0], 4'b0000});
      lane_word[1].last = return_last;
    end else if (returned) begin
      lane_push[return_lane] = 1'b1;
      lane_word[return_lane].re = single_re;
      lane_word[return_lane].last = return_last;
    end
  end

  for (genvar l = 0; l < 2; l++) begin : g_lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_flight[l] <= '0;
      end else begin
        in_flight[l] <= in_flight[l] + 3'(issue && (issue_pair || issue_count[0] == 1'(l))) -
            3'(lane_push[l]);
      end
    end

    nks_fifo #(
        .T    (fft_word_t),
        .DEPTH(LANE_DEPTH)
    ) u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (lane_push[l]),
        .in_ready (unused_lane_ready[l]),
        .in_data  (lane_word[l]),
        .out_valid(lane_valid[l]),
        .out_ready(lane_pop[l]),
        .out_data (lane_head[l]),
        .count    (lane_count[l]),
        .full     (unused_lane_full[l]),
        .empty    (unused_lane_empty[l])
    );

    assign lane_pop[l] = raw_pop && pop_lane == 1'(l);
  end

  // ---------------------------------------------------------------------------
  // INTERPOLATOR
  // ---------------------------------------------------------------------------
  logic                    interp_start;
  logic                    interp_busy;
  logic                    interp_in_ready;
  logic                    interp_valid;
  logic signed [FFT_W-1:0] interp_re;
  logic signed [FFT_W-1:0] interp_im;
  logic                    interp_last;
  logic                    unused_raw_last;

  assign interp_start = start && !busy;
  assign unused_raw_last = lane_head[pop_lane].last;

  nks_rx_sync_interp #(
      .CFG(CFG)
  ) u_interp (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (interp_start),
      .q        (q),
      .distance (distance),
      .period   (period),
      .busy     (interp_busy),
      .in_valid (lane_valid[pop_lane]),
      .in_ready (interp_in_ready),
      .in_sample(lane_head[pop_lane].re),
      .out_valid(interp_valid),
      .out_ready(fft_ready && fft_gnt && active),
      .out_re   (interp_re),
      .out_im   (interp_im),
      .out_last (interp_last)
  );

  // ---------------------------------------------------------------------------
  // FFT PORT
  // ---------------------------------------------------------------------------
  logic pop;
  logic read_drained;  // every sample of the read range has left the lanes

  // Samples past the block's last tap drain into the interpolator after the block.
  assign raw_pop = lane_valid[pop_lane] && interp_in_ready;
  assign fft_valid = active && fft_gnt && interp_valid;
  assign fft_re = interp_re;
  assign fft_im = interp_im;
  assign fft_last = interp_last;
  assign pop = fft_valid && fft_ready;
  assign read_drained = issue_done && in_flight[0] == '0 && in_flight[1] == '0 && !lane_valid[0] &&
      !lane_valid[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      fft_drain <= 1'b0;
      pop_lane <= 1'b0;
    end else begin
      fft_drain <= pop && fft_last;
      if (raw_pop) pop_lane <= !pop_lane;
      if (start && !busy) begin
        active   <= 1'b1;
        pop_lane <= 1'b0;
      end else if (fft_drain) begin
        active <= 1'b0;
      end
    end
  end

  assign busy = active || !read_drained;
  assign fft_req = active;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_valid_with_grant :
  assert property (@(posedge clk) disable iff (!rst_n) fft_valid |-> fft_gnt);

  a_hold_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_valid && !fft_ready ##1 fft_gnt |-> fft_valid && $stable(
      fft_re
  ) && $stable(
      fft_im
  ) && $stable(
      fft_last
  ));

  a_interp_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) interp_start |-> !interp_busy);

  a_read_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) (buffer_en || avg_en) |-> active || !read_drained);

  a_token_stable :
  assert property (@(posedge clk) disable iff (!rst_n) active && !$rose(
      active
  ) |-> $stable(
      fft_tok
  ));

  a_lanes_never_full_on_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_push[0] |-> lane_count[0] < COUNT_W'(LANE_DEPTH)) and
      (lane_push[1] |-> lane_count[1] < COUNT_W'(LANE_DEPTH)));

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);


  a_lanes_empty_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> lane_count[0] == 0 && lane_count[1] == 0);

endmodule
