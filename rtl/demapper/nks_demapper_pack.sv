// Repacks a carrier's LLRs into groups of four, one interleaver row a cycle.
module nks_demapper_pack #(
    parameter  nks_pkg::nks_cfg_t CFG      = nks_pkg::NKS_CFG,
    localparam int unsigned       LLR_W    = CFG.llr_width,
    localparam int unsigned       MAX_BITS = 12
) (
    input logic clk,
    input logic rst_n,

    input  logic                           in_valid,
    output logic                           in_ready,
    input  logic [MAX_BITS-1:0][LLR_W-1:0] in_llr,
    input  logic [         3:0]            in_count,
    input  logic                           in_end,    // last carrier of the frame

    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [3:0][LLR_W-1:0] out_llr,    // stream order
    output logic                  out_end     // end marker, no LLRs
);

  // ---------------------------------------------------------------------------
  // BUFFER
  // ---------------------------------------------------------------------------
  // Room for seven waiting LLRs plus a whole 4096-QAM carrier. A carrier is
  // taken while at most seven wait, which depends on registered state only and
  // still keeps four LLRs leaving every cycle.
  localparam int unsigned SLOTS = 19;
  localparam int unsigned FILL_W = 5;
  localparam logic [FILL_W-1:0] TAKE_LIMIT = 5'd7;

  logic [ SLOTS-1:0][LLR_W-1:0] slots;
  logic [FILL_W-1:0]            fill;
  logic                         end_pending;
  logic                         in_fire;
  logic                         group_fire;
  logic                         end_fire;
  logic [FILL_W-1:0]            kept;

  assign in_ready   = !end_pending && fill <= TAKE_LIMIT;
  assign in_fire    = in_valid && in_ready;
  assign out_valid  = fill >= FILL_W'(4) || end_pending;
  assign out_end    = end_pending && fill < FILL_W'(4);
  assign out_llr    = slots[3:0];
  assign group_fire = out_valid && out_ready && !out_end;
  assign end_fire   = out_valid && out_ready && out_end;
  assign kept       = group_fire ? fill - FILL_W'(4) : fill;

  // ---------------------------------------------------------------------------
  // FILL AND END
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill        <= '0;
      end_pending <= 1'b0;
    end else begin
      if (end_fire) begin
        fill <= '0;
      end else begin
        fill <= kept + (in_fire ? FILL_W'(in_count) : FILL_W'(0));
      end

      if (end_fire) begin
        end_pending <= 1'b0;
      end else if (in_fire && in_end) begin
        end_pending <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DATA
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      logic [LLR_W-1:0] next;
      next = slots[j];
      if (group_fire) begin
        next = (j + 4 < SLOTS) ? slots[j+4] : '0;
      end
      if (in_fire) begin
        for (int unsigned k = 0; k < MAX_BITS; k++) begin
          if (j == 32'(kept) + k && 4'(k) < in_count) begin
            next = in_llr[k];
          end
        end
      end
      slots[j] <= next;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= FILL_W'(SLOTS));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |-> in_count <= 4'(MAX_BITS));

  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_llr
  ) && $stable(
      in_count
  ) && $stable(
      in_end
  ));

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_llr
  ) && $stable(
      out_end
  ));

endmodule
