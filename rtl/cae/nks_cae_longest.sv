// Walk over the captured access table for the longest region of one kind.
module nks_cae_longest #(
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned BP_W    = 26
) (
    input logic clk,
    input logic rst_n,

    input logic       start,
    input logic [1:0] kind,
    input logic [7:0] link,  // compared for TDMA regions only

    input logic [ENTRIES-1:0]           table_eff,
    input logic [ENTRIES-1:0][BP_W-1:0] table_start,
    input logic [ENTRIES-1:0][     9:0] table_data,  // link and kind
    input logic [   BP_W-1:0]           len,

    output logic            busy,
    output logic [BP_W-1:0] longest
);

  localparam int unsigned IDX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam logic [1:0] KIND_TDMA = 2'd2;

  logic [IDX_W-1:0] index;
  logic [      1:0] want_kind;
  logic [      7:0] want_link;
  logic             exists;
  logic             next_exists;
  logic [ BP_W-1:0] first;
  logic [ BP_W-1:0] last;
  logic [ BP_W-1:0] length;
  logic             match;

  assign exists = table_eff[index] && table_start[index] < len;
  assign next_exists = (32'(index) + 1 < ENTRIES) && table_eff[IDX_W'(32'(index) + 1)] &&
      table_start[IDX_W'(32'(index) + 1)] < len;
  assign first = table_start[index] == '0 ? BP_W'(1) : table_start[index];
  assign last = next_exists ? table_start[IDX_W'(32'(index) + 1)] : len;
  assign length = last - first;
  assign match = exists && table_data[index][1:0] == want_kind &&
      (want_kind != KIND_TDMA || table_data[index][9:2] == want_link);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      index     <= '0;
      want_kind <= '0;
      want_link <= '0;
      longest   <= '0;
    end else if (start) begin
      busy      <= 1'b1;
      index     <= '0;
      want_kind <= kind;
      want_link <= link;
      longest   <= '0;
    end else if (busy) begin
      if (match && length > longest) begin
        longest <= length;
      end
      if (32'(index) + 1 == ENTRIES) begin
        busy <= 1'b0;
      end else begin
        index <= index + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
`ifndef FORMAL
  a_length_positive :
  assert property (@(posedge clk) disable iff (!rst_n) busy && exists |-> last > first || last == first);
`endif
`endif

endmodule
