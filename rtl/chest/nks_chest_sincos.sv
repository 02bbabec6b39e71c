// Cosine and sine of a 12-bit angle index from the quarter-wave table, one cycle after the read.
module nks_chest_sincos #(
    localparam int unsigned ANGLE_W = 12,
    localparam int unsigned TRIG_W  = 17
) (
    input logic clk,

    input logic               en,
    input logic [ANGLE_W-1:0] angle, // 2 pi / 4096 a step

    output logic signed [TRIG_W-1:0] cos_out,  // 16,384 is 1.0
    output logic signed [TRIG_W-1:0] sin_out
);

  localparam int unsigned QUARTER = 1024;
  localparam int unsigned SINE_W = 16;
  localparam int unsigned ADDR_W = $clog2(nks_chest_tables_pkg::SINE_DEPTH);

  logic [SINE_W-1:0] sine_low;  // sin of the angle within its quadrant
  logic [SINE_W-1:0] sine_high;  // cos of the same
  logic [       1:0] quadrant;

  // QUARTER-WAVE READS
  nks_rom #(
      .DEPTH(nks_chest_tables_pkg::SINE_DEPTH),
      .WIDTH(SINE_W),
      .TABLE(nks_chest_tables_pkg::SINE)
  ) u_sine_low (
      .clk  (clk),
      .en   (en),
      .addr (ADDR_W'(angle[ANGLE_W-3:0])),
      .rdata(sine_low)
  );

  nks_rom #(
      .DEPTH(nks_chest_tables_pkg::SINE_DEPTH),
      .WIDTH(SINE_W),
      .TABLE(nks_chest_tables_pkg::SINE)
  ) u_sine_high (
      .clk  (clk),
      .en   (en),
      .addr (ADDR_W'(QUARTER) - ADDR_W'(angle[ANGLE_W-3:0])),
      .rdata(sine_high)
  );

  always_ff @(posedge clk) begin
    quadrant <= angle[ANGLE_W-1:ANGLE_W-2];
  end

  // QUADRANT MAPPING
  always_comb begin
    unique case (quadrant)
      2'd0: begin
        cos_out = TRIG_W'(sine_high);
        sin_out = TRIG_W'(sine_low);
      end
      2'd1: begin
        cos_out = -TRIG_W'(sine_low);
        sin_out = TRIG_W'(sine_high);
      end
      2'd2: begin
        cos_out = -TRIG_W'(sine_high);
        sin_out = -TRIG_W'(sine_low);
      end
      default: begin
        cos_out = TRIG_W'(sine_low);
        sin_out = -TRIG_W'(sine_high);
      end
    endcase
  end


  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The outputs hold a valid pair only in the cycle after a read. Rounding the
  // table to whole steps keeps the squared radius within 2 UNIT of UNIT^2.
`ifndef SYNTHESIS
  localparam int unsigned SQUARE_W = 2 * TRIG_W + 1;
  localparam logic signed [TRIG_W-1:0] UNIT = TRIG_W'(16384);
  localparam logic signed [SQUARE_W-1:0] UNIT_SQUARE = SQUARE_W'(16384 * 16384);
  localparam logic signed [SQUARE_W-1:0] RADIUS_LIMIT = SQUARE_W'(2 * 16384);

  logic signed [SQUARE_W-1:0] radius_error;

  assign radius_error = SQUARE_W'(cos_out * cos_out) + SQUARE_W'(sin_out * sin_out) - UNIT_SQUARE;

  a_radius :
  assert property (@(posedge clk) en |=> radius_error <= RADIUS_LIMIT && radius_error >= -RADIUS_LIMIT);

  a_quadrant_signs :
  assert property (@(posedge clk) en |=>
      (quadrant == $past(angle[ANGLE_W-1:ANGLE_W-2])) &&
      (quadrant == 2'd0 ? cos_out > 0 && sin_out >= 0 :
       quadrant == 2'd1 ? cos_out <= 0 && sin_out > 0 :
       quadrant == 2'd2 ? cos_out < 0 && sin_out <= 0 : cos_out >= 0 && sin_out < 0));

  a_axis_exact :
  assert property (@(posedge clk) en && angle[ANGLE_W-3:0] == '0 |=>
      (cos_out == UNIT || cos_out == -UNIT || cos_out == '0) &&
      (sin_out == UNIT || sin_out == -UNIT || sin_out == '0));
`endif

endmodule
