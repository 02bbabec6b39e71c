// Coded store, channel interleaver read-out with sub-bank switching, and ROBO copier.
module nks_tx_bits_out #(
    parameter type bits_beat_t = nks_pkg::bits_beat_t
) (
    input logic clk,
    input logic rst_n,

    // Coded store writes from the puncturer
    input logic                                    info_en,
    input logic [                             1:0] info_bank,
    input logic [nks_tx_bits_pkg::BANK_ADDR_W-1:0] info_addr,
    input logic [                             1:0] info_data,
    input logic                                    parity_en,
    input logic [                             1:0] parity_bank,
    input logic [nks_tx_bits_pkg::BANK_ADDR_W-1:0] parity_addr,
    input logic [                             1:0] parity_data,

    // Coded store halves, filled and read in turn
    input  logic                      [1:0] half_full,
    input  nks_tx_bits_pkg::pb_meta_t [1:0] half_meta,
    output logic                            half_release,
    output logic                            released_half,

    output logic       out_valid,
    input  logic       out_ready,
    output bits_beat_t out_beat,

    output logic idle
);

  import nks_pkg::*;
  import nks_tx_bits_pkg::*;

  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // CODED STORE
  // ---------------------------------------------------------------------------
  logic [            3:0][1:0] info_rdata;
  logic [            3:0][1:0] parity_rdata;
  logic                        read_info;
  logic                        read_parity;
  logic [BANK_ADDR_W-1:0]      read_addr;

  for (genvar c = 0; c < 4; c++) begin : g_bank
    nks_ram_1r1w #(
        .DEPTH(BANK_WORDS),
        .WIDTH(2)
    ) u_info (
        .clk  (clk),
        .rst_n(rst_n),
        .wen  (info_en && info_bank == 2'(c)),
        .waddr(info_addr),
        .wdata(info_data),
        .ren  (read_info),
        .raddr(read_addr),
        .rdata(info_rdata[c])
    );

    nks_ram_1r1w #(
        .DEPTH(BANK_WORDS),
        .WIDTH(2)
    ) u_parity (
        .clk  (clk),
        .rst_n(rst_n),
        .wen  (parity_en && parity_bank == 2'(c)),
        .waddr(parity_addr),
        .wdata(parity_data),
        .ren  (read_parity),
        .raddr(read_addr),
        .rdata(parity_rdata[c])
    );
  end

  // ---------------------------------------------------------------------------
  // ROW GENERATOR
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [OUT_ROW_W-1:0] row;  // output row t of the block
    logic [OUT_ROW_W-1:0] acc;
    logic [TABLE_ROW_W-1:0] info_ptr;
    logic [TABLE_ROW_W-1:0] info_start;
    logic [TABLE_ROW_W-1:0] parity_ptr;
    logic [TABLE_ROW_W-1:0] parity_start;
  } rowgen_t;

  logic                           half;
  pb_meta_t                       meta;
  code_params_t                   params;
  logic         [     COPY_W-1:0] copies;
  rowgen_t                        gen;
  rowgen_t                        gen_next;
  rowgen_t                        snapshot;  // state at the next copy's start row
  logic         [    OUT_ROW_W:0] acc_sum;
  logic                           emit_parity;
  logic         [TABLE_ROW_W-1:0] table_row;
  logic         [  TABLE_ROW_W:0] parity_sum;

  assign meta = half_meta[half];
  assign params = code_params(meta.pb_size, meta.rate);
  assign copies = COPY_W'(robo_copies(meta.robo));

  assign acc_sum = {1'b0, gen.acc} + (OUT_ROW_W + 1)'(params.parity_rows);
  assign emit_parity = acc_sum >= {1'b0, params.total_rows};
  assign parity_sum = {1'b0, params.offset} + {1'b0, gen.parity_ptr};
  assign table_row   = !emit_parity ? gen.info_ptr :
      (parity_sum >= {1'b0, params.parity_rows}) ?
      TABLE_ROW_W'(parity_sum - {1'b0, params.parity_rows}) : parity_sum[TABLE_ROW_W-1:0];

  always_comb begin
    logic [TABLE_ROW_W:0] ahead;
    gen_next     = gen;
    gen_next.row = gen.row + 1'b1;
    if (emit_parity) begin
      gen_next.acc = OUT_ROW_W'(acc_sum - {1'b0, params.total_rows});
      ahead        = {1'b0, gen.parity_ptr} + {1'b0, params.step};
      if (ahead >= {1'b0, params.parity_rows}) begin
        gen_next.parity_start = gen.parity_start + 1'b1;
        gen_next.parity_ptr   = gen.parity_start + 1'b1;
      end else begin
        gen_next.parity_ptr = ahead[TABLE_ROW_W-1:0];
      end
    end else begin
      gen_next.acc = acc_sum[OUT_ROW_W-1:0];
      ahead        = {1'b0, gen.info_ptr} + {1'b0, params.step};
      if (ahead >= {1'b0, params.info_rows}) begin
        gen_next.info_start = gen.info_start + 1'b1;
        gen_next.info_ptr   = gen.info_start + 1'b1;
      end else begin
        gen_next.info_ptr = ahead[TABLE_ROW_W-1:0];
      end
    end
    // The block wraps for ROBO copies that started past row 0.
    if (gen.row == params.total_rows - 1'b1) begin
      gen_next = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // COPY CONTROL
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_SHIFTS,
    OUT_RUN
  } out_state_e;

  out_state_e                                   out_state;
  logic       [      COPY_W-1:0]                copy;
  logic       [   OUT_ROW_W-1:0]                copy_rows;  // rows issued in this copy
  logic                                         issue;
  logic                                         last_of_copy;
  logic                                         last_copy;
  logic                                         snapshot_hit;
  logic       [   OUT_ROW_W-1:0]                next_start_row;
  logic                                         robo_start;
  logic                                         robo_busy;
  logic       [  MAX_COPIES-1:0][OUT_ROW_W-1:0] start_row;
  logic       [FIFO_COUNT_W-1:0]                fifo_count;
  logic                                         read_pending;

  assign last_of_copy = copy_rows == params.total_rows - 1'b1;
  assign last_copy = copy == copies - 1'b1;
  assign snapshot_hit = !last_copy && gen.row == next_start_row;

  always_comb begin
    next_start_row = '0;
    for (int k = 1; k < MAX_COPIES; k++) begin
      if (copy == COPY_W'(k - 1)) begin
        next_start_row = start_row[k];
      end
    end
  end
  assign issue = out_state == OUT_RUN &&
      (FIFO_COUNT_W + 1)'(fifo_count) + (FIFO_COUNT_W + 1)'(read_pending) <
      (FIFO_COUNT_W + 1)'(FIFO_DEPTH);
  assign robo_start = out_state == OUT_IDLE && half_full[half] && meta.robo != ROBO_OFF &&
      meta.pb_idx == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state     <= OUT_IDLE;
      half          <= 1'b0;
      copy          <= '0;
      copy_rows     <= '0;
      gen           <= '0;
      snapshot      <= '0;
      half_release  <= 1'b0;
      released_half <= 1'b0;
    end else begin
      half_release <= 1'b0;
      unique case (out_state)
        OUT_IDLE: begin
          copy      <= '0;
          copy_rows <= '0;
          gen       <= '0;
          if (half_full[half]) begin
            out_state <= robo_start ? OUT_SHIFTS : OUT_RUN;
          end
        end
        OUT_SHIFTS: begin
          if (!robo_busy) begin
            out_state <= OUT_RUN;
          end
        end
        default: begin
          if (issue) begin
            if (snapshot_hit) begin
              snapshot <= gen;
            end
            if (last_of_copy) begin
              copy_rows <= '0;
              if (last_copy) begin
                out_state     <= OUT_IDLE;
                half          <= !half;
                half_release  <= 1'b1;
                released_half <= half;
              end else begin
                copy <= copy + 1'b1;
                gen  <= snapshot_hit ? gen : snapshot;
              end
            end else begin
              copy_rows <= copy_rows + 1'b1;
              gen       <= gen_next;
            end
          end
        end
      endcase
    end
  end

  nks_tx_bits_robo u_robo (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (robo_start),
      .robo         (meta.robo),
      .used_carriers(meta.used_carriers),
      .busy         (robo_busy),
      .start_row    (start_row)
  );

  // ---------------------------------------------------------------------------
  // READ AND BEAT
  // ---------------------------------------------------------------------------
  logic                        pending_parity;
  logic                        pending_odd;
  logic       [           1:0] pending_rotate;
  logic                        pending_last;
  logic       [FRAME_ID_W-1:0] pending_frame_id;
  logic       [           3:0] column_bits;
  logic       [           3:0] rotated;
  logic                        fifo_in_ready;
  logic                        unused_fifo_full;
  logic                        unused_fifo_empty;
  logic                        unused_params;
  bits_beat_t                  beat;

  assign read_addr   = (half ? BANK_ADDR_W'(BANK_HALF_WORDS) : '0) + BANK_ADDR_W'(table_row >> 1);
  assign read_info   = issue && !emit_parity;
  assign read_parity = issue && emit_parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pending_parity   <= emit_parity;
      pending_odd      <= table_row[0];
      pending_rotate   <= gen.row[1:0];
      pending_last     <= meta.last && last_copy && last_of_copy;
      pending_frame_id <= meta.frame_id;
    end
  end

  for (genvar c = 0; c < 4; c++) begin : g_column
    assign column_bits[c] = pending_parity ? parity_rdata[c][pending_odd] : info_rdata[c][pending_odd];
  end

  // Sub-bank switching: beat bit m is column (t + m) mod 4.
  always_comb begin
    unique case (pending_rotate)
      2'd1: rotated = {column_bits[0], column_bits[3:1]};
      2'd2: rotated = {column_bits[1:0], column_bits[3:2]};
      2'd3: rotated = {column_bits[2:0], column_bits[3]};
      default: rotated = column_bits;
    endcase
  end

  // The step and offset of the code parameters are used, the turbo fields are not.
  assign unused_params = ^params;

  always_comb begin
    beat              = '0;
    beat.data         = rotated;
    beat.count        = 3'd4;
    beat.last         = pending_last;
    beat.tok.frame_id = pending_frame_id;
    beat.tok.is_fc    = 1'b0;
  end

  nks_fifo #(
      .T    (bits_beat_t),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (fifo_in_ready),
      .in_data  (beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_beat),
      .count    (fifo_count),
      .full     (unused_fifo_full),
      .empty    (unused_fifo_empty)
  );

  assign idle = out_state == OUT_IDLE && !read_pending && fifo_count == '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_row_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> table_row < (emit_parity ? params.parity_rows : params.info_rows));

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> fifo_in_ready);

  a_shift_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_state == OUT_RUN |-> !robo_busy);

  a_write_not_read_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_state == OUT_RUN && info_en |-> (info_addr >= BANK_ADDR_W'(BANK_HALF_WORDS)) != half);

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_beat
  ));

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  c_next_copy :
  cover property (@(posedge clk) disable iff (!rst_n) issue && last_of_copy && !last_copy);

  c_snapshot_on_copy_end :
  cover property (@(posedge clk) disable iff (!rst_n) issue && last_of_copy && snapshot_hit);

  c_block_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue && gen.row == params.total_rows - 1'b1 && !last_of_copy);

  c_output_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) out_state == OUT_RUN && !issue);

endmodule
