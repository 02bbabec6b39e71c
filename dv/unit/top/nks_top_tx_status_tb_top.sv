// TX status module with its status and record struct ports flattened for the C++ harness.
module nks_top_tx_status_tb_top
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                        status_valid,
    output logic                        status_ready,
    input  logic [      FRAME_ID_W-1:0] status_tag,
    input  logic [                 1:0] status_result,
    input  logic                        status_resp_ok,
    input  logic                        status_collision,
    input  logic [MAX_PB_PER_FRAME-1:0] status_pb_results,

    input logic                  late_cut,
    input logic [FRAME_ID_W-1:0] late_frame_id,

    output logic                   record_valid,
    output logic [AXIS_DATA_W-1:0] record_data,
    output logic                   record_user,
    output logic                   record_last,
    input  logic                   record_ready
);

  tx_status_t status;
  axis_req_t  record_req;
  axis_rsp_t  record_rsp;

  always_comb begin
    status            = '0;
    status.tag        = status_tag;
    status.result     = tx_result_e'(status_result);
    status.resp_ok    = status_resp_ok;
    status.collision  = status_collision;
    status.pb_results = status_pb_results;
    record_rsp        = '0;
    record_rsp.tready = record_ready;
  end

  assign record_valid = record_req.tvalid;
  assign record_data  = record_req.tdata;
  assign record_user  = record_req.tuser;
  assign record_last  = record_req.tlast;

  nks_top_tx_status u_tx_status (
      .clk          (clk),
      .rst_n        (rst_n),
      .status_valid (status_valid),
      .status_ready (status_ready),
      .status       (status),
      .late_cut     (late_cut),
      .late_frame_id(late_frame_id),
      .record_req   (record_req),
      .record_rsp   (record_rsp)
  );

endmodule
