// Walk over the captured access table for the longest stretch of one kind inside two windows.
module nks_cae_longest #(
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned BP_W    = 26
) (
    input logic clk,
    input logic rst_n,

    input logic       start,
    input logic [1:0] kind,
    input logic [7:0] link,  // compared for TDMA regions only

    // Windows of the period that a region is clipped to, taken at start
    input logic [1:0]           window_valid,
    input logic [1:0][BP_W-1:0] window_first,
    input logic [1:0][BP_W-1:0] window_last,  // first cycle after the window
    input logic [   BP_W-1:0]   settle,  // first cycle the head frame can use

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
  logic             stepping;  // entries still to read
  logic [      1:0] want_kind;
  logic [      7:0] want_link;
  logic             exists;
  logic             next_exists;
  logic [ BP_W-1:0] first;
  logic [ BP_W-1:0] last;
  logic             match;

  logic [1:0]           held_valid;
  logic [1:0][BP_W-1:0] held_first;
  logic [1:0][BP_W-1:0] held_last;
  logic [     BP_W-1:0] held_settle;
  logic [1:0][BP_W-1:0] held_from;  // earliest use of a region inside each window

  assign exists = table_eff[index] && table_start[index] < len;
  assign next_exists = (32'(index) + 1 < ENTRIES) && table_eff[IDX_W'(32'(index) + 1)] &&
      table_start[IDX_W'(32'(index) + 1)] < len;
  assign first = table_start[index] == '0 ? BP_W'(1) : table_start[index];
  assign last = next_exists ? table_start[IDX_W'(32'(index) + 1)] : len;
  assign match = exists && table_data[index][1:0] == want_kind &&
      (want_kind != KIND_TDMA || table_data[index][9:2] == want_link);

  // ---------------------------------------------------------------------------
  // ENTRY READ
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stepping    <= 1'b0;
      index       <= '0;
      want_kind   <= '0;
      want_link   <= '0;
      held_valid  <= '0;
      held_first  <= '0;
      held_last   <= '0;
      held_settle <= '0;
    end else if (start) begin
      stepping    <= 1'b1;
      index       <= '0;
      want_kind   <= kind;
      want_link   <= link;
      held_valid  <= window_valid;
      held_first  <= window_first;
      held_last   <= window_last;
      held_settle <= settle;
    end else if (stepping) begin
      if (32'(index) + 1 == ENTRIES) begin
        stepping <= 1'b0;
      end else begin
        index <= index + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // EARLIEST USE
  // ---------------------------------------------------------------------------
  // A CSMA frame's whole contention round must lie in the window, so the
  // region is clipped to the window's first cycle and to the settle cycle, and
  // the head adds the round to the frame's need. The bound is registered the
  // cycle after start, before the first clip uses it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_from <= '0;
    end else begin
      for (int w = 0; w < 2; w++) begin
        held_from[w] <= held_first[w] > held_settle ? held_first[w] : held_settle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CLIP PIPELINE
  // ---------------------------------------------------------------------------
  // The entry read, the clip to each window and the length each take a cycle
  logic                 read_valid;
  logic                 read_match;
  logic [     BP_W-1:0] read_first;
  logic [     BP_W-1:0] read_last;
  logic                 clip_valid;
  logic [1:0]           clip_ok;
  logic [1:0][BP_W-1:0] clip_low;
  logic [1:0][BP_W-1:0] clip_high;
  logic [1:0][BP_W-1:0] span;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      span[w] = clip_ok[w] ? clip_high[w] - clip_low[w] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_match <= 1'b0;
      read_first <= '0;
      read_last  <= '0;
      clip_valid <= 1'b0;
      clip_ok    <= '0;
      clip_low   <= '0;
      clip_high  <= '0;
      longest    <= '0;
    end else begin
      read_valid <= stepping && !start;
      read_match <= match;
      read_first <= first;
      read_last  <= last;

      clip_valid <= read_valid && !start;
      for (int w = 0; w < 2; w++) begin
        clip_low[w]  <= read_first > held_from[w] ? read_first : held_from[w];
        clip_high[w] <= read_last < held_last[w] ? read_last : held_last[w];
        clip_ok[w]   <= read_match && held_valid[w] && read_first < held_last[w] && held_from[w] < read_last &&
            held_from[w] < held_last[w];
      end

      if (start) begin
        longest <= '0;
      end else if (clip_valid) begin
        if (span[0] > longest && span[0] >= span[1]) begin
          longest <= span[0];
        end else if (span[1] > longest) begin
          longest <= span[1];
        end
      end
    end
  end

  assign busy = stepping || read_valid || clip_valid;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
`ifndef FORMAL
  a_length_positive :
  assert property (@(posedge clk) disable iff (!rst_n) stepping && exists |-> last > first || last == first);

  a_clip_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      clip_valid && clip_ok[0] |-> clip_high[0] > clip_low[0]);
`endif
`endif

endmodule
