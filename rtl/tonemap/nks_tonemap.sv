// Tone-map estimator: per-region SNR from sound symbols, bit loading and rate choice.
module nks_tonemap #(
    parameter type sym_tok_t        = nks_pkg::sym_tok_t,
    parameter type tonemap_cfg_t    = nks_tonemap_pkg::tonemap_cfg_t,
    parameter type tonemap_cmd_t    = nks_tonemap_pkg::tonemap_cmd_t,
    parameter type tonemap_rd_req_t = nks_tonemap_pkg::tonemap_rd_req_t,
    parameter type tonemap_rd_rsp_t = nks_tonemap_pkg::tonemap_rd_rsp_t,
    parameter type tonemap_region_t = nks_tonemap_pkg::tonemap_region_t
) (
    input logic clk,
    input logic rst_n,

    input tonemap_cfg_t cfg,

    // Sound errors from the channel estimator
    input logic                                    sound_valid,
    input logic     [      nks_pkg::CARRIER_W-1:0] sound_carrier,
    input logic     [nks_tonemap_pkg::ERROR_W-1:0] sound_error,
    input logic                                    sound_last,
    input sym_tok_t                                sound_tok,

    // Tone-map region from the channel-access engine
    input logic                                 tm_region_valid,
    input logic [nks_tonemap_pkg::REGION_W-1:0] tm_region,

    // Commands
    input  logic         cmd_valid,
    output logic         cmd_ready,
    input  tonemap_cmd_t cmd,
    output logic         busy,

    // Carrier results
    input  tonemap_rd_req_t rd_req,
    output logic            rd_ready,
    output tonemap_rd_rsp_t rd_rsp,

    // Region results
    output tonemap_region_t [nks_tonemap_pkg::NUM_REGIONS-1:0] region_result
);

  import nks_pkg::*;
  import nks_tonemap_pkg::*;

  typedef enum logic [1:0] {
    CMD_IDLE  = 2'd0,
    CMD_WAIT  = 2'd1,  // a masked symbol is still in the pipeline
    CMD_SWEEP = 2'd2,
    CMD_WALK  = 2'd3
  } cmd_state_e;

  // ---------------------------------------------------------------------------
  // SYMBOL DECISION
  // ---------------------------------------------------------------------------
  logic                                      open;  // between a symbol's first and last beat
  logic                                      open_accumulate;
  logic       [   REGION_W-1:0]              open_region;
  logic                                      capture_valid;
  logic       [ FRAME_ID_W-1:0]              capture_frame;
  logic       [   REGION_W-1:0]              capture_region;
  logic       [NUM_REGIONS-1:0][COUNT_W-1:0] count;
  logic       [NUM_REGIONS-1:0]              full;
  band_e      [NUM_REGIONS-1:0]              region_band;
  logic       [NUM_REGIONS-1:0]              band_refused;
  logic       [NUM_REGIONS-1:0]              cmd_mask;
  cmd_state_e                                cmd_state;
  logic                                      first_beat;
  logic                                      new_capture;
  logic                                      symbol_valid;
  logic       [   REGION_W-1:0]              symbol_region;
  logic                                      symbol_eligible;
  logic                                      symbol_band_ok;
  logic                                      symbol_accumulate;
  logic                                      beat_accumulate;
  logic       [   REGION_W-1:0]              beat_region;
  logic                                      clear_done;

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_full
    assign full[r] = count[r] >= (COUNT_W'(1) << cfg.average_log2);
  end

  assign first_beat = sound_valid && !open;
  assign new_capture = sound_tok.sym_idx == '0 || sound_tok.frame_id != capture_frame || !capture_valid;
  assign symbol_valid = new_capture ? tm_region_valid : capture_valid;
  assign symbol_region = new_capture ? tm_region : capture_region;

  // The first symbol after a clear sets the band of the region's average.
  // A symbol of the other band is refused, because its carriers differ and
  // a carrier missed by some symbols of an average would read high.
  always_comb begin
    symbol_eligible = cfg.enable && sound_tok.kind == SYM_SOUND && !sound_tok.erased && symbol_valid &&
                      !full[symbol_region] && !(busy && cmd_mask[symbol_region]);
    symbol_band_ok = count[symbol_region] == '0 || region_band[symbol_region] == sound_tok.band;
    symbol_accumulate = symbol_eligible && symbol_band_ok;
  end

  assign beat_accumulate = first_beat ? symbol_accumulate : open_accumulate;
  assign beat_region = first_beat ? symbol_region : open_region;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      open_accumulate <= 1'b0;
      open_region <= '0;
      capture_valid <= 1'b0;
      capture_frame <= '0;
      capture_region <= '0;
    end else if (sound_valid) begin
      open <= !sound_last;
      if (first_beat) begin
        open_accumulate <= symbol_accumulate;
        open_region <= symbol_region;
        capture_valid <= symbol_valid;
        capture_frame <= sound_tok.frame_id;
        capture_region <= symbol_region;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      region_band <= {NUM_REGIONS{BAND_30M}};
      band_refused <= '0;
    end else begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (clear_done && cmd_mask[r]) begin
          count[r] <= '0;
          region_band[r] <= BAND_30M;
          band_refused[r] <= 1'b0;
        end else if (first_beat && symbol_region == REGION_W'(r)) begin
          if (symbol_accumulate) begin
            count[r] <= count[r] + 1'b1;
            region_band[r] <= sound_tok.band;
          end
          if (symbol_eligible && !symbol_band_ok) begin
            band_refused[r] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BEAT STAGE
  // ---------------------------------------------------------------------------
  logic                   beat_valid;
  logic [WORD_ADDR_W-1:0] beat_addr;
  logic [     LANE_W-1:0] beat_lane;
  logic [      LOG_W-1:0] beat_log;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= sound_valid && beat_accumulate;
    end
  end

  always_ff @(posedge clk) begin
    beat_addr <= {beat_region, sound_carrier[CARRIER_W-1:LANE_W]};
    beat_lane <= sound_carrier[LANE_W-1:0];
    beat_log  <= log_noise(sound_error);
  end

  // ---------------------------------------------------------------------------
  // COMMANDS
  // ---------------------------------------------------------------------------
  cmd_kind_e                   cmd_kind;
  logic      [NUM_REGIONS-1:0] remaining;
  logic      [   REGION_W-1:0] work_region;
  logic      [    GROUP_W-1:0] sweep_group;
  logic                        sweep_valid;
  logic                        sweep_taken;
  logic      [NUM_REGIONS-1:0] regions_in_flight;
  logic                        start_ok;
  logic                        scan_idle;
  logic                        scan_start;
  logic                        scan_done;
  logic                        cmd_take;

  assign busy = cmd_state != CMD_IDLE;
  assign cmd_ready = !busy;
  assign cmd_take = cmd_valid && cmd_ready;

  always_comb begin
    work_region = '0;
    for (int r = NUM_REGIONS - 1; r >= 0; r--) begin
      if (remaining[r]) begin
        work_region = REGION_W'(r);
      end
    end
  end

  assign start_ok = !(open && open_accumulate && cmd_mask[open_region]) && (regions_in_flight & cmd_mask) == '0;
  assign sweep_valid = cmd_state == CMD_SWEEP && remaining != '0;
  assign clear_done = cmd_state == CMD_SWEEP && remaining == '0;
  assign scan_start = cmd_state == CMD_WALK && scan_idle && !scan_done && remaining != '0;

  // Reset leaves the store unknown, so it starts a clear of every region.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state <= CMD_WAIT;
      cmd_kind <= CMD_CLEAR;
      cmd_mask <= '1;
      remaining <= '1;
      sweep_group <= '0;
    end else begin
      unique case (cmd_state)
        CMD_IDLE: begin
          if (cmd_take) begin
            cmd_state <= CMD_WAIT;
            cmd_kind <= cmd.kind;
            cmd_mask <= cmd.regions;
            remaining <= cmd.regions;
            sweep_group <= '0;
          end
        end
        CMD_WAIT: begin
          if (start_ok) begin
            cmd_state <= (cmd_kind == CMD_CLEAR) ? CMD_SWEEP : CMD_WALK;
          end
        end
        CMD_SWEEP: begin
          if (remaining == '0) begin
            cmd_state <= CMD_IDLE;
          end else if (sweep_taken) begin
            sweep_group <= sweep_group + 1'b1;
            if (sweep_group == '1) begin
              remaining[work_region] <= 1'b0;
            end
          end
        end
        default: begin
          if (scan_done) begin
            remaining[work_region] <= 1'b0;
          end else if (remaining == '0 && scan_idle) begin
            cmd_state <= CMD_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // STORE AND WALK
  // ---------------------------------------------------------------------------
  logic                         read_take;
  logic       [WORD_ADDR_W-1:0] read_addr;
  logic                         scan_valid;
  logic       [WORD_ADDR_W-1:0] scan_addr;
  logic                         scan_taken;
  logic                         read_word_valid;
  logic                         scan_word_valid;
  word_t                        word;
  code_rate_e                   done_rate;
  logic       [     BITS_W-1:0] done_bits;
  logic       [  SNR_SUM_W-1:0] done_snr_sum;
  logic       [ CARRIERS_W-1:0] done_carriers;

  assign rd_ready  = !busy && !beat_valid;
  assign read_take = rd_req.valid && rd_ready;
  assign read_addr = {rd_req.region, rd_req.group};

  nks_tonemap_store u_store (
      .clk              (clk),
      .rst_n            (rst_n),
      .beat_valid       (beat_valid),
      .beat_addr        (beat_addr),
      .beat_lane        (beat_lane),
      .beat_log         (beat_log),
      .read_valid       (read_take),
      .read_addr        (read_addr),
      .scan_valid       (scan_valid),
      .scan_addr        (scan_addr),
      .scan_taken       (scan_taken),
      .sweep_valid      (sweep_valid),
      .sweep_addr       ({work_region, sweep_group}),
      .sweep_taken      (sweep_taken),
      .read_word_valid  (read_word_valid),
      .scan_word_valid  (scan_word_valid),
      .word             (word),
      .regions_in_flight(regions_in_flight)
  );

  nks_tonemap_scan #(
      .tonemap_cfg_t(tonemap_cfg_t)
  ) u_scan (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .start        (scan_start),
      .start_region (work_region),
      .idle         (scan_idle),
      .scan_valid   (scan_valid),
      .scan_addr    (scan_addr),
      .scan_taken   (scan_taken),
      .word_valid   (scan_word_valid),
      .word         (word),
      .done         (scan_done),
      .done_rate    (done_rate),
      .done_bits    (done_bits),
      .done_snr_sum (done_snr_sum),
      .done_carriers(done_carriers)
  );

  // ---------------------------------------------------------------------------
  // REGION RESULTS
  // ---------------------------------------------------------------------------
  logic       [NUM_REGIONS-1:0]                 evaluated;
  code_rate_e [NUM_REGIONS-1:0]                 rate;
  logic       [NUM_REGIONS-1:0][    BITS_W-1:0] bits;
  logic       [NUM_REGIONS-1:0][ SNR_SUM_W-1:0] snr_sum;
  logic       [NUM_REGIONS-1:0][CARRIERS_W-1:0] carriers;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evaluated <= '0;
      rate <= {NUM_REGIONS{RATE_1_2}};
      bits <= '0;
      snr_sum <= '0;
      carriers <= '0;
    end else begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (clear_done && cmd_mask[r]) begin
          evaluated[r] <= 1'b0;
          rate[r] <= RATE_1_2;
          bits[r] <= '0;
          snr_sum[r] <= '0;
          carriers[r] <= '0;
        end else if (scan_done && work_region == REGION_W'(r)) begin
          evaluated[r] <= 1'b1;
          rate[r] <= done_rate;
          bits[r] <= done_bits;
          snr_sum[r] <= done_snr_sum;
          carriers[r] <= done_carriers;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region_result[r] = '0;
      region_result[r].count = count[r];
      region_result[r].full = count[r] == (COUNT_W'(1) << cfg.average_log2);
      region_result[r].evaluated = evaluated[r];
      region_result[r].rate = rate[r];
      region_result[r].bits = bits[r];
      region_result[r].snr_sum = snr_sum[r];
      region_result[r].carriers = carriers[r];
      region_result[r].band = region_band[r];
      region_result[r].band_refused = band_refused[r];
    end
  end

  // ---------------------------------------------------------------------------
  // READ RESPONSE
  // ---------------------------------------------------------------------------
  logic       [REGION_W-1:0] read_region_1;
  logic       [REGION_W-1:0] read_region_2;
  code_rate_e                read_rate;
  carrier_t   [   LANES-1:0] read_carriers;

  always_ff @(posedge clk) begin
    read_region_1 <= rd_req.region;
    read_region_2 <= read_region_1;
  end

  assign read_rate = rate[read_region_2];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      read_carriers[lane] = evaluate_carrier(word[lane], cfg.average_log2, cfg.margin, cfg.threshold, cfg.rate_offset);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rsp <= '0;
    end else begin
      rd_rsp <= '0;
      rd_rsp.valid <= read_word_valid;
      if (read_word_valid) begin
        rd_rsp.rate <= read_rate;
        for (int lane = 0; lane < LANES; lane++) begin
          rd_rsp.lane[lane].seen <= read_carriers[lane].seen;
          rd_rsp.lane[lane].code <= rate_code(read_carriers[lane].code, read_rate);
          rd_rsp.lane[lane].snr  <= read_carriers[lane].snr;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // Token fields that this unit does not use
  logic unused;

  assign unused = ^{sound_tok};

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd));

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req.valid && !rd_ready |=> rd_req.valid && $stable(rd_req));

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) read_take |-> ##3 rd_rsp.valid);

  a_response_was_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp.valid |-> $past(read_take, 3));

  a_sound_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      sound_valid
  ) && (!sound_valid || !$isunknown(
      {sound_carrier, sound_error, sound_last}
  )));

  a_no_read_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !read_take && !cmd_ready);

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_count_check
    a_count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count[r] <= COUNT_W'(2 ** (AVERAGE_W + 4)));
  end

  // A command works only on regions with no beat in flight.
  a_work_isolated :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_state == CMD_SWEEP || cmd_state == CMD_WALK) |-> (regions_in_flight & cmd_mask) == '0);

  // Checked from the second edge in reset, because the first edge is what resets the flops.
  a_ports_closed_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !cmd_ready && !rd_ready && !rd_rsp.valid);

endmodule
