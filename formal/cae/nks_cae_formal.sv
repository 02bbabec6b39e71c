// Formal wrapper: the engine at reduced sizes with every input free.
module nks_cae_formal (
    input logic clk,
    input logic rst_n,

    input nks_pkg::host_cfg_t cfg,
    input nks_pkg::tm_table_t tm_table,
    input logic               lfsr_load,

    input logic               desc_valid,
    input nks_pkg::tx_desc_t  desc,
    input logic               abort_valid,
    input logic [        7:0] abort_tag,
    input logic               bits_frame_ready,
    input logic               map_frame_ready,
    input nks_pkg::axis_rsp_t fc_rsp,
    input logic               shaper_cmd_ready,
    input logic               shaper_tx_active,
    input logic               preamble_ready,
    input logic               map_status_valid,
    input logic [        7:0] map_status_frame_id,
    input logic               map_status_underrun,
    input logic               cs_busy,
    input logic               prs_detect,
    input logic               rx_frame_end,
    input logic [        7:0] rx_frame_end_id,
    input logic               rx_frame_valid,
    input nks_pkg::frame_tok_t rx_frame_tok,
    input logic [      103:0] rx_frame_fc,
    input logic               sack_valid,
    input nks_pkg::pb_status_t sack_status,
    input logic               tx_status_ready,
    input logic               mains_zc
);

  // Reset is asserted in the first cycle and free afterwards
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // A short FC guard interval keeps a SACK within the reduced periods
  always_comb begin
    assume (cfg.robo_gi < 13'd4);
  end

  nks_cae #(
      .ACCESS_REGIONS(3),
      .TM_REGIONS    (2),
      .LINE_W        (8),
      .AU_SHIFT      (2),
      .FILTER_CYCLES (2),
      .PHASE_LIMIT   (16),
      .SLOT_CYCLES    (8),
      .PRS_CYCLES     (2),
      .QUEUE_DEPTH    (2),
      .GAP_CYCLES     (2),
      .START_ALLOWANCE(2),
      .SACK_SAMPLES   (1),
      .END_LEAD       (1)
  ) u_cae (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .tm_table           (tm_table),
      .lfsr_load          (lfsr_load),
      .desc_valid         (desc_valid),
      .desc_ready         (),
      .desc               (desc),
      .abort_valid        (abort_valid),
      .abort_tag          (abort_tag),
      .bits_frame_valid   (),
      .bits_frame_ready   (bits_frame_ready),
      .map_frame_valid    (),
      .map_frame_ready    (map_frame_ready),
      .frame_tok          (),
      .fc_req             (),
      .fc_rsp             (fc_rsp),
      .shaper_cmd_valid   (),
      .shaper_cmd_ready   (shaper_cmd_ready),
      .shaper_cmd         (),
      .shaper_tx_active   (shaper_tx_active),
      .preamble_ready     (preamble_ready),
      .map_status_valid   (map_status_valid),
      .map_status_frame_id(map_status_frame_id),
      .map_status_underrun(map_status_underrun),
      .cs_busy            (cs_busy),
      .prs_detect         (prs_detect),
      .prs_slot           (),
      .rx_frame_end       (rx_frame_end),
      .rx_frame_end_id    (rx_frame_end_id),
      .rx_frame_valid     (rx_frame_valid),
      .rx_frame_tok       (rx_frame_tok),
      .rx_frame_fc        (rx_frame_fc),
      .sack_valid         (sack_valid),
      .sack_status        (sack_status),
      .tx_status_valid    (),
      .tx_status_ready    (tx_status_ready),
      .tx_status          (),
      .mains_zc           (mains_zc),
      .line_start         (),
      .tm_region_valid    (),
      .tm_region          (),
      .tx_in_flight       (),
      .status             (),
      .line_lost          (),
      .tx_underrun        (),
      .tx_sack            (),
      .backoff_bpc        (),
      .backoff_deferral   (),
      .backoff_count      (),
      .backoff_held       (),
      .afe_tx_en          (),
      .afe_rx_en          ()
  );

endmodule
