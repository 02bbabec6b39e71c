// Evaluation walk of one region: bit totals at each rate, SNR sum and the rate choice.
module nks_tonemap_scan #(
    parameter type tonemap_cfg_t = nks_tonemap_pkg::tonemap_cfg_t
) (
    input logic clk,
    input logic rst_n,

    input tonemap_cfg_t cfg,

    // Start of a region walk
    input  logic                                 start,
    input  logic [nks_tonemap_pkg::REGION_W-1:0] start_region,
    output logic                                 idle,

    // Store reads
    output logic                                                      scan_valid,
    output logic                   [nks_tonemap_pkg::WORD_ADDR_W-1:0] scan_addr,
    input  logic                                                      scan_taken,
    input  logic                                                      word_valid,
    input  nks_tonemap_pkg::word_t                                    word,

    // Result of the walk, one cycle
    output logic                                                  done,
    output nks_pkg::code_rate_e                                   done_rate,
    output logic                [    nks_tonemap_pkg::BITS_W-1:0] done_bits,
    output logic                [ nks_tonemap_pkg::SNR_SUM_W-1:0] done_snr_sum,
    output logic                [nks_tonemap_pkg::CARRIERS_W-1:0] done_carriers
);

  import nks_pkg::*;
  import nks_tonemap_pkg::*;

  localparam int unsigned LANE_BITS_W = $clog2(LANES * 12 + 1);
  localparam int unsigned LANE_SNR_W = SNR_W + LANE_W;
  localparam int unsigned LANE_SEEN_W = LANE_W + 1;

  typedef enum logic [2:0] {
    SCAN_IDLE   = 3'd0,
    SCAN_READ   = 3'd1,
    SCAN_DRAIN  = 3'd2,
    SCAN_WEIGH  = 3'd3,
    SCAN_CHOOSE = 3'd4
  } scan_state_e;

  scan_state_e                state;
  logic        [REGION_W-1:0] region;
  logic        [ GROUP_W-1:0] group;
  logic        [   GROUP_W:0] words_left;  // words read but not yet summed

  // ---------------------------------------------------------------------------
  // WALK
  // ---------------------------------------------------------------------------
  assign idle = state == SCAN_IDLE;
  assign scan_valid = state == SCAN_READ;
  assign scan_addr = {region, group};

  logic sum_valid;
  logic total_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state  <= SCAN_IDLE;
      region <= '0;
      group  <= '0;
    end else begin
      unique case (state)
        SCAN_IDLE: begin
          if (start) begin
            state  <= SCAN_READ;
            region <= start_region;
            group  <= '0;
          end
        end
        SCAN_READ: begin
          if (scan_taken) begin
            group <= group + 1'b1;
            if (group == '1) begin
              state <= SCAN_DRAIN;
            end
          end
        end
        SCAN_DRAIN: begin
          if (words_left == '0 && !word_valid && !sum_valid && !total_valid) begin
            state <= SCAN_WEIGH;
          end
        end
        SCAN_WEIGH: state <= SCAN_CHOOSE;
        default: state <= SCAN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_left <= '0;
    end else if (scan_taken && !word_valid) begin
      words_left <= words_left + 1'b1;
    end else if (!scan_taken && word_valid) begin
      words_left <= words_left - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // CARRIER CODES
  // ---------------------------------------------------------------------------
  carrier_t [LANES-1:0] carriers;
  logic                 carriers_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carriers_valid <= 1'b0;
    end else begin
      carriers_valid <= word_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      carriers[lane] <= evaluate_carrier(word[lane], cfg.average_log2, cfg.margin, cfg.threshold, cfg.rate_offset);
    end
  end

  // ---------------------------------------------------------------------------
  // WORD SUMS
  // ---------------------------------------------------------------------------
  logic [  NUM_RATES-1:0][LANE_BITS_W-1:0] lane_bits;
  logic [ LANE_SNR_W-1:0]                  lane_snr;
  logic [LANE_SEEN_W-1:0]                  lane_seen;
  logic [  NUM_RATES-1:0][LANE_BITS_W-1:0] word_bits;
  logic [ LANE_SNR_W-1:0]                  word_snr;
  logic [LANE_SEEN_W-1:0]                  word_seen;

  assign sum_valid = carriers_valid;

  always_comb begin
    lane_bits = '0;
    lane_snr  = '0;
    lane_seen = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int q = 0; q < NUM_RATES; q++) begin
        lane_bits[q] = lane_bits[q] + LANE_BITS_W'(tm_bits(carriers[lane].code[q]));
      end
      lane_snr  = lane_snr + LANE_SNR_W'(carriers[lane].snr);
      lane_seen = lane_seen + LANE_SEEN_W'(carriers[lane].seen);
    end
  end

  always_ff @(posedge clk) begin
    word_bits <= lane_bits;
    word_snr  <= lane_snr;
    word_seen <= lane_seen;
  end

  // ---------------------------------------------------------------------------
  // REGION TOTALS
  // ---------------------------------------------------------------------------
  logic [ NUM_RATES-1:0][BITS_W-1:0] total_bits;
  logic [ SNR_SUM_W-1:0]             total_snr;
  logic [CARRIERS_W-1:0]             total_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_valid <= 1'b0;
    end else begin
      total_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (state == SCAN_IDLE) begin
      total_bits <= '0;
      total_snr  <= '0;
      total_seen <= '0;
    end else if (total_valid) begin
      for (int q = 0; q < NUM_RATES; q++) begin
        total_bits[q] <= total_bits[q] + BITS_W'(word_bits[q]);
      end
      total_snr  <= total_snr + SNR_SUM_W'(word_snr);
      total_seen <= total_seen + CARRIERS_W'(word_seen);
    end
  end

  // ---------------------------------------------------------------------------
  // RATE CHOICE
  // ---------------------------------------------------------------------------
  logic                [NUM_RATES-1:0][THROUGHPUT_W-1:0] throughput;
  nks_pkg::code_rate_e                                   best;
  logic                [   BITS_W-1:0]                   best_bits;

  always_ff @(posedge clk) begin
    if (state == SCAN_WEIGH) begin
      throughput[0] <= THROUGHPUT_W'(total_bits[0]) * THROUGHPUT_W'(WEIGHT_HALF);
      throughput[1] <= THROUGHPUT_W'(total_bits[1]) * THROUGHPUT_W'(WEIGHT_16_21);
      throughput[2] <= THROUGHPUT_W'(total_bits[2]) * THROUGHPUT_W'(WEIGHT_8_9);
    end
  end

  // Ties keep the lower rate
  always_comb begin
    logic                    found;
    logic [THROUGHPUT_W-1:0] most;
    found = 1'b0;
    most  = '0;
    best  = RATE_1_2;
    for (int q = 0; q < NUM_RATES; q++) begin
      if (cfg.rate_enable[q] && (!found || throughput[q] > most)) begin
        found = 1'b1;
        most  = throughput[q];
        best  = code_rate_e'(q);
      end
    end
  end

  always_comb begin
    unique case (best)
      RATE_16_21: best_bits = total_bits[1];
      RATE_8_9:   best_bits = total_bits[2];
      default:    best_bits = total_bits[0];
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= state == SCAN_CHOOSE;
    end
  end

  always_ff @(posedge clk) begin
    if (state == SCAN_CHOOSE) begin
      done_rate     <= best;
      done_bits     <= best_bits;
      done_snr_sum  <= total_snr;
      done_carriers <= total_seen;
    end
  end

  // Field that only the symbol decision uses
  logic unused;

  assign unused = cfg.enable;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == SCAN_IDLE);

  a_word_was_read :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> words_left != '0 || scan_taken);

  a_walk_ends :
  assert property (@(posedge clk) disable iff (!rst_n) state == SCAN_DRAIN |-> ##[1:8] state == SCAN_WEIGH);

endmodule
