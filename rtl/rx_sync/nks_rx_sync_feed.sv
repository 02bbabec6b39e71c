// FFT feeder of the receive synchronizer: one 4,096-sample block from the average memory or the buffer.
module nks_rx_sync_feed #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    localparam int unsigned ADC_W = CFG.adc_width,
    localparam int unsigned ADDR_W = $clog2(CFG.sample_buffer_depth),
    localparam int unsigned AVG_W = ADC_W + 2,
    localparam int unsigned FFT_W = CFG.fft_width
) (
    input logic clk,
    input logic rst_n,

    input  logic              start,
    input  logic              from_buffer,  // else from the average memory
    input  logic [ADDR_W-1:0] start_addr,   // first buffer sample, or the rotation in its low 9 bits
    input  logic [       2:0] shift,        // left shift of the average (4 - log2 M)
    input  fft_tok_t          tok,
    output logic              busy,

    // Sources
    output logic              buffer_en,
    input  logic              buffer_grant,
    output logic [ADDR_W-1:0] buffer_addr,
    input  logic [ ADC_W:0]   buffer_data,
    input  logic              buffer_valid,

    output logic                    avg_en,
    output logic [             8:0] avg_addr,
    input  logic signed [AVG_W-1:0] avg_data,

    // FFT input
    output logic                    fft_req,
    input  logic                    fft_gnt,
    output logic                    fft_valid,
    input  logic                    fft_ready,
    output logic signed [FFT_W-1:0] fft_re,
    output logic signed [FFT_W-1:0] fft_im,
    output logic                    fft_last,
    output fft_tok_t                fft_tok,
    output logic                    fft_drain
);

  localparam int unsigned FIFO_DEPTH = 8;

  typedef struct packed {
    logic signed [FFT_W-1:0] re;
    logic last;
  } fft_word_t;

  // ---------------------------------------------------------------------------
  // READ ISSUE
  // ---------------------------------------------------------------------------
  logic              active;
  logic              source_buffer;
  logic [ADDR_W-1:0] base;
  logic [       2:0] left_shift;
  logic [      11:0] issue_count;
  logic              issue_done;
  logic [       3:0] in_flight;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic              room;
  logic              issue;
  logic              avg_pending;
  logic              last_pending;
  logic              buffer_last_pending;

  assign room = (32'(fifo_count) + 32'(in_flight)) < FIFO_DEPTH;
  assign buffer_en = active && source_buffer && !issue_done && room;
  assign buffer_addr = base + ADDR_W'(issue_count);
  assign avg_en = active && !source_buffer && !issue_done && room;
  assign avg_addr = base[8:0] + issue_count[8:0];
  assign issue = source_buffer ? buffer_grant : avg_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_buffer <= 1'b0;
      base <= '0;
      left_shift <= '0;
      issue_count <= '0;
      issue_done <= 1'b0;
      fft_tok <= '0;
    end else if (start && !busy) begin
      source_buffer <= from_buffer;
      base <= start_addr;
      left_shift <= shift;
      issue_count <= '0;
      issue_done <= 1'b0;
      fft_tok <= tok;
    end else if (issue) begin
      issue_count <= issue_count + 1'b1;
      if (issue_count == 12'd4095) issue_done <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_pending <= 1'b0;
      last_pending <= 1'b0;
    end else begin
      avg_pending  <= avg_en;
      last_pending <= issue && issue_count == 12'd4095;
    end
  end

  assign buffer_last_pending = last_pending;

  // ---------------------------------------------------------------------------
  // SAMPLE QUEUE
  // ---------------------------------------------------------------------------
  logic      push;
  fft_word_t push_word;
  logic      fifo_out_valid;
  logic      pop;
  fft_word_t head;
  logic      fifo_full;
  logic      unused_fifo_empty;
  logic      unused_fifo_ready;
  logic      unused_blank;

  assign unused_blank = buffer_data[ADC_W];

  assign push = source_buffer ? buffer_valid : avg_pending;

  always_comb begin
    push_word.last = buffer_last_pending;
    if (source_buffer) begin
      push_word.re = $signed({buffer_data[ADC_W-1:0], 4'b0000});
    end else begin
      push_word.re = FFT_W'(avg_data) <<< left_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + 4'(issue) - 4'(push);
    end
  end

  nks_fifo #(
      .T    (fft_word_t),
      .DEPTH(FIFO_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (unused_fifo_ready),
      .in_data  (push_word),
      .out_valid(fifo_out_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (fifo_count),
      .full     (fifo_full),
      .empty    (unused_fifo_empty)
  );

  // ---------------------------------------------------------------------------
  // FFT PORT
  // ---------------------------------------------------------------------------
  assign fft_valid = fifo_out_valid && fft_gnt;
  assign fft_re = head.re;
  assign fft_im = '0;
  assign fft_last = head.last;
  assign pop = fft_valid && fft_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      fft_drain <= 1'b0;
    end else begin
      fft_drain <= pop && head.last;
      if (start && !busy) begin
        active <= 1'b1;
      end else if (fft_drain) begin
        active <= 1'b0;
      end
    end
  end

  assign busy = active;
  assign fft_req = active;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_valid_with_grant :
  assert property (@(posedge clk) disable iff (!rst_n) fft_valid |-> fft_gnt);

  a_hold_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_valid && !fft_ready && fft_gnt ##1 fft_gnt |-> fft_valid && $stable(fft_re) && $stable(fft_last));

  a_token_stable :
  assert property (@(posedge clk) disable iff (!rst_n) active && !$rose(active) |-> $stable(fft_tok));

  a_queue_never_full_on_push :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !fifo_full);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_last_on_4096 :
  assert property (@(posedge clk) disable iff (!rst_n) push && push_word.last |-> issue_done);

endmodule
