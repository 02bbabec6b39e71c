// Channel-access timing: line timer and the access and tone-map region tables.
module nks_cae_timing #(
    parameter  type         host_cfg_t     = nks_pkg::host_cfg_t,
    parameter  int unsigned ACCESS_REGIONS = nks_pkg::NUM_ACCESS_REGIONS,
    parameter  int unsigned TM_REGIONS     = nks_pkg::NUM_TM_REGIONS,
    parameter  int unsigned LINE_W         = 24,
    parameter  int unsigned BP_W           = LINE_W + 2,
    parameter  int unsigned ACC_DATA_W     = 10,
    parameter  int unsigned AU_SHIFT       = 12,
    parameter  int unsigned FILTER_CYCLES  = 4096,
    parameter  int unsigned PHASE_LIMIT    = 4096,
    localparam int unsigned TM_IDX_W       = (TM_REGIONS > 1) ? $clog2(TM_REGIONS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Host settings
    input host_cfg_t cfg,
    input logic      mains_zc,

    // Line cycle and beacon period
    output logic              running,
    output logic [  BP_W-1:0] bp_pos,
    output logic [  BP_W-1:0] bp_len,
    output logic              bp_start,
    output logic              line_start,
    output logic              line_locked,
    output logic              line_free,
    output logic              line_lost,
    output logic [LINE_W-1:0] line_period,

    // Access region now and the captured access table
    output logic [               1:0]                 acc_kind,
    output logic [               7:0]                 acc_link,
    output logic [          BP_W-1:0]                 acc_left,
    output logic [ACCESS_REGIONS-1:0]                 acc_eff,
    output logic [ACCESS_REGIONS-1:0][      BP_W-1:0] acc_table_start,
    output logic [ACCESS_REGIONS-1:0][ACC_DATA_W-1:0] acc_table_data,

    // Tone-map region now
    output logic                      tm_in_region,
    output logic [      TM_IDX_W-1:0] tm_index,
    output logic [nks_pkg::MAP_W-1:0] tm_map,
    output logic [          BP_W-1:0] tm_left,

    // Tone-map table captured for this line cycle
    output logic [TM_REGIONS-1:0]                     tone_eff,
    output logic [TM_REGIONS-1:0][          BP_W-1:0] tone_table_start,
    output logic [TM_REGIONS-1:0][nks_pkg::MAP_W-1:0] tone_table_data
);

  import nks_pkg::*;

  localparam int unsigned ACC_IDX_W = (ACCESS_REGIONS > 1) ? $clog2(ACCESS_REGIONS) : 1;

  localparam logic [1:0] KIND_STAY_OUT = 2'd3;

  // ---------------------------------------------------------------------------
  // LINE TIMER
  // ---------------------------------------------------------------------------
  logic [BP_W-1:0] line_pos;
  logic [BP_W-1:0] line_len;
  logic            line_crossing;

  nks_cae_line #(
      .LINE_W       (LINE_W),
      .FILTER_CYCLES(FILTER_CYCLES),
      .PHASE_LIMIT  (PHASE_LIMIT)
  ) u_line (
      .clk         (clk),
      .rst_n       (rst_n),
      .mains_zc    (mains_zc),
      .line_cfg    (LINE_W'(cfg.line_cfg)),
      .running     (running),
      .bp_pos      (bp_pos),
      .bp_len      (bp_len),
      .bp_start    (bp_start),
      .line_pos    (line_pos),
      .line_len    (line_len),
      .line_start  (line_start),
      .crossing    (line_crossing),
      .locked      (line_locked),
      .free_running(line_free),
      .line_lost   (line_lost),
      .line_period (line_period)
  );

  // ---------------------------------------------------------------------------
  // REGION TABLES
  // ---------------------------------------------------------------------------
  logic [ACCESS_REGIONS-1:0]                 acc_valid_in;
  logic [ACCESS_REGIONS-1:0][          11:0] acc_start_in;
  logic [ACCESS_REGIONS-1:0][ACC_DATA_W-1:0] acc_data_in;
  logic [    TM_REGIONS-1:0]                 tm_valid_in;
  logic [    TM_REGIONS-1:0][          11:0] tm_start_in;
  logic [    TM_REGIONS-1:0][     MAP_W-1:0] tm_data_in;

  always_comb begin
    for (int i = 0; i < ACCESS_REGIONS; i++) begin
      acc_valid_in[i] = cfg.access_region[i].valid;
      acc_start_in[i] = cfg.access_region[i].start;
      acc_data_in[i]  = {cfg.access_region[i].link, cfg.access_region[i].kind};
    end
    for (int i = 0; i < TM_REGIONS; i++) begin
      tm_valid_in[i] = cfg.tm_region[i].valid;
      tm_start_in[i] = cfg.tm_region[i].start;
      tm_data_in[i]  = cfg.tm_region[i].map;
    end
  end

  // Access regions in the beacon period
  logic                  acc_in_region;
  logic [ ACC_IDX_W-1:0] acc_index;
  logic [ACC_DATA_W-1:0] acc_data;
  logic [      BP_W-1:0] acc_seg_len;

  nks_cae_region #(
      .ENTRIES (ACCESS_REGIONS),
      .DATA_W  (ACC_DATA_W),
      .BP_W    (BP_W),
      .AU_SHIFT(AU_SHIFT)
  ) u_access (
      .clk        (clk),
      .rst_n      (rst_n),
      .running    (running),
      .pos        (bp_pos),
      .len        (bp_len),
      .entry_valid(acc_valid_in),
      .entry_start(acc_start_in),
      .entry_data (acc_data_in),
      .in_region  (acc_in_region),
      .index      (acc_index),
      .data       (acc_data),
      .left       (acc_left),
      .seg_len    (acc_seg_len),
      .table_eff  (acc_eff),
      .table_start(acc_table_start),
      .table_data (acc_table_data)
  );

  assign acc_kind = acc_in_region ? acc_data[1:0] : KIND_STAY_OUT;
  assign acc_link = acc_data[9:2];

  // Tone-map regions in the line cycle
  logic [BP_W-1:0] tm_seg_len;

  nks_cae_region #(
      .ENTRIES (TM_REGIONS),
      .DATA_W  (MAP_W),
      .BP_W    (BP_W),
      .AU_SHIFT(AU_SHIFT)
  ) u_tone (
      .clk        (clk),
      .rst_n      (rst_n),
      .running    (running),
      .pos        (line_pos),
      .len        (line_len),
      .entry_valid(tm_valid_in),
      .entry_start(tm_start_in),
      .entry_data (tm_data_in),
      .in_region  (tm_in_region),
      .index      (tm_index),
      .data       (tm_map),
      .left       (tm_left),
      .seg_len    (tm_seg_len),
      .table_eff  (tone_eff),
      .table_start(tone_table_start),
      .table_data (tone_table_data)
  );

  // Outputs that the engine does not use
  logic unused;

  assign unused = ^{
      line_crossing,
      acc_index,
      acc_seg_len,
      tm_seg_len,
      cfg
  };

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
`ifndef FORMAL
  a_positions_in_period :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> bp_pos < bp_len && line_pos < line_len);

  a_no_region_before_start :
  assert property (@(posedge clk) disable iff (!rst_n) !running |-> acc_kind == KIND_STAY_OUT && !tm_in_region);

  a_tone_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) tm_in_region |-> 32'(tm_index) < TM_REGIONS);

  a_access_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) acc_in_region |-> 32'(acc_index) < ACCESS_REGIONS);
`endif
`endif

endmodule
