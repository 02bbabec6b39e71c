// Receive synchronizer: sample buffer, AGC, preamble detection, frame timing and FFT windows.
module nks_rx_sync #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type frame_tok_t = nks_pkg::frame_tok_t,
    parameter type sym_tok_t = nks_pkg::sym_tok_t,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    localparam int unsigned ADC_W = CFG.adc_width,
    localparam int unsigned FFT_W = CFG.fft_width,
    localparam int unsigned GAIN_W = CFG.gain_width,
    localparam int unsigned NUM_SYNCP = 144
) (
    input logic clk,
    input logic rst_n,

    // AFE
    input  logic                     afe_tick,
    input  logic signed [ ADC_W-1:0] adc_data,
    output logic        [GAIN_W-1:0] afe_gain,

    input logic [nks_pkg::GI_W-1:0] fc_gi,

    // Frame information from the back end
    input logic       frame_valid,
    input frame_tok_t frame_tok,

    // FFT input, shared with the transmitter
    output logic                    fft_req,
    input  logic                    fft_gnt,
    output logic                    fft_valid,
    input  logic                    fft_ready,
    output logic signed [FFT_W-1:0] fft_re,
    output logic signed [FFT_W-1:0] fft_im,
    output logic                    fft_last,
    output fft_tok_t                fft_tok,
    output logic                    fft_drain,

    // Frequency-domain bank credit of the channel estimator
    input  logic bank_ready,
    output logic bank_take,

    // FFT output, watched for probe blocks
    input logic                                fft_out_valid,
    input logic signed [            FFT_W-1:0] fft_out_re,
    input logic signed [            FFT_W-1:0] fft_out_im,
    input logic        [nks_pkg::FFT_LOG2-1:0] fft_out_bin,
    input logic                                fft_out_last,
    input fft_tok_t                            fft_out_tok,

    // Clock-offset estimate for the channel estimator
    output logic                                  sco_valid,
    output logic signed [                   15:0] sco_q,
    output logic        [nks_pkg::FRAME_ID_W-1:0] sco_frame_id,

    // Correlation reference from the shaper's period builder
    input logic                                     period_wr_valid,
    input logic                                     period_wr_active,
    input logic        [                       8:0] period_wr_addr,
    input logic signed [                      15:0] period_wr_sample,
    input logic                                     mask_swap,
    input logic        [             NUM_SYNCP-1:0] syncp_keep,        // kept SYNCP carriers of the staged mask
    input logic        [nks_pkg::SYNCP_LEVEL_W-1:0] syncp_level,       // AGC target offset of the staged mask
    input logic                                     preamble_ready,

    // Channel access
    input logic prs_slot,
    output logic prs_detect,
    output logic cs_busy,
    output logic frame_end,
    output logic [nks_pkg::FRAME_ID_W-1:0] frame_end_id,
    output logic frame_drop,  // frame information too late, no payload read
    output logic [nks_pkg::FRAME_ID_W-1:0] frame_drop_id
);

  localparam int unsigned INDEX_W = 16;
  localparam int unsigned ADDR_W = $clog2(CFG.sample_buffer_depth);
  localparam int unsigned NUM_FLAGS = CFG.sample_buffer_depth / 64;

  typedef logic [INDEX_W-1:0] index_t;

  // ---------------------------------------------------------------------------
  // FRONT END
  // ---------------------------------------------------------------------------
  logic                        agc_run;
  logic                        restart;
  logic                        agc_detect;
  index_t                      detect_index;
  logic                        gain_changed;
  logic                        gain_kept;
  index_t                      change_index;
  logic                        write_en;
  index_t                      write_index;
  logic signed [    ADC_W-1:0] write_sample;
  logic                        write_blank;
  logic                        write_first;
  logic        [NUM_FLAGS-1:0] impulse_flags;

  nks_rx_sync_front #(
      .CFG(CFG)
  ) u_front (
      .clk          (clk),
      .rst_n        (rst_n),
      .afe_tick     (afe_tick),
      .adc_data     (adc_data),
      .agc_run      (agc_run),
      .agc_pause    (prs_slot),
      .restart      (restart),
      .detect       (agc_detect),
      .detect_index (detect_index),
      .mask_swap    (mask_swap),
      .syncp_level  (syncp_level),
      .afe_gain     (afe_gain),
      .gain_changed (gain_changed),
      .gain_kept    (gain_kept),
      .change_index (change_index),
      .write_en     (write_en),
      .write_index  (write_index),
      .write_sample (write_sample),
      .write_blank  (write_blank),
      .write_first  (write_first),
      .impulse_flags(impulse_flags)
  );

  // ---------------------------------------------------------------------------
  // SAMPLE BUFFER
  // ---------------------------------------------------------------------------
  logic              block_en;
  logic              block_grant;
  logic              block_pair_grant;
  logic [ADDR_W-1:0] block_addr;
  logic [   ADC_W:0] block_data;
  logic              block_valid;
  logic              feed_buffer_en;
  logic              feed_buffer_pair;
  logic [ADDR_W-1:0] feed_buffer_addr;
  logic [   ADC_W:0] block_data_even;
  logic [   ADC_W:0] block_data_odd;
  logic              avg_read_en;
  logic [ADDR_W-1:0] avg_read_addr_buffer;
  logic              avg_owns_return;

  // The feeder has priority over the averaging pass
  assign block_en   = feed_buffer_en || avg_read_en;
  assign block_addr = feed_buffer_en ? feed_buffer_addr : avg_read_addr_buffer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_owns_return <= 1'b0;
    end else begin
      avg_owns_return <= block_grant && !feed_buffer_en;
    end
  end

  nks_rx_sync_buffer #(
      .DEPTH(CFG.sample_buffer_depth),
      .WIDTH(ADC_W + 1)
  ) u_buffer (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_en        (write_en),
      .write_addr      (write_index[ADDR_W-1:0]),
      .write_data      ({write_blank, write_sample}),
      .block_en        (block_en),
      .block_pair      (feed_buffer_en && feed_buffer_pair),
      .block_grant     (block_grant),
      .block_pair_grant(block_pair_grant),
      .block_addr      (block_addr),
      .block_data      (block_data),
      .block_data_even (block_data_even),
      .block_data_odd  (block_data_odd),
      .block_rvalid    (block_valid)
  );

  // ---------------------------------------------------------------------------
  // CORRELATOR
  // ---------------------------------------------------------------------------
  localparam int unsigned CORR_W = ADC_W + 11;

  logic                     corr_enable;
  logic                     corr_valid;
  index_t                   corr_index;
  logic signed [ ADC_W-1:0] corr_sample;
  logic signed [CORR_W-1:0] corr_value;
  logic                     corr_positive;
  logic                     corr_strong;
  logic                     corr_detect;

  assign detect_index = corr_index;

  nks_rx_sync_xcorr #(
      .CFG(CFG)
  ) u_xcorr (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (corr_enable),
      .write_en        (write_en),
      .write_index     (write_index),
      .write_sample    (write_sample),
      .write_blank     (write_blank),
      .write_first     (write_first),
      .period_wr_valid (period_wr_valid),
      .period_wr_active(period_wr_active),
      .period_wr_addr  (period_wr_addr),
      .period_wr_sample(period_wr_sample),
      .mask_swap       (mask_swap),
      .out_valid       (corr_valid),
      .out_index       (corr_index),
      .out_sample      (corr_sample),
      .out_corr        (corr_value),
      .out_positive    (corr_positive),
      .out_strong      (corr_strong),
      .out_detect      (corr_detect)
  );

  // ---------------------------------------------------------------------------
  // AVERAGING AND FEED
  // ---------------------------------------------------------------------------
  logic                     capture_en;  // the period after a PRS slot's detection, for the probe
  logic                     avg_start;
  logic        [ADDR_W-1:0] avg_start_addr;
  logic        [       1:0] avg_log2;
  logic        [       3:0] avg_keep;
  logic                     avg_busy;
  logic                     avg_done;
  logic signed [      15:0] avg_q;
  logic                     feed_avg_en;
  logic        [       8:0] feed_avg_addr;
  logic signed [      15:0] feed_avg_data;

  nks_rx_sync_average #(
      .CFG(CFG)
  ) u_average (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (avg_start),
      .start_addr    (avg_start_addr),
      .periods_log2  (avg_log2),
      .keep          (avg_keep),
      .busy          (avg_busy),
      .done          (avg_done),
      .read_en       (avg_read_en),
      .read_grant    (block_grant && !feed_buffer_en),
      .read_addr     (avg_read_addr_buffer),
      .read_data     (block_data),
      .read_valid    (block_valid && avg_owns_return),
      .capture_en    (capture_en),
      .capture_addr  (corr_index[8:0]),
      .capture_sample(corr_sample),
      .avg_read_en   (feed_avg_en),
      .avg_read_addr (feed_avg_addr),
      .avg_read_data (feed_avg_data),
      .q             (avg_q)
  );

  logic                     feed_start;
  logic                     feed_from_buffer;
  logic        [ADDR_W-1:0] feed_start_addr;
  logic        [       2:0] feed_shift;
  logic signed [      15:0] feed_q;
  logic signed [      12:0] feed_distance;
  logic                     feed_period;
  fft_tok_t                 feed_tok;
  logic                     feed_busy;

  nks_rx_sync_feed #(
      .CFG      (CFG),
      .fft_tok_t(fft_tok_t)
  ) u_feed (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (feed_start),
      .from_buffer      (feed_from_buffer),
      .start_addr       (feed_start_addr),
      .q                (feed_q),
      .distance         (feed_distance),
      .period           (feed_period),
      .shift            (feed_shift),
      .tok              (feed_tok),
      .busy             (feed_busy),
      .buffer_en        (feed_buffer_en),
      .buffer_pair      (feed_buffer_pair),
      .buffer_grant     (block_grant && feed_buffer_en),
      .buffer_pair_grant(block_pair_grant && feed_buffer_en),
      .buffer_addr      (feed_buffer_addr),
      .buffer_data      (block_data),
      .buffer_data_even (block_data_even),
      .buffer_data_odd  (block_data_odd),
      .buffer_valid     (block_valid && !avg_owns_return),
      .avg_en           (feed_avg_en),
      .avg_addr         (feed_avg_addr),
      .avg_data         (feed_avg_data),
      .fft_req          (fft_req),
      .fft_gnt          (fft_gnt),
      .fft_valid        (fft_valid),
      .fft_ready        (fft_ready),
      .fft_re           (fft_re),
      .fft_im           (fft_im),
      .fft_last         (fft_last),
      .fft_tok          (fft_tok),
      .fft_drain        (fft_drain)
  );

  // ---------------------------------------------------------------------------
  // PROBE
  // ---------------------------------------------------------------------------
  logic probe_result_valid;
  logic probe_result_pass;

  nks_rx_sync_probe #(
      .CFG      (CFG),
      .fft_tok_t(fft_tok_t)
  ) u_probe (
      .clk          (clk),
      .rst_n        (rst_n),
      .fft_out_valid(fft_out_valid),
      .fft_out_re   (fft_out_re),
      .fft_out_im   (fft_out_im),
      .fft_out_bin  (fft_out_bin),
      .fft_out_last (fft_out_last),
      .fft_out_tok  (fft_out_tok),
      .syncp_keep   (syncp_keep),
      .mask_swap    (mask_swap),
      .write_en     (write_en),
      .capture_en   (capture_en),
      .result_valid (probe_result_valid),
      .result_pass  (probe_result_pass)
  );

  // ---------------------------------------------------------------------------
  // DETECTION
  // ---------------------------------------------------------------------------
  logic                             probe_feed;
  index_t                           written;
  index_t                           detected_index;
  logic   [      nks_pkg::GI_W-1:0] frame_fc_gi;
  logic   [nks_pkg::FRAME_ID_W-1:0] next_frame_id;
  logic                             in_frame;
  index_t                           frame_start;
  logic   [                    1:0] periods_log2;
  logic   [                    3:0] periods_keep;
  logic   [nks_pkg::FRAME_ID_W-1:0] frame_id;
  logic                             frame_exit;
  logic                             frame_quiet;

  nks_rx_sync_detect #(
      .CFG(CFG)
  ) u_detect (
      .clk               (clk),
      .rst_n             (rst_n),
      .afe_tick          (afe_tick),
      .afe_gain          (afe_gain),
      .fc_gi             (fc_gi),
      .prs_slot          (prs_slot),
      .agc_run           (agc_run),
      .restart           (restart),
      .agc_detect        (agc_detect),
      .gain_changed      (gain_changed),
      .gain_kept         (gain_kept),
      .change_index      (change_index),
      .write_en          (write_en),
      .write_index       (write_index),
      .write_first       (write_first),
      .impulse_flags     (impulse_flags),
      .corr_enable       (corr_enable),
      .corr_valid        (corr_valid),
      .corr_index        (corr_index),
      .corr_value        (corr_value),
      .corr_positive     (corr_positive),
      .corr_strong       (corr_strong),
      .corr_detect       (corr_detect),
      .preamble_ready    (preamble_ready),
      .capture_en        (capture_en),
      .probe_result_valid(probe_result_valid),
      .probe_result_pass (probe_result_pass),
      .feed_busy         (feed_busy),
      .probe_feed        (probe_feed),
      .written           (written),
      .detect_index      (detected_index),
      .frame_fc_gi       (frame_fc_gi),
      .next_frame_id     (next_frame_id),
      .in_frame          (in_frame),
      .frame_start       (frame_start),
      .periods_log2      (periods_log2),
      .periods_keep      (periods_keep),
      .frame_id          (frame_id),
      .frame_exit        (frame_exit),
      .frame_quiet       (frame_quiet),
      .prs_detect        (prs_detect),
      .cs_busy           (cs_busy)
  );

  // ---------------------------------------------------------------------------
  // FRAME TIMING
  // ---------------------------------------------------------------------------
  nks_rx_sync_frame #(
      .CFG        (CFG),
      .frame_tok_t(frame_tok_t),
      .fft_tok_t  (fft_tok_t)
  ) u_frame (
      .clk             (clk),
      .rst_n           (rst_n),
      .impulse_flags   (impulse_flags),
      .probe_feed      (probe_feed),
      .written         (written),
      .detect_index    (detected_index),
      .frame_fc_gi     (frame_fc_gi),
      .next_frame_id   (next_frame_id),
      .in_frame        (in_frame),
      .frame_start     (frame_start),
      .periods_log2    (periods_log2),
      .periods_keep    (periods_keep),
      .frame_id        (frame_id),
      .frame_exit      (frame_exit),
      .frame_quiet     (frame_quiet),
      .avg_start       (avg_start),
      .avg_start_addr  (avg_start_addr),
      .avg_log2        (avg_log2),
      .avg_keep        (avg_keep),
      .avg_busy        (avg_busy),
      .avg_done        (avg_done),
      .avg_q           (avg_q),
      .feed_start      (feed_start),
      .feed_from_buffer(feed_from_buffer),
      .feed_start_addr (feed_start_addr),
      .feed_shift      (feed_shift),
      .feed_q          (feed_q),
      .feed_distance   (feed_distance),
      .feed_period     (feed_period),
      .feed_tok        (feed_tok),
      .feed_busy       (feed_busy),
      .window_read     (feed_buffer_en && block_grant),
      .frame_valid     (frame_valid),
      .frame_tok       (frame_tok),
      .bank_ready      (bank_ready),
      .bank_take       (bank_take),
      .sco_valid       (sco_valid),
      .sco_q           (sco_q),
      .sco_frame_id    (sco_frame_id),
      .frame_end       (frame_end),
      .frame_end_id    (frame_end_id),
      .frame_drop      (frame_drop),
      .frame_drop_id   (frame_drop_id)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_valid_needs_grant :
  assert property (@(posedge clk) disable iff (!rst_n) fft_valid |-> fft_gnt && fft_req);

endmodule
