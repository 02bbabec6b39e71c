// Turbo decoder with its struct ports flattened for the C++ harness.
module nks_turbo_dec_tb_top
  import nks_pkg::*;
#(
    parameter int METRIC_WIDTH = NKS_CFG.metric_width
) (
    input logic clk,
    input logic rst_n,

    input  logic                  row_valid,
    output logic                  row_ready,
    input  logic [          31:0] row_data,
    input  logic                  row_last,
    input  logic [FRAME_ID_W-1:0] row_frame_id,
    input  logic [  PB_IDX_W-1:0] row_pb_idx,
    input  logic                  row_is_fc,
    input  logic [           1:0] row_pb_size,
    input  logic [           1:0] row_rate,
    input  logic [    ITER_W-1:0] row_iter_limit,
    input  logic                  row_pb_last,
    input  logic                  row_fail,
    input  logic                  row_parity,
    input  logic [     ROW_W-1:0] row_index,
    input  logic                  row_accumulate,

    input logic                  frame_end,
    input logic [FRAME_ID_W-1:0] frame_end_id,
    input logic                  early_stop,

    output logic                  hd_valid,
    output logic [          31:0] hd_data,
    output logic                  hd_last,
    output logic [FRAME_ID_W-1:0] hd_frame_id,
    output logic [  PB_IDX_W-1:0] hd_pb_idx,
    output logic                  hd_is_fc,
    output logic [    ITER_W-1:0] hd_iteration,

    input logic verdict_valid,
    input logic verdict_pass,

    output logic                  done_valid,
    output logic [FRAME_ID_W-1:0] done_frame_id,
    output logic [  PB_IDX_W-1:0] done_pb_idx,
    output logic                  done_is_fc,
    output logic                  done_fail,
    output logic [    ITER_W-1:0] done_iterations,
    output logic [           7:0] done_mean_llr,

    output logic [7:0] metric_width
);

  localparam nks_cfg_t CFG = '{
      adc_width: NKS_CFG.adc_width,
      dac_width: NKS_CFG.dac_width,
      fft_width: NKS_CFG.fft_width,
      fft_exp_width: NKS_CFG.fft_exp_width,
      eq_width: NKS_CFG.eq_width,
      snr_width: NKS_CFG.snr_width,
      llr_width: NKS_CFG.llr_width,
      llr_acc_width: NKS_CFG.llr_acc_width,
      ext_width: NKS_CFG.ext_width,
      metric_width: METRIC_WIDTH,
      gain_width: NKS_CFG.gain_width,
      sample_buffer_depth: NKS_CFG.sample_buffer_depth,
      status_fifo_depth: NKS_CFG.status_fifo_depth,
      body_buffer_pbs: NKS_CFG.body_buffer_pbs
  };

  llr_row_tok_t row_tok;
  hd_tok_t      hd_tok;
  dec_tok_t     done_tok;

  always_comb begin
    row_tok               = '0;
    row_tok.pb.frame_id   = row_frame_id;
    row_tok.pb.pb_idx     = row_pb_idx;
    row_tok.pb.is_fc      = row_is_fc;
    row_tok.pb.pb_size    = pb_size_e'(row_pb_size);
    row_tok.pb.rate       = code_rate_e'(row_rate);
    row_tok.pb.iter_limit = row_iter_limit;
    row_tok.pb.last       = row_pb_last;
    row_tok.pb.fail       = row_fail;
    row_tok.kind          = row_parity ? ROW_PARITY : ROW_INFO;
    row_tok.row           = row_index;
    row_tok.accumulate    = row_accumulate;
  end

  nks_turbo_dec #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_tok      (row_tok),
      .row_data     (row_data),
      .row_last     (row_last),
      .frame_end    (frame_end),
      .frame_end_id (frame_end_id),
      .early_stop   (early_stop),
      .hd_valid     (hd_valid),
      .hd_data      (hd_data),
      .hd_last      (hd_last),
      .hd_tok       (hd_tok),
      .verdict_valid(verdict_valid),
      .verdict_pass (verdict_pass),
      .done_valid   (done_valid),
      .done_tok     (done_tok)
  );

  assign metric_width    = 8'(METRIC_WIDTH);
  assign hd_frame_id     = hd_tok.pb.frame_id;
  assign hd_pb_idx       = hd_tok.pb.pb_idx;
  assign hd_is_fc        = hd_tok.pb.is_fc;
  assign hd_iteration    = hd_tok.half_iter;
  assign done_frame_id   = done_tok.pb.frame_id;
  assign done_pb_idx     = done_tok.pb.pb_idx;
  assign done_is_fc      = done_tok.pb.is_fc;
  assign done_fail       = done_tok.pb.fail;
  assign done_iterations = done_tok.iterations;
  assign done_mean_llr   = done_tok.mean_llr;

  // TEST PLAN COVER POINTS
  logic plan_block_cut;
  logic plan_fc_ahead;

  assign plan_block_cut = u_dut.u_ctrl.block_ends && !(verdict_pass && u_dut.u_ctrl.stop_on_pass);
  assign plan_fc_ahead = u_dut.u_ctrl.select && u_dut.u_ctrl.is_fc[u_dut.u_ctrl.select_buffer]
      && u_dut.u_ctrl.full[!u_dut.u_ctrl.select_buffer] && !u_dut.u_ctrl.is_fc[!u_dut.u_ctrl.select_buffer];

  c_plan_decoder_early_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_dut.u_ctrl.verdict_block && verdict_pass && u_dut.u_ctrl.stop_on_pass);

  c_early_stop_off_pass_continues :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_dut.u_ctrl.verdict_block && verdict_pass && !u_dut.u_ctrl.block_ends);

  c_plan_decoder_iteration_limit :
  cover property (@(posedge clk) disable iff (!rst_n) u_dut.u_ctrl.verdict_final);

  c_plan_decoder_backlog_cap :
  cover property (@(posedge clk) disable iff (!rst_n) plan_block_cut && u_dut.u_ctrl.backlog && !u_dut.u_ctrl.late);

  c_plan_decoder_deadline :
  cover property (@(posedge clk) disable iff (!rst_n) plan_block_cut && u_dut.u_ctrl.late);

  c_plan_decoder_fc_ahead_of_pbs :
  cover property (@(posedge clk) disable iff (!rst_n) plan_fc_ahead);

endmodule
