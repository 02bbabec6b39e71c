// One radix-2 butterfly stage of the FFT pipeline with its feedback delay line.
module nks_fft_stage #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned SPAN = 2048,  // delay line length D
    parameter bit ROTATE = 1'b0,  // BF2II: -j on the last quarter of 4D
    localparam int unsigned POS_W = 12
) (
    input logic clk,
    input logic rst_n,

    input logic             advance,
    input logic [POS_W-1:0] pos,      // position of the input sample in the block
    input logic             shift,    // drop one bit after the butterfly

    input logic signed [WIDTH-1:0] in_re,
    input logic signed [WIDTH-1:0] in_im,
    input logic                    in_flag,

    output logic signed [WIDTH-1:0] out_re,
    output logic signed [WIDTH-1:0] out_im,
    output logic                    out_flag
);

  localparam int unsigned SPAN_LOG2 = (SPAN > 1) ? $clog2(SPAN) : 0;
  localparam int unsigned ADDR_W = (SPAN > 1) ? SPAN_LOG2 : 1;
  localparam int unsigned WORD_W = 2 * WIDTH + 1;
  localparam int unsigned WIDE_W = WIDTH + 2;  // exact sum of a rotated operand

  typedef struct packed {
    logic flag;
    logic signed [WIDTH-1:0] re;
    logic signed [WIDTH-1:0] im;
  } word_t;

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  logic              combine;  // second half of the group of 2D
  logic              rotate;
  logic [ADDR_W-1:0] line_addr;

  assign combine = pos[SPAN_LOG2];

  if (ROTATE) begin : g_rotate
    assign rotate = pos[SPAN_LOG2] && pos[SPAN_LOG2+1];
  end else begin : g_no_rotate
    assign rotate = 1'b0;
  end

  if (SPAN > 1) begin : g_addr
    assign line_addr = pos[ADDR_W-1:0];
  end else begin : g_addr_one
    assign line_addr = '0;
  end

  // ---------------------------------------------------------------------------
  // DELAY LINE
  // ---------------------------------------------------------------------------
  word_t early;
  word_t line_wdata;

  nks_fft_delay #(
      .DEPTH(SPAN),
      .WIDTH(WORD_W)
  ) u_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(advance),
      .addr   (line_addr),
      .wdata  (line_wdata),
      .rdata  (early)
  );

  // ---------------------------------------------------------------------------
  // BUTTERFLY
  // ---------------------------------------------------------------------------
  // The late operand is taken times -j before the sum, and the negation needs
  // one bit more, so -32768 stays exact.
  logic signed [WIDE_W-1:0] late_re;
  logic signed [WIDE_W-1:0] late_im;
  logic signed [WIDE_W-1:0] sum_re;
  logic signed [WIDE_W-1:0] sum_im;
  logic signed [WIDE_W-1:0] diff_re;
  logic signed [WIDE_W-1:0] diff_im;
  logic                     flags;
  word_t                    sum_word;
  word_t                    diff_word;

  always_comb begin
    if (rotate) begin
      late_re = WIDE_W'(in_im);
      late_im = -WIDE_W'(in_re);
    end else begin
      late_re = WIDE_W'(in_re);
      late_im = WIDE_W'(in_im);
    end
  end

  assign sum_re  = WIDE_W'(early.re) + late_re;
  assign sum_im  = WIDE_W'(early.im) + late_im;
  assign diff_re = WIDE_W'(early.re) - late_re;
  assign diff_im = WIDE_W'(early.im) - late_im;
  assign flags   = early.flag || in_flag;

  nks_fft_scale #(
      .IN_W (WIDE_W),
      .OUT_W(WIDTH)
  ) u_scale_sum (
      .shift   (shift),
      .in_re   (sum_re),
      .in_im   (sum_im),
      .in_flag (flags),
      .out_re  (sum_word.re),
      .out_im  (sum_word.im),
      .out_flag(sum_word.flag)
  );

  nks_fft_scale #(
      .IN_W (WIDE_W),
      .OUT_W(WIDTH)
  ) u_scale_diff (
      .shift   (shift),
      .in_re   (diff_re),
      .in_im   (diff_im),
      .in_flag (flags),
      .out_re  (diff_word.re),
      .out_im  (diff_word.im),
      .out_flag(diff_word.flag)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT AND FEEDBACK
  // ---------------------------------------------------------------------------
  word_t in_word;

  assign in_word.flag = in_flag;
  assign in_word.re   = in_re;
  assign in_word.im   = in_im;
  assign line_wdata   = combine ? diff_word : in_word;

  always_ff @(posedge clk) begin
    if (advance) begin
      if (combine) begin
        {out_flag, out_re, out_im} <= sum_word;
      end else begin
        {out_flag, out_re, out_im} <= early;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  if (ROTATE && SPAN_LOG2 + 1 >= POS_W) begin : g_span_check
    $error("nks_fft_stage: a rotating stage needs SPAN below 2048");
  end

  a_pos_known :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> !$isunknown({pos, shift}));

endmodule
