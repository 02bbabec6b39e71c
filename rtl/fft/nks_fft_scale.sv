// Optional one-bit convergent rounding and saturation of a complex FFT value.
module nks_fft_scale #(
    parameter int unsigned IN_W  = 18,
    parameter int unsigned OUT_W = 16
) (
    input  logic                    shift,
    input  logic signed [ IN_W-1:0] in_re,
    input  logic signed [ IN_W-1:0] in_im,
    input  logic                    in_flag,
    output logic signed [OUT_W-1:0] out_re,
    output logic signed [OUT_W-1:0] out_im,
    output logic                    out_flag
);

  localparam logic signed [IN_W-1:0] MAX_VALUE = IN_W'((1 << (OUT_W - 1)) - 1);
  localparam logic signed [IN_W-1:0] MIN_VALUE = -IN_W'(1 << (OUT_W - 1));

  // A tie is bit 0 set, and it rounds up only when bit 1 makes the floor odd.
  // The increment is added separately to keep the shift arithmetic.
  function automatic logic signed [IN_W-1:0] round_half_even(logic signed [IN_W-1:0] value);
    logic signed [IN_W-1:0] half;
    half = value >>> 1;
    return (value[1] && value[0]) ? half + IN_W'(1) : half;
  endfunction

  logic signed [IN_W-1:0] scaled_re;
  logic signed [IN_W-1:0] scaled_im;
  logic                   clip_re;
  logic                   clip_im;

  assign scaled_re = shift ? round_half_even(in_re) : in_re;
  assign scaled_im = shift ? round_half_even(in_im) : in_im;
  assign clip_re   = scaled_re > MAX_VALUE || scaled_re < MIN_VALUE;
  assign clip_im   = scaled_im > MAX_VALUE || scaled_im < MIN_VALUE;

  always_comb begin
    out_re = scaled_re[OUT_W-1:0];
    if (scaled_re > MAX_VALUE) begin
      out_re = MAX_VALUE[OUT_W-1:0];
    end else if (scaled_re < MIN_VALUE) begin
      out_re = MIN_VALUE[OUT_W-1:0];
    end
  end

  always_comb begin
    out_im = scaled_im[OUT_W-1:0];
    if (scaled_im > MAX_VALUE) begin
      out_im = MAX_VALUE[OUT_W-1:0];
    end else if (scaled_im < MIN_VALUE) begin
      out_im = MIN_VALUE[OUT_W-1:0];
    end
  end

  assign out_flag = in_flag || clip_re || clip_im;


  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The unit has no clock, so the checks are deferred to the end of the time
  // step, when the inputs have settled.
`ifndef SYNTHESIS
  logic signed [IN_W:0] error_re;  // twice the output against the input
  logic signed [IN_W:0] error_im;

  assign error_re = ((IN_W + 1)'(out_re) <<< 1) - (IN_W + 1)'(in_re);
  assign error_im = ((IN_W + 1)'(out_im) <<< 1) - (IN_W + 1)'(in_im);

  always_comb begin
    if (!shift && !clip_re) begin
      a_pass_re : assert final (IN_W'(out_re) == in_re);
    end
    if (!shift && !clip_im) begin
      a_pass_im : assert final (IN_W'(out_im) == in_im);
    end
    if (shift && !clip_re) begin
      a_round_re : assert final (error_re >= -1 && error_re <= 1 && (!in_re[0] || !out_re[0]));
    end
    if (shift && !clip_im) begin
      a_round_im : assert final (error_im >= -1 && error_im <= 1 && (!in_im[0] || !out_im[0]));
    end
    if (clip_re) begin
      a_saturate_re : assert final (IN_W'(out_re) == (in_re < 0 ? MIN_VALUE : MAX_VALUE));
    end
    if (clip_im) begin
      a_saturate_im : assert final (IN_W'(out_im) == (in_im < 0 ? MIN_VALUE : MAX_VALUE));
    end
    a_flag : assert final (out_flag == (in_flag || clip_re || clip_im));
  end
`endif

endmodule
