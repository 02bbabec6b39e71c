// Twiddle multiplier between two radix-2^2 stages of the FFT pipeline.
module nks_fft_rotate #(
    parameter  int unsigned WIDTH = 16,
    parameter  int unsigned PAIR  = 0,   // radix-2^2 stage before this multiplier, 0 to 4
    localparam int unsigned POS_W = 12
) (
    input logic clk,
    input logic rst_n,

    input logic             advance,
    input logic [POS_W-1:0] pos,      // position of the input sample in the block

    input logic signed [WIDTH-1:0] in_re,
    input logic signed [WIDTH-1:0] in_im,
    input logic                    in_flag,

    output logic signed [WIDTH-1:0] out_re,
    output logic signed [WIDTH-1:0] out_im,
    output logic                    out_flag
);

  import nks_fft_twiddle_pkg::*;

  localparam int unsigned GROUP_LOG2 = POS_W - 2 * PAIR;  // M = 4096 / 4^PAIR
  localparam int unsigned QUARTER_LOG2 = GROUP_LOG2 - 2;
  localparam int unsigned STRIDE_LOG2 = 2 * PAIR;
  localparam int unsigned TWIDDLES = ((OCTANT_DEPTH - 1) >> STRIDE_LOG2) + 1;
  localparam int unsigned ROM_ADDR_W = $clog2(TWIDDLES);
  localparam int unsigned ROM_DEPTH = 1 << ROM_ADDR_W;  // padded with zeros
  localparam int unsigned LEAD = 4;  // twiddle pipeline depth in advances
  localparam int unsigned INDEX_W = POS_W;
  localparam int unsigned OFFSET_W = POS_W - 2;  // index within a quadrant
  localparam int unsigned QUADRANT = 1 << OFFSET_W;  // 1024
  localparam int unsigned PRODUCT_W = WIDTH + TW_W;
  localparam int unsigned HIGH_W = PRODUCT_W - TW_FRAC;
  localparam int unsigned SUM_W = HIGH_W + 1;

  typedef logic [2*TW_W-1:0] rom_table_t[ROM_DEPTH];

  function automatic rom_table_t reduce_octant();
    rom_table_t reduced;
    for (int i = 0; i < ROM_DEPTH; i++) begin
      reduced[i] = (i < TWIDDLES) ? OCTANT[i<<STRIDE_LOG2] : '0;
    end
    return reduced;
  endfunction

  localparam rom_table_t ROM_TABLE = reduce_octant();

  // ---------------------------------------------------------------------------
  // TWIDDLE INDEX
  // ---------------------------------------------------------------------------
  // The index is computed LEAD advances ahead of the sample it belongs to, so
  // the twiddle register is ready when that sample reaches the products.
  logic [GROUP_LOG2-1:0] ahead_pos;
  logic [           1:0] quarter;
  logic [   INDEX_W-1:0] radius;
  logic [   INDEX_W-1:0] index_next;
  logic [   INDEX_W-1:0] index;

  assign ahead_pos = pos[GROUP_LOG2-1:0] + GROUP_LOG2'(LEAD);
  assign quarter   = ahead_pos[GROUP_LOG2-1-:2];
  assign radius    = INDEX_W'(ahead_pos[QUARTER_LOG2-1:0]);

  always_comb begin
    unique case (quarter)
      2'd0: index_next = '0;
      2'd1: index_next = radius << 1;
      2'd2: index_next = radius;
      default: index_next = radius + (radius << 1);
    endcase
    index_next = index_next << STRIDE_LOG2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index <= '0;
    end else if (advance) begin
      index <= index_next;
    end
  end

  // ---------------------------------------------------------------------------
  // OCTANT FOLD
  // ---------------------------------------------------------------------------
  logic [  OFFSET_W-1:0] offset;
  logic                  fold_next;
  logic [  OFFSET_W-1:0] octant_index;
  logic [ROM_ADDR_W-1:0] rom_addr;
  logic                  fold;
  logic [           1:0] quadrant;
  logic                  fold_read;
  logic [           1:0] quadrant_read;

  assign offset       = index[OFFSET_W-1:0];
  assign fold_next    = offset > OFFSET_W'(OCTANT_DEPTH - 1);
  assign octant_index = fold_next ? OFFSET_W'(QUADRANT) - offset : offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rom_addr      <= '0;
      fold          <= 1'b0;
      quadrant      <= '0;
      fold_read     <= 1'b0;
      quadrant_read <= '0;
    end else if (advance) begin
      rom_addr      <= ROM_ADDR_W'(octant_index >> STRIDE_LOG2);
      fold          <= fold_next;
      quadrant      <= index[INDEX_W-1-:2];
      fold_read     <= fold;
      quadrant_read <= quadrant;
    end
  end

  logic [2*TW_W-1:0] rom_rdata;

  nks_rom #(
      .DEPTH(ROM_DEPTH),
      .WIDTH(2 * TW_W),
      .TABLE(ROM_TABLE)
  ) u_rom (
      .clk  (clk),
      .en   (advance),
      .addr (rom_addr),
      .rdata(rom_rdata)
  );

  // ---------------------------------------------------------------------------
  // SYMMETRY
  // ---------------------------------------------------------------------------
  logic signed [TW_W-1:0] cosine;
  logic signed [TW_W-1:0] sine;
  logic signed [TW_W-1:0] base_re;
  logic signed [TW_W-1:0] base_im;
  logic signed [TW_W-1:0] twiddle_re_next;
  logic signed [TW_W-1:0] twiddle_im_next;
  logic signed [TW_W-1:0] twiddle_re;
  logic signed [TW_W-1:0] twiddle_im;

  assign cosine  = rom_rdata[2*TW_W-1:TW_W];
  assign sine    = rom_rdata[TW_W-1:0];
  assign base_re = fold_read ? sine : cosine;
  assign base_im = fold_read ? -cosine : -sine;

  // each quadrant multiplies by -j
  always_comb begin
    unique case (quadrant_read)
      2'd0: begin
        twiddle_re_next = base_re;
        twiddle_im_next = base_im;
      end
      2'd1: begin
        twiddle_re_next = base_im;
        twiddle_im_next = -base_re;
      end
      default: begin
        twiddle_re_next = -base_re;
        twiddle_im_next = -base_im;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      twiddle_re <= twiddle_re_next;
      twiddle_im <= twiddle_im_next;
    end
  end

  // ---------------------------------------------------------------------------
  // PRODUCTS
  // ---------------------------------------------------------------------------
  logic signed [PRODUCT_W-1:0] re_by_cos;
  logic signed [PRODUCT_W-1:0] im_by_sin;
  logic signed [PRODUCT_W-1:0] re_by_sin;
  logic signed [PRODUCT_W-1:0] im_by_cos;
  logic                        product_flag;

  always_ff @(posedge clk) begin
    if (advance) begin
      re_by_cos    <= in_re * twiddle_re;
      im_by_sin    <= in_im * twiddle_im;
      re_by_sin    <= in_re * twiddle_im;
      im_by_cos    <= in_im * twiddle_re;
      product_flag <= in_flag;
    end
  end

  // ---------------------------------------------------------------------------
  // LOW SUMS AND ROUNDING
  // ---------------------------------------------------------------------------
  // The sums are split at the rounding point. The low halves give the carry and
  // the round-to-even decision, and the high halves are added in the next
  // register.
  logic [TW_FRAC:0] low_re;
  logic [TW_FRAC:0] low_im;
  logic             round_re_next;
  logic             round_im_next;

  assign low_re = {1'b0, re_by_cos[TW_FRAC-1:0]} - {1'b0, im_by_sin[TW_FRAC-1:0]};
  assign low_im = {1'b0, re_by_sin[TW_FRAC-1:0]} + {1'b0, im_by_cos[TW_FRAC-1:0]};

  function automatic logic round_up(logic [TW_FRAC-1:0] remainder, logic floor_odd);
    return remainder[TW_FRAC-1] && (|remainder[TW_FRAC-2:0] || floor_odd);
  endfunction

  assign round_re_next = round_up(
      low_re[TW_FRAC-1:0], re_by_cos[TW_FRAC] ^ im_by_sin[TW_FRAC] ^ low_re[TW_FRAC]
  );
  assign round_im_next = round_up(
      low_im[TW_FRAC-1:0], re_by_sin[TW_FRAC] ^ im_by_cos[TW_FRAC] ^ low_im[TW_FRAC]
  );

  logic signed [HIGH_W-1:0] high_re_plus;
  logic signed [HIGH_W-1:0] high_re_minus;
  logic signed [HIGH_W-1:0] high_im_first;
  logic signed [HIGH_W-1:0] high_im_second;
  logic                     borrow_re;
  logic                     carry_im;
  logic                     round_re;
  logic                     round_im;
  logic                     split_flag;

  always_ff @(posedge clk) begin
    if (advance) begin
      high_re_plus   <= re_by_cos[PRODUCT_W-1:TW_FRAC];
      high_re_minus  <= im_by_sin[PRODUCT_W-1:TW_FRAC];
      high_im_first  <= re_by_sin[PRODUCT_W-1:TW_FRAC];
      high_im_second <= im_by_cos[PRODUCT_W-1:TW_FRAC];
      borrow_re      <= low_re[TW_FRAC];
      carry_im       <= low_im[TW_FRAC];
      round_re       <= round_re_next;
      round_im       <= round_im_next;
      split_flag     <= product_flag;
    end
  end

  // ---------------------------------------------------------------------------
  // HIGH SUMS AND SATURATION
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  logic signed [WIDTH-1:0] result_re;
  logic signed [WIDTH-1:0] result_im;
  logic                    result_flag;

  assign sum_re = SUM_W'(high_re_plus) - SUM_W'(high_re_minus) - SUM_W'({1'b0, borrow_re}) +
      SUM_W'({1'b0, round_re});
  assign sum_im = SUM_W'(high_im_first) + SUM_W'(high_im_second) + SUM_W'({1'b0, carry_im}) +
      SUM_W'({1'b0, round_im});

  nks_fft_scale #(
      .IN_W (SUM_W),
      .OUT_W(WIDTH)
  ) u_saturate (
      .shift   (1'b0),
      .in_re   (sum_re),
      .in_im   (sum_im),
      .in_flag (split_flag),
      .out_re  (result_re),
      .out_im  (result_im),
      .out_flag(result_flag)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      out_re   <= result_re;
      out_im   <= result_im;
      out_flag <= result_flag;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_rom_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> rom_addr <= ROM_ADDR_W'(TWIDDLES - 1));

  a_quadrant_range :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> quadrant_read != 2'd3);

  a_pos_known :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> !$isunknown(pos));

  if (GROUP_LOG2 < POS_W) begin : g_unused_pos
    logic unused_pos;
    assign unused_pos = ^pos[POS_W-1:GROUP_LOG2];
  end

`ifndef SYNTHESIS
  // The ROM's read data is unknown until its first read, so the twiddle
  // register is checked only from the second advance after reset on.
  localparam logic signed [TW_W-1:0] TW_ONE = TW_W'(1 << TW_FRAC);

  logic [1:0] twiddle_loads;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twiddle_loads <= '0;
    end else if (advance && twiddle_loads != 2'd2) begin
      twiddle_loads <= twiddle_loads + 1'b1;
    end
  end

  a_twiddle_magnitude :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && twiddle_loads == 2'd2 |->
      twiddle_re <= TW_ONE && twiddle_re >= -TW_ONE &&
      twiddle_im <= TW_ONE && twiddle_im >= -TW_ONE);
`endif

endmodule
