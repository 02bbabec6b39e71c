// Lag-512 correlator of the receive synchronizer over one and two SYNCP periods.
module nks_rx_sync_corr #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    localparam int unsigned ADC_W = CFG.adc_width,
    localparam int unsigned INDEX_W = 16,
    localparam int unsigned ADDR_W = $clog2(CFG.sample_buffer_depth),
    localparam int unsigned SUM_W = 36
) (
    input logic clk,
    input logic rst_n,

    input logic enable,

    // Sample write from the front end
    input logic                      write_en,
    input logic        [INDEX_W-1:0] write_index,
    input logic signed [  ADC_W-1:0] write_sample,
    input logic                      write_blank,
    input logic                      write_first,

    // Reads of the sample buffer
    output logic              read_en,
    output logic [ADDR_W-1:0] read_addr,
    input  logic [   ADC_W:0] read_data,  // blank bit above the sample
    input  logic              read_valid,

    // Sums after sample `out_index`
    output logic out_valid,
    output logic [INDEX_W-1:0] out_index,
    output logic signed [ADC_W-1:0] out_sample,  // y[out_index]
    output logic out_negative,  // the sign correlation is below zero
    output logic out_quiet,  // the sign correlation is within +-(QUIET_LEVEL - 1)
    output logic out_reversed,  // 8 C1 <= -E1, the last period is the one before it negated
    output logic out_detect  // 2 C2 >= E2 and E2 above the floor, full history
);

  localparam int unsigned PRODUCT_W = 2 * ADC_W;
  localparam int unsigned DIFF_W = PRODUCT_W + 1;
  localparam int unsigned FILL_W = 11;
  localparam int unsigned SIGN_W = 11;  // sign correlation over 512 samples
  localparam logic signed [SUM_W-1:0] DETECT_FLOOR = SUM_W'(65536);
  localparam logic signed [SIGN_W-1:0] QUIET_LEVEL = SIGN_W'(96);

  // ---------------------------------------------------------------------------
  // READ SEQUENCE
  // ---------------------------------------------------------------------------
  // Reads of x[n-512], x[n-1024] and x[n-1536] follow the write in the three
  // cycles before the next tick, all in the bank of x[n].
  logic [2:0] read_step;
  logic [ADDR_W-1:0] base_addr;
  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_step <= '0;
      base_addr <= '0;
      active <= 1'b0;
    end else begin
      read_step <= {read_step[1:0], write_en && enable};
      if (write_en) begin
        base_addr <= write_index[ADDR_W-1:0];
        active <= enable;
      end
    end
  end

  assign read_en = |read_step;

  // A priority case rather than a unique one, because the step flops are not
  // one-hot before the first reset edge from a random start.
  always_comb begin
    priority case (1'b1)
      read_step[0]: read_addr = base_addr - ADDR_W'(512);
      read_step[1]: read_addr = base_addr - ADDR_W'(1024);
      default:      read_addr = base_addr - ADDR_W'(1536);
    endcase
  end

  // ---------------------------------------------------------------------------
  // OPERANDS
  // ---------------------------------------------------------------------------
  logic        [ FILL_W-1:0] fill;  // samples since the first of the search, saturating
  logic        [ FILL_W-1:0] fill_a;
  logic signed [  ADC_W-1:0] y_a;
  logic signed [  ADC_W-1:0] y_b;
  logic signed [  ADC_W-1:0] y_c;
  logic        [INDEX_W-1:0] index_a;
  logic                      first_a;
  logic        [        2:0] return_step;
  logic signed [  ADC_W-1:0] y_read;

  assign y_read = read_data[ADC_W] ? '0 : $signed(read_data[ADC_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill <= '0;
      fill_a <= '0;
      y_a <= '0;
      y_b <= '0;
      y_c <= '0;
      index_a <= '0;
      first_a <= 1'b0;
      return_step <= '0;
    end else begin
      return_step <= read_step;
      if (write_en && enable) begin
        y_a <= write_blank ? '0 : write_sample;
        index_a <= write_index;
        first_a <= write_first;
        fill_a <= write_first ? '0 : fill;
        if (write_first) begin
          fill <= FILL_W'(1);
        end else if (fill != FILL_W'(1536)) begin
          fill <= fill + 1'b1;
        end
      end
      if (return_step[0]) y_b <= (fill_a >= FILL_W'(512)) ? y_read : '0;
      if (return_step[1]) y_c <= (fill_a >= FILL_W'(1024)) ? y_read : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // PRODUCTS
  // ---------------------------------------------------------------------------
  function automatic logic signed [1:0] sign_product(logic signed [ADC_W-1:0] first,
                                                     logic signed [ADC_W-1:0] second);
    if (first == 0 || second == 0) return 2'sd0;
    return (first[ADC_W-1] == second[ADC_W-1]) ? 2'sd1 : -2'sd1;
  endfunction

  logic signed [ADC_W-1:0] y_d;
  logic                    stage_p;
  logic signed [PRODUCT_W-1:0] p_ab, p_cd, p_aa, p_cc, p_bc, p_bb;
  logic signed [1:0] s_ab, s_bc;  // products of the signs
  logic        [INDEX_W-1:0] index_p;
  logic signed [  ADC_W-1:0] sample_p;
  logic                      first_p;
  logic                      full_p;

  assign y_d = (fill_a >= FILL_W'(1536)) ? y_read : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_p <= 1'b0;
      p_ab <= '0;
      s_ab <= '0;
      s_bc <= '0;
      p_cd <= '0;
      p_aa <= '0;
      p_cc <= '0;
      p_bc <= '0;
      p_bb <= '0;
      index_p <= '0;
      sample_p <= '0;
      first_p <= 1'b0;
      full_p <= 1'b0;
    end else begin
      stage_p <= return_step[2] && active;
      if (return_step[2]) begin
        p_ab <= y_a * y_b;
        s_ab <= sign_product(y_a, y_b);
        s_bc <= sign_product(y_b, y_c);
        p_cd <= y_c * y_d;
        p_aa <= y_a * y_a;
        p_cc <= y_c * y_c;
        p_bc <= y_b * y_c;
        p_bb <= y_b * y_b;
        index_p <= index_a;
        sample_p <= y_a;
        first_p <= first_a;
        full_p <= fill_a >= FILL_W'(1535);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RUNNING SUMS
  // ---------------------------------------------------------------------------
  logic stage_d;
  logic signed [DIFF_W-1:0] d_c2, d_e2, d_c1, d_e1;
  logic signed [        2:0] d_s;
  logic        [INDEX_W-1:0] index_d;
  logic signed [  ADC_W-1:0] sample_d;
  logic signed [  ADC_W-1:0] sample_s;
  logic                      first_d;
  logic                      full_d;
  logic signed [SUM_W-1:0] sum_c2, sum_e2, sum_c1, sum_e1;
  logic signed [ SIGN_W-1:0] sum_s;
  logic                      stage_s;
  logic        [INDEX_W-1:0] index_s;
  logic                      full_s;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_d <= 1'b0;
      d_s <= '0;
      d_c2 <= '0;
      d_e2 <= '0;
      d_c1 <= '0;
      d_e1 <= '0;
      index_d <= '0;
      sample_d <= '0;
      sample_s <= '0;
      first_d <= 1'b0;
      full_d <= 1'b0;
      stage_s <= 1'b0;
      sum_s <= '0;
      sum_c2 <= '0;
      sum_e2 <= '0;
      sum_c1 <= '0;
      sum_e1 <= '0;
      index_s <= '0;
      full_s <= 1'b0;
    end else begin
      stage_d <= stage_p;
      if (stage_p) begin
        d_s <= 3'(s_ab) - 3'(s_bc);
        d_c2 <= DIFF_W'(p_ab) - DIFF_W'(p_cd);
        d_e2 <= DIFF_W'(p_aa) - DIFF_W'(p_cc);
        d_c1 <= DIFF_W'(p_ab) - DIFF_W'(p_bc);
        d_e1 <= DIFF_W'(p_aa) - DIFF_W'(p_bb);
        index_d <= index_p;
        sample_d <= sample_p;
        first_d <= first_p;
        full_d <= full_p;
      end
      stage_s <= stage_d;
      if (stage_d) begin
        sum_s <= (first_d ? '0 : sum_s) + SIGN_W'(d_s);
        sum_c2 <= (first_d ? '0 : sum_c2) + SUM_W'(d_c2);
        sum_e2 <= (first_d ? '0 : sum_e2) + SUM_W'(d_e2);
        sum_c1 <= (first_d ? '0 : sum_c1) + SUM_W'(d_c1);
        sum_e1 <= (first_d ? '0 : sum_e1) + SUM_W'(d_e1);
        index_s <= index_d;
        sample_s <= sample_d;
        full_s <= full_d;
      end
    end
  end

  assign out_valid = stage_s;
  assign out_index = index_s;
  assign out_sample = sample_s;
  assign out_negative = sum_s[SIGN_W-1];
  assign out_quiet = sum_s > -QUIET_LEVEL && sum_s < QUIET_LEVEL;
  assign out_reversed = 8 * sum_c1 + sum_e1 <= 0;
  assign out_detect = full_s && (2 * sum_c2 >= sum_e2) && (sum_e2 >= DETECT_FLOOR);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_read_step_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_step));

  a_reads_return :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |=> read_valid);

  a_power_non_negative :
  assert property (@(posedge clk) disable iff (!rst_n) stage_s |-> sum_e2 >= 0 && sum_e1 >= 0);

endmodule
