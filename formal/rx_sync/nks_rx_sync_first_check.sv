// Cross-correlation with every input free, checked on when its first-sample flag is read.
module nks_rx_sync_first_check (
    input  logic clk,
    input  logic rst_n,
    output logic first_bad
);

  localparam int unsigned ADC_W = nks_pkg::NKS_CFG.adc_width;
  localparam int unsigned INDEX_W = 16;

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  // The inputs are never driven, so the proof script makes them free.
  logic                      enable;
  logic                      write_en;
  logic        [INDEX_W-1:0] write_index;
  logic signed [  ADC_W-1:0] write_sample;
  logic                      write_blank;
  logic                      write_first;
  logic                      period_wr_valid;
  logic                      period_wr_active;
  logic        [        8:0] period_wr_addr;
  logic signed [       15:0] period_wr_sample;
  logic                      mask_swap;

  nks_rx_sync_xcorr u_xcorr (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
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
      .out_valid       (),
      .out_index       (),
      .out_sample      (),
      .out_corr        (),
      .out_positive    (),
      .out_strong      (),
      .out_detect      ()
  );

  // ---------------------------------------------------------------------------
  // FLAG WRITTEN SINCE RESET
  // ---------------------------------------------------------------------------
  logic written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= 1'b0;
    end else if (u_xcorr.tick) begin
      written <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTY
  // ---------------------------------------------------------------------------
  // The energy step is the flag's only reader.
  assign first_bad = u_xcorr.step[1] && !written;

endmodule
