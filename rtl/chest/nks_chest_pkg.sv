// Types and fixed-point helpers of the channel estimator.
package nks_chest_pkg;

  // ---------------------------------------------------------------------------
  // BAND AND PREAMBLE
  // ---------------------------------------------------------------------------
  localparam int FIRST_SYNCP = 10;  // preamble carrier 8m, m = 10 to 153
  localparam int LAST_SYNCP = 153;
  localparam int LAST_SYNCP_CARRIER = 8 * LAST_SYNCP;
  localparam int FC_TO_PREAMBLE = 4360;  // samples, averaged SYNCP centre to FC window centre
  localparam int SYMBOL_BODY = 4096;
  localparam int WINDOW_TURN = 496;  // samples the FFT window leads the symbol body

  // ---------------------------------------------------------------------------
  // CONSTANTS
  // ---------------------------------------------------------------------------
  localparam int SYNCP_SCALE = 11585;  // 2^15 / sqrt(8)
  localparam int HALF_ROOT = 23170;  // 2^15 / sqrt(2)
  localparam int LOOP_GAIN = 163;  // 1024 / (2 pi)
  localparam int SUM_SQUARES_30M = 29;  // log2 of the sum of k^2 over the band
  localparam int SUM_SQUARES_50M = 31;
  localparam int FC_WEIGHT_SHIFT = 9;
  localparam logic [7:0] FC_WEIGHT_CAP = 8'h6C;  // 6 dB above a carrier at the mean preamble power
  localparam int FC_SHARE_SHIFT = 1;  // the FC residual's share of the refined channel, 2^-1
  localparam int NOISE_FLOOR_COUNT = 2;  // groups of up to this many used carriers
  localparam int NOISE_FLOOR_X = 7;  // floor F(2048) = (16, 7)

  typedef enum logic [1:0] {
    PASS_FC     = 2'd0,  // FC symbol from the preamble estimate, with output
    PASS_REFINE = 2'd1,  // FC symbol again with its reference, no output
    PASS_DATA   = 2'd2   // payload or sound symbol
  } pass_e;

  // ---------------------------------------------------------------------------
  // FLOATS
  // ---------------------------------------------------------------------------
  localparam int FLOAT_IN_W = 48;
  localparam int FLOAT_X_W = 8;

  typedef struct packed {
    logic zero;
    logic [3:0] mantissa;  // below the leading one
    logic signed [FLOAT_X_W-1:0] exponent;
  } float_t;

  function automatic float_t to_float(logic [FLOAT_IN_W-1:0] value);
    float_t result;
    int     position;
    position = 0;
    for (int i = 0; i < FLOAT_IN_W; i++) begin
      if (value[i]) begin
        position = i;
      end
    end
    result.zero = value == '0;
    if (position >= 4) begin
      result.mantissa = 4'(value >> (position - 4));
    end else begin
      result.mantissa = 4'(value << (4 - position));
    end
    result.exponent = FLOAT_X_W'(position - 4);
    return result;
  endfunction

  // round(2^13 / (16 + j))
  localparam logic [9:0] INV_MANTISSA[16] = '{
      10'd512,
      10'd482,
      10'd455,
      10'd431,
      10'd410,
      10'd390,
      10'd372,
      10'd356,
      10'd341,
      10'd328,
      10'd315,
      10'd303,
      10'd293,
      10'd282,
      10'd273,
      10'd264
  };

  // round(4096 / c) for a group of c used carriers
  function automatic logic [12:0] group_scale(logic [3:0] count);
    unique case (count)
      4'd1:    return 13'd4096;
      4'd2:    return 13'd2048;
      4'd3:    return 13'd1365;
      4'd4:    return 13'd1024;
      4'd5:    return 13'd819;
      4'd6:    return 13'd683;
      4'd7:    return 13'd585;
      default: return 13'd512;
    endcase
  endfunction

  // Ratio of two floats, first half: mantissa product and exponent sum
  typedef struct packed {
    logic zero;
    logic saturate;
    logic [13:0] mantissa_product;
    logic signed [FLOAT_X_W+1:0] exponent;
  } ratio_t;

  function automatic ratio_t ratio(float_t numerator, float_t denominator, int offset);
    ratio_t result;
    result.zero = numerator.zero;
    result.saturate = denominator.zero;
    result.mantissa_product = 14'({1'b1, numerator.mantissa} * INV_MANTISSA[denominator.mantissa]);
    result.exponent = (FLOAT_X_W + 2)'(int'(numerator.exponent) - int'(denominator.exponent) + offset);
    return result;
  endfunction

  // Second half: normalize into the weight byte
  function automatic logic [7:0] weight(ratio_t value);
    int         exponent;
    logic [3:0] mantissa;
    exponent = int'(value.exponent) + (value.mantissa_product[13] ? 3 : 2);
    mantissa = value.mantissa_product[13] ? value.mantissa_product[12:9] : value.mantissa_product[11:8];
    if (value.zero) begin
      return 8'h00;
    end else if (value.saturate || exponent > 15) begin
      return 8'hFF;
    end else if (exponent < 0) begin
      return 8'h01;
    end
    return {4'(exponent), mantissa};
  endfunction

  // ---------------------------------------------------------------------------
  // ROUNDING
  // ---------------------------------------------------------------------------
  localparam int WIDE = 64;

  // Round by a right shift of 0 to 63 bits, halves upwards
  function automatic logic signed [WIDE-1:0] round_shift(logic signed [WIDE-1:0] value, int shift);
    if (shift <= 0) begin
      return value;
    end
    return (value + (WIDE'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic logic signed [WIDE-1:0] saturate(logic signed [WIDE-1:0] value, int width);
    logic signed [WIDE-1:0] high;
    logic signed [WIDE-1:0] low;
    high = (WIDE'(1) <<< (width - 1)) - 1;
    low  = -(WIDE'(1) <<< (width - 1));
    if (value > high) begin
      return high;
    end else if (value < low) begin
      return low;
    end
    return value;
  endfunction

  // Multiply by 2^shift: rounding for a negative shift, saturation to width for a positive one
  function automatic logic signed [WIDE-1:0] scale(logic signed [WIDE-1:0] value, int shift,
                                                   int width);
    if (shift < 0) begin
      return saturate(round_shift(value, -shift), width);
    end
    return saturate(value <<< shift, width);
  endfunction

  // ---------------------------------------------------------------------------
  // SLICER
  // ---------------------------------------------------------------------------
  // Grid gain of the demapper chapter, round(sqrt(E) * 2^9)
  function automatic logic [14:0] grid_gain(logic [3:0] code);
    unique case (code)
      4'd2:    return 15'd724;
      4'd3:    return 15'd1254;
      4'd4:    return 15'd1619;
      4'd5:    return 15'd3318;
      4'd6:    return 15'd6676;
      4'd7:    return 15'd13371;
      4'd8:    return 15'd26752;
      default: return 15'd512;
    endcase
  endfunction

  // round(2^16 / E)
  function automatic logic [16:0] energy_scale(logic [3:0] code);
    unique case (code)
      4'd2:    return 17'd32768;
      4'd3:    return 17'd10923;
      4'd4:    return 17'd6554;
      4'd5:    return 17'd1560;
      4'd6:    return 17'd386;
      4'd7:    return 17'd96;
      4'd8:    return 17'd24;
      default: return 17'd65536;
    endcase
  endfunction

  // Bits on the I and Q rails
  function automatic logic [2:0] rail_bits_i(logic [3:0] code);
    unique case (code)
      4'd2:    return 3'd1;
      4'd3:    return 3'd2;
      4'd4:    return 3'd2;
      4'd5:    return 3'd3;
      4'd6:    return 3'd4;
      4'd7:    return 3'd5;
      4'd8:    return 3'd6;
      default: return 3'd1;
    endcase
  endfunction

  function automatic logic [2:0] rail_bits_q(logic [3:0] code);
    unique case (code)
      4'd2:    return 3'd1;
      4'd3:    return 3'd1;
      4'd4:    return 3'd2;
      4'd5:    return 3'd3;
      4'd6:    return 3'd4;
      4'd7:    return 3'd5;
      4'd8:    return 3'd6;
      default: return 3'd0;
    endcase
  endfunction

  // Nearest odd level of a grid value with 8 fraction bits, clamped to the rail
  function automatic logic signed [7:0] slice(logic signed [17:0] grid, logic [2:0] bits);
    logic signed [11:0] level;
    logic signed [11:0] limit;
    if (bits == 3'd0) begin
      return 8'sd0;
    end
    level = 12'(grid >>> 9) * 2 + 1;
    limit = 12'((1 << bits) - 1);
    if (level > limit) begin
      level = limit;
    end else if (level < -limit) begin
      level = -limit;
    end
    return 8'(level);
  endfunction

endpackage
