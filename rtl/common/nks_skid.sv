// Two-entry valid/ready register slice that runs at full throughput.
module nks_skid #(
    parameter type T = logic [31:0]
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic spare_valid;  // second entry, filled while the output stalls
  T     spare_data;
  logic in_fire;
  logic out_load;

  assign in_fire  = in_valid && in_ready;
  assign out_load = !out_valid || out_ready;
  assign in_ready = !spare_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      spare_valid <= 1'b0;
    end else if (out_load) begin
      out_valid   <= spare_valid || in_fire;
      spare_valid <= 1'b0;
    end else if (in_fire) begin
      spare_valid <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // DATA
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (out_load && (spare_valid || in_fire)) begin
      out_data <= spare_valid ? spare_data : in_data;
    end
    if (!out_load && in_fire) begin
      spare_data <= in_data;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_spare_implies_out :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> out_valid);

  logic in_stall;
  logic out_stall;

  assign in_stall  = in_valid && !in_ready;
  assign out_stall = out_valid && !out_ready;

  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> out_valid);

  a_out_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> $stable(out_data));

  a_in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_stall |=> in_valid);

  a_in_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_stall |=> $stable(in_data));

endmodule
