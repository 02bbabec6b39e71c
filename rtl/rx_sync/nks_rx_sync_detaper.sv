// De-taper of the receive synchronizer: divides the ramp samples of a window below GI 744 by the window value.
module nks_rx_sync_detaper #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    localparam int unsigned FFT_W = CFG.fft_width
) (
    input logic clk,
    input logic rst_n,

    input logic start,  // first cycle of a block, with its token's fields
    input nks_pkg::sym_kind_e kind,
    input logic [nks_pkg::GI_W-1:0] gi,

    // Interpolated block samples
    input  logic                    in_valid,
    output logic                    in_ready,
    input  logic signed [FFT_W-1:0] in_re,
    input  logic signed [FFT_W-1:0] in_im,
    input  logic                    in_last,

    // FFT input samples
    output logic                    out_valid,
    input  logic                    out_ready,
    output logic signed [FFT_W-1:0] out_re,
    output logic signed [FFT_W-1:0] out_im,
    output logic                    out_last
);

  import nks_rx_sync_detaper_pkg::*;

  localparam int unsigned INDEX_W = nks_pkg::FFT_LOG2;
  localparam int unsigned BOUND_W = INDEX_W + 1;  // falling bound, 4,002 to 6,080 over GI 556 to 4,712
  localparam int unsigned ADDR_W = 7;  // covers DETAPER_DEPTH
  localparam int unsigned POS_W = 14;  // extended positions below 4,096 + 744 + 248
  localparam int unsigned ROLLOFF = 496;
  localparam int unsigned RAMP_TAIL = 248;
  localparam int unsigned UNTAPERED_GI = 744;  // first GI whose window misses both ramps
  localparam int unsigned FACTOR_W = DETAPER_FACTOR_W;
  localparam int unsigned PRODUCT_W = FFT_W + FACTOR_W + 1;
  localparam logic [FACTOR_W-1:0] UNITY = FACTOR_W'(1 << DETAPER_SCALE_BITS);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [POS_W-1:0] pos_t;

  // ---------------------------------------------------------------------------
  // BLOCK SETUP
  // ---------------------------------------------------------------------------
  // A window of guard interval G < 744 starts at extended sample
  // s = (G + 248) / 2. Sample t is on the rising ramp up to t = 495 - s, with
  // window index s + t, and on the falling ramp from t = G + 3848 - s, with
  // window index G + 4343 - s - t. Table addresses are index - 402, which fit
  // seven bits, so the bases are kept modulo 128.
  //
  // The falling bound reaches t = 4,096 at G = 743 (s = 495), one past the
  // last window sample, so it is kept in INDEX_W + 1 bits and compared with the
  // index widened by one bit: at G = 743 no sample is falling. Over the whole
  // GI range, 556 to 4,712, it stays below 6,081 and never wraps. The rising
  // bound is 0 to 93 below GI 744 and is used only there (taper), and the table
  // bases are read only on a ramp.
  logic                taper;  // the block is a window below GI 744
  logic  [INDEX_W-1:0] rise_last;
  logic  [BOUND_W-1:0] fall_first;
  addr_t               rise_base;
  addr_t               fall_base;

  logic                window_kind;
  pos_t                guard;
  pos_t                window_start;

  assign window_kind = kind == nks_pkg::SYM_FC || kind == nks_pkg::SYM_PAYLOAD || kind == nks_pkg::SYM_SOUND;
  assign guard = POS_W'(gi);
  assign window_start = (guard + POS_W'(RAMP_TAIL)) >> 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taper <= 1'b0;
      rise_last <= '0;
      fall_first <= '0;
      rise_base <= '0;
      fall_base <= '0;
    end else if (start) begin
      taper <= window_kind && guard < POS_W'(UNTAPERED_GI);
      rise_last <= INDEX_W'(POS_W'(ROLLOFF - 1) - window_start);
      fall_first <= BOUND_W'(guard + POS_W'(4096 - RAMP_TAIL) - window_start);
      rise_base <= ADDR_W'(window_start - POS_W'(DETAPER_FIRST));
      fall_base <= ADDR_W'(guard + POS_W'(4096 + RAMP_TAIL - 1 - DETAPER_FIRST) - window_start);
    end
  end

  // ---------------------------------------------------------------------------
  // FACTOR
  // ---------------------------------------------------------------------------
  logic                 advance;
  logic                 accept;
  logic  [ INDEX_W-1:0] index;  // t of the next input sample
  logic                 rising;
  logic                 falling;
  addr_t                addr;
  logic  [FACTOR_W-1:0] factor;

  assign advance  = !out_valid || out_ready;
  assign in_ready = advance;
  assign accept   = in_valid && advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index <= '0;
    end else if (start) begin
      index <= '0;
    end else if (accept) begin
      index <= index + 1'b1;
    end
  end

  assign rising = taper && index <= rise_last;
  assign falling = taper && BOUND_W'(index) >= fall_first;
  assign addr = rising ? rise_base + ADDR_W'(index) : fall_base - ADDR_W'(index);
  assign factor = (rising || falling) && 32'(addr) < DETAPER_DEPTH ? DETAPER_FACTOR[addr] : UNITY;

  // ---------------------------------------------------------------------------
  // PIPELINE
  // ---------------------------------------------------------------------------
  // Factor and sample, product, then rounding. The stages move together, so
  // a stalled FFT holds every stage and the interpolator's FIFO takes the rest.
  logic                        s1_valid;
  logic signed [    FFT_W-1:0] s1_re;
  logic signed [    FFT_W-1:0] s1_im;
  logic        [ FACTOR_W-1:0] s1_factor;
  logic                        s1_last;
  logic                        s2_valid;
  logic signed [PRODUCT_W-1:0] s2_re;
  logic signed [PRODUCT_W-1:0] s2_im;
  logic                        s2_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_re <= '0;
      s1_im <= '0;
      s1_factor <= UNITY;
      s1_last <= 1'b0;
      s2_valid <= 1'b0;
      s2_re <= '0;
      s2_im <= '0;
      s2_last <= 1'b0;
    end else if (advance) begin
      s1_valid <= in_valid;
      s1_re <= in_re;
      s1_im <= in_im;
      s1_factor <= factor;
      s1_last <= in_last;
      s2_valid <= s1_valid;
      s2_re <= PRODUCT_W'(s1_re) * $signed({1'b0, s1_factor});
      s2_im <= PRODUCT_W'(s1_im) * $signed({1'b0, s1_factor});
      s2_last <= s1_last;
    end
  end

  // Round half up and saturate to the FFT's rails
  function automatic logic signed [FFT_W-1:0] scale(input logic signed [PRODUCT_W-1:0] value);
    logic signed [PRODUCT_W-1:0] rounded;
    rounded = (value + PRODUCT_W'(1 << (DETAPER_SCALE_BITS - 1))) >>> DETAPER_SCALE_BITS;
    if (rounded > PRODUCT_W'((1 << (FFT_W - 1)) - 1)) return {1'b0, {(FFT_W - 1) {1'b1}}};
    if (rounded < -PRODUCT_W'(1 << (FFT_W - 1))) return {1'b1, {(FFT_W - 1) {1'b0}}};
    return rounded[FFT_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_re <= '0;
      out_im <= '0;
      out_last <= 1'b0;
    end else if (advance) begin
      out_valid <= s2_valid;
      out_re <= scale(s2_re);
      out_im <= scale(s2_im);
      out_last <= s2_last;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !in_valid && !s1_valid && !s2_valid &&
      !out_valid);

  a_gi_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && window_kind |-> guard >= POS_W'(nks_pkg::MIN_GI));

  a_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && (rising || falling) |-> 32'(addr) < DETAPER_DEPTH);

  a_ramps_apart :
  assert property (@(posedge clk) disable iff (!rst_n) accept && taper |-> !(rising && falling));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_re
  ) && $stable(
      out_im
  ) && $stable(
      out_last
  ));

  a_last_ends_block :
  assert property (@(posedge clk) disable iff (!rst_n) accept && in_last |-> index == '1);

endmodule
