// FC block encoder, fixed FC channel interleaver and FC diversity copier.
module nks_tx_bits_fc #(
    parameter type bits_beat_t = nks_pkg::bits_beat_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                                in_valid,
    output logic                                in_ready,
    input  logic [  nks_pkg::FC_BLOCK_BITS-1:0] in_block,
    input  logic [nks_pkg::USED_CARRIERS_W-1:0] in_used_carriers,
    input  logic [     nks_pkg::FRAME_ID_W-1:0] in_frame_id,

    output logic       out_valid,
    input  logic       out_ready,
    output bits_beat_t out_beat,

    output logic idle
);

  import nks_pkg::*;
  import nks_tx_bits_pkg::*;
  import nks_circulation_pkg::*;

  // ---------------------------------------------------------------------------
  // FC CODE CONSTANTS
  // ---------------------------------------------------------------------------
  localparam int FC_SYMBOLS = N_FC;
  localparam int FC_SYM_W = 6;
  localparam int FC_CODED_BITS = 2 * FC_BLOCK_BITS;
  localparam int FC_ROWS = FC_BLOCK_BITS / 4;  // Ri = Rp = 32
  localparam int FC_STEP = 4;
  localparam int FC_OFFSET = 16;
  localparam logic [FC_SYM_W-1:0] FC_P0 = 6'd23;
  localparam logic [3:0][FC_SYM_W-1:0] FC_Q = {6'd12, 6'd44, 6'd20, 6'd0};
  localparam logic [2:0] FC_RESIDUE = 3'(FC_SYMBOLS % 7);
  localparam int CODED_INDEX_W = 8;

  typedef logic [FC_CODED_BITS-1:0][CODED_INDEX_W-1:0] fc_order_t;

  // Interleaved bit position to coded bit index (information bits 0 to 127,
  // kept parity 128 to 255). Evaluated at elaboration, so it is wiring only.
  function automatic fc_order_t fc_order();
    fc_order_t order;
    int acc;
    int info_ptr;
    int info_start;
    int parity_ptr;
    int parity_start;
    acc = 0;
    info_ptr = 0;
    info_start = 0;
    parity_ptr = 0;
    parity_start = 0;
    for (int t = 0; t < 2 * FC_ROWS; t++) begin
      int row;
      int base;
      acc = acc + FC_ROWS;
      if (acc >= 2 * FC_ROWS) begin
        acc = acc - 2 * FC_ROWS;
        row = (FC_OFFSET + parity_ptr) % FC_ROWS;
        base = FC_BLOCK_BITS;
        parity_ptr = parity_ptr + FC_STEP;
        if (parity_ptr >= FC_ROWS) begin
          parity_start = parity_start + 1;
          parity_ptr   = parity_start;
        end
      end else begin
        row = info_ptr;
        base = 0;
        info_ptr = info_ptr + FC_STEP;
        if (info_ptr >= FC_ROWS) begin
          info_start = info_start + 1;
          info_ptr   = info_start;
        end
      end
      for (int m = 0; m < 4; m++) begin
        order[4*t+m] = CODED_INDEX_W'(base + ((t + m) % 4) * FC_ROWS + row);
      end
    end
    return order;
  endfunction

  localparam fc_order_t FC_ORDER = fc_order();

  // ---------------------------------------------------------------------------
  // ENCODER
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ENC_IDLE,
    ENC_PREPASS,
    ENC_ENCODE,
    ENC_HOLD
  } enc_state_e;

  enc_state_e                       enc_state;
  logic       [  FC_BLOCK_BITS-1:0] block;
  logic       [  FC_BLOCK_BITS-1:0] parity;
  logic       [       FC_SYM_W-1:0] step_index;
  logic       [       FC_SYM_W-1:0] base;  // P0 * j mod N
  logic       [       FC_SYM_W-1:0] interleaved_index;
  rsc_state_t                       state_natural;
  rsc_state_t                       state_interleaved;
  rsc_state_t                       start_natural;
  rsc_state_t                       start_interleaved;
  logic       [USED_CARRIERS_W-1:0] used_carriers;
  logic       [     FRAME_ID_W-1:0] frame_id;
  logic                             natural_a;
  logic                             natural_b;
  logic                             interleaved_a;
  logic                             interleaved_b;
  rsc_out_t                         step_natural;
  rsc_out_t                         step_interleaved;
  logic                             last_step;
  logic                             hand_over;
  logic       [  FC_CODED_BITS-1:0] coded;
  logic       [  FC_CODED_BITS-1:0] interleaved;

  assign in_ready = enc_state == ENC_IDLE;
  assign last_step = step_index == FC_SYM_W'(FC_SYMBOLS - 1);

  // N is 64, so the six-bit sum wraps modulo N by itself
  assign interleaved_index = base + FC_Q[step_index[1:0]];

  // Encoder 2 takes A and B swapped on odd steps.
  assign natural_a = block[2*step_index];
  assign natural_b = block[2*step_index+1];
  assign interleaved_a = step_index[0] ? block[2*interleaved_index+1] : block[2*interleaved_index];
  assign interleaved_b = step_index[0] ? block[2*interleaved_index] : block[2*interleaved_index+1];

  assign step_natural = rsc_step(state_natural, natural_a, natural_b);
  assign step_interleaved = rsc_step(state_interleaved, interleaved_a, interleaved_b);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_state         <= ENC_IDLE;
      step_index        <= '0;
      base              <= '0;
      state_natural     <= '0;
      state_interleaved <= '0;
      start_natural     <= '0;
      start_interleaved <= '0;
    end else begin
      unique case (enc_state)
        ENC_IDLE: begin
          if (in_valid) begin
            enc_state         <= ENC_PREPASS;
            step_index        <= '0;
            base              <= '0;
            state_natural     <= '0;
            state_interleaved <= '0;
          end
        end
        ENC_PREPASS, ENC_ENCODE: begin
          step_index        <= step_index + 1'b1;
          base              <= base + FC_P0;
          state_natural     <= step_natural.next;
          state_interleaved <= step_interleaved.next;
          if (last_step) begin
            base <= '0;
            if (enc_state == ENC_PREPASS) begin
              enc_state         <= ENC_ENCODE;
              start_natural     <= circulation_state(FC_RESIDUE, step_natural.next);
              start_interleaved <= circulation_state(FC_RESIDUE, step_interleaved.next);
              state_natural     <= circulation_state(FC_RESIDUE, step_natural.next);
              state_interleaved <= circulation_state(FC_RESIDUE, step_interleaved.next);
            end else begin
              enc_state <= ENC_HOLD;
            end
          end
        end
        default: begin
          if (hand_over) begin
            enc_state <= ENC_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      block         <= in_block;
      used_carriers <= in_used_carriers;
      frame_id      <= in_frame_id;
    end
    if (enc_state == ENC_ENCODE) begin
      parity <= {step_interleaved.parity, step_natural.parity, parity[FC_BLOCK_BITS-1:2]};
    end
  end

  // ---------------------------------------------------------------------------
  // CHANNEL INTERLEAVER
  // ---------------------------------------------------------------------------
  assign coded = {parity, block};

  for (genvar i = 0; i < FC_CODED_BITS; i++) begin : g_interleave
    assign interleaved[i] = coded[FC_ORDER[i]];
  end

  // ---------------------------------------------------------------------------
  // DIVERSITY COPIER
  // ---------------------------------------------------------------------------
  // The block rotates by two bits a beat, so carrier i finds c[i mod 256] at
  // position 0 and c[(i + 128) mod 256] at position 128.
  logic                      copy_valid;
  logic [ FC_CODED_BITS-1:0] rotating;
  logic [CARRIER_BITS_W-1:0] remaining;  // bits still to send
  logic [    FRAME_ID_W-1:0] copy_frame_id;
  logic                      copy_done;

  assign hand_over = enc_state == ENC_HOLD && (!copy_valid || copy_done);
  assign copy_done = out_valid && out_ready && out_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid <= 1'b0;
      remaining  <= '0;
    end else if (hand_over) begin
      copy_valid <= 1'b1;
      remaining  <= {used_carriers, 1'b0};
    end else if (copy_done) begin
      copy_valid <= 1'b0;
    end else if (out_valid && out_ready) begin
      remaining <= remaining - CARRIER_BITS_W'(BEAT_BITS);
    end
  end

  always_ff @(posedge clk) begin
    if (hand_over) begin
      rotating      <= interleaved;
      copy_frame_id <= frame_id;
    end else if (out_valid && out_ready) begin
      rotating <= {rotating[1:0], rotating[FC_CODED_BITS-1:2]};
    end
  end

  assign out_valid = copy_valid;

  always_comb begin
    out_beat              = '0;
    out_beat.data         = {rotating[129], rotating[1], rotating[128], rotating[0]};
    out_beat.count        = (remaining >= CARRIER_BITS_W'(BEAT_BITS)) ? 3'd4 : 3'(remaining);
    out_beat.last         = remaining <= CARRIER_BITS_W'(BEAT_BITS);
    out_beat.tok.frame_id = copy_frame_id;
    out_beat.tok.is_fc    = 1'b1;
  end

  assign idle = enc_state == ENC_IDLE && !copy_valid;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid);

  a_in_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> $stable(
      {in_block, in_used_carriers, in_frame_id}
  ));

  a_carriers_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_used_carriers != '0);

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_beat
  ));

  // The encoding pass of a tail-biting code ends where it started.
  a_tail_biting :
  assert property (@(posedge clk) disable iff (!rst_n) enc_state == ENC_ENCODE && last_step |->
      step_natural.next == start_natural && step_interleaved.next == start_interleaved);

  a_count_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_beat.count != '0);

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  c_odd_carriers :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_beat.last && out_beat.count == 3'd2);

endmodule
