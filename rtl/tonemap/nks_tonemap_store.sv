// Accumulator store with its read-modify-write pipeline and write forwarding.
module nks_tonemap_store
  import nks_tonemap_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Accumulated beat, first priority on the read port
    input logic                   beat_valid,
    input logic [WORD_ADDR_W-1:0] beat_addr,
    input logic [     LANE_W-1:0] beat_lane,
    input logic [      LOG_W-1:0] beat_log,

    // Host read, only in a cycle without a beat
    input logic                   read_valid,
    input logic [WORD_ADDR_W-1:0] read_addr,

    // Evaluation read, taken in a cycle without a beat or host read
    input  logic                   scan_valid,
    input  logic [WORD_ADDR_W-1:0] scan_addr,
    output logic                   scan_taken,

    // Clear sweep, takes the write port when no beat writes
    input  logic                   sweep_valid,
    input  logic [WORD_ADDR_W-1:0] sweep_addr,
    output logic                   sweep_taken,

    // Read results two cycles after the read
    output logic  read_word_valid,
    output logic  scan_word_valid,
    output word_t word,

    // Regions with a beat between the read and the write
    output logic [NUM_REGIONS-1:0] regions_in_flight
);

  typedef enum logic [1:0] {
    READ_NONE = 2'd0,
    READ_BEAT = 2'd1,
    READ_HOST = 2'd2,
    READ_SCAN = 2'd3
  } read_kind_e;

  // ---------------------------------------------------------------------------
  // READ PORT
  // ---------------------------------------------------------------------------
  localparam int BANK_ADDR_W = WORD_ADDR_W - REGION_W;
  localparam int COPIES = NUM_REGIONS + 1;  // one a bank, one for the pipeline
  localparam int PIPELINE_COPY = NUM_REGIONS;

  logic                         ram_wen;
  logic       [WORD_ADDR_W-1:0] ram_waddr;
  logic       [WORD_ADDR_W-1:0] ram_raddr;
  read_kind_e                   read_kind;

  always_comb begin
    read_kind = READ_NONE;
    if (beat_valid) begin
      read_kind = READ_BEAT;
    end else if (read_valid) begin
      read_kind = READ_HOST;
    end else if (scan_valid) begin
      read_kind = READ_SCAN;
    end
  end

  assign scan_taken = read_kind == READ_SCAN;

  // The read address drives 64 register files, so it is built once for each
  // bank of eight and once for the pipeline. The copies are marked dont_touch
  // to keep synthesis from merging them back into one wide net.
  (* dont_touch = "true" *) logic [COPIES-1:0] take_read;
  (* dont_touch = "true" *) logic [COPIES-1:0] take_scan;
  (* dont_touch = "true" *) logic [WORD_ADDR_W-1:0] copy_raddr[COPIES];

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    assign take_read[c] = read_valid && !beat_valid;
    assign take_scan[c] = scan_valid && !beat_valid;

    always_comb begin
      copy_raddr[c] = beat_addr;
      if (take_read[c]) begin
        copy_raddr[c] = read_addr;
      end else if (take_scan[c]) begin
        copy_raddr[c] = scan_addr;
      end
    end
  end

  assign ram_raddr = copy_raddr[PIPELINE_COPY];

  // ---------------------------------------------------------------------------
  // PIPELINE
  // ---------------------------------------------------------------------------
  read_kind_e                   s1_kind;
  logic       [WORD_ADDR_W-1:0] s1_addr;
  logic       [     LANE_W-1:0] s1_lane;
  logic       [      LOG_W-1:0] s1_log;
  logic                         s2_valid;
  logic       [WORD_ADDR_W-1:0] s2_addr;
  word_t                        s2_word;
  logic                         s3_valid;
  logic       [WORD_ADDR_W-1:0] s3_addr;
  word_t                        s3_word;
  word_t                        ram_rdata;
  word_t                        current;
  word_t                        updated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_kind <= READ_NONE;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      read_word_valid <= 1'b0;
      scan_word_valid <= 1'b0;
    end else begin
      s1_kind <= read_kind;
      s2_valid <= s1_kind == READ_BEAT;
      s3_valid <= s2_valid;
      read_word_valid <= s1_kind == READ_HOST;
      scan_word_valid <= s1_kind == READ_SCAN;
    end
  end

  always_ff @(posedge clk) begin
    s1_addr <= ram_raddr;
    s1_lane <= beat_lane;
    s1_log  <= beat_log;
    s2_addr <= s1_addr;
    s2_word <= updated;
    s3_addr <= s2_addr;
    s3_word <= s2_word;
    word    <= current;
  end

  // A read issued one cycle before a write of its word, or in the same cycle,
  // sees the old word, so the newer one is taken from the write stages.
  always_comb begin
    current = ram_rdata;
    if (s2_valid && s2_addr == s1_addr) begin
      current = s2_word;
    end else if (s3_valid && s3_addr == s1_addr) begin
      current = s3_word;
    end
  end

  // The first symbol after a clear starts the power sum
  always_comb begin
    updated = current;
    updated[s1_lane].seen = 1'b1;
    updated[s1_lane].sum = current[s1_lane].sum + SUM_W'(s1_log);
    updated[s1_lane].power = current[s1_lane].seen ? log_add(current[s1_lane].power, s1_log) : POWER_W'(s1_log);
  end

  // ---------------------------------------------------------------------------
  // BANKS
  // ---------------------------------------------------------------------------
  word_t                   ram_wdata;
  logic  [   REGION_W-1:0] s1_bank;
  logic  [NUM_REGIONS-1:0] bank_wen;
  logic  [NUM_REGIONS-1:0] bank_ren;
  word_t                   bank_rdata[NUM_REGIONS];

  assign sweep_taken = sweep_valid && !s2_valid;
  assign ram_wen = s2_valid || sweep_valid;
  assign ram_waddr = s2_valid ? s2_addr : sweep_addr;
  assign ram_wdata = s2_valid ? s2_word : '0;
  assign s1_bank = s1_addr[WORD_ADDR_W-1-:REGION_W];
  assign ram_rdata = bank_rdata[s1_bank];

  // One bank a region, each with its own copy of the read address. The
  // register files give undefined data for a read of the word being written,
  // so that read is dropped and the word comes from the forwarding.
  for (genvar b = 0; b < NUM_REGIONS; b++) begin : g_bank
    logic bank_read;

    assign bank_wen[b] = ram_wen && ram_waddr[WORD_ADDR_W-1-:REGION_W] == REGION_W'(b);
    assign bank_read = (beat_valid || take_read[b] || take_scan[b]) && copy_raddr[b][WORD_ADDR_W-1-:REGION_W] == REGION_W'(b);
    assign bank_ren[b] = bank_read && !(ram_wen && ram_waddr == copy_raddr[b]);

    nks_ram_1r1w #(
        .DEPTH(WORDS / NUM_REGIONS),
        .WIDTH($bits(word_t))
    ) u_accumulators (
        .clk  (clk),
        .rst_n(rst_n),
        .wen  (bank_wen[b]),
        .waddr(ram_waddr[BANK_ADDR_W-1:0]),
        .wdata(ram_wdata),
        .ren  (bank_ren[b]),
        .raddr(copy_raddr[b][BANK_ADDR_W-1:0]),
        .rdata(bank_rdata[b])
    );
  end

  always_comb begin
    regions_in_flight = '0;
    if (beat_valid) begin
      regions_in_flight[beat_addr[WORD_ADDR_W-1-:REGION_W]] = 1'b1;
    end
    if (s1_kind == READ_BEAT) begin
      regions_in_flight[s1_addr[WORD_ADDR_W-1-:REGION_W]] = 1'b1;
    end
    if (s2_valid) begin
      regions_in_flight[s2_addr[WORD_ADDR_W-1-:REGION_W]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_host_read_without_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_valid && read_valid));

  a_sum_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_kind == READ_BEAT |-> {1'b0, current[s1_lane].sum} + (SUM_W + 1)'(s1_log) < (SUM_W + 1)'(2 ** SUM_W));

  a_power_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_kind == READ_BEAT && current[s1_lane].seen |-> current[s1_lane].power <= POWER_W'(2 ** POWER_W - 1 - LOG_ADD_STEPS));

  // A swept region never has a beat in the pipeline, so a sweep write needs no forwarding.
  a_sweep_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_valid |-> !regions_in_flight[sweep_addr[WORD_ADDR_W-1-:REGION_W]]);

  a_scan_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_valid |-> !regions_in_flight[scan_addr[WORD_ADDR_W-1-:REGION_W]]);

endmodule
