// Preamble delay from the SYNCP phase slope, slope removal and masked-carrier fill.
module nks_chest_prep #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type nm_read_req_t = nks_pkg::nm_read_req_t,
    parameter type nm_read_rsp_t = nks_pkg::nm_read_rsp_t,
    localparam int unsigned H_W = CFG.fft_width + 2,
    localparam int unsigned DRIFT_W = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic start,
    input  logic half,
    output logic done,

    // Preamble estimate as captured
    output logic                  pre_read_en,
    output logic                  pre_read_half,
    output logic        [    7:0] pre_read_m,
    input  logic signed [H_W-1:0] pre_re,
    input  logic signed [H_W-1:0] pre_im,

    // Notch mask, bit 0 of group m is SYNCP carrier 8m
    output nm_read_req_t nm_req,
    input  nm_read_rsp_t nm_rsp,

    // Delay D_p in 2^-20 samples
    output logic signed [DRIFT_W-1:0] delay,

    // Prepared estimate, read by the walker
    input  logic                  read_en,
    input  logic        [    7:0] read_m,
    output logic signed [H_W-1:0] read_re,
    output logic signed [H_W-1:0] read_im
);

  import nks_pkg::*;
  import nks_chest_pkg::*;

  localparam int unsigned SYNCP_COUNT = LAST_SYNCP - FIRST_SYNCP + 1;
  localparam int unsigned INDEX_W = $clog2(SYNCP_COUNT);
  localparam int unsigned SUM_W = 46;  // 143 products of 18-bit rails
  localparam int unsigned CORDIC_W = SUM_W + 2;
  localparam int unsigned ANGLE_W = 20;  // 2^-20 turns
  localparam int unsigned EIGHTHS_W = 13;  // delay in eighths of a sample
  localparam int unsigned STEPS = nks_chest_tables_pkg::CORDIC_STEPS;
  localparam int unsigned GAP_W = 24;
  localparam int unsigned WEIGHT_W = 17;  // position in the run, 2^-16
  localparam int unsigned WORD_W = 2 + 8 + 2 * H_W;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SLOPE,
    ST_SLOPE_DRAIN,
    ST_ANGLE,
    ST_TURN,
    ST_FLAT,
    ST_FLAT_DRAIN,
    ST_FILL,
    ST_FILL_DRAIN,
    ST_DONE
  } state_e;

  // Table word: the carrier was unmasked, an unmasked carrier lies below,
  // the distance to it and the estimate
  typedef struct packed {
    logic                  ok;
    logic                  has_below;
    logic [7:0]            below_distance;
    logic signed [H_W-1:0] im;
    logic signed [H_W-1:0] re;
  } entry_t;

  state_e                      state;
  logic        [  INDEX_W-1:0] index;
  logic        [          4:0] step;  // CORDIC step
  logic                        pipe_busy;

  logic                        table_wen;
  logic        [  INDEX_W-1:0] table_waddr;
  entry_t                      table_wdata;
  logic                        table_ren;
  logic        [  INDEX_W-1:0] table_raddr;
  entry_t                      table_rdata;

  logic signed [EIGHTHS_W-1:0] eighths;
  logic        [         11:0] flat_angle;

  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  logic                        issue_slope;
  logic                        issue_flat;
  logic                        issue_fill;
  logic                        last_index;
  logic                        cordic_done;

  assign issue_slope = state == ST_SLOPE;
  assign issue_flat  = state == ST_FLAT;
  assign issue_fill  = state == ST_FILL;
  assign last_index  = state == ST_FILL ? index == '0 : index == INDEX_W'(SYNCP_COUNT - 1);
  assign cordic_done = step == 5'(STEPS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      index <= '0;
      step  <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (start) begin
            index <= '0;
            state <= ST_SLOPE;
          end
        end
        ST_SLOPE: begin
          index <= index + 1'b1;
          if (last_index) begin
            state <= ST_SLOPE_DRAIN;
          end
        end
        ST_SLOPE_DRAIN: begin
          if (!pipe_busy) begin
            step  <= '0;
            state <= ST_ANGLE;
          end
        end
        ST_ANGLE: begin
          if (cordic_done) begin
            state <= ST_TURN;
          end else begin
            step <= step + 1'b1;
          end
        end
        ST_TURN: begin
          index <= '0;
          state <= ST_FLAT;
        end
        ST_FLAT: begin
          index <= index + 1'b1;
          if (last_index) begin
            state <= ST_FLAT_DRAIN;
          end
        end
        ST_FLAT_DRAIN: begin
          if (!pipe_busy) begin
            index <= INDEX_W'(SYNCP_COUNT - 1);
            state <= ST_FILL;
          end
        end
        ST_FILL: begin
          index <= index - 1'b1;
          if (last_index) begin
            state <= ST_FILL_DRAIN;
          end
        end
        ST_FILL_DRAIN: begin
          if (!pipe_busy) begin
            state <= ST_DONE;
          end
        end
        ST_DONE: state <= ST_IDLE;
        default: state <= ST_IDLE;
      endcase
    end
  end

  assign done = state == ST_DONE;

  logic half_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_held <= 1'b0;
    end else if (state == ST_IDLE && start) begin
      half_held <= half;
    end
  end

  always_comb begin
    nm_req = '0;
    nm_req.valid = issue_slope;
    nm_req.group = (CARRIER_W - 2)'(index) + (CARRIER_W - 2)'(FIRST_SYNCP);
  end

  assign pre_read_en = issue_slope;
  assign pre_read_half = half_held;
  assign pre_read_m = 8'(index) + 8'(FIRST_SYNCP);

  // ---------------------------------------------------------------------------
  // PHASE SLOPE
  // ---------------------------------------------------------------------------
  // Products of each unmasked carrier with its unmasked lower neighbour
  logic                      a1_valid;
  logic                      a1_first;
  logic        [INDEX_W-1:0] a1_index;
  logic                      a2_valid;
  logic                      a2_pair;
  logic                      a3_valid;
  logic                      a3_pair;
  logic                      below_ok;
  logic signed [    H_W-1:0] below_re;
  logic signed [    H_W-1:0] below_im;
  logic signed [  2*H_W-1:0] a2_re_re;
  logic signed [  2*H_W-1:0] a2_im_im;
  logic signed [  2*H_W-1:0] a2_im_re;
  logic signed [  2*H_W-1:0] a2_re_im;
  logic signed [  2*H_W+1:0] a3_re;
  logic signed [  2*H_W+1:0] a3_im;
  logic signed [  SUM_W-1:0] sum_re;
  logic signed [  SUM_W-1:0] sum_im;
  logic                      syncp_ok;

  assign syncp_ok = !nm_rsp.mask[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid <= 1'b0;
      a2_valid <= 1'b0;
      a3_valid <= 1'b0;
    end else begin
      a1_valid <= issue_slope;
      a2_valid <= a1_valid;
      a3_valid <= a2_valid;
    end
  end

  always_ff @(posedge clk) begin
    a1_first <= issue_slope && index == '0;
    a1_index <= index;
    if (a1_valid) begin
      below_ok <= syncp_ok;
      below_re <= pre_re;
      below_im <= pre_im;
    end
    a2_pair  <= a1_valid && syncp_ok && below_ok && !a1_first;
    a2_re_re <= pre_re * below_re;
    a2_im_im <= pre_im * below_im;
    a2_im_re <= pre_im * below_re;
    a2_re_im <= pre_re * below_im;
    a3_pair  <= a2_pair;
    a3_re    <= (2 * H_W + 2)'(a2_re_re) + (2 * H_W + 2)'(a2_im_im);
    a3_im    <= (2 * H_W + 2)'(a2_im_re) - (2 * H_W + 2)'(a2_re_im);
  end

  always_ff @(posedge clk) begin
    if (state == ST_IDLE) begin
      sum_re <= '0;
      sum_im <= '0;
    end else if (a3_valid && a3_pair) begin
      sum_re <= sum_re + SUM_W'(a3_re);
      sum_im <= sum_im + SUM_W'(a3_im);
    end
  end

  // ---------------------------------------------------------------------------
  // ANGLE
  // ---------------------------------------------------------------------------
  // Vectoring CORDIC, one step a cycle. A sum in the left half-plane is
  // negated first and starts half a turn on.
  logic signed [CORDIC_W-1:0] cordic_x;
  logic signed [CORDIC_W-1:0] cordic_y;
  logic signed [ ANGLE_W-1:0] cordic_z;
  logic                       sum_zero;
  logic signed [CORDIC_W-1:0] shifted_x;
  logic signed [CORDIC_W-1:0] shifted_y;
  logic signed [ ANGLE_W-1:0] step_angle;

  assign sum_zero   = sum_re == '0 && sum_im == '0;
  assign shifted_x  = cordic_x >>> step;
  assign shifted_y  = cordic_y >>> step;
  assign step_angle = ANGLE_W'(nks_chest_tables_pkg::ATAN[step]);

  always_ff @(posedge clk) begin
    if (state == ST_SLOPE_DRAIN) begin
      if (sum_re < 0) begin
        cordic_x <= -CORDIC_W'(sum_re);
        cordic_y <= -CORDIC_W'(sum_im);
        cordic_z <= ANGLE_W'(1 << (ANGLE_W - 1));
      end else begin
        cordic_x <= CORDIC_W'(sum_re);
        cordic_y <= CORDIC_W'(sum_im);
        cordic_z <= '0;
      end
    end else if (state == ST_ANGLE) begin
      if (cordic_y >= 0) begin
        cordic_x <= cordic_x + shifted_y;
        cordic_y <= cordic_y - shifted_x;
        cordic_z <= cordic_z + step_angle;
      end else begin
        cordic_x <= cordic_x - shifted_y;
        cordic_y <= cordic_y + shifted_x;
        cordic_z <= cordic_z - step_angle;
      end
    end
  end

  // Delay in eighths of a sample, minus the angle times 512 samples a turn
  logic signed [EIGHTHS_W-1:0] eighths_next;

  assign eighths_next = sum_zero ? '0 : -EIGHTHS_W'(round_shift(WIDE'(cordic_z), 8));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eighths <= '0;
    end else if (state == ST_TURN) begin
      eighths <= eighths_next;
    end
  end

  assign delay = DRIFT_W'(eighths) <<< 17;

  // ---------------------------------------------------------------------------
  // SLOPE REMOVAL
  // ---------------------------------------------------------------------------
  // SYNCP carrier 8m turns by m * eighths table steps, a whole angle
  always_ff @(posedge clk) begin
    if (state == ST_TURN) begin
      flat_angle <= 12'(eighths_next) * 12'(FIRST_SYNCP);
    end else if (issue_flat) begin
      flat_angle <= flat_angle + 12'(eighths);
    end
  end

  logic                      f1_valid;
  logic        [INDEX_W-1:0] f1_index;
  logic signed [       16:0] f1_cos;
  logic signed [       16:0] f1_sin;
  logic                      f2_valid;
  logic                      f2_ok;
  logic        [INDEX_W-1:0] f2_index;
  logic signed [   H_W+16:0] f2_re_cos;
  logic signed [   H_W+16:0] f2_im_sin;
  logic signed [   H_W+16:0] f2_re_sin;
  logic signed [   H_W+16:0] f2_im_cos;
  logic                      f3_valid;
  logic                      f3_ok;
  logic        [INDEX_W-1:0] f3_index;
  logic signed [    H_W-1:0] f3_re;
  logic signed [    H_W-1:0] f3_im;
  logic                      flat_has_below;
  logic        [INDEX_W-1:0] flat_below_index;
  logic signed [    H_W-1:0] flat_below_re;
  logic signed [    H_W-1:0] flat_below_im;

  nks_chest_sincos u_turn (
      .clk    (clk),
      .en     (issue_flat),
      .angle  (flat_angle),
      .cos_out(f1_cos),
      .sin_out(f1_sin)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
      f2_valid <= 1'b0;
      f3_valid <= 1'b0;
    end else begin
      f1_valid <= issue_flat;
      f2_valid <= f1_valid;
      f3_valid <= f2_valid;
    end
  end

  always_ff @(posedge clk) begin
    f1_index <= index;
    f2_ok <= table_rdata.ok;
    f2_index <= f1_index;
    f2_re_cos <= table_rdata.re * f1_cos;
    f2_im_sin <= table_rdata.im * f1_sin;
    f2_re_sin <= table_rdata.re * f1_sin;
    f2_im_cos <= table_rdata.im * f1_cos;
    f3_ok <= f2_ok;
    f3_index <= f2_index;
    f3_re <= H_W'(saturate(round_shift(WIDE'(f2_re_cos) - WIDE'(f2_im_sin), 14), H_W));
    f3_im <= H_W'(saturate(round_shift(WIDE'(f2_re_sin) + WIDE'(f2_im_cos), 14), H_W));
  end

  // Nearest unmasked carrier below, as the walk goes up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flat_has_below <= 1'b0;
    end else if (state == ST_ANGLE) begin
      flat_has_below <= 1'b0;
    end else if (f3_valid && f3_ok) begin
      flat_has_below <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (f3_valid && f3_ok) begin
      flat_below_index <= f3_index;
      flat_below_re <= f3_re;
      flat_below_im <= f3_im;
    end
  end

  // ---------------------------------------------------------------------------
  // FILL
  // ---------------------------------------------------------------------------
  // Walked downwards: a masked carrier lies on the straight line between its
  // unmasked neighbours, or takes the only one it has
  logic                           g1_valid;
  logic        [     INDEX_W-1:0] g1_index;
  logic                           above_ok;
  logic        [     INDEX_W-1:0] above_index;
  logic signed [         H_W-1:0] above_re;
  logic signed [         H_W-1:0] above_im;

  logic                           g2_valid;
  logic        [     INDEX_W-1:0] g2_index;
  entry_t                         g2_entry;
  logic                           g2_has_above;
  logic        [             7:0] g2_gap;
  logic signed [         H_W-1:0] g2_above_re;
  logic signed [         H_W-1:0] g2_above_im;

  logic                           g3_valid;
  logic        [     INDEX_W-1:0] g3_index;
  entry_t                         g3_entry;
  logic                           g3_has_above;
  logic signed [         H_W-1:0] g3_above_re;
  logic signed [         H_W-1:0] g3_above_im;
  logic        [       GAP_W-1:0] gap_recip;

  logic                           g4_valid;
  logic        [     INDEX_W-1:0] g4_index;
  entry_t                         g4_entry;
  logic                           g4_has_above;
  logic signed [         H_W-1:0] g4_above_re;
  logic signed [         H_W-1:0] g4_above_im;
  logic        [       GAP_W+7:0] g4_position;

  logic                           g5_valid;
  logic        [     INDEX_W-1:0] g5_index;
  entry_t                         g5_entry;
  logic                           g5_has_above;
  logic signed [         H_W-1:0] g5_above_re;
  logic signed [         H_W-1:0] g5_above_im;
  logic        [    WEIGHT_W-1:0] g5_weight;
  logic signed [           H_W:0] g5_rise_re;
  logic signed [           H_W:0] g5_rise_im;

  logic                           g6_valid;
  logic        [     INDEX_W-1:0] g6_index;
  entry_t                         g6_entry;
  logic                           g6_has_above;
  logic signed [         H_W-1:0] g6_above_re;
  logic signed [         H_W-1:0] g6_above_im;
  logic signed [H_W+WEIGHT_W+1:0] g6_step_re;
  logic signed [H_W+WEIGHT_W+1:0] g6_step_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid <= 1'b0;
      g2_valid <= 1'b0;
      g3_valid <= 1'b0;
      g4_valid <= 1'b0;
      g5_valid <= 1'b0;
      g6_valid <= 1'b0;
    end else begin
      g1_valid <= issue_fill;
      g2_valid <= g1_valid;
      g3_valid <= g2_valid;
      g4_valid <= g3_valid;
      g5_valid <= g4_valid;
      g6_valid <= g5_valid;
    end
  end

  // Nearest unmasked carrier above
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_ok <= 1'b0;
    end else if (state == ST_FLAT_DRAIN) begin
      above_ok <= 1'b0;
    end else if (g1_valid && table_rdata.ok) begin
      above_ok <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (g1_valid && table_rdata.ok) begin
      above_index <= g1_index;
      above_re <= table_rdata.re;
      above_im <= table_rdata.im;
    end
  end

  always_ff @(posedge clk) begin
    g1_index <= index;

    g2_index <= g1_index;
    g2_entry <= table_rdata;
    g2_has_above <= above_ok;
    g2_gap <= table_rdata.below_distance + 8'(above_index) - 8'(g1_index);
    g2_above_re <= above_re;
    g2_above_im <= above_im;

    g3_index <= g2_index;
    g3_entry <= g2_entry;
    g3_has_above <= g2_has_above;
    g3_above_re <= g2_above_re;
    g3_above_im <= g2_above_im;

    g4_index <= g3_index;
    g4_entry <= g3_entry;
    g4_has_above <= g3_has_above;
    g4_above_re <= g3_above_re;
    g4_above_im <= g3_above_im;
    g4_position <= (GAP_W + 8)'(g3_entry.below_distance) * (GAP_W + 8)'(gap_recip);

    g5_index <= g4_index;
    g5_entry <= g4_entry;
    g5_has_above <= g4_has_above;
    g5_above_re <= g4_above_re;
    g5_above_im <= g4_above_im;
    g5_weight <= WEIGHT_W'(round_shift(WIDE'({1'b0, g4_position}), 8));
    g5_rise_re <= (H_W + 1)'(g4_above_re) - (H_W + 1)'(g4_entry.re);
    g5_rise_im <= (H_W + 1)'(g4_above_im) - (H_W + 1)'(g4_entry.im);

    g6_index <= g5_index;
    g6_entry <= g5_entry;
    g6_has_above <= g5_has_above;
    g6_above_re <= g5_above_re;
    g6_above_im <= g5_above_im;
    g6_step_re <= g5_rise_re * $signed({1'b0, g5_weight});
    g6_step_im <= g5_rise_im * $signed({1'b0, g5_weight});
  end

  // Read only for a run with both ends, where the gap means something
  logic g2_inside;

  assign g2_inside = g2_valid && !g2_entry.ok && g2_entry.has_below && g2_has_above;

  nks_rom #(
      .DEPTH(nks_chest_tables_pkg::GAP_DEPTH),
      .WIDTH(GAP_W),
      .TABLE(nks_chest_tables_pkg::GAP_RECIP)
  ) u_gap (
      .clk  (clk),
      .en   (g2_inside),
      .addr (g2_gap),
      .rdata(gap_recip)
  );

  entry_t filled;

  always_comb begin
    filled = g6_entry;
    if (!g6_entry.ok) begin
      if (g6_entry.has_below && g6_has_above) begin
        filled.re = H_W'(saturate(WIDE'(g6_entry.re) + round_shift(WIDE'(g6_step_re), 16), H_W));
        filled.im = H_W'(saturate(WIDE'(g6_entry.im) + round_shift(WIDE'(g6_step_im), 16), H_W));
      end else if (g6_has_above) begin
        filled.re = g6_above_re;
        filled.im = g6_above_im;
      end else if (!g6_entry.has_below) begin
        filled.re = '0;
        filled.im = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TABLE
  // ---------------------------------------------------------------------------
  always_comb begin
    table_wen   = 1'b0;
    table_waddr = '0;
    table_wdata = '0;
    if (a1_valid) begin
      table_wen = 1'b1;
      table_waddr = a1_index;
      table_wdata.ok = syncp_ok;
      table_wdata.re = pre_re;
      table_wdata.im = pre_im;
    end else if (f3_valid) begin
      table_wen = 1'b1;
      table_waddr = f3_index;
      table_wdata.ok = f3_ok;
      if (f3_ok) begin
        table_wdata.re = f3_re;
        table_wdata.im = f3_im;
      end else begin
        table_wdata.has_below = flat_has_below;
        table_wdata.below_distance = 8'(f3_index) - 8'(flat_below_index);
        table_wdata.re = flat_below_re;
        table_wdata.im = flat_below_im;
      end
    end else if (g6_valid) begin
      table_wen   = 1'b1;
      table_waddr = g6_index;
      table_wdata = filled;
    end
  end

  assign table_ren   = issue_flat || issue_fill || read_en;
  assign table_raddr = (issue_flat || issue_fill) ? index : INDEX_W'(read_m - 8'(FIRST_SYNCP));

  nks_ram_1r1w #(
      .DEPTH(SYNCP_COUNT),
      .WIDTH(WORD_W)
  ) u_table (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (table_wen),
      .waddr(table_waddr),
      .wdata(table_wdata),
      .ren  (table_ren),
      .raddr(table_raddr),
      .rdata(table_rdata)
  );

  assign read_re = table_rdata.re;
  assign read_im = table_rdata.im;

  assign pipe_busy = a1_valid || a2_valid || a3_valid || f1_valid || f2_valid || f3_valid ||
      g1_valid || g2_valid || g3_valid || g4_valid || g5_valid || g6_valid;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_mask_response :
  assert property (@(posedge clk) disable iff (!rst_n) a1_valid |-> nm_rsp.valid);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE);

  a_walker_waits :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> state == ST_IDLE);

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({a1_valid, f3_valid, g6_valid}));

  a_gap_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      g2_inside |-> g2_gap >= 8'd2 && g2_gap < 8'(nks_chest_tables_pkg::GAP_DEPTH));

endmodule
