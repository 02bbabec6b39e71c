// FIFO or skid slice with an order checker: the item pushed as number TAG must be the item popped as number TAG.
module nks_fifo_check #(
    parameter int unsigned DEPTH = 3,
    parameter bit USE_RAM = 1'b0,
    parameter bit SLICE = 1'b0,  // check nks_skid, which holds two items
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned SEQ_W = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [      3:0] in_data,
    input  logic             out_ready,
    output logic             in_ready,
    input  logic [SEQ_W-1:0] tag,             // held constant by the proof
    output logic             environment_ok,
    output logic             bad
);

  localparam logic [SEQ_W-1:0] SEQ_MAX = '1;

  logic               out_valid;
  logic [        3:0] out_data;
  logic [COUNT_W-1:0] count;
  logic               full;
  logic               empty;

  logic               push;
  logic               pop;
  logic [  SEQ_W-1:0] pushes;  // both stop at SEQ_MAX
  logic [  SEQ_W-1:0] pops;
  logic [        3:0] tagged_data;
  logic               was_in_stall;
  logic               was_out_stall;
  logic [        3:0] last_in_data;
  logic [        3:0] last_out_data;

  if (SLICE) begin : g_slice
    nks_skid #(
        .T(logic [3:0])
    ) u_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );

    // The slice has no count, so the checker's own one stands in for it
    assign count = COUNT_W'(pushes - pops);
    assign full  = count == COUNT_W'(DEPTH);
    assign empty = count == '0;
  end else begin : g_fifo
    nks_fifo #(
        .T      (logic [3:0]),
        .DEPTH  (DEPTH),
        .USE_RAM(USE_RAM)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count),
        .full     (full),
        .empty    (empty)
    );
  end

  // ---------------------------------------------------------------------------
  // HISTORY
  // ---------------------------------------------------------------------------
  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushes        <= '0;
      pops          <= '0;
      tagged_data   <= '0;
      was_in_stall  <= 1'b0;
      was_out_stall <= 1'b0;
      last_in_data  <= '0;
      last_out_data <= '0;
    end else begin
      if (push && pushes != SEQ_MAX) begin
        pushes <= pushes + 1'b1;
      end
      if (pop && pops != SEQ_MAX) begin
        pops <= pops + 1'b1;
      end
      if (push && pushes == tag) begin
        tagged_data <= in_data;
      end
      was_in_stall  <= in_valid && !in_ready;
      was_out_stall <= out_valid && !out_ready;
      last_in_data  <= in_data;
      last_out_data <= out_data;
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic counting;  // neither counter has stopped
  logic order_bad;
  logic count_bad;
  logic flags_bad;
  logic hold_bad;

  assign counting = pushes != SEQ_MAX && pops != SEQ_MAX;
  assign order_bad = pop && pops == tag && (pushes <= tag || out_data != tagged_data);
  assign count_bad = counting && (SEQ_W'(count) != pushes - pops || pops > pushes);
  assign flags_bad = (counting || !SLICE) && (full != (count == COUNT_W'(DEPTH)) ||
      empty != (count == '0) || in_ready != !full || (out_valid && empty));
  assign hold_bad = was_out_stall && (!out_valid || out_data != last_out_data);

  assign environment_ok = !(was_in_stall && (!in_valid || in_data != last_in_data)) &&
      tag < SEQ_MAX - 1'b1;
  assign bad = rst_n && (order_bad || count_bad || flags_bad || hold_bad);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The same checks for simulation, which the proof reads as assertions of its top
  a_environment :
  assume property (@(posedge clk) disable iff (!rst_n) environment_ok);

  a_checks :
  assert property (@(posedge clk) disable iff (!rst_n) !bad);

endmodule
