// Demapper with its struct ports flattened for the C++ harness.
module nks_demapper_tb_top
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                         in_valid,
    output logic                         in_ready,
    input  logic signed [          13:0] in_point_i,
    input  logic signed [          13:0] in_point_q,
    input  logic        [           7:0] in_weight,
    input  logic        [           3:0] in_code,
    input  logic                         in_last,
    input  logic        [FRAME_ID_W-1:0] in_frame_id,
    input  logic        [           2:0] in_kind,
    input  logic                         in_sym_last,
    input  logic                         in_erased,

    input logic                       frame_valid,
    input logic [     FRAME_ID_W-1:0] frame_id,
    input logic [                1:0] frame_pb_size,
    input logic [                1:0] frame_rate,
    input logic [                1:0] frame_robo,
    input logic [     PB_COUNT_W-1:0] frame_pb_count,
    input logic [USED_CARRIERS_W-1:0] frame_used_carriers,
    input logic [         ITER_W-1:0] frame_iter_limit,
    input logic                       frame_fc_fail,
    input logic                       frame_refused,

    input logic [ITER_W-1:0] fc_iter_limit,

    input logic                  frame_end,
    input logic [FRAME_ID_W-1:0] frame_end_id,

    output logic                  row_valid,
    input  logic                  row_ready,
    output logic [          31:0] row_data,
    output logic                  row_last,
    output logic [FRAME_ID_W-1:0] row_frame_id,
    output logic [  PB_IDX_W-1:0] row_pb_idx,
    output logic                  row_is_fc,
    output logic [           1:0] row_pb_size,
    output logic [           1:0] row_rate,
    output logic [           1:0] row_robo,
    output logic [    ITER_W-1:0] row_iter_limit,
    output logic                  row_pb_last,
    output logic                  row_fail,
    output logic                  row_parity,
    output logic [     ROW_W-1:0] row_index,
    output logic                  row_accumulate,

    output logic                  frame_done,
    output logic [FRAME_ID_W-1:0] frame_done_id,

    output logic [15:0] orphan_count
);

  eq_carrier_t  carrier;
  sym_tok_t     sym;
  frame_tok_t   frame;
  llr_row_tok_t tok;

  always_comb begin
    carrier             = '0;
    carrier.point_i     = in_point_i;
    carrier.point_q     = in_point_q;
    carrier.weight      = in_weight;
    carrier.code        = in_code;

    sym                 = '0;
    sym.frame_id        = in_frame_id;
    sym.kind            = sym_kind_e'(in_kind);
    sym.last            = in_sym_last;
    sym.erased          = in_erased;

    frame               = '0;
    frame.frame_id      = frame_id;
    frame.pb_size       = pb_size_e'(frame_pb_size);
    frame.rate          = code_rate_e'(frame_rate);
    frame.robo          = robo_mode_e'(frame_robo);
    frame.pb_count      = frame_pb_count;
    frame.used_carriers = frame_used_carriers;
    frame.iter_limit    = frame_iter_limit;
    frame.fc_fail       = frame_fc_fail;
    frame.refused       = frame_refused;
  end

  nks_demapper u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_data      (carrier),
      .in_last      (in_last),
      .in_tok       (sym),
      .frame_valid  (frame_valid),
      .frame_tok    (frame),
      .fc_iter_limit(fc_iter_limit),
      .frame_end    (frame_end),
      .frame_end_id (frame_end_id),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_data     (row_data),
      .row_last     (row_last),
      .row_tok      (tok),
      .frame_done   (frame_done),
      .frame_done_id(frame_done_id),
      .orphan_count (orphan_count)
  );

  assign row_frame_id   = tok.pb.frame_id;
  assign row_pb_idx     = tok.pb.pb_idx;
  assign row_is_fc      = tok.pb.is_fc;
  assign row_pb_size    = tok.pb.pb_size;
  assign row_rate       = tok.pb.rate;
  assign row_robo       = tok.pb.robo;
  assign row_iter_limit = tok.pb.iter_limit;
  assign row_pb_last    = tok.pb.last;
  assign row_fail       = tok.pb.fail;
  assign row_parity     = tok.kind == ROW_PARITY;
  assign row_index      = tok.row;
  assign row_accumulate = tok.accumulate;

endmodule
