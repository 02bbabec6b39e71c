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

  // A start past the counter's range saturates, so the region never begins
  function automatic logic [BP_W-1:0] to_cycles(logic [11:0] start);
    logic [12+AU_SHIFT-1:0] wide;
    wide = (12 + AU_SHIFT)'(start) << AU_SHIFT;
    if (12 + AU_SHIFT > BP_W && (wide >> BP_W) != '0) begin
      return '1;
    end
    return BP_W'(wide);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_eff   <= '0;
      table_start <= '0;
      table_data  <= '0;
    end else if (capture) begin
      table_eff <= eff_in;
      for (int i = 0; i < ENTRIES; i++) begin
        table_start[i] <= to_cycles(entry_start[i]);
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
    first_start = to_cycles(entry_start[0]);
    first_end = len;
    if (ENTRIES > 1) begin
      if (eff_in[1 % ENTRIES] && to_cycles(entry_start[1 % ENTRIES]) < len) begin
        first_end = to_cycles(entry_start[1 % ENTRIES]);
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
  // The tracker's state against the captured table: the region in force is
  // the last one that has started, and left reaches its end. Synthesis drops
  // this logic, which only the checks read.
  logic [BP_W-1:0] index_end;
  logic [BP_W-1:0] first_from;
  logic            table_sorted;

  always_comb begin
    index_end = len;
    if (32'(index) + 1 < ENTRIES && table_eff[after_index_of(index)] && table_start[after_index_of(index)] < len) begin
      index_end = table_start[after_index_of(index)];
    end
    first_from = (table_eff[0] && table_start[0] < len) ? table_start[0] : len;
    table_sorted = 1'b1;
    for (int i = 1; i < ENTRIES; i++) begin
      if (table_eff[i] && table_start[i] != '1 && (!table_eff[i-1] || table_start[i] <= table_start[i-1])) begin
        table_sorted = 1'b0;
      end
    end
  end

  function automatic logic [IDX_W-1:0] after_index_of(logic [IDX_W-1:0] at);
    return IDX_W'(32'(at) + 1);
  endfunction

  logic unused_checks;

  assign unused_checks = ^{index_end, first_from, table_sorted};

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (table_sorted);
      assert (32'(index) < ENTRIES);
      assert (running || !in_region);
      if (running && !capture) begin
        assert (left != '0);
        assert (32'(left) + 32'(pos) <= 32'(len));
        if (in_region) begin
          assert (table_eff[index] && table_start[index] < len && table_start[index] <= pos);
          assert (32'(pos) + 32'(left) == 32'(index_end));
        end else begin
          assert (32'(pos) + 32'(left) == 32'(first_from));
          assert (first_from > BP_W'(1));
        end
      end
    end
  end
`endif

`ifndef SYNTHESIS
`ifndef FORMAL
  a_table_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) table_sorted);

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(index) < ENTRIES);

  a_region_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && !capture && in_region |-> table_eff[index] && table_start[index] <= pos &&
      32'(pos) + 32'(left) == 32'(index_end));

  a_before_first_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && !capture && !in_region |-> 32'(pos) + 32'(left) == 32'(first_from) && first_from > BP_W'(1));

  a_left_to_period_end :
  assert property (@(posedge clk) disable iff (!rst_n) running && !capture |-> 32'(left) + 32'(pos) <= 32'(len));

  a_left_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) running && !capture |-> left != '0);
`endif
`endif

endmodule
