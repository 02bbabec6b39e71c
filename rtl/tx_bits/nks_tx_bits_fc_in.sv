// FC field collector and CRC-24 for the transmitted FC block.
module nks_tx_bits_fc_in #(
    parameter type axis_req_t = nks_pkg::axis_req_t,
    parameter type axis_rsp_t = nks_pkg::axis_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic enable, // low while the unit leaves reset

    input  logic                     job_valid,
    output logic                     job_ready,
    input  nks_tx_bits_pkg::fc_job_t job,

    input  axis_req_t s_axis_fc_req,
    output axis_rsp_t s_axis_fc_rsp,

    output logic                                block_valid,
    input  logic                                block_ready,
    output logic [  nks_pkg::FC_BLOCK_BITS-1:0] block,
    output logic [nks_pkg::USED_CARRIERS_W-1:0] used_carriers,
    output logic [     nks_pkg::FRAME_ID_W-1:0] frame_id
);

  import nks_pkg::*;
  import nks_tx_bits_pkg::*;

  localparam int FC_WORDS = 4;
  localparam int LAST_WORD_BITS = FC_FIELD_BITS - (FC_WORDS - 1) * WORD_W;

  // ---------------------------------------------------------------------------
  // COLLECTION
  // ---------------------------------------------------------------------------
  logic [FC_FIELD_BITS-1:0] fields;
  logic [              1:0] word_index;
  logic                     complete;
  logic                     word_fire;
  logic [             23:0] crc;
  logic                     unused_tuser;

  always_comb begin
    s_axis_fc_rsp        = '0;
    s_axis_fc_rsp.tready = enable && job_valid && !complete;
  end

  assign word_fire    = s_axis_fc_req.tvalid && s_axis_fc_rsp.tready;
  assign unused_tuser = s_axis_fc_req.tuser;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index <= '0;
      complete   <= 1'b0;
    end else if (block_valid && block_ready) begin
      complete <= 1'b0;
    end else if (word_fire) begin
      word_index <= word_index + 1'b1;
      if (word_index == 2'(FC_WORDS - 1)) begin
        complete <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_fire) begin
      if (word_index == 2'(FC_WORDS - 1)) begin
        fields[FC_FIELD_BITS-1-:LAST_WORD_BITS] <= s_axis_fc_req.tdata[LAST_WORD_BITS-1:0];
      end else begin
        fields[WORD_W*word_index+:WORD_W] <= s_axis_fc_req.tdata;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BLOCK
  // ---------------------------------------------------------------------------
  assign crc = crc24_fields(fields);

  // The checksum goes on air highest-order bit first.
  for (genvar m = 0; m < 24; m++) begin : g_crc_bits
    assign block[FC_FIELD_BITS+m] = crc[23-m];
  end
  assign block[FC_FIELD_BITS-1:0] = fields;

  assign block_valid              = complete;
  assign job_ready                = block_valid && block_ready;
  assign used_carriers            = job.used_carriers;
  assign frame_id                 = job.frame_id;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_fc_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_fc_req.tvalid && !s_axis_fc_rsp.tready |=> s_axis_fc_req.tvalid);

  a_fc_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_fc_req.tvalid && !s_axis_fc_rsp.tready |=> $stable(
      {s_axis_fc_req.tdata, s_axis_fc_req.tlast}
  ));

  a_fc_tlast_on_fourth_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_fire |-> s_axis_fc_req.tlast == (word_index == 2'(FC_WORDS - 1)));

  a_job_while_complete :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> job_valid);

endmodule
