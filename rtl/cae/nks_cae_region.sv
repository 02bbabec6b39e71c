// Region table captured at each period start, and the region in force.
module nks_cae_region #(
    parameter int unsigned ENTRIES  = 16,
    parameter int unsigned DATA_W   = 10,
    parameter int unsigned BP_W     = 26,
    parameter int unsigned AU_SHIFT = 12,
    localparam int unsigned IDX_W   = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Period position and length, both from the line timer
    input logic            running,
    input logic [BP_W-1:0] pos,
    input logic [BP_W-1:0] len,

    // Host table, captured when pos is 0
    input logic [ENTRIES-1:0]             entry_valid,
    input logic [ENTRIES-1:0][      11:0] entry_start,
    input logic [ENTRIES-1:0][DATA_W-1:0] entry_data,

    // Region in force
    output logic              in_region,
    output logic [ IDX_W-1:0] index,
    output logic [DATA_W-1:0] data,
    output logic [  BP_W-1:0] left,  // cycles to the region end, this one included
    output logic [  BP_W-1:0] seg_len,  // whole length of the region in force

    // Captured table, for the longest-region walk
    output logic [ENTRIES-1:0]             table_eff,
    output logic [ENTRIES-1:0][  BP_W-1:0] table_start,
    output logic [ENTRIES-1:0][DATA_W-1:0] table_data
);

  // ---------------------------------------------------------------------------
  // CAPTURE
  // ---------------------------------------------------------------------------
  // Entries count in index order up to the first invalid one or the first
  // start that does not increase.
  logic             capture;
  logic [ENTRIES-1:0] eff_in;

  assign capture = running && pos == '0;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (i == 0) begin
        eff_in[i] = entry_valid[i];
      end else begin
        eff_in[i] = eff_in[i-1] && entry_valid[i] && (entry_start[i] > entry_start[i-1]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_eff   <= '0;
      table_start <= '0;
      table_data  <= '0;
    end else if (capture) begin
      table_eff <= eff_in;
      for (int i = 0; i < ENTRIES; i++) begin
        table_start[i] <= BP_W'(entry_start[i]) << AU_SHIFT;
        table_data[i]  <= entry_data[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TRACKING
  // ---------------------------------------------------------------------------
  // Cycle 0 of every period is outside every region, so the table can be
  // captured in it. A region that starts at 0 begins at cycle 1.
  logic [IDX_W-1:0] next_index;
  logic [IDX_W-1:0] after_index;
  logic             next_exists;
  logic             after_exists;
  logic [ BP_W-1:0] next_end;
  logic [ BP_W-1:0] first_start;
  logic [ BP_W-1:0] first_end;
  logic             first_now;
  logic             first_later;
  logic             change;

  assign next_index = in_region ? index + 1'b1 : '0;
  assign after_index = next_index + 1'b1;
  assign next_exists = (in_region ? (32'(index) + 1 < ENTRIES) : 1'b1) && table_eff[next_index] &&
      table_start[next_index] < len;
  assign after_exists = (32'(next_index) + 1 < ENTRIES) && table_eff[after_index] &&
      table_start[after_index] < len;
  assign next_end = after_exists ? table_start[after_index] : len;
  assign change = !capture && left == BP_W'(1) && next_exists;

  // First segment of a period, from the table being captured
  always_comb begin
    first_start = BP_W'(entry_start[0]) << AU_SHIFT;
    first_end = len;
    if (ENTRIES > 1) begin
      if (eff_in[1 % ENTRIES] && (BP_W'(entry_start[1 % ENTRIES]) << AU_SHIFT) < len) begin
        first_end = BP_W'(entry_start[1 % ENTRIES]) << AU_SHIFT;
      end
    end
    first_now = eff_in[0] && first_start <= BP_W'(1);
    first_later = eff_in[0] && first_start > BP_W'(1) && first_start < len;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_region <= 1'b0;
      index     <= '0;
      left      <= '0;
      seg_len   <= '0;
    end else if (!running) begin
      in_region <= 1'b0;
      index     <= '0;
      left      <= '0;
      seg_len   <= '0;
    end else if (capture) begin
      index <= '0;
      if (first_now) begin
        in_region <= 1'b1;
        left      <= first_end - 1'b1;
        seg_len   <= first_end - 1'b1;
      end else begin
        in_region <= 1'b0;
        left      <= first_later ? first_start - 1'b1 : len - 1'b1;
        seg_len   <= '0;
      end
    end else if (change) begin
      in_region <= 1'b1;
      index     <= next_index;
      left      <= next_end - pos - 1'b1;
      seg_len   <= next_end - table_start[next_index];
    end else if (left != '0) begin
      left <= left - 1'b1;
    end
  end

  assign data = table_data[index];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
`ifndef FORMAL
  a_left_to_period_end :
  assert property (@(posedge clk) disable iff (!rst_n) running && !capture |-> 32'(left) + 32'(pos) <= 32'(len));

  a_left_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) running && !capture |-> left != '0);
`endif
`endif

endmodule
