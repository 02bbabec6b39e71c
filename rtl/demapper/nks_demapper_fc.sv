// FC combiner: adds every diversity copy of the 256 coded FC bits, then sends the block as table rows.
module nks_demapper_fc #(
    parameter  nks_pkg::nks_cfg_t CFG       = nks_pkg::NKS_CFG,
    parameter  type               row_tok_t = nks_pkg::llr_row_tok_t,
    localparam int unsigned       LLR_W     = CFG.llr_width,
    localparam int unsigned       SUM_W     = CFG.llr_acc_width
) (
    input logic clk,
    input logic rst_n,

    input  logic                                in_valid,
    output logic                                in_ready,
    input  logic [                   LLR_W-1:0] in_llr_i,
    input  logic [                   LLR_W-1:0] in_llr_q,
    input  logic [nks_pkg::USED_CARRIERS_W-1:0] in_index,     // used carrier i
    input  logic                                in_last,
    input  logic [     nks_pkg::FRAME_ID_W-1:0] in_frame_id,
    input  logic [         nks_pkg::ITER_W-1:0] iter_limit,

    output logic                      out_valid,
    input  logic                      out_ready,
    output logic     [3:0][SUM_W-1:0] out_data,
    output logic                      out_last,
    output row_tok_t                  out_tok,

    output logic busy
);

  import nks_demapper_pkg::*;

  localparam int unsigned FC_BITS = 256;
  localparam int unsigned FC_ROWS = 64;
  localparam logic signed [SUM_W-1:0] SUM_MAX = SUM_W'((1 << (SUM_W - 1)) - 1);

  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic sum_t add_saturate(sum_t stored, logic [LLR_W-1:0] llr);
    logic signed [SUM_W:0] total;
    total = (SUM_W + 1)'(stored) + (SUM_W + 1)'($signed(llr));
    if (total > (SUM_W + 1)'(SUM_MAX)) begin
      return SUM_MAX;
    end else if (total < -(SUM_W + 1)'(SUM_MAX)) begin
      return -SUM_MAX;
    end else begin
      return sum_t'(total);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // ACCUMULATORS
  // ---------------------------------------------------------------------------
  // The I bit i mod 256 and the Q bit (i + 128) mod 256 of a carrier differ
  // only in bit 7, so each carrier updates two accumulators at one low address.
  sum_t       sums       [FC_BITS];
  logic       in_fire;
  logic       first_copy;
  logic [7:0] addr_i;
  logic [7:0] addr_q;

  assign in_fire    = in_valid && in_ready;
  assign first_copy = in_index < 11'd128;
  assign addr_i     = in_index[7:0];
  assign addr_q     = {~in_index[7], in_index[6:0]};

  always_ff @(posedge clk) begin
    if (in_fire) begin
      sums[addr_i] <= first_copy ? sum_t'($signed(in_llr_i)) : add_saturate(sums[addr_i], in_llr_i);
      sums[addr_q] <= first_copy ? sum_t'($signed(in_llr_q)) : add_saturate(sums[addr_q], in_llr_q);
    end
  end

  // ---------------------------------------------------------------------------
  // READOUT
  // ---------------------------------------------------------------------------
  logic                                         reading;
  logic               [nks_pkg::FRAME_ID_W-1:0] frame_id;
  logic               [    nks_pkg::ITER_W-1:0] frame_iter_limit;
  // Only the output row count of the generator state is needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  row_state_t                                   generator;
  /* verilator lint_on UNUSEDSIGNAL */
  nks_pkg::row_kind_e                           row_kind;
  logic               [     nks_pkg::ROW_W-1:0] row_index;
  logic                                         out_load;
  logic                                         row_emit;
  logic                                         final_row;

  assign in_ready  = !reading;
  assign out_load  = !out_valid || out_ready;
  assign row_emit  = reading && out_load;
  assign final_row = generator.t == OUT_ROWS_W'(FC_ROWS - 1);
  assign busy      = reading;

  nks_demapper_rowgen u_rowgen (
      .clk       (clk),
      .rst_n     (rst_n),
      .format    (block_format(nks_pkg::PB_16, nks_pkg::RATE_1_2)),
      .restart   (in_fire && in_last),
      .load      (1'b0),
      .load_state('0),
      .advance   (row_emit && !final_row),
      .state     (generator),
      .kind      (row_kind),
      .row       (row_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading          <= 1'b0;
      frame_id         <= '0;
      frame_iter_limit <= '0;
      out_valid        <= 1'b0;
    end else begin
      if (in_fire && in_last) begin
        reading          <= 1'b1;
        frame_id         <= in_frame_id;
        frame_iter_limit <= iter_limit;
      end else if (row_emit && final_row) begin
        reading <= 1'b0;
      end

      if (out_load) begin
        out_valid <= row_emit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_emit) begin
      for (int unsigned c = 0; c < 4; c++) begin
        out_data[c] <= sums[{generator.t[5:0], 2'(c-32'(generator.t[1:0]))}];
      end
      out_last              <= final_row;
      out_tok.pb.frame_id   <= frame_id;
      out_tok.pb.pb_idx     <= '0;
      out_tok.pb.is_fc      <= 1'b1;
      out_tok.pb.pb_size    <= nks_pkg::PB_16;
      out_tok.pb.rate       <= nks_pkg::RATE_1_2;
      out_tok.pb.robo       <= nks_pkg::ROBO_OFF;
      out_tok.pb.iter_limit <= frame_iter_limit;
      out_tok.pb.last       <= 1'b1;
      out_tok.pb.fail       <= 1'b0;
      out_tok.kind          <= row_kind;
      out_tok.row           <= row_index;
      out_tok.accumulate    <= 1'b0;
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

  // Fewer than 128 used carriers would leave accumulators unwritten.
  a_enough_carriers :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire && in_last |-> in_index >= 11'd127);

  a_carriers_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && !in_last |=> !in_valid || in_index == $past(
      in_index
  ) + 1'b1);

endmodule
