// Tone-map estimator with its struct ports flattened for the C++ harness.
module nks_tonemap_tb_top
  import nks_pkg::*;
  import nks_tonemap_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              cfg_enable,
    input logic [             AVERAGE_W-1:0] cfg_average_log2,
    input logic [              MARGIN_W-1:0] cfg_margin,
    input logic [ NUM_CODES*THRESHOLD_W-1:0] cfg_threshold,
    input logic [(NUM_RATES-1)*OFFSET_W-1:0] cfg_rate_offset,
    input logic [             NUM_RATES-1:0] cfg_rate_enable,

    input logic                   sound_valid,
    input logic [  CARRIER_W-1:0] sound_carrier,
    input logic [    ERROR_W-1:0] sound_error,
    input logic                   sound_last,
    input logic [ FRAME_ID_W-1:0] sound_frame_id,
    input logic [            2:0] sound_kind,
    input logic [SYM_COUNT_W-1:0] sound_sym_idx,
    input logic                   sound_erased,
    input logic                   sound_band,

    input logic                tm_region_valid,
    input logic [REGION_W-1:0] tm_region,

    input  logic                   cmd_valid,
    output logic                   cmd_ready,
    input  logic                   cmd_kind,
    input  logic [NUM_REGIONS-1:0] cmd_regions,
    output logic                   busy,

    input  logic                   rd_valid,
    input  logic [   REGION_W-1:0] rd_region,
    input  logic [    GROUP_W-1:0] rd_group,
    output logic                   rd_ready,
    output logic                   rsp_valid,
    output logic [            1:0] rsp_rate,
    output logic [      LANES-1:0] rsp_seen,
    output logic [    4*LANES-1:0] rsp_codes,
    output logic [SNR_W*LANES-1:0] rsp_snr,

    input  logic [  REGION_W-1:0] probe_region,
    output logic [   COUNT_W-1:0] probe_count,
    output logic                  probe_full,
    output logic                  probe_evaluated,
    output logic [           1:0] probe_rate,
    output logic [    BITS_W-1:0] probe_bits,
    output logic [ SNR_SUM_W-1:0] probe_snr_sum,
    output logic [CARRIERS_W-1:0] probe_carriers,
    output logic                  probe_band,
    output logic                  probe_band_refused
);

  tonemap_cfg_t                      cfg;
  sym_tok_t                          sound_tok;
  tonemap_cmd_t                      cmd;
  tonemap_rd_req_t                   rd_req;
  tonemap_rd_rsp_t                   rd_rsp;
  tonemap_region_t [NUM_REGIONS-1:0] region_result;

  always_comb begin
    cfg = '0;
    cfg.enable = cfg_enable;
    cfg.average_log2 = cfg_average_log2;
    cfg.margin = cfg_margin;
    cfg.threshold = cfg_threshold;
    cfg.rate_offset = cfg_rate_offset;
    cfg.rate_enable = cfg_rate_enable;

    sound_tok = '0;
    sound_tok.frame_id = sound_frame_id;
    sound_tok.kind = sym_kind_e'(sound_kind);
    sound_tok.sym_idx = sound_sym_idx;
    sound_tok.erased = sound_erased;
    sound_tok.band = band_e'(sound_band);
    sound_tok.last = sound_last;

    cmd = '0;
    cmd.kind = cmd_kind_e'(cmd_kind);
    cmd.regions = cmd_regions;

    rd_req = '0;
    rd_req.valid = rd_valid;
    rd_req.region = rd_region;
    rd_req.group = rd_group;
  end

  nks_tonemap u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .sound_valid    (sound_valid),
      .sound_carrier  (sound_carrier),
      .sound_error    (sound_error),
      .sound_last     (sound_last),
      .sound_tok      (sound_tok),
      .tm_region_valid(tm_region_valid),
      .tm_region      (tm_region),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd            (cmd),
      .busy           (busy),
      .rd_req         (rd_req),
      .rd_ready       (rd_ready),
      .rd_rsp         (rd_rsp),
      .region_result  (region_result)
  );

  always_comb begin
    rsp_valid = rd_rsp.valid;
    rsp_rate  = rd_rsp.rate;
    for (int lane = 0; lane < LANES; lane++) begin
      rsp_seen[lane] = rd_rsp.lane[lane].seen;
      rsp_codes[4*lane+:4] = rd_rsp.lane[lane].code;
      rsp_snr[SNR_W*lane+:SNR_W] = rd_rsp.lane[lane].snr;
    end
    probe_count = region_result[probe_region].count;
    probe_full = region_result[probe_region].full;
    probe_evaluated = region_result[probe_region].evaluated;
    probe_rate = region_result[probe_region].rate;
    probe_bits = region_result[probe_region].bits;
    probe_snr_sum = region_result[probe_region].snr_sum;
    probe_carriers = region_result[probe_region].carriers;
    probe_band = region_result[probe_region].band;
    probe_band_refused = region_result[probe_region].band_refused;
  end

endmodule
