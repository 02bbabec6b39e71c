// Pipelined walk that totals the coded bits and loaded carriers of committed or staged maps.
module nks_host_walk
  import nks_pkg::*;
  import nks_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  start,     // one-cycle request, only while not busy
    input logic  all_maps,  // 16 passes, one per logical map, else one pass
    input band_e band,

    output logic                 read_valid,
    output logic [    MAP_W-1:0] read_pass,
    output logic [TM_ADDR_W-1:0] read_group,
    input  logic                 read_grant,
    input  logic [          7:0] read_mask,   // notch bits of read_group, this cycle
    input  logic [TM_WORD_W-1:0] read_codes,  // codes, the cycle after the grant

    output logic                          busy,
    output logic                          done,
    output totals_t [       NUM_MAPS-1:0] result,
    output logic    [USED_CARRIERS_W-1:0] used_carriers,
    output logic    [  SYNCP_COUNT_W-1:0] syncp_kept,     // K, first pass
    output logic    [  SYNCP_COUNT_W-1:0] probe_usable    // U, first pass
);

  localparam logic [TM_ADDR_W-1:0] LAST_GROUP = TM_ADDR_W'(TM_WORDS - 1);
  localparam int GROUP_SUM_W = 7;  // up to 8 x 12 bits
  localparam logic [TM_ADDR_W-1:0] FIRST_SYNCP = TM_ADDR_W'(FIRST_SYNCP_GROUP);
  localparam logic [TM_ADDR_W-1:0] LAST_SYNCP = TM_ADDR_W'(FIRST_SYNCP_GROUP + NUM_SYNCP - 1);

  // ---------------------------------------------------------------------------
  // ISSUE
  // ---------------------------------------------------------------------------
  logic                  issuing;
  logic                  single_pass;
  logic  [    MAP_W-1:0] pass;
  logic  [TM_ADDR_W-1:0] group;
  logic                  issue_fire;
  logic                  issue_last;
  band_e                 walk_band;

  assign issue_fire = issuing && read_grant;
  assign issue_last = group == LAST_GROUP && (single_pass || pass == MAP_W'(NUM_MAPS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing     <= 1'b0;
      single_pass <= 1'b0;
      pass        <= '0;
      group       <= '0;
      walk_band   <= BAND_30M;
    end else if (start) begin
      issuing     <= 1'b1;
      single_pass <= !all_maps;
      pass        <= '0;
      group       <= '0;
      walk_band   <= band;
    end else if (issue_fire) begin
      group <= group + 1'b1;
      if (group == LAST_GROUP) begin
        pass <= pass + 1'b1;
      end
      if (issue_last) begin
        issuing <= 1'b0;
      end
    end
  end

  assign read_valid = issuing;
  assign read_pass  = pass;
  assign read_group = group;

  // Carriers of the group inside the band
  logic [7:0] in_band;

  always_comb begin
    for (int j = 0; j < 8; j++) begin
      logic [CARRIER_W-1:0] carrier;
      carrier = {group, 3'(j)};
      in_band[j] = carrier >= CARRIER_W'(FIRST_CARRIER) &&
          (walk_band == BAND_50M || carrier <= CARRIER_W'(LAST_CARRIER_30M));
    end
  end

  // ---------------------------------------------------------------------------
  // GROUP SUMS
  // ---------------------------------------------------------------------------
  logic             sum_valid;
  logic             sum_pass_end;
  logic             sum_walk_end;
  logic [MAP_W-1:0] sum_pass;
  logic [      7:0] sum_used;
  logic             sum_syncp;  // group holds a SYNCP carrier, first pass

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid    <= 1'b0;
      sum_pass_end <= 1'b0;
      sum_walk_end <= 1'b0;
      sum_pass     <= '0;
      sum_used     <= '0;
      sum_syncp    <= 1'b0;
    end else begin
      sum_valid    <= issue_fire;
      sum_pass_end <= issue_fire && group == LAST_GROUP;
      sum_walk_end <= issue_fire && issue_last;
      sum_pass     <= pass;
      sum_used     <= in_band & ~read_mask;
      sum_syncp    <= issue_fire && pass == '0 && group >= FIRST_SYNCP && group <= LAST_SYNCP;
    end
  end

  logic [GROUP_SUM_W-1:0] group_bits;
  logic [            3:0] group_loaded;
  logic [            3:0] group_used;
  logic                   group_reserved;

  always_comb begin
    group_bits     = '0;
    group_loaded   = '0;
    group_used     = '0;
    group_reserved = 1'b0;
    for (int j = 0; j < 8; j++) begin
      logic [TM_CODE_W-1:0] code;
      code = read_codes[TM_CODE_W*j+:TM_CODE_W];
      if (sum_used[j]) begin
        group_bits     = group_bits + GROUP_SUM_W'(tm_bits(code));
        group_loaded   = group_loaded + 4'(code != TM_ZERO && !tm_reserved(code));
        group_used     = group_used + 4'd1;
        group_reserved = group_reserved || tm_reserved(code);
      end
    end
  end

  logic                   add_valid;
  logic                   add_pass_end;
  logic                   add_walk_end;
  logic [      MAP_W-1:0] add_pass;
  logic [GROUP_SUM_W-1:0] add_bits;
  logic [            3:0] add_loaded;
  logic [            3:0] add_used;
  logic                   add_reserved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid    <= 1'b0;
      add_pass_end <= 1'b0;
      add_walk_end <= 1'b0;
      add_pass     <= '0;
      add_bits     <= '0;
      add_loaded   <= '0;
      add_used     <= '0;
      add_reserved <= 1'b0;
    end else begin
      add_valid    <= sum_valid;
      add_pass_end <= sum_valid && sum_pass_end;
      add_walk_end <= sum_valid && sum_walk_end;
      add_pass     <= sum_pass;
      add_bits     <= group_bits;
      add_loaded   <= group_loaded;
      add_used     <= group_used;
      add_reserved <= group_reserved;
    end
  end

  // ---------------------------------------------------------------------------
  // ACCUMULATION
  // ---------------------------------------------------------------------------
  totals_t                       running;
  totals_t                       running_next;
  logic    [USED_CARRIERS_W-1:0] used_count;

  always_comb begin
    running_next              = running;
    running_next.bits_per_sym = running.bits_per_sym + BITS_PER_SYM_W'(add_bits);
    running_next.loaded       = running.loaded + USED_CARRIERS_W'(add_loaded);
    running_next.reserved     = running.reserved || add_reserved;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running       <= '0;
      used_count    <= '0;
      result        <= '0;
      used_carriers <= '0;
      done          <= 1'b0;
    end else begin
      done <= add_valid && add_walk_end;
      if (start) begin
        running    <= '0;
        used_count <= '0;
      end else if (add_valid) begin
        running <= add_pass_end ? '0 : running_next;
        if (add_pass_end) begin
          result[add_pass] <= running_next;
        end
        if (add_pass == '0) begin
          used_count <= used_count + USED_CARRIERS_W'(add_used);
          if (add_pass_end) begin
            used_carriers <= used_count + USED_CARRIERS_W'(add_used);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SYNCP CARRIERS
  // ---------------------------------------------------------------------------
  // SYNCP carrier 8m is bit 0 of group m, and the first pass visits the groups
  // in order, so a probe carrier is usable when the last two SYNCP carriers
  // seen were kept as well.
  logic       syncp_keep;
  logic [1:0] keep_history;

  assign syncp_keep = sum_syncp && sum_used[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_history <= '0;
      syncp_kept   <= '0;
      probe_usable <= '0;
    end else if (start) begin
      keep_history <= '0;
      syncp_kept   <= '0;
      probe_usable <= '0;
    end else if (sum_syncp) begin
      keep_history <= {keep_history[0], syncp_keep};
      syncp_kept   <= syncp_kept + SYNCP_COUNT_W'(syncp_keep);
      probe_usable <= probe_usable + SYNCP_COUNT_W'(syncp_keep && &keep_history);
    end
  end

  assign busy = issuing || sum_valid || add_valid || done;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_grant_only_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) read_grant |-> read_valid);

  a_syncp_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      syncp_kept <= SYNCP_COUNT_W'(NUM_SYNCP) && probe_usable <= syncp_kept);

  a_bits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid |-> running.bits_per_sym <= BITS_PER_SYM_W'(MAX_USED_CARRIERS * 12));

endmodule
