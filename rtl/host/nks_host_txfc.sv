// TX descriptor assembly with the three-word length check.
module nks_host_txfc #(
    parameter type axis_req_t = nks_pkg::axis_req_t,
    parameter type axis_rsp_t = nks_pkg::axis_rsp_t,
    parameter type tx_desc_t  = nks_pkg::tx_desc_t
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    input  axis_req_t s_axis_req,  // tuser is not part of a descriptor
    // verilator lint_on UNUSEDSIGNAL
    output axis_rsp_t s_axis_rsp,

    output logic     desc_valid,
    input  logic     desc_ready,
    output tx_desc_t desc,

    output logic length_error  // one-cycle pulse per discarded descriptor
);

  import nks_pkg::*;

  // ---------------------------------------------------------------------------
  // WORD COLLECTION
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    WORD_0,
    WORD_1,
    WORD_2,
    DISCARD  // too long, dropped up to its tlast
  } word_state_e;

  word_state_e                   state;
  logic        [AXIS_DATA_W-1:0] word0;
  logic        [AXIS_DATA_W-1:0] word1;
  logic                          in_fire;
  logic                          complete;

  // The third word is taken only when the output register is free.
  assign s_axis_rsp.tready = rst_n && !(state == WORD_2 && desc_valid);
  assign in_fire = s_axis_req.tvalid && s_axis_rsp.tready;
  assign complete = in_fire && state == WORD_2 && s_axis_req.tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= WORD_0;
      length_error <= 1'b0;
    end else begin
      length_error <= 1'b0;
      if (in_fire) begin
        unique case (state)
          WORD_0: begin
            state        <= s_axis_req.tlast ? WORD_0 : WORD_1;
            length_error <= s_axis_req.tlast;
          end
          WORD_1: begin
            state        <= s_axis_req.tlast ? WORD_0 : WORD_2;
            length_error <= s_axis_req.tlast;
          end
          WORD_2: begin
            state        <= s_axis_req.tlast ? WORD_0 : DISCARD;
            length_error <= !s_axis_req.tlast;
          end
          DISCARD: state <= s_axis_req.tlast ? WORD_0 : DISCARD;
          default: state <= WORD_0;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && state == WORD_0) begin
      word0 <= s_axis_req.tdata;
    end
    if (in_fire && state == WORD_1) begin
      word1 <= s_axis_req.tdata;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
    end else if (complete) begin
      desc_valid <= 1'b1;
    end else if (desc_ready) begin
      desc_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      desc.word0 <= word0;
      desc.word1 <= word1;
      desc.word2 <= s_axis_req.tdata;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      desc
  ));

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> !desc_valid);

  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_req.tvalid && !s_axis_rsp.tready |=> s_axis_req.tvalid && $stable(
      s_axis_req.tdata
  ) && $stable(
      s_axis_req.tlast
  ));

endmodule
