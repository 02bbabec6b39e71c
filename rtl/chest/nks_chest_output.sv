// Output FIFO with its credit count, symbol tokens and the sound-symbol error stream.
module nks_chest_output #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type sym_tok_t = nks_pkg::sym_tok_t,
    parameter type eq_carrier_t = nks_pkg::eq_carrier_t,
    localparam int unsigned Z_W = CFG.eq_width,
    localparam int unsigned K_W = nks_pkg::CARRIER_W
) (
    input logic clk,
    input logic rst_n,

    // Pass
    input logic     output_pass,
    input logic     sound_pass,
    input logic     pass_start,
    input sym_tok_t pass_tok,

    // Credits for the walker
    input  logic issue_output,
    output logic credit_ok,

    // Equalized carrier at the end of the pipeline
    input logic                  beat_valid,
    input logic                  beat_used,
    input logic                  beat_last,
    input logic        [K_W-1:0] beat_k,
    input logic        [    3:0] beat_code,
    input logic signed [Z_W-1:0] beat_re,
    input logic signed [Z_W-1:0] beat_im,
    input logic        [    7:0] beat_weight,

    output logic        out_valid,
    input  logic        out_ready,
    output eq_carrier_t out_data,
    output logic        out_last,
    output sym_tok_t    out_tok,

    output logic               sound_valid,
    output logic     [K_W-1:0] sound_carrier,
    output logic     [    7:0] sound_error,
    output logic               sound_last,
    output sym_tok_t           sound_tok,

    output logic busy
);

  import nks_pkg::*;
  import nks_chest_pkg::*;

  localparam int unsigned FIFO_DEPTH = 32;

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  typedef struct packed {
    eq_carrier_t carrier;
    logic        last;
  } beat_t;

  beat_t                                  hold;
  logic                                   hold_valid;
  logic                                   flush_pending;
  logic                                   push;
  beat_t                                  push_beat;
  logic                                   fifo_ready;
  beat_t                                  fifo_beat;
  logic        [$clog2(FIFO_DEPTH+1)-1:0] unused_fifo_count;
  logic                                   unused_fifo_full;
  logic                                   unused_fifo_empty;
  logic                                   beat_in;
  logic                                   end_in;
  eq_carrier_t                            carrier_in;
  logic        [  $clog2(FIFO_DEPTH+1):0] outstanding;

  assign beat_in = beat_valid && beat_used && output_pass;
  assign end_in  = beat_valid && beat_last && output_pass;

  always_comb begin
    carrier_in = '0;
    carrier_in.point_i = beat_re;
    carrier_in.point_q = beat_im;
    carrier_in.weight = beat_weight;
    carrier_in.code = beat_code;
  end

  always_comb begin
    push = 1'b0;
    push_beat = hold;
    push_beat.last = 1'b0;
    if (flush_pending) begin
      push = 1'b1;
      push_beat.last = 1'b1;
    end else if (beat_in) begin
      push = hold_valid;
    end else if (end_in) begin
      push = 1'b1;
      push_beat.last = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      flush_pending <= 1'b0;
    end else begin
      if (beat_in) begin
        hold_valid <= 1'b1;
        flush_pending <= end_in;
      end else if (flush_pending || end_in) begin
        hold_valid <= 1'b0;
        flush_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_in) begin
      hold.carrier <= carrier_in;
      hold.last <= 1'b0;
    end
  end

  nks_fifo #(
      .T    (beat_t),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_ready),
      .in_data  (push_beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (fifo_beat),
      .count    (unused_fifo_count),
      .full     (unused_fifo_full),
      .empty    (unused_fifo_empty)
  );

  assign out_data = fifo_beat.carrier;
  assign out_last = fifo_beat.last;

  logic       tok_valid;
  logic       tok_ready;
  logic [1:0] unused_tok_count;
  logic       unused_tok_full;
  logic       unused_tok_empty;

  nks_fifo #(
      .T    (sym_tok_t),
      .DEPTH(2)
  ) u_tok_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pass_start && output_pass),
      .in_ready (tok_ready),
      .in_data  (pass_tok),
      .out_valid(tok_valid),
      .out_ready(out_valid && out_ready && out_last),
      .out_data (out_tok),
      .count    (unused_tok_count),
      .full     (unused_tok_full),
      .empty    (unused_tok_empty)
  );

  // Every issued output carrier holds a FIFO place until the demapper takes it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + ($clog2(FIFO_DEPTH + 1) + 1)'(issue_output) -
          ($clog2(FIFO_DEPTH + 1) + 1)'(out_valid && out_ready);
    end
  end

  assign credit_ok = outstanding < ($clog2(FIFO_DEPTH + 1) + 1)'(FIFO_DEPTH);

  // ---------------------------------------------------------------------------
  // SOUND ERROR
  // ---------------------------------------------------------------------------
  logic        [     10:1] pn;
  logic                    s19_valid;
  logic                    s19_end;
  logic        [  K_W-1:0] s19_k;
  logic        [2*Z_W+1:0] s19_square_re;
  logic        [2*Z_W+1:0] s19_square_im;
  logic                    s20_valid;
  logic                    s20_end;
  logic        [  K_W-1:0] s20_k;
  logic        [      7:0] s20_error;
  logic                    sound_hold_valid;
  logic                    sound_flush;
  logic        [  K_W-1:0] sound_hold_k;
  logic        [      7:0] sound_hold_error;
  logic signed [  Z_W+1:0] expected;
  logic signed [  Z_W+1:0] error_re;

  assign expected = pn[1] ? (Z_W + 2)'(1 << (Z_W - 3)) : -(Z_W + 2)'(1 << (Z_W - 3));
  assign error_re = (Z_W + 2)'(beat_re) - expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn <= '1;
      s19_valid <= 1'b0;
      s19_end <= 1'b0;
      s20_valid <= 1'b0;
      s20_end <= 1'b0;
    end else begin
      if (pass_start && pass_tok.kind == SYM_SOUND && pass_tok.sym_idx == '0) begin
        pn <= '1;
      end else if (beat_valid && beat_used && sound_pass) begin
        pn <= {pn[9:1], pn[10] ^ pn[3]};
      end
      s19_valid <= beat_valid && beat_used && sound_pass;
      s19_end   <= beat_valid && beat_last && sound_pass;
      s20_valid <= s19_valid;
      s20_end   <= s19_end;
    end
  end

  always_ff @(posedge clk) begin
    logic   [2*Z_W+2:0] energy;
    float_t             unused_energy_float;
    s19_k <= beat_k;
    s19_square_re <= (2 * Z_W + 2)'(error_re * error_re);
    s19_square_im <= (2 * Z_W + 2)'(beat_im * beat_im);
    energy = (2 * Z_W + 3)'(s19_square_re) + (2 * Z_W + 3)'(s19_square_im);
    unused_energy_float = to_float(FLOAT_IN_W'(energy));
    s20_k <= s19_k;
    if (energy < (2 * Z_W + 3)'(16)) begin
      s20_error <= 8'h00;
    end else if (unused_energy_float.exponent > FLOAT_X_W'(15)) begin
      s20_error <= 8'hFF;
    end else begin
      s20_error <= {4'(unused_energy_float.exponent), unused_energy_float.mantissa};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sound_hold_valid <= 1'b0;
      sound_flush <= 1'b0;
    end else begin
      if (s20_valid) begin
        sound_hold_valid <= 1'b1;
        sound_flush <= s20_end;
      end else if (sound_flush || s20_end) begin
        sound_hold_valid <= 1'b0;
        sound_flush <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s20_valid) begin
      sound_hold_k <= s20_k;
      sound_hold_error <= s20_error;
    end
  end

  assign sound_valid = sound_flush || (sound_hold_valid && (s20_valid || s20_end));
  assign sound_last = sound_flush || (!s20_valid && s20_end);
  assign sound_carrier = sound_hold_k;
  assign sound_error = sound_hold_error;
  assign sound_tok = pass_tok;

  assign busy = hold_valid || s19_valid || s19_end || s20_valid || s20_end || sound_hold_valid;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_fifo_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_ready);

  a_token_queue :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start && output_pass |-> tok_ready);

  a_token_with_beats :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> tok_valid);

  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_last
  ) && $stable(
      out_tok
  ));

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= ($clog2(
      FIFO_DEPTH + 1
  ) + 1)'(FIFO_DEPTH));

  a_end_flushes_hold :
  assert property (@(posedge clk) disable iff (!rst_n) end_in && !beat_in |-> hold_valid);

  a_sound_one_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) sound_valid && sound_last |=> !sound_flush);

endmodule
