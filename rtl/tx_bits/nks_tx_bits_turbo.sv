// One pass of both constituent encoders over a PB buffer, as pre-pass or encoding pass.
module nks_tx_bits_turbo #(
    parameter bit ENCODE = 1'b0  // 0: pre-pass from state 0, 1: encoding pass
) (
    input logic clk,
    input logic rst_n,

    input  logic                          start,
    output logic                          busy,
    input  nks_tx_bits_pkg::code_params_t params,
    input  nks_tx_bits_pkg::rsc_state_t   start_natural,
    input  nks_tx_bits_pkg::rsc_state_t   start_interleaved,

    // Reads of the two buffer copies, data one cycle later
    output logic                                    natural_en,
    output logic [nks_tx_bits_pkg::WORD_ADDR_W-1:0] natural_addr,
    input  logic [     nks_tx_bits_pkg::WORD_W-1:0] natural_word,
    output logic                                    interleaved_en,
    output logic [nks_tx_bits_pkg::WORD_ADDR_W-1:0] interleaved_addr,
    input  logic [     nks_tx_bits_pkg::WORD_W-1:0] interleaved_word,

    // Encoded symbols, one a cycle while the pass runs
    output logic sym_valid,
    output logic sym_a,
    output logic sym_b,
    output logic sym_y1,
    output logic sym_y2,

    // End of the pass
    output logic                        done,
    output nks_tx_bits_pkg::rsc_state_t end_natural,
    output nks_tx_bits_pkg::rsc_state_t end_interleaved
);

  import nks_pkg::*;
  import nks_tx_bits_pkg::*;

  // ---------------------------------------------------------------------------
  // ADDRESS STAGE
  // ---------------------------------------------------------------------------
  logic             issuing;
  logic [SYM_W-1:0] step_index;
  logic [SYM_W-1:0] base;  // P0 * j mod N
  logic [SYM_W-1:0] base_next;
  logic [  SYM_W:0] base_sum;
  logic [  SYM_W:0] pi_sum;
  logic [SYM_W-1:0] pi;
  logic             last_issue;

  assign last_issue = step_index == params.num_symbols - 1'b1;

  assign base_sum = {1'b0, base} + {1'b0, params.p0};
  assign base_next = (base_sum >= {1'b0, params.num_symbols}) ?
      SYM_W'(base_sum - {1'b0, params.num_symbols}) : base_sum[SYM_W-1:0];

  assign pi_sum = {1'b0, base} + {1'b0, params.q[step_index[1:0]]};
  assign pi = (pi_sum >= {1'b0, params.num_symbols}) ?
      SYM_W'(pi_sum - {1'b0, params.num_symbols}) : pi_sum[SYM_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing    <= 1'b0;
      step_index <= '0;
      base       <= '0;
    end else if (start) begin
      issuing    <= 1'b1;
      step_index <= '0;
      base       <= '0;
    end else if (issuing) begin
      step_index <= step_index + 1'b1;
      base       <= base_next;
      if (last_issue) begin
        issuing <= 1'b0;
      end
    end
  end

  // The natural word holds 16 symbols and stays on the RAM output until the next read.
  assign natural_en       = issuing && step_index[3:0] == 4'd0;
  assign natural_addr     = WORD_ADDR_W'(step_index >> 4);
  assign interleaved_en   = issuing;
  assign interleaved_addr = WORD_ADDR_W'(pi >> 4);

  // ---------------------------------------------------------------------------
  // ENCODER STAGE
  // ---------------------------------------------------------------------------
  logic             using_data;
  logic       [3:0] natural_lane;
  logic       [3:0] interleaved_lane;
  logic             odd_step;
  logic             using_last;
  logic       [1:0] natural_symbol;
  logic       [1:0] interleaved_symbol;
  rsc_state_t       state_natural;
  rsc_state_t       state_interleaved;
  rsc_out_t         step_natural;
  rsc_out_t         step_interleaved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      using_data       <= 1'b0;
      natural_lane     <= '0;
      interleaved_lane <= '0;
      odd_step         <= 1'b0;
      using_last       <= 1'b0;
    end else begin
      using_data       <= issuing;
      natural_lane     <= step_index[3:0];
      interleaved_lane <= pi[3:0];
      odd_step         <= step_index[0];
      using_last       <= issuing && last_issue;
    end
  end

  assign natural_symbol = natural_word[2*natural_lane+:2];
  assign interleaved_symbol = interleaved_word[2*interleaved_lane+:2];

  // Encoder 2 takes A and B swapped on odd steps.
  assign step_natural = rsc_step(state_natural, natural_symbol[0], natural_symbol[1]);
  assign step_interleaved = odd_step ? rsc_step(
      state_interleaved, interleaved_symbol[1], interleaved_symbol[0]
  ) : rsc_step(
      state_interleaved, interleaved_symbol[0], interleaved_symbol[1]
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_natural     <= '0;
      state_interleaved <= '0;
    end else if (start) begin
      state_natural     <= ENCODE ? start_natural : '0;
      state_interleaved <= ENCODE ? start_interleaved : '0;
    end else if (using_data) begin
      state_natural     <= step_natural.next;
      state_interleaved <= step_interleaved.next;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_valid <= 1'b0;
      done      <= 1'b0;
    end else begin
      sym_valid <= ENCODE && using_data;
      done      <= using_last;
    end
  end

  always_ff @(posedge clk) begin
    if (using_data) begin
      sym_a  <= natural_symbol[0];
      sym_b  <= natural_symbol[1];
      sym_y1 <= step_natural.parity;
      sym_y2 <= step_interleaved.parity;
    end
  end

  assign end_natural     = state_natural;
  assign end_interleaved = state_interleaved;
  assign busy            = issuing || using_data || done;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_pi_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) issuing |-> pi < params.num_symbols);

  a_params_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> $stable(params));

  // The encoding pass of a tail-biting code ends where it started.
  if (ENCODE) begin : g_tail_biting
    rsc_state_t first_natural;
    rsc_state_t first_interleaved;

    always_ff @(posedge clk) begin
      if (start) begin
        first_natural     <= start_natural;
        first_interleaved <= start_interleaved;
      end
    end

    a_tail_biting :
    assert property (@(posedge clk) disable iff (!rst_n) done |->
        state_natural == first_natural && state_interleaved == first_interleaved);
  end

endmodule
