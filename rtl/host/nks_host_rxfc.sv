// Merge of received FC records and TX status records, a whole record at a time.
module nks_host_rxfc #(
    parameter type axis_req_t = nks_pkg::axis_req_t,
    parameter type axis_rsp_t = nks_pkg::axis_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  axis_req_t fc_req,      // records of the receive back end
    output axis_rsp_t fc_rsp,
    input  axis_req_t status_req,  // TX status records of the channel-access engine
    output axis_rsp_t status_rsp,

    output axis_req_t m_axis_req,
    input  axis_rsp_t m_axis_rsp,

    output logic fc_record,     // first word of an FC record taken
    output logic status_record  // first word of a TX status record taken
);

  import nks_pkg::*;

  // ---------------------------------------------------------------------------
  // INPUT SLICES
  // ---------------------------------------------------------------------------
  // Each source enters through its own slice, so neither source's ready
  // depends on a valid within the cycle.
  axis_req_t fc_word;
  axis_req_t status_word;
  logic      fc_word_valid;
  logic      status_word_valid;
  logic      fc_word_ready;
  logic      status_word_ready;
  logic      fc_in_ready;
  logic      status_in_ready;

  nks_skid #(
      .T(axis_req_t)
  ) u_fc_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fc_req.tvalid),
      .in_ready (fc_in_ready),
      .in_data  (fc_req),
      .out_valid(fc_word_valid),
      .out_ready(fc_word_ready),
      .out_data (fc_word)
  );

  nks_skid #(
      .T(axis_req_t)
  ) u_status_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (status_req.tvalid),
      .in_ready (status_in_ready),
      .in_data  (status_req),
      .out_valid(status_word_valid),
      .out_ready(status_word_ready),
      .out_data (status_word)
  );

  always_comb begin
    fc_rsp            = '0;
    fc_rsp.tready     = rst_n && fc_in_ready;
    status_rsp        = '0;
    status_rsp.tready = rst_n && status_in_ready;
  end

  // ---------------------------------------------------------------------------
  // SOURCE CHOICE
  // ---------------------------------------------------------------------------
  // A source keeps the output from the first word of a record to its tlast.
  // Between records the two sources alternate when both wait. A word offered
  // to the slice and not yet taken keeps its source, so the slice input holds.
  logic      locked;
  logic      offered;
  logic      owner_status;  // source of the record in progress
  logic      last_status;  // source of the last record started
  logic      pick_status;
  logic      merge_valid;
  logic      merge_ready;
  axis_req_t merge_data;
  logic      merge_fire;

  always_comb begin
    if (locked || offered) begin
      pick_status = owner_status;
    end else if (fc_word_valid && status_word_valid) begin
      pick_status = !last_status;
    end else begin
      pick_status = status_word_valid;
    end
  end

  assign merge_valid = pick_status ? status_word_valid : fc_word_valid;
  assign merge_fire = merge_valid && merge_ready;
  assign fc_word_ready = merge_ready && !pick_status;
  assign status_word_ready = merge_ready && pick_status;

  always_comb begin
    merge_data       = pick_status ? status_word : fc_word;
    merge_data.tuser = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked       <= 1'b0;
      offered      <= 1'b0;
      owner_status <= 1'b0;
      last_status  <= 1'b0;
    end else begin
      offered <= merge_valid && !merge_ready;
      if (merge_valid) begin
        owner_status <= pick_status;
      end
      if (merge_fire) begin
        locked <= !merge_data.tlast;
        if (!locked) begin
          last_status <= pick_status;
        end
      end
    end
  end

  assign fc_record = merge_fire && !locked && !pick_status;
  assign status_record = merge_fire && !locked && pick_status;

  // ---------------------------------------------------------------------------
  // OUTPUT SLICE
  // ---------------------------------------------------------------------------
  axis_req_t out_data;
  logic      out_valid;
  logic      slice_ready;

  nks_skid #(
      .T(axis_req_t)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (merge_valid),
      .in_ready (slice_ready),
      .in_data  (merge_data),
      .out_valid(out_valid),
      .out_ready(m_axis_rsp.tready),
      .out_data (out_data)
  );

  assign merge_ready = rst_n && slice_ready;

  always_comb begin
    m_axis_req        = out_data;
    m_axis_req.tvalid = out_valid;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_fc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fc_req.tvalid && !fc_rsp.tready |=> fc_req.tvalid && $stable(
      fc_req.tdata
  ) && $stable(
      fc_req.tlast
  ));

  a_status_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_req.tvalid && !status_rsp.tready |=>
      status_req.tvalid && $stable(
      status_req.tdata
  ) && $stable(
      status_req.tlast
  ));

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_req.tvalid && !m_axis_rsp.tready |=> m_axis_req.tvalid && $stable(
      m_axis_req.tdata
  ) && $stable(
      m_axis_req.tlast
  ));

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(fc_word_ready && status_word_ready));

  a_owner_kept :
  assert property (@(posedge clk) disable iff (!rst_n) locked |-> pick_status == owner_status);

endmodule
