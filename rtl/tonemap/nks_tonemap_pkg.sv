// Types and carrier arithmetic of the tone-map estimator.
package nks_tonemap_pkg;

  // ---------------------------------------------------------------------------
  // DIMENSIONS
  // ---------------------------------------------------------------------------
  localparam int NUM_REGIONS = nks_pkg::NUM_TM_REGIONS;
  localparam int REGION_W = $clog2(NUM_REGIONS);
  localparam int LANES = 4;  // carriers a store word
  localparam int LANE_W = $clog2(LANES);
  localparam int GROUP_W = nks_pkg::CARRIER_W - LANE_W;
  localparam int WORD_ADDR_W = REGION_W + GROUP_W;
  // The host unit imports this package for the port types only.
  // verilator lint_off UNUSEDPARAM
  localparam int WORDS = 2 ** WORD_ADDR_W;
  // verilator lint_on UNUSEDPARAM
  localparam int SUM_W = 15;  // 128 symbols of 255
  localparam int POWER_W = 9;  // 255 + 16 log2(128), with the rounding of 127 additions
  localparam int LOG_W = 8;
  localparam int ERROR_W = 8;
  localparam int SNR_W = 9;
  localparam int EXCESS_W = SNR_W + 2;  // signed
  localparam int THRESHOLD_W = 9;
  localparam int OFFSET_W = 8;
  localparam int MARGIN_W = 8;
  localparam int AVERAGE_W = 3;
  localparam int NUM_RATES = 3;
  localparam int NUM_CODES = 8;
  localparam int COUNT_W = 8;
  localparam int BITS_W = 15;
  localparam int SNR_SUM_W = 20;
  localparam int CARRIERS_W = nks_pkg::CARRIER_W + 1;
  localparam int SNR_TOP = 288;  // 22 bits of signal energy less the float's 4, in sixteenths
  localparam int LOUD_W = POWER_W + 2;  // signed

  // Throughput weights 126 R: 63 at 1/2, 96 at 16/21, 112 at 8/9
  // verilator lint_off UNUSEDPARAM
  localparam int THROUGHPUT_W = BITS_W + 7;
  localparam int WEIGHT_HALF = 63;
  localparam int WEIGHT_16_21 = 96;
  localparam int WEIGHT_8_9 = 112;
  // verilator lint_on UNUSEDPARAM

  // ---------------------------------------------------------------------------
  // STORE WORD
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic seen;
    logic [SUM_W-1:0] sum;  // l summed
    logic [POWER_W-1:0] power;  // 16 log2 of the error energies summed
  } lane_t;

  typedef lane_t [LANES-1:0] word_t;

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic enable;
    logic [AVERAGE_W-1:0] average_log2;
    logic [MARGIN_W-1:0] margin;
    logic [NUM_CODES-1:0][THRESHOLD_W-1:0] threshold;  // [i] for code i + 1
    logic [NUM_RATES-2:0][OFFSET_W-1:0] rate_offset;  // [0] at 16/21, [1] at 8/9
    logic [NUM_RATES-1:0] rate_enable;
  } tonemap_cfg_t;

  typedef enum logic [0:0] {
    CMD_CLEAR    = 1'b0,
    CMD_EVALUATE = 1'b1
  } cmd_kind_e;

  typedef struct packed {
    cmd_kind_e kind;
    logic [NUM_REGIONS-1:0] regions;
  } tonemap_cmd_t;

  typedef struct packed {
    logic valid;
    logic [REGION_W-1:0] region;
    logic [GROUP_W-1:0] group;
  } tonemap_rd_req_t;

  typedef struct packed {
    logic seen;
    logic [nks_pkg::TM_CODE_W-1:0] code;
    logic [SNR_W-1:0] snr;
  } rd_lane_t;

  typedef struct packed {
    logic valid;
    nks_pkg::code_rate_e rate;
    rd_lane_t [LANES-1:0] lane;
  } tonemap_rd_rsp_t;

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic full;
    logic evaluated;
    nks_pkg::code_rate_e rate;
    logic [BITS_W-1:0] bits;
    logic [SNR_SUM_W-1:0] snr_sum;
    logic [CARRIERS_W-1:0] carriers;
    nks_pkg::band_e band;  // band of the symbols averaged
    logic band_refused;  // a symbol of the other band was refused
  } tonemap_region_t;

  // ---------------------------------------------------------------------------
  // CARRIER ARITHMETIC
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic seen;
    logic [SNR_W-1:0] snr;
    logic [NUM_RATES-1:0][nks_pkg::TM_CODE_W-1:0] code;
  } carrier_t;

  // 16 log2(1 + j / 16), rounded
  function automatic logic [LOG_W-1:0] log_noise(logic [ERROR_W-1:0] error);
    logic [3:0] fraction;
    unique case (error[3:0])
      4'd0: fraction = 4'd0;
      4'd1: fraction = 4'd1;
      4'd2: fraction = 4'd3;
      4'd3: fraction = 4'd4;
      4'd4: fraction = 4'd5;
      4'd5: fraction = 4'd6;
      4'd6: fraction = 4'd7;
      4'd7: fraction = 4'd8;
      4'd8: fraction = 4'd9;
      4'd9: fraction = 4'd10;
      4'd10: fraction = 4'd11;
      4'd11: fraction = 4'd12;
      4'd12: fraction = 4'd13;
      4'd13: fraction = 4'd14;
      default: fraction = 4'd15;
    endcase
    return {error[7:4], fraction};
  endfunction

  // Distances below which a power sum gains 1 to 16: 16 log2(1 + 2^(-d/16)) rounded
  localparam int LOG_ADD_STEPS = 16;
  localparam int DISTANCE_W = 7;
  localparam int GAIN_W = $clog2(LOG_ADD_STEPS + 1);
  localparam logic [DISTANCE_W-1:0] LOG_ADD_BELOW[LOG_ADD_STEPS] = '{
      7'd89,
      7'd63,
      7'd51,
      7'd42,
      7'd36,
      7'd31,
      7'd26,
      7'd23,
      7'd19,
      7'd16,
      7'd13,
      7'd11,
      7'd8,
      7'd6,
      7'd4,
      7'd2
  };

  // 16 log2(2^(power/16) + 2^(log/16)), rounded
  function automatic logic [POWER_W-1:0] log_add(logic [POWER_W-1:0] power, logic [LOG_W-1:0] log);
    logic [POWER_W-1:0] larger;
    logic [POWER_W-1:0] distance;
    logic [DISTANCE_W-1:0] near;
    logic [GAIN_W-1:0] gain;

    if (power >= POWER_W'(log)) begin
      larger   = power;
      distance = power - POWER_W'(log);
    end else begin
      larger   = POWER_W'(log);
      distance = POWER_W'(log) - power;
    end
    near = (distance > POWER_W'(2 ** DISTANCE_W - 1)) ? '1 : DISTANCE_W'(distance);
    gain = '0;
    for (int i = 0; i < LOG_ADD_STEPS; i++) begin
      gain = gain + GAIN_W'(near < LOG_ADD_BELOW[i]);
    end
    return larger + POWER_W'(gain);
  endfunction

  function automatic carrier_t evaluate_carrier(
      lane_t lane, logic [AVERAGE_W-1:0] average_log2, logic [MARGIN_W-1:0] margin,
      logic [NUM_CODES-1:0][THRESHOLD_W-1:0] threshold, logic [NUM_RATES-2:0][OFFSET_W-1:0] rate_offset);
    carrier_t result;
    logic [SUM_W:0] rounded;
    logic [LOG_W-1:0] mean;
    logic signed [LOUD_W-1:0] loud;
    logic signed [EXCESS_W-1:0] excess;
    logic signed [EXCESS_W-1:0] needed;
    logic [OFFSET_W-1:0] offset;

    // Mean over 2^K symbols
    rounded = {1'b0, lane.sum};
    if (average_log2 != '0) begin
      rounded = rounded + ((SUM_W + 1)'(1) << (average_log2 - 1'b1));
    end
    rounded = rounded >> average_log2;

    // A sum from a larger K than the one in force can pass 255
    mean = (rounded > (SUM_W + 1)'(2 ** LOG_W - 1)) ? '1 : LOG_W'(rounded);

    // Power mean, where it is the larger
    loud = signed'(LOUD_W'(lane.power)) - signed'(LOUD_W'({average_log2, 4'b0000}));
    if (loud > LOUD_W'(2 ** LOG_W - 1)) begin
      loud = LOUD_W'(2 ** LOG_W - 1);
    end
    if (loud > signed'(LOUD_W'(mean))) begin
      mean = LOG_W'(loud);
    end

    result.seen = lane.seen;
    result.snr = lane.seen ? SNR_W'(SNR_TOP - int'(mean)) : '0;
    excess = EXCESS_W'(signed'({1'b0, result.snr})) - EXCESS_W'(signed'({1'b0, margin}));

    // Largest code whose threshold is met
    for (int q = 0; q < NUM_RATES; q++) begin
      offset = (q == 0) ? '0 : rate_offset[(q==0)?0 : q-1];
      result.code[q] = '0;
      for (int i = 0; i < NUM_CODES; i++) begin
        needed = EXCESS_W'(signed'({1'b0, threshold[i]})) + EXCESS_W'(signed'({1'b0, offset}));
        if (lane.seen && excess >= needed) begin
          result.code[q] = nks_pkg::TM_CODE_W'(i + 1);
        end
      end
    end
    return result;
  endfunction

  function automatic logic [nks_pkg::TM_CODE_W-1:0] rate_code(logic [NUM_RATES-1:0][nks_pkg::TM_CODE_W-1:0] code,
                                                              nks_pkg::code_rate_e rate);
    unique case (rate)
      nks_pkg::RATE_16_21: return code[1];
      nks_pkg::RATE_8_9:   return code[2];
      default:             return code[0];
    endcase
  endfunction

endpackage
