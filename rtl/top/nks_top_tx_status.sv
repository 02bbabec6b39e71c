// TX status record from the channel-access engine as the two stream words of the RX FC record format.
module nks_top_tx_status #(
    parameter type tx_status_t = nks_pkg::tx_status_t,
    parameter type axis_req_t  = nks_pkg::axis_req_t,
    parameter type axis_rsp_t  = nks_pkg::axis_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic       status_valid,
    output logic       status_ready,
    input  tx_status_t status,

    // PPDU ended by the shaper at a late symbol
    input logic                           late_cut,
    input logic [nks_pkg::FRAME_ID_W-1:0] late_frame_id,

    output axis_req_t record_req,
    input  axis_rsp_t record_rsp
);

  localparam logic [3:0] KIND_TX_STATUS = 4'd2;

  // ---------------------------------------------------------------------------
  // WORD SELECT
  // ---------------------------------------------------------------------------
  // The record is read straight from the held status, word 0 then word 1, and
  // the status is taken with the second word.
  logic second_word;
  logic beat;

  assign beat = record_req.tvalid && record_rsp.tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_word <= 1'b0;
    end else if (beat) begin
      second_word <= !second_word;
    end
  end

  // ---------------------------------------------------------------------------
  // LATE SYMBOL
  // ---------------------------------------------------------------------------
  // The cut is kept with its frame ID until the record of that frame is
  // taken. A later cut replaces it.
  logic                           late_held;
  logic [nks_pkg::FRAME_ID_W-1:0] late_tag;
  logic                           late_match;

  assign late_match = late_held && late_tag == status.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_held <= 1'b0;
      late_tag  <= '0;
    end else if (late_cut) begin
      late_held <= 1'b1;
      late_tag  <= late_frame_id;
    end else if (status_ready && late_match) begin
      late_held <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // RECORD WORDS
  // ---------------------------------------------------------------------------
  logic [nks_pkg::AXIS_DATA_W-1:0] first_data;

  always_comb begin
    first_data        = '0;
    first_data[3:0]   = KIND_TX_STATUS;
    first_data[15:8]  = status.tag;
    first_data[17:16] = status.result;
    first_data[18]    = status.resp_ok;
    first_data[19]    = status.collision;
    first_data[20]    = late_match;
  end

  always_comb begin
    record_req        = '0;
    record_req.tvalid = status_valid;
    record_req.tdata  = second_word ? nks_pkg::AXIS_DATA_W'(status.pb_results) : first_data;
    record_req.tlast  = second_word;
  end

  assign status_ready = record_rsp.tready && second_word;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_status_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid && !status_ready |=> status_valid && $stable(
      status
  ));

  a_second_word_with_status :
  assert property (@(posedge clk) disable iff (!rst_n) second_word |-> status_valid);

endmodule
