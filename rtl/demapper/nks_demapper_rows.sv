// Payload row sequencer: turns LLR groups into addressed table rows, PB by PB and copy by copy.
module nks_demapper_rows #(
    parameter  nks_pkg::nks_cfg_t CFG         = nks_pkg::NKS_CFG,
    parameter  type               frame_tok_t = nks_pkg::frame_tok_t,
    parameter  type               row_tok_t   = nks_pkg::llr_row_tok_t,
    localparam int unsigned       LLR_W       = CFG.llr_width,
    localparam int unsigned       SUM_W       = CFG.llr_acc_width
) (
    input logic clk,
    input logic rst_n,

    // Only the PB fields of the frame information are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_tok_t frame,  // held while the frame runs
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [3:0][nks_demapper_pkg::OUT_ROWS_W-1:0] start_row,  // copies 1 to 4

    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [3:0][LLR_W-1:0] in_llr,
    input  logic                  in_end,

    output logic                      out_valid,
    input  logic                      out_ready,
    output logic     [3:0][SUM_W-1:0] out_data,
    output logic                      out_last,
    output row_tok_t                  out_tok,

    output logic                           busy,
    output logic                           frame_done,
    output logic [nks_pkg::FRAME_ID_W-1:0] frame_done_id
);

  import nks_demapper_pkg::*;

  typedef enum logic [1:0] {
    IDLE,
    RUN,
    SURPLUS,
    FAIL
  } state_e;

  // ---------------------------------------------------------------------------
  // FRAME PARAMETERS
  // ---------------------------------------------------------------------------
  state_e                                        state;
  nks_pkg::pb_tok_t                              pb;  // token of the current PB
  logic                [nks_pkg::PB_COUNT_W-1:0] pb_count;
  logic                [                    2:0] copies;
  logic                [                    2:0] copy;
  logic                [         OUT_ROWS_W-1:0] rows_done;  // rows of the current copy
  block_format_t                                 format;
  row_state_t                                    snapshot;

  nks_pkg::pb_size_e                             frame_size;
  nks_pkg::code_rate_e                           frame_rate;

  always_comb begin
    unique case (frame.robo)
      nks_pkg::ROBO_OFF: begin
        frame_size = frame.pb_size;
        frame_rate = frame.rate;
      end
      nks_pkg::ROBO_MINI: begin
        frame_size = nks_pkg::PB_136;
        frame_rate = nks_pkg::RATE_1_2;
      end
      default: begin
        frame_size = nks_pkg::PB_520;
        frame_rate = nks_pkg::RATE_1_2;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // ROW GENERATOR
  // ---------------------------------------------------------------------------
  row_state_t                              generator;
  nks_pkg::row_kind_e                      row_kind;
  logic               [nks_pkg::ROW_W-1:0] row_index;
  logic                                    gen_restart;
  logic                                    gen_load;
  logic                                    gen_advance;
  row_state_t                              gen_load_state;

  nks_demapper_rowgen u_rowgen (
      .clk       (clk),
      .rst_n     (rst_n),
      .format    (format),
      .restart   (gen_restart),
      .load      (gen_load),
      .load_state(gen_load_state),
      .advance   (gen_advance),
      .state     (generator),
      .kind      (row_kind),
      .row       (row_index)
  );

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  logic out_load;
  logic group_take;
  logic end_take;
  logic fail_emit;
  logic copy_end;
  logic last_copy;
  logic block_wrap;
  logic capture;
  logic last_pb;
  logic [OUT_ROWS_W-1:0] next_start;

  always_comb begin
    unique case (copy)
      3'd0:    next_start = start_row[0];
      3'd1:    next_start = start_row[1];
      3'd2:    next_start = start_row[2];
      3'd3:    next_start = start_row[3];
      default: next_start = '0;
    endcase
  end

  assign out_load = !out_valid || out_ready;
  assign in_ready = (state == RUN && (in_end || out_load)) || state == SURPLUS;
  assign group_take = state == RUN && in_valid && !in_end && out_load;
  assign end_take = (state == RUN || state == SURPLUS) && in_valid && in_end;
  assign fail_emit = state == FAIL && out_load;

  assign copy_end = rows_done == format.total_rows - 1'b1;
  assign last_copy = copy + 1'b1 == copies;
  assign block_wrap = generator.t == format.total_rows - 1'b1;
  assign capture = !last_copy && generator.t == next_start;
  assign last_pb = {1'b0, pb.pb_idx} + 6'd1 == pb_count;

  // Copy k+1 resumes from the row where copy k passed its start row, which can
  // be the row being emitted in the very cycle that copy k ends.
  assign gen_load_state = capture ? generator : snapshot;
  assign gen_restart    = (state == IDLE && in_valid) ||
                          (group_take && ((copy_end && last_copy) || (!copy_end && block_wrap)));
  assign gen_load = group_take && copy_end && !last_copy;
  assign gen_advance = group_take && !copy_end && !block_wrap;

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= IDLE;
      pb            <= '0;
      pb_count      <= '0;
      copies        <= '0;
      copy          <= '0;
      rows_done     <= '0;
      format        <= '0;
      snapshot      <= '0;
      frame_done    <= 1'b0;
      frame_done_id <= '0;
    end else begin
      frame_done <= 1'b0;

      if (capture && group_take) begin
        snapshot <= generator;
      end

      unique case (state)
        IDLE: begin
          if (in_valid) begin
            state         <= RUN;
            format        <= block_format(frame_size, frame_rate);
            pb_count      <= frame.pb_count;
            copies        <= 3'(nks_pkg::robo_copies(frame.robo));
            copy          <= '0;
            rows_done     <= '0;
            pb.frame_id   <= frame.frame_id;
            pb.pb_idx     <= '0;
            pb.is_fc      <= 1'b0;
            pb.pb_size    <= frame_size;
            pb.rate       <= frame_rate;
            pb.robo       <= frame.robo;
            pb.iter_limit <= frame.iter_limit;
            pb.last       <= frame.pb_count == nks_pkg::PB_COUNT_W'(1);
            pb.fail       <= 1'b0;
          end
        end

        RUN: begin
          if (end_take) begin
            state <= FAIL;
          end else if (group_take) begin
            if (!copy_end) begin
              rows_done <= rows_done + 1'b1;
            end else begin
              rows_done <= '0;
              if (!last_copy) begin
                copy <= copy + 1'b1;
              end else begin
                copy      <= '0;
                pb.pb_idx <= pb.pb_idx + 1'b1;
                pb.last   <= {1'b0, pb.pb_idx} + 6'd2 == pb_count;
                if (last_pb) begin
                  state <= SURPLUS;
                end
              end
            end
          end
        end

        SURPLUS: begin
          if (end_take) begin
            state         <= IDLE;
            frame_done    <= 1'b1;
            frame_done_id <= pb.frame_id;
          end
        end

        FAIL: begin
          if (fail_emit) begin
            pb.pb_idx <= pb.pb_idx + 1'b1;
            pb.last   <= {1'b0, pb.pb_idx} + 6'd2 == pb_count;
            if (last_pb) begin
              state         <= IDLE;
              frame_done    <= 1'b1;
              frame_done_id <= pb.frame_id;
            end
          end
        end

        default: state <= IDLE;
      endcase
    end
  end

  assign busy = state != IDLE;

  // ---------------------------------------------------------------------------
  // OUTPUT REGISTER
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_load) begin
      out_valid <= group_take || fail_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (group_take) begin
      for (int unsigned c = 0; c < 4; c++) begin
        out_data[c] <= SUM_W'($signed(in_llr[2'(c-32'(generator.t[1:0]))]));
      end
      out_last           <= copy_end && last_copy;
      out_tok.pb         <= pb;
      out_tok.kind       <= row_kind;
      out_tok.row        <= row_index;
      out_tok.accumulate <= copy != '0;
    end else if (fail_emit) begin
      out_data           <= '0;
      out_last           <= 1'b1;
      out_tok.pb         <= pb;
      out_tok.pb.fail    <= 1'b1;
      out_tok.kind       <= nks_pkg::ROW_INFO;
      out_tok.row        <= '0;
      out_tok.accumulate <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_tok
  ) && $stable(
      out_last
  ));

  a_pb_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == RUN || state == FAIL) |-> {1'b0, pb.pb_idx} < pb_count);

  a_copy_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) state == RUN |-> copy < copies);

  a_frame_has_pbs :
  assert property (@(posedge clk) disable iff (!rst_n) state == IDLE && in_valid |-> frame.pb_count != '0);

  a_fail_is_last :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_tok.pb.fail |-> out_last);

endmodule
