// Shared 4096-point radix-2^2 SDF FFT and IFFT with a block exponent.
module nks_fft #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type tok_t = nks_pkg::fft_tok_t,
    localparam int unsigned WIDTH = CFG.fft_width,
    localparam int unsigned POS_W = nks_pkg::FFT_LOG2
) (
    input logic clk,
    input logic rst_n,

    input  logic                    in_valid,
    output logic                    in_ready,
    input  logic signed [WIDTH-1:0] in_re,
    input  logic signed [WIDTH-1:0] in_im,
    input  logic                    in_last,
    input  tok_t                    in_tok,

    input  logic drain,
    output logic idle,

    output logic                    out_valid,
    output logic signed [WIDTH-1:0] out_re,
    output logic signed [WIDTH-1:0] out_im,
    output logic        [POS_W-1:0] out_bin,
    output logic                    out_last,
    output logic                    out_sat,
    output tok_t                    out_tok
);

  localparam int unsigned STAGES = POS_W;
  localparam int unsigned ROTATE_DELAY = 3;
  localparam int unsigned EXP_W = nks_pkg::FFT_EXP_W;
  localparam logic [POS_W-1:0] LAST_POS = '1;
  localparam int unsigned TOKENS = 4;  // three blocks inside at most, queue of four

  // Shift schedules, bit s-1 for stage s
  localparam logic [STAGES-1:0] FORWARD_SHIFTS = 12'b0101_0111_1111;
  localparam logic [STAGES-1:0] INVERSE_SHIFTS = 12'b0101_0101_0101;
  localparam int FORWARD_EXPONENT = 9;
  localparam int INVERSE_EXPONENT = 6;

  // ---------------------------------------------------------------------------
  // PIPELINE OFFSETS
  // ---------------------------------------------------------------------------
  // Every element consumes the sample that entered a fixed number of advances
  // earlier, so its position is the input position minus a constant.
  typedef int unsigned offsets_t[STAGES+1];

  function automatic offsets_t stage_offsets();
    offsets_t offsets;
    offsets[0] = 1;
    for (int s = 1; s <= STAGES; s++) begin
      offsets[s] = offsets[s-1] + (1 << (STAGES - s)) + 1;
      if (s % 2 == 0 && s < STAGES) begin
        offsets[s] += ROTATE_DELAY;
      end
    end
    return offsets;
  endfunction

  localparam offsets_t OFFSET = stage_offsets();  // OFFSET[s-1] for stage s
  localparam int unsigned LATENCY = OFFSET[STAGES];  // advances, input to output register
  localparam int unsigned OUT_LAG = LATENCY - (1 << POS_W);

  // ---------------------------------------------------------------------------
  // POSITION AND BLOCK TRACKING
  // ---------------------------------------------------------------------------
  // slot_real[0] is the block now entering (or just completed at position 0),
  // slot_real[1] and slot_real[2] the two before it. Their outputs follow
  // LATENCY advances behind, so at most three blocks are inside.
  logic [POS_W-1:0] in_pos;
  logic [      2:0] slot_real;
  logic             flushing;
  logic             inverse;  // direction of the blocks inside
  logic             block_open;
  logic             at_boundary;
  logic             early_out;
  logic             busy;
  logic             accept;
  logic             flush_step;
  logic             advance;
  logic             out_real;
  logic             token_ready;
  logic             started;  // low in reset and in the first cycle after it

  assign at_boundary = in_pos == '0;
  assign early_out   = in_pos < POS_W'(OUT_LAG);
  assign block_open  = slot_real[0] && !at_boundary;
  assign in_ready    = block_open || (at_boundary && token_ready && started);
  assign accept      = in_valid && in_ready;

  always_comb begin
    if (at_boundary) begin
      busy     = slot_real[0] || slot_real[1];
      out_real = slot_real[1];
    end else if (early_out) begin
      busy     = |slot_real;
      out_real = slot_real[2];
    end else begin
      busy     = slot_real[0] || slot_real[1];
      out_real = slot_real[1];
    end
  end

  assign flush_step = (drain || flushing) && busy && !block_open && !accept;
  assign advance    = accept || flush_step;
  assign idle       = !busy && at_boundary;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started   <= 1'b0;
      in_pos    <= '0;
      slot_real <= '0;
      flushing  <= 1'b0;
      inverse   <= 1'b0;
    end else begin
      started <= 1'b1;

      if (advance) begin
        in_pos <= in_pos + 1'b1;
        if (at_boundary) begin
          slot_real <= {slot_real[1:0], accept};
        end
      end else if (!busy) begin
        in_pos    <= '0;
        slot_real <= '0;
      end

      if (accept || !busy) begin
        flushing <= 1'b0;
      end else if (flush_step) begin
        flushing <= 1'b1;
      end

      if (accept && at_boundary && !busy) begin
        inverse <= in_tok.inverse;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TOKEN QUEUE
  // ---------------------------------------------------------------------------
  tok_t                      push_tok;
  tok_t                      head_tok;
  logic                      token_push;
  logic                      token_pop;
  logic                      token_valid;
  logic                      tokens_empty;
  logic        [        2:0] token_count;
  logic                      tokens_full;
  logic signed [EXP_W+1-1:0] exponent_sum;

  assign exponent_sum = (EXP_W + 1)'(in_tok.exponent) +
      (EXP_W + 1)'(in_tok.inverse ? INVERSE_EXPONENT : FORWARD_EXPONENT);

  always_comb begin
    push_tok          = in_tok;
    push_tok.exponent = exponent_sum[EXP_W-1:0];
  end

  assign token_push = accept && at_boundary;

  nks_fifo #(
      .T    (tok_t),
      .DEPTH(TOKENS)
  ) u_tokens (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (token_push),
      .in_ready (token_ready),
      .in_data  (push_tok),
      .out_valid(token_valid),
      .out_ready(token_pop),
      .out_data (head_tok),
      .count    (token_count),
      .full     (tokens_full),
      .empty    (tokens_empty)
  );

  // ---------------------------------------------------------------------------
  // INPUT REGISTER
  // ---------------------------------------------------------------------------
  // The IFFT is the FFT with both rails swapped at the input and the output.
  logic signed [WIDTH-1:0] entry_re;
  logic signed [WIDTH-1:0] entry_im;

  always_ff @(posedge clk) begin
    if (advance) begin
      if (!accept) begin
        entry_re <= '0;
        entry_im <= '0;
      end else if (in_tok.inverse) begin
        entry_re <= in_im;
        entry_im <= in_re;
      end else begin
        entry_re <= in_re;
        entry_im <= in_im;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STAGES
  // ---------------------------------------------------------------------------
  logic signed [ WIDTH-1:0] stage_re  [STAGES+1];
  logic signed [ WIDTH-1:0] stage_im  [STAGES+1];
  logic                     stage_flag[STAGES+1];
  logic        [STAGES-1:0] shifts;

  assign shifts        = inverse ? INVERSE_SHIFTS : FORWARD_SHIFTS;
  assign stage_re[0]   = entry_re;
  assign stage_im[0]   = entry_im;
  assign stage_flag[0] = 1'b0;

  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    logic signed [WIDTH-1:0] bf_re;
    logic signed [WIDTH-1:0] bf_im;
    logic                    bf_flag;
    logic        [POS_W-1:0] bf_pos;

    assign bf_pos = in_pos - POS_W'(OFFSET[s-1]);

    nks_fft_stage #(
        .WIDTH (WIDTH),
        .SPAN  (1 << (STAGES - s)),
        .ROTATE(s % 2 == 0)
    ) u_butterfly (
        .clk     (clk),
        .rst_n   (rst_n),
        .advance (advance),
        .pos     (bf_pos),
        .shift   (shifts[s-1]),
        .in_re   (stage_re[s-1]),
        .in_im   (stage_im[s-1]),
        .in_flag (stage_flag[s-1]),
        .out_re  (bf_re),
        .out_im  (bf_im),
        .out_flag(bf_flag)
    );

    if (s % 2 == 0 && s < STAGES) begin : g_rotate
      logic [POS_W-1:0] rotate_pos;

      assign rotate_pos = in_pos - POS_W'(OFFSET[s] - ROTATE_DELAY);

      nks_fft_rotate #(
          .WIDTH(WIDTH),
          .PAIR (s / 2 - 1)
      ) u_rotate (
          .clk     (clk),
          .rst_n   (rst_n),
          .advance (advance),
          .pos     (rotate_pos),
          .in_re   (bf_re),
          .in_im   (bf_im),
          .in_flag (bf_flag),
          .out_re  (stage_re[s]),
          .out_im  (stage_im[s]),
          .out_flag(stage_flag[s])
      );
    end else begin : g_direct
      assign stage_re[s]   = bf_re;
      assign stage_im[s]   = bf_im;
      assign stage_flag[s] = bf_flag;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT REGISTER
  // ---------------------------------------------------------------------------
  logic [POS_W-1:0] exit_pos;
  logic [POS_W-1:0] exit_bin;
  logic             exit_last;

  assign exit_pos  = in_pos - POS_W'(LATENCY);
  assign exit_bin  = {<<{exit_pos}};
  assign exit_last = exit_pos == LAST_POS;
  assign token_pop = advance && out_real && exit_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
    end else begin
      out_valid <= advance && out_real;
      out_last  <= advance && out_real && exit_last;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && out_real) begin
      if (inverse) begin
        out_re <= stage_im[STAGES];
        out_im <= stage_re[STAGES];
      end else begin
        out_re <= stage_re[STAGES];
        out_im <= stage_im[STAGES];
      end
      out_sat <= stage_flag[STAGES];
      out_bin <= exit_bin;
      out_tok <= head_tok;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  if (CFG.fft_exp_width != EXP_W) begin : g_exp_check
    $error("nks_fft: CFG.fft_exp_width differs from nks_pkg::FFT_EXP_W");
  end

  if (OUT_LAG >= (1 << POS_W)) begin : g_lag_check
    $error("nks_fft: pipeline latency must stay below two blocks");
  end

  a_last_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> in_last == (in_pos == LAST_POS));

  a_direction_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && at_boundary && busy |-> in_tok.inverse == inverse);

  a_exponent_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_push |-> exponent_sum <= (EXP_W + 1)'((1 << (EXP_W - 1)) - 1));

  // the block entering and the two before it
  a_token_count :
  assert property (@(posedge clk) disable iff (!rst_n) token_count <= 3'd3 && !tokens_full);

  a_token_present :
  assert property (@(posedge clk) disable iff (!rst_n) advance && out_real |-> token_valid);

  a_idle_no_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) idle && !token_push |-> tokens_empty);

  a_stalled_input_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid);

`ifndef SYNTHESIS
  tok_t block_tok;  // token of the open block, for the check below

  always_ff @(posedge clk) begin
    if (accept) begin
      block_tok <= in_tok;
    end
  end

  a_token_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !at_boundary |-> in_tok == block_tok);
`endif

endmodule
