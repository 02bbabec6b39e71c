// LLR row pipeline: maps table rows onto window banks and writes or accumulates them.
module nks_turbo_dec_rows #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type row_tok_t = nks_pkg::llr_row_tok_t,
    localparam int unsigned C = CFG.llr_acc_width
) (
    input logic clk,
    input logic rst_n,

    // Accepted beats
    input logic                  beat,
    input logic                  beat_buffer,
    input row_tok_t              beat_tok,
    input logic     [3:0][C-1:0] beat_data,
    input logic                  beat_last,

    // Buffer word read, data one cycle later
    output logic                                       read,
    output logic                                       read_buffer,
    output logic [nks_turbo_dec_pkg::MEM_W-1:0]        read_mem,
    output logic [nks_turbo_dec_pkg::POS_W-1:0]        read_addr,
    input  logic [                         7:0][C-1:0] rdata,

    // Buffer word write
    output logic                                       write,
    output logic                                       write_buffer,
    output logic [nks_turbo_dec_pkg::MEM_W-1:0]        write_mem,
    output logic [nks_turbo_dec_pkg::POS_W-1:0]        write_addr,
    output logic [                         7:0][C-1:0] wdata,

    // Block complete once its last beat is written
    output logic complete,
    output logic complete_buffer
);

  import nks_pkg::*;
  import nks_turbo_dec_pkg::*;

  localparam logic signed [C:0] LLR_MAX = (C + 1)'((1 << (C - 1)) - 1);

  typedef struct packed {
    logic             buffer;
    logic             parity;
    logic [ROW_W-1:0] row;
    logic             accumulate;
    logic             fail;
    logic             last;
    pb_size_e         size;
    code_rate_e       rate;
  } beat_info_t;

  typedef struct packed {
    logic             buffer;
    logic [MEM_W-1:0] mem;
    logic             half;
    logic [POS_W-1:0] addr;
    logic             accumulate;
    logic             fail;
    logic             last;
  } target_t;

  // ---------------------------------------------------------------------------
  // R0: ACCEPTED BEAT
  // ---------------------------------------------------------------------------
  logic                    r0_valid;
  beat_info_t              r0_info;
  logic       [3:0][C-1:0] r0_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r0_valid <= 1'b0;
    end else begin
      r0_valid <= beat;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      r0_info.buffer     <= beat_buffer;
      r0_info.parity     <= beat_tok.kind == ROW_PARITY;
      r0_info.row        <= beat_tok.row;
      r0_info.accumulate <= beat_tok.accumulate;
      r0_info.fail       <= beat_tok.pb.fail;
      r0_info.last       <= beat_last;
      r0_info.size       <= beat_tok.pb.pb_size;
      r0_info.rate       <= beat_tok.pb.rate;
      r0_data            <= beat_data;
    end
  end

  // ---------------------------------------------------------------------------
  // R1: DIVIDE BY FIVE
  // ---------------------------------------------------------------------------
  // floor(r / 5) = (r * 205) >> 10 for every r below 1,024
  logic                          r1_valid;
  beat_info_t                    r1_info;
  logic       [      3:0][C-1:0] r1_data;
  logic       [ROW_W-1:0]        r1_fifth;
  logic       [ROW_W+7:0]        times_205;

  assign times_205 = ({8'd0, r0_info.row} << 7) + ({8'd0, r0_info.row} << 6)
      + ({8'd0, r0_info.row} << 3) + ({8'd0, r0_info.row} << 2) + {8'd0, r0_info.row};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= r0_valid;
    end
  end

  always_ff @(posedge clk) begin
    r1_info  <= r0_info;
    r1_data  <= r0_data;
    r1_fifth <= ROW_W'(times_205 >> 10);
  end

  // ---------------------------------------------------------------------------
  // R2: BANK AND ADDRESS
  // ---------------------------------------------------------------------------
  logic                       r2_valid;
  target_t                    r2_target;
  logic    [      3:0][C-1:0] r2_data;
  logic    [ROW_W-1:0]        position;  // info bit or parity position within a quarter
  logic    [      2:0]        remainder;
  logic    [ROW_W-2:0]        step;
  logic    [MEM_W-1:0]        mem;
  logic    [POS_W-1:0]        window;
  logic                       upper;

  assign remainder = 3'(r1_info.row - ((r1_fifth << 2) + r1_fifth));
  assign window    = window_len(r1_info.size);

  always_comb begin
    if (!r1_info.parity) begin
      position = r1_info.row;
      mem      = r1_info.row[0] ? MEM_SYS_B : MEM_SYS_A;
    end else begin
      unique case (r1_info.rate)
        RATE_16_21: position = {r1_fifth[ROW_W-5:0], 4'(3 * remainder)};
        RATE_8_9:   position = {r1_info.row[ROW_W-4:1], r1_info.row[0] ? 4'd9 : 4'd0};
        default:    position = r1_info.row;
      endcase
      mem = position[0] ? MEM_PAR_2 : MEM_PAR_1;
    end
    step  = position[ROW_W-1:1];
    upper = {1'b0, step} >= {2'b0, window};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid <= 1'b0;
    end else begin
      r2_valid <= r1_valid;
    end
  end

  always_ff @(posedge clk) begin
    r2_target.buffer     <= r1_info.buffer;
    r2_target.mem        <= mem;
    r2_target.half       <= upper;
    r2_target.addr       <= upper ? POS_W'(step - window) : POS_W'(step);
    r2_target.accumulate <= r1_info.accumulate;
    r2_target.fail       <= r1_info.fail;
    r2_target.last       <= r1_info.last;
    r2_data              <= r1_data;
  end

  // ---------------------------------------------------------------------------
  // R3: WORD READ
  // ---------------------------------------------------------------------------
  // A row writes four banks of an eight-bank word, so every row reads its word
  // first. A word written again right behind itself takes the value being
  // written instead of reading the RAM in the cycle of the write.
  logic                 r3_valid;
  target_t              r3_target;
  logic    [3:0][C-1:0] r3_data;
  logic                 r3_forward;
  logic                 r4_valid;
  target_t              r4_target;
  logic                 same_as_r4;

  assign same_as_r4 = write && r2_target.buffer == r4_target.buffer
      && r2_target.mem == r4_target.mem && r2_target.addr == r4_target.addr;

  assign read = r2_valid && !r2_target.fail && !same_as_r4;
  assign read_buffer = r2_target.buffer;
  assign read_mem = r2_target.mem;
  assign read_addr = r2_target.addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r3_valid <= 1'b0;
    end else begin
      r3_valid <= r2_valid;
    end
  end

  always_ff @(posedge clk) begin
    r3_target  <= r2_target;
    r3_data    <= r2_data;
    r3_forward <= same_as_r4;
  end

  // ---------------------------------------------------------------------------
  // R4: SATURATING WORD WRITE
  // ---------------------------------------------------------------------------
  // Column c of a row is window 2c in the lower half of the table and 2c + 1 in
  // the upper half.
  logic [7:0][C-1:0] stored;
  logic [7:0][C-1:0] previous_wdata;

  assign r4_valid  = r3_valid;
  assign r4_target = r3_target;
  assign stored    = r3_forward ? previous_wdata : rdata;

  function automatic logic [C-1:0] saturate(logic signed [C:0] value);
    if (value > LLR_MAX) begin
      return C'(LLR_MAX);
    end else if (value < -LLR_MAX) begin
      return C'(-LLR_MAX);
    end
    return C'(value);
  endfunction

  always_comb begin
    wdata = stored;
    for (int column = 0; column < 4; column++) begin
      logic signed [C:0] sum;
      int bank;
      bank = 2 * column + int'(r4_target.half);
      sum  = (C + 1)'($signed(r3_data[column]));
      if (r4_target.accumulate) begin
        sum = sum + (C + 1)'($signed(stored[bank]));
      end
      wdata[bank] = saturate(sum);
    end
  end

  assign write        = r4_valid && !r4_target.fail;
  assign write_buffer = r4_target.buffer;
  assign write_mem    = r4_target.mem;
  assign write_addr   = r4_target.addr;

  always_ff @(posedge clk) begin
    if (write) begin
      previous_wdata <= wdata;
    end
  end

  assign complete        = r4_valid && r4_target.last;
  assign complete_buffer = r4_target.buffer;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_short_block_ends :
  assert property (@(posedge clk) disable iff (!rst_n) beat && beat_tok.pb.fail |-> beat_last);

  a_row_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      r1_valid && !r1_info.fail |-> {1'b0, step} < {1'b0, window, 1'b0});

  a_no_read_of_written_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      read && write |-> !(read_buffer == write_buffer && read_mem == write_mem
                          && read_addr == write_addr));

  // The word under write was read in the cycle before, unless it was forwarded.
  a_word_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n) write && !r3_forward |-> $past(
      read
  ) && $past(
      {read_buffer, read_mem, read_addr}
  ) == {write_buffer, write_mem, write_addr});

endmodule
