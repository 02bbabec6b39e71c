// TX descriptor queue with abort by frame tag.
module nks_cae_queue #(
    parameter type tx_desc_t = nks_pkg::tx_desc_t,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic     in_valid,
    output logic     in_ready,
    input  tx_desc_t in_desc,

    input logic       abort_valid,
    input logic [7:0] abort_tag,
    input logic       head_locked,  // the head is being sized and cannot be aborted

    output logic               head_valid,
    output tx_desc_t           head_desc,
    output logic               head_aborted,
    input  logic               pop,
    output logic [COUNT_W-1:0] count
);

  tx_desc_t   [DEPTH-1:0] slots;
  logic       [DEPTH-1:0] aborted;
  logic       [PTR_W-1:0] read_ptr;
  logic       [PTR_W-1:0] write_ptr;
  logic                   push;
  logic       [DEPTH-1:0] occupied;

  // Ready is a register, so no descriptor is taken in reset
  logic [COUNT_W-1:0] count_next;

  assign count_next = count + COUNT_W'(push) - COUNT_W'(pop);
  assign push = in_valid && in_ready;
  assign head_valid = count != '0;
  assign head_desc = slots[read_ptr];
  assign head_aborted = aborted[read_ptr];

  // Slot n holds a queued descriptor when it lies between the pointers
  always_comb begin
    for (int n = 0; n < DEPTH; n++) begin
      occupied[n] = 32'(PTR_W'(PTR_W'(n) - read_ptr)) < 32'(count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
      in_ready  <= 1'b0;
      aborted   <= '0;
    end else begin
      if (push) begin
        write_ptr <= PTR_W'(32'(write_ptr) + 1 == DEPTH ? 0 : 32'(write_ptr) + 1);
      end
      if (pop) begin
        read_ptr <= PTR_W'(32'(read_ptr) + 1 == DEPTH ? 0 : 32'(read_ptr) + 1);
      end
      count    <= count_next;
      in_ready <= count_next != COUNT_W'(DEPTH);

      for (int n = 0; n < DEPTH; n++) begin
        if (push && PTR_W'(n) == write_ptr) begin
          aborted[n] <= 1'b0;
        end else if (abort_valid && occupied[n] && slots[n].word0[7:0] == abort_tag &&
                     !(head_locked && PTR_W'(n) == read_ptr) && !(pop && PTR_W'(n) == read_ptr)) begin
          aborted[n] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      slots[write_ptr] <= in_desc;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (32'(count) <= DEPTH);
      assert (PTR_W'(32'(read_ptr) + 32'(count)) == write_ptr);
      assert (!in_ready || count != COUNT_W'(DEPTH));
      assert (!pop || count != '0);
    end
  end
`endif

`ifndef SYNTHESIS
`ifndef FORMAL
  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> count != COUNT_W'(DEPTH));

  a_depth_power_of_two :
  assert property (@(posedge clk) disable iff (!rst_n) (DEPTH & (DEPTH - 1)) == 0);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  a_pop_only_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  a_pointers_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      PTR_W'(32'(read_ptr) + 32'(count)) == write_ptr);
`endif
`endif

endmodule
