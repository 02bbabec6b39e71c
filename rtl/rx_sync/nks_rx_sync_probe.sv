// Reference-phase probe of the receive synchronizer on the FFT output of a probe block.
module nks_rx_sync_probe #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    localparam int unsigned FFT_W = CFG.fft_width
) (
    input logic clk,
    input logic rst_n,

    input logic                                fft_out_valid,
    input logic signed [            FFT_W-1:0] fft_out_re,
    input logic signed [            FFT_W-1:0] fft_out_im,
    input logic        [nks_pkg::FFT_LOG2-1:0] fft_out_bin,
    input logic                                fft_out_last,
    input fft_tok_t                            fft_out_tok,

    output logic result_valid,  // pulse
    output logic result_pass
);

  localparam int unsigned FIRST_M = 10;
  localparam int unsigned LAST_M = 153;
  localparam int unsigned NUM_M = LAST_M - FIRST_M + 1;
  localparam int unsigned PROBE_PASS = 107;

  // Reference phases of carriers 8m, from the modulation chapter's quadratic law. The table
  // is padded to 256 entries so that no index can run off its end.
  localparam int unsigned TABLE_SIZE = 256;

  function automatic logic [3*TABLE_SIZE-1:0] phase_table();
    logic [3*TABLE_SIZE-1:0] table_bits;
    table_bits = '0;
    for (int unsigned m = FIRST_M; m <= LAST_M; m++) begin
      table_bits[3*(m-FIRST_M)+:3] = 3'((((8 * m - 80) * (8 * m - 80)) + 1152) / 2304);
    end
    return table_bits;
  endfunction

  localparam logic [3*TABLE_SIZE-1:0] SYNCP_PHASE = phase_table();

  // ---------------------------------------------------------------------------
  // OCTANTS
  // ---------------------------------------------------------------------------
  logic probe_block;
  logic carrier_hit;
  logic [8:0] carrier_m;
  logic [7:0] carrier_index;
  logic signed [FFT_W:0] rot_a0, rot_b0, rot_a1, rot_b1;
  logic [2:0] octant;
  logic [2:0] octant_store[NUM_M];

  logic unused_exponent;
  assign unused_exponent = ^fft_out_tok.exponent;

  assign probe_block = fft_out_tok.sym.kind == nks_pkg::SYM_PRS && !fft_out_tok.inverse;
  assign carrier_m = fft_out_bin[nks_pkg::FFT_LOG2-1:3];
  assign carrier_index = (carrier_m >= 9'(FIRST_M) && carrier_m <= 9'(LAST_M)) ?
      8'(carrier_m - 9'(FIRST_M)) : 8'd0;
  assign carrier_hit = fft_out_valid && probe_block && fft_out_bin[2:0] == 3'd0 &&
      carrier_m >= 9'(FIRST_M) && carrier_m <= 9'(LAST_M);

  always_comb begin
    logic [2:0] base;
    base   = 3'd0;
    rot_a0 = (FFT_W + 1)'(fft_out_re);
    rot_b0 = (FFT_W + 1)'(fft_out_im);
    if (rot_b0 < 0) begin
      rot_a0 = -rot_a0;
      rot_b0 = -rot_b0;
      base   = 3'd4;
    end
    rot_a1 = rot_a0;
    rot_b1 = rot_b0;
    if (rot_a0 <= 0) begin
      rot_a1 = rot_b0;
      rot_b1 = -rot_a0;
      base   = base + 3'd2;
    end
    octant = (rot_b1 >= rot_a1) ? base + 3'd1 : base;
  end

  always_ff @(posedge clk) begin
    if (carrier_hit) begin
      octant_store[carrier_index] <= octant - SYNCP_PHASE[3*carrier_index+:3];
    end
  end

  // ---------------------------------------------------------------------------
  // SECOND DIFFERENCES
  // ---------------------------------------------------------------------------
  logic       counting;
  logic [7:0] index;  // m - FIRST_M of the carrier being read
  logic [2:0] z_prev;
  logic [2:0] d1_prev;
  logic [2:0] z_now;
  logic [2:0] d1_now;
  logic [2:0] d2_now;
  logic [7:0] agree;

  assign z_now  = octant_store[(index<8'(NUM_M))?index : 8'(NUM_M-1)];
  assign d1_now = z_now - z_prev;
  assign d2_now = d1_now - d1_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting <= 1'b0;
      index <= '0;
      z_prev <= '0;
      d1_prev <= '0;
      agree <= '0;
      result_valid <= 1'b0;
      result_pass <= 1'b0;
    end else begin
      result_valid <= 1'b0;
      if (fft_out_valid && probe_block && fft_out_last) begin
        counting <= 1'b1;
        index <= '0;
        agree <= '0;
      end else if (counting) begin
        z_prev  <= z_now;
        d1_prev <= d1_now;
        index   <= index + 1'b1;
        if (index >= 8'd2 && (d2_now == 3'd7 || d2_now == 3'd0 || d2_now == 3'd1)) begin
          agree <= agree + 1'b1;
        end
        if (index == 8'(NUM_M - 1)) begin
          counting <= 1'b0;
          result_valid <= 1'b1;
          result_pass <= ((index >= 8'd2 && (d2_now == 3'd7 || d2_now == 3'd0 || d2_now == 3'd1))
                          ? agree + 1'b1 : agree) >= 8'(PROBE_PASS);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_no_probe_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) counting |-> !(fft_out_valid && probe_block));

endmodule
