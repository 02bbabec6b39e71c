// Decoder half-iteration sequencer with the read rotation, checked against the turbo interleaver.
module nks_dec_addr_check #(
    parameter int unsigned SIZE = 0,  // 0 for the FC block, 1 for 136 octets, 2 for 520 octets
    localparam int unsigned BANK_W = nks_turbo_dec_pkg::BANK_W,
    localparam int unsigned SYM_W = 12
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic             half_abort,
    input  logic             start_decoder,
    input  logic             start_first_pass,
    input  logic [SYM_W-1:0] target,            // taken at each setup
    output logic             busy,
    output logic             addr_bad,
    output logic             bank_bad,
    output logic             once_bad,
    output logic             reads_bad,
    output logic             helper_bad
);

  import nks_pkg::*;
  import nks_turbo_dec_pkg::*;

  localparam pb_size_e SIZE_CODE = (SIZE == 0) ? PB_16 : (SIZE == 1) ? PB_136 : PB_520;

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  pb_size_e              active_size;
  logic                  decoder;
  logic                  setup;
  logic                  rd_valid;
  logic     [ POS_W-1:0] rd_addr;
  logic                  s1_valid;
  logic     [BANK_W-1:0] s1_bank;

  nks_turbo_dec_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (start),
      .abort              (half_abort),
      .size               (SIZE_CODE),
      .start_decoder      (start_decoder),
      .start_first_pass   (start_first_pass),
      .busy               (busy),
      .done               (done),
      .active_size        (active_size),
      .decoder            (decoder),
      .first_pass         (),
      .setup              (setup),
      .rd_valid           (rd_valid),
      .rd_addr            (rd_addr),
      .rd_pos             (),
      .s1_valid           (s1_valid),
      .s1_bank            (s1_bank),
      .s1_phase           (),
      .s2_valid           (),
      .fwd_valid          (),
      .fwd_first          (),
      .fwd_last           (),
      .fwd_slot           (),
      .bwd_read           (),
      .bwd_slot           (),
      .boundary_read      (),
      .boundary_read_addr (),
      .sub_first          (),
      .sub_final          (),
      .sub_store          (),
      .boundary_write_addr(),
      .store_window_start (),
      .wb_valid           (),
      .wb_addr            (),
      .wb_bank            (),
      .wb_pos             ()
  );

  // The decoder's read rotation: window w takes bank s1_bank + step * w, with
  // step P0 mod 8 in the interleaved pass and 1 in the natural pass.
  logic [BANK_W-1:0]             step;
  logic [       7:0][BANK_W-1:0] window_bank;

  assign step = decoder ? bank_step(active_size) : BANK_W'(1);

  for (genvar w = 0; w < 8; w++) begin : g_rotate
    assign window_bank[w] = s1_bank + BANK_W'(step * BANK_W'(w));
  end

  nks_dec_addr_props u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .size       (SIZE_CODE),    // the active size whenever a read is in flight, by the helpers
      .decoder    (decoder),
      .setup      (setup),
      .rd_valid   (rd_valid),
      .rd_addr    (rd_addr),
      .s1_valid   (s1_valid),
      .window_bank(window_bank),
      .target     (target),
      .addr_bad   (addr_bad),
      .bank_bad   (bank_bad),
      .once_bad   (once_bad)
  );

  // A half-iteration that ends has read each of its W positions once.
  assign reads_bad = done && u_props.position != SYM_W'(window_len(SIZE_CODE));

  // ---------------------------------------------------------------------------
  // INDUCTION HELPERS
  // ---------------------------------------------------------------------------
  // The generator's running sum is P0 t mod N in bank and offset form, its
  // position runs one read ahead of the checker's, and a read in flight
  // belongs to the half-iteration that runs.
  logic [SYM_W-1:0] window;
  logic [SYM_W-1:0] base_symbol;
  logic [SYM_W-1:0] read_symbol;
  logic [SYM_W-1:0] fwd_position;
  logic [SYM_W-1:0] base_expected;
  logic [SYM_W-1:0] read_expected;

  assign window       = SYM_W'(window_len(active_size));
  assign base_symbol  = SYM_W'(u_seq.base.bank) * window + SYM_W'(u_seq.base.offset);
  assign read_symbol  = SYM_W'(u_seq.rd_bank) * window + SYM_W'(rd_addr);
  assign fwd_position = SYM_W'(u_seq.fwd_pos);

  always_comb begin
    unique case (active_size)
      PB_16:   base_expected = SYM_W'((20'd23 * 20'(fwd_position)) % 20'd64);
      PB_136:  base_expected = SYM_W'((20'd45 * 20'(fwd_position)) % 20'd544);
      default: base_expected = SYM_W'((20'd53 * 20'(fwd_position)) % 20'd2080);
    endcase
    read_expected = decoder ? u_props.pi(active_size, u_props.position) : u_props.position;
  end

  // The backward pass trails the forward pass, so the last write-back, which
  // ends the half-iteration, comes after the last read.
  logic reads_live;
  logic final_live;
  logic backward_bad;

  assign reads_live = u_seq.fwd_active || rd_valid || s1_valid;

  always_comb begin
    final_live = 1'b0;
    for (int i = 0; i < 10; i++) begin
      if (u_seq.back[i].valid && u_seq.back[i].final_pos) begin
        final_live = 1'b1;
      end
    end
  end

  assign backward_bad = (reads_live && final_live) ||
      (u_seq.fwd_active && u_seq.bwd_waiting && u_seq.bwd_delay != u_seq.fwd_pos) ||
      (u_seq.fwd_active && u_seq.bwd_active &&
       SYM_W'(u_seq.bwd_count) + SYM_W'(u_seq.lead) != fwd_position) ||
      (u_seq.fwd_active && !u_seq.bwd_waiting && !u_seq.bwd_active) ||
      (u_seq.bwd_waiting && (u_seq.bwd_delay >= u_seq.lead || u_seq.bwd_count != '0)) ||
      (setup && final_live) ||
      (!u_seq.fwd_active && (u_seq.bwd_waiting || u_seq.bwd_active || final_live) &&
       u_props.position + SYM_W'(rd_valid) != window) ||
      ((reads_live || setup || final_live || u_seq.bwd_waiting || u_seq.bwd_active) && !busy);

  assign helper_bad = (busy && active_size != SIZE_CODE) || backward_bad ||
      (u_seq.fwd_active && (base_expected != base_symbol ||
                            SYM_W'(u_seq.base.offset) >= window ||
                            fwd_position >= window ||
                            fwd_position != u_props.position + SYM_W'(rd_valid))) ||
      (!u_seq.fwd_active && (rd_valid || s1_valid) &&
       u_props.position + SYM_W'(rd_valid) > window) ||
      (rd_valid && (read_symbol != read_expected || SYM_W'(rd_addr) >= window ||
                    u_props.position >= window)) ||
      (s1_valid && u_props.s1_position >= window);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_reads :
  assert property (@(posedge clk) disable iff (!rst_n) !reads_bad);

  a_helpers :
  assert property (@(posedge clk) disable iff (!rst_n) !helper_bad);

endmodule
