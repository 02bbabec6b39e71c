// Preamble averaging and sample-clock-offset estimate of the receive synchronizer.
module nks_rx_sync_average #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    localparam int unsigned ADC_W = CFG.adc_width,
    localparam int unsigned ADDR_W = $clog2(CFG.sample_buffer_depth),
    localparam int unsigned AVG_W = 16,  // the mean in bits 15:4, or a captured sample
    localparam int unsigned Q_W = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic              start,
    input  logic [ADDR_W-1:0] start_addr,    // sample S
    input  logic [       1:0] periods_log2,  // M = 1, 2 or 4
    input  logic [       3:0] keep,          // periods without an impulse, bit p for period p
    output logic              busy,
    output logic              done,          // pulse, the average is written and q is final

    // Block reads of the sample buffer
    output logic              read_en,
    input  logic              read_grant,
    output logic [ADDR_W-1:0] read_addr,
    input  logic [   ADC_W:0] read_data,
    input  logic              read_valid,

    // Samples of the period after a PRS slot's detection, for the probe block
    input logic                    capture_en,
    input logic        [      8:0] capture_addr,
    input logic signed [ADC_W-1:0] capture_sample,

    // Average memory read port for the feeder, idle while busy
    input  logic                    avg_read_en,
    input  logic        [      8:0] avg_read_addr,
    output logic signed [AVG_W-1:0] avg_read_data,

    output logic signed [Q_W-1:0] q
);

  localparam int unsigned DIFF_W = ADC_W + 1;
  localparam int unsigned TERM_W = 2 * DIFF_W;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned DIVIDEND_W = ACC_W + 16;
  localparam int unsigned MAX_PERIODS = 4;
  localparam int unsigned SUM_W = ADC_W + 2;
  localparam int unsigned RECIPROCAL_W = 17;
  localparam int unsigned SCALED_W = SUM_W + RECIPROCAL_W;

  // Estimates beyond 200 ppm come from an interferer and are read as 0
  localparam logic [Q_W-1:0] Q_LIMIT = Q_W'(3355);

  // 16 / K in units of 2^-12 for K kept periods
  localparam logic [RECIPROCAL_W-1:0] RECIPROCAL[MAX_PERIODS] = '{
      RECIPROCAL_W'(65536),
      RECIPROCAL_W'(32768),
      RECIPROCAL_W'(21845),
      RECIPROCAL_W'(16384)
  };

  typedef enum logic [2:0] {
    AVG_IDLE,
    AVG_READ,
    AVG_DRAIN,
    AVG_DIVIDE,
    AVG_DONE
  } avg_state_e;

  avg_state_e              state;

  // ---------------------------------------------------------------------------
  // READ ISSUE
  // ---------------------------------------------------------------------------
  logic       [ADDR_W-1:0] base;
  logic       [       1:0] periods_m1;  // M - 1
  logic       [       1:0] log2_m;
  logic       [       3:0] keep_r;
  logic [RECIPROCAL_W-1:0] reciprocal;
  logic       [       8:0] issue_column;
  logic       [       1:0] issue_period;
  logic                    issue_done;

  assign read_en   = (state == AVG_READ) && !issue_done;
  assign read_addr = base + ADDR_W'(issue_column) + ADDR_W'({issue_period, 9'd0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base <= '0;
      periods_m1 <= '0;
      log2_m <= '0;
      keep_r <= '0;
      reciprocal <= '0;
      issue_column <= '0;
      issue_period <= '0;
      issue_done <= 1'b0;
    end else if (start && state == AVG_IDLE) begin
      base <= start_addr;
      log2_m <= periods_log2;
      keep_r <= keep;
      reciprocal <= RECIPROCAL[2'($countones(keep))-2'd1];
      periods_m1 <= 2'((1 << periods_log2) - 1);
      issue_column <= '0;
      issue_period <= '0;
      issue_done <= 1'b0;
    end else if (read_en && read_grant) begin
      if (issue_period == periods_m1) begin
        issue_period <= '0;
        issue_column <= issue_column + 1'b1;
        if (issue_column == 9'd511) issue_done <= 1'b1;
      end else begin
        issue_period <= issue_period + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COLUMN SUMS
  // ---------------------------------------------------------------------------
  logic [8:0] return_column;
  logic [1:0] return_period;
  logic signed [ADC_W-1:0] column_now[MAX_PERIODS];
  logic signed [ADC_W-1:0] column_prev[MAX_PERIODS];
  logic signed [ADC_W-1:0] column_prev2[MAX_PERIODS];
  logic signed [SUM_W-1:0] column_sum;
  logic signed [SUM_W-1:0] column_total;
  logic signed [SUM_W-1:0] column_term;
  logic signed [SCALED_W-1:0] column_scaled;
  logic signed [ADC_W-1:0] sample;
  logic column_complete;
  logic avg_write;
  logic [8:0] avg_write_addr;
  logic signed [AVG_W-1:0] avg_write_data;
  logic term_start;
  logic pass_done;
  logic signed [ADC_W-1:0] left[MAX_PERIODS];  // columns i-2, i-1 and i at completion of i
  logic signed [ADC_W-1:0] centre[MAX_PERIODS];
  logic signed [ADC_W-1:0] right[MAX_PERIODS];

  // The blank bit has no meaning for the average.
  assign sample = $signed(read_data[ADC_W-1:0]);
  logic unused_blank;
  assign unused_blank = read_data[ADC_W];
  // A period with an impulse adds nothing, and the sum of the K kept periods
  // is scaled by 16 / K.
  assign column_term = keep_r[return_period] ? SUM_W'(sample) : '0;
  assign column_total = ((return_period == 0) ? '0 : column_sum) + column_term;
  assign column_scaled = SCALED_W'(column_total) * $signed({1'b0, reciprocal}) + SCALED_W'(2048);
  assign column_complete = read_valid && (return_period == periods_m1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_column <= '0;
      return_period <= '0;
      column_sum <= '0;
      for (int p = 0; p < MAX_PERIODS; p++) begin
        column_now[p] <= '0;
        column_prev[p] <= '0;
        column_prev2[p] <= '0;
        left[p] <= '0;
        centre[p] <= '0;
        right[p] <= '0;
      end
      avg_write <= 1'b0;
      avg_write_addr <= '0;
      avg_write_data <= '0;
      term_start <= 1'b0;
      pass_done <= 1'b0;
    end else begin
      avg_write  <= 1'b0;
      term_start <= 1'b0;
      pass_done  <= 1'b0;
      if (start && state == AVG_IDLE) begin
        return_column <= '0;
        return_period <= '0;
      end else if (read_valid && state == AVG_READ) begin
        column_sum <= column_total;
        if (column_complete) begin
          return_period <= '0;
          return_column <= return_column + 1'b1;
          avg_write <= 1'b1;
          avg_write_addr <= return_column;
          avg_write_data <= AVG_W'(column_scaled >>> 12);
          for (int p = 0; p < MAX_PERIODS; p++) begin
            column_prev2[p] <= column_prev[p];
            column_prev[p] <= (2'(p) == return_period) ? sample : column_now[p];
            left[p] <= column_prev2[p];
            centre[p] <= column_prev[p];
            right[p] <= (2'(p) == return_period) ? sample : column_now[p];
          end
          term_start <= return_column >= 9'd2;
          pass_done  <= return_column == 9'd511;
        end else begin
          return_period <= return_period + 1'b1;
        end
        column_now[return_period] <= sample;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CLOCK-OFFSET TERMS
  // ---------------------------------------------------------------------------
  // The snapshot of three columns holds while the next column is read.
  logic [1:0] term_period;  // p of the next term, 0 when idle
  logic [1:0] term_before;  // p - 1
  logic signed [DIFF_W-1:0] step_diff;
  logic signed [DIFF_W-1:0] slope;
  logic term_valid;
  logic signed [TERM_W-1:0] num_term;
  logic [TERM_W-1:0] den_term;
  logic product_valid;
  logic signed [ACC_W-1:0] numerator;
  logic [ACC_W-1:0] denominator;

  assign term_before = term_period - 2'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_period <= '0;
      step_diff <= '0;
      slope <= '0;
      term_valid <= 1'b0;
    end else begin
      term_valid <= 1'b0;
      if (term_start && periods_m1 != 0) begin
        term_period <= 2'd1;
      end else if (term_period != 0) begin
        // Only pairs of kept periods add to the estimate
        step_diff <= DIFF_W'(centre[term_period]) - DIFF_W'(centre[term_before]);
        slope <= DIFF_W'(right[term_before]) - DIFF_W'(left[term_before]);
        term_valid <= keep_r[term_period] && keep_r[term_before];
        term_period <= (term_period == periods_m1) ? 2'd0 : term_period + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      num_term <= '0;
      den_term <= '0;
      numerator <= '0;
      denominator <= '0;
    end else begin
      product_valid <= term_valid;
      if (term_valid) begin
        num_term <= step_diff * slope;
        den_term <= TERM_W'(slope * slope);
      end
      if (start && state == AVG_IDLE) begin
        numerator   <= '0;
        denominator <= '0;
      end else if (product_valid) begin
        numerator   <= numerator + ACC_W'(num_term);
        denominator <= denominator + ACC_W'(den_term);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DIVIDER
  // ---------------------------------------------------------------------------
  logic [DIVIDEND_W-1:0] remainder;
  logic [DIVIDEND_W-1:0] divisor;
  logic [Q_W-3:0] quotient;
  logic [Q_W-1:0] q_magnitude;  // the last step's quotient
  logic [3:0] divide_step;
  logic negative;
  logic [ACC_W-1:0] magnitude;
  logic [3:0] drain_count;
  logic [ACC_W-1:0] den_scaled;
  logic [ACC_W-1:0] den_upper;  // Den + Den / 4
  logic [ACC_W-1:0] den_lower;  // Den / 8 + Den / 32

  assign q_magnitude = {1'b0, quotient[Q_W-3:0], remainder >= divisor};

  // The central difference reads low at the upper SYNCP carriers, so Den is
  // scaled by 1.40625, which matches the bias over carriers 8m (m = 10 to 153).
  // The sum takes two cycles. Den is final three cycles before the divider
  // loads it, so the second stage still leaves a cycle to spare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      den_upper  <= '0;
      den_lower  <= '0;
      den_scaled <= '0;
    end else begin
      den_upper  <= denominator + (denominator >> 2);
      den_lower  <= (denominator >> 3) + (denominator >> 5);
      den_scaled <= den_upper + den_lower;
    end
  end

  assign magnitude = numerator[ACC_W-1] ? ACC_W'(-numerator) : ACC_W'(numerator);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= AVG_IDLE;
      remainder <= '0;
      divisor <= '0;
      quotient <= '0;
      divide_step <= '0;
      negative <= 1'b0;
      drain_count <= '0;
      q <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state)
        AVG_IDLE: begin
          if (start) state <= AVG_READ;
        end
        AVG_READ: begin
          if (pass_done) begin
            state <= AVG_DRAIN;
            drain_count <= 4'd8;
          end
        end
        AVG_DRAIN: begin
          // The last column's terms are still in the pipeline.
          drain_count <= drain_count - 1'b1;
          if (drain_count == 0) begin
            negative <= numerator[ACC_W-1];
            remainder <= DIVIDEND_W'(magnitude) << 16;
            divisor <= DIVIDEND_W'(den_scaled) << 15;
            quotient <= '0;
            divide_step <= 4'd0;
            state <= AVG_DIVIDE;
          end
        end
        AVG_DIVIDE: begin
          if (log2_m == 0 || denominator == 0) begin
            q <= '0;
            state <= AVG_DONE;
          end else if (divide_step == 0) begin
            if (remainder >= divisor) begin
              q <= '0;
              state <= AVG_DONE;
            end else begin
              divisor <= divisor >> 1;
              divide_step <= 4'd1;
            end
          end else begin
            if (remainder >= divisor) begin
              remainder <= remainder - divisor;
              quotient  <= {quotient[Q_W-4:0], 1'b1};
            end else begin
              quotient <= {quotient[Q_W-4:0], 1'b0};
            end
            divisor <= divisor >> 1;
            divide_step <= divide_step + 1'b1;
            if (divide_step == 4'd15) begin
              state <= AVG_DONE;
              if (q_magnitude > Q_LIMIT) begin
                q <= '0;
              end else begin
                q <= negative ? $signed(q_magnitude) : -$signed(q_magnitude);
              end
            end
          end
        end
        default: begin
          done  <= 1'b1;
          state <= AVG_IDLE;
        end
      endcase
    end
  end

  assign busy = state != AVG_IDLE;

  // ---------------------------------------------------------------------------
  // AVERAGE MEMORY
  // ---------------------------------------------------------------------------
  logic             ram_en;
  logic [      8:0] ram_addr;
  logic [AVG_W-1:0] ram_rdata;

  logic             ram_we;
  logic [AVG_W-1:0] ram_wdata;

  assign ram_we = avg_write || capture_en;
  assign ram_en = ram_we || avg_read_en;
  assign ram_addr = avg_write ? avg_write_addr : (capture_en ? capture_addr : avg_read_addr);
  assign ram_wdata = avg_write ? avg_write_data : AVG_W'(capture_sample);
  assign avg_read_data = $signed(ram_rdata);

  nks_ram_1rw #(
      .DEPTH(512),
      .WIDTH(AVG_W)
  ) u_average (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_feed_waits :
  assert property (@(posedge clk) disable iff (!rst_n) avg_read_en |-> !busy && !capture_en);

  a_capture_idle :
  assert property (@(posedge clk) disable iff (!rst_n) capture_en |-> !busy);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == AVG_IDLE);

  a_periods :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> periods_log2 <= 2'd2);

  a_keeps_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (keep & 4'((1 << (1 << periods_log2)) - 1)) == keep && keep != '0);

  // The scaled Den that the divider loads comes from a Den that no longer moves
  a_den_settled :
  assert property (@(posedge clk) disable iff (!rst_n) state == AVG_DRAIN && drain_count == 0 |-> $stable(
      denominator
  ) && $past(
      $stable(denominator)
  ));

endmodule
