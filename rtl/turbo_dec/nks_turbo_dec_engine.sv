// One max-log-MAP window engine: forward pass, metric LIFO, backward pass and extrinsic output.
module nks_turbo_dec_engine #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    localparam int unsigned M = CFG.metric_width,
    localparam int unsigned C = CFG.llr_acc_width,
    localparam int unsigned E = CFG.ext_width
) (
    input logic clk,
    input logic rst_n,

    // Half-iteration setup
    input logic half_start,
    input logic decoder,     // 0 natural, 1 interleaved
    input logic first_pass,  // first half-iteration of this decoder in the block

    // Boundary metrics of the neighbouring windows
    input  logic [7:0][M-1:0] window_start_in,  // end of window w-1
    input  logic [7:0][M-1:0] window_end_in,    // start of window w+1
    output logic [7:0][M-1:0] window_end_out,   // alpha at the end of this window
    output logic [7:0][M-1:0] window_start_out, // beta at the start of this window

    // Forward inputs (stage S2)
    input logic signed [C-1:0]        llr_a,
    input logic signed [C-1:0]        llr_b,
    input logic signed [C-1:0]        llr_y,
    input logic signed [  2:0][E-1:0] apriori,

    // Forward control (stage S3)
    input logic                                      fwd_valid,
    input logic                                      fwd_first,
    input logic                                      fwd_last,
    input logic [nks_turbo_dec_pkg::LIFO_ADDR_W-1:0] fwd_slot,

    // Backward control (stages T0 and T2)
    input logic bwd_read,
    input logic [nks_turbo_dec_pkg::LIFO_ADDR_W-1:0] bwd_slot,
    input logic sub_first,
    input logic sub_final,  // last sub-window of the window
    input logic sub_store,
    input logic store_window_start,

    // Sub-window boundary RAM shared by the engines
    input  logic [7:0][M-1:0] boundary_rdata,  // read in T0
    output logic [7:0][M-1:0] beta_out,        // registered backward metric, a cycle after its step

    // Output (stage T9)
    output logic signed [2:0][E-1:0] extrinsic,
    output logic        [1:0]        decision
);

  import nks_turbo_dec_pkg::*;

  localparam int unsigned METRICS_W = NUM_STATES * M;
  localparam int unsigned LIFO_W = METRICS_W + 3 * C + 3 * E;

  typedef logic [7:0][M-1:0] metrics_t;
  typedef logic [3:0][1:0][M-1:0] branches_t;

  typedef struct packed {
    logic signed [C-1:0] llr_a;
    logic signed [C-1:0] llr_b;
    logic signed [C-1:0] llr_y;
    logic signed [2:0][E-1:0] apriori;
  } step_t;

  typedef struct packed {
    metrics_t alpha;
    step_t    step;
  } lifo_entry_t;

  // g(ab, y) = apr(ab) - a*lA - b*lB - y*lY, reduced mod 2^M
  function automatic branches_t branch_metrics(logic signed [C-1:0] la, logic signed [C-1:0] lb,
                                               logic signed [C-1:0] ly,
                                               logic signed [2:0][E-1:0] apr);
    branches_t result;
    for (int ab = 0; ab < 4; ab++) begin
      logic signed [M-1:0] base;
      base = (ab == 0) ? '0 : M'($signed(apr[ab-1]));
      if (ab[1]) begin
        base = base - M'(la);
      end
      if (ab[0]) begin
        base = base - M'(lb);
      end
      result[ab][0] = base;
      result[ab][1] = base - M'(ly);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // BOUNDARY REGISTERS
  // ---------------------------------------------------------------------------
  metrics_t window_end_saved  [2];  // FA per decoder
  metrics_t window_start_saved[2];  // FB[w][0] per decoder
  metrics_t alpha_init;
  metrics_t beta_end_init;

  assign window_end_out   = window_end_saved[decoder];
  assign window_start_out = window_start_saved[decoder];

  // Both are latched before any engine overwrites its own boundary values.
  always_ff @(posedge clk) begin
    if (half_start) begin
      alpha_init    <= first_pass ? '0 : window_start_in;
      beta_end_init <= first_pass ? '0 : window_end_in;
    end
  end

  // ---------------------------------------------------------------------------
  // FORWARD PASS
  // ---------------------------------------------------------------------------
  branches_t fwd_branch;
  step_t     fwd_step;
  metrics_t  alpha;
  metrics_t  alpha_in;
  metrics_t  alpha_next;

  always_ff @(posedge clk) begin
    fwd_branch       <= branch_metrics(llr_a, llr_b, llr_y, apriori);
    fwd_step.llr_a   <= llr_a;
    fwd_step.llr_b   <= llr_b;
    fwd_step.llr_y   <= llr_y;
    fwd_step.apriori <= apriori;
  end

  assign alpha_in = fwd_first ? alpha_init : alpha;

  nks_turbo_dec_acs #(
      .CFG     (CFG),
      .BACKWARD(1'b0)
  ) u_forward_acs (
      .metric_in (alpha_in),
      .branch    (fwd_branch),
      .metric_out(alpha_next)
  );

  always_ff @(posedge clk) begin
    if (fwd_valid) begin
      alpha <= alpha_next;
      if (fwd_last) begin
        window_end_saved[decoder] <= alpha_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // METRIC LIFO
  // ---------------------------------------------------------------------------
  lifo_entry_t lifo_write;
  lifo_entry_t lifo_read;

  assign lifo_write = '{alpha: alpha_in, step: fwd_step};

  nks_ram_1r1w #(
      .DEPTH(LIFO_DEPTH),
      .WIDTH(LIFO_W)
  ) u_lifo (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (fwd_valid),
      .waddr(fwd_slot),
      .wdata(lifo_write),
      .ren  (bwd_read),
      .raddr(bwd_slot),
      .rdata(lifo_read)
  );

  // ---------------------------------------------------------------------------
  // BACKWARD PASS
  // ---------------------------------------------------------------------------
  branches_t   bwd_branch;
  lifo_entry_t bwd_entry;
  metrics_t    beta;
  metrics_t    beta_in;
  metrics_t    beta_next;
  metrics_t    boundary_q;

  always_ff @(posedge clk) begin
    bwd_branch <= branch_metrics(
        lifo_read.step.llr_a, lifo_read.step.llr_b, lifo_read.step.llr_y, lifo_read.step.apriori
    );
    bwd_entry <= lifo_read;
  end

  // The RAM's access time would sit in the recursion loop, so its data is
  // registered first.
  always_ff @(posedge clk) begin
    boundary_q <= boundary_rdata;
  end

  always_comb begin
    if (!sub_first) begin
      beta_in = beta;
    end else if (first_pass) begin
      beta_in = '0;
    end else if (sub_final) begin
      beta_in = beta_end_init;
    end else begin
      beta_in = boundary_q;
    end
  end

  nks_turbo_dec_acs #(
      .CFG     (CFG),
      .BACKWARD(1'b1)
  ) u_backward_acs (
      .metric_in (beta_in),
      .branch    (bwd_branch),
      .metric_out(beta_next)
  );

  always_ff @(posedge clk) begin
    beta <= beta_next;
    if (sub_store && store_window_start) begin
      window_start_saved[decoder] <= beta_next;
    end
  end

  assign beta_out = beta;

  // ---------------------------------------------------------------------------
  // EXTRINSIC OUTPUT
  // ---------------------------------------------------------------------------
  metrics_t                   extr_alpha;
  metrics_t                   extr_beta;
  logic signed [C-1:0]        extr_llr_a;
  logic signed [C-1:0]        extr_llr_b;
  logic signed [C-1:0]        extr_llr_y;
  logic signed [  2:0][E-1:0] extr_apriori;

  always_ff @(posedge clk) begin
    extr_alpha   <= bwd_entry.alpha;
    extr_beta    <= beta_in;
    extr_llr_a   <= bwd_entry.step.llr_a;
    extr_llr_b   <= bwd_entry.step.llr_b;
    extr_llr_y   <= bwd_entry.step.llr_y;
    extr_apriori <= bwd_entry.step.apriori;
  end

  nks_turbo_dec_extr #(
      .CFG(CFG)
  ) u_extr (
      .clk      (clk),
      .alpha    (extr_alpha),
      .beta     (extr_beta),
      .llr_a    (extr_llr_a),
      .llr_b    (extr_llr_b),
      .llr_y    (extr_llr_y),
      .apriori  (extr_apriori),
      .extrinsic(extrinsic),
      .decision (decision)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // One LIFO slot is never read in the cycle it is written.
  a_lifo_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_valid && bwd_read |-> fwd_slot != bwd_slot);

  logic [1:0] init_select;

  assign init_select = {first_pass, sub_final};

  a_init_selects_known :
  assert property (@(posedge clk) disable iff (!rst_n) sub_first |-> !$isunknown(init_select));

endmodule
