module dec_addr_top (
    input clk,
    input start,
    input half_abort,
    input start_decoder,
    input start_first_pass,
    input [11:0] target
);
  reg started = 1'b0;
  reg running = 1'b0;  // after the first cycle out of reset
  wire busy;
  wire addr_bad;
  wire bank_bad;
  wire once_bad;
  wire reads_bad;
  wire helper_bad;

  always @(posedge clk) started <= 1'b1;
  always @(posedge clk) running <= started;

  nks_dec_addr_check u_check (
      .clk(clk),
      .rst_n(started),
      .start(start),
      .half_abort(half_abort),
      .start_decoder(start_decoder),
      .start_first_pass(start_first_pass),
      .target(target),
      .busy(busy),
      .addr_bad(addr_bad),
      .bank_bad(bank_bad),
      .once_bad(once_bad),
      .reads_bad(reads_bad),
      .helper_bad(helper_bad)
  );

  // A half-iteration starts only when none runs, and never with an abort. The
  // once check is inductive only when a half-iteration fits in the proof's
  // depth, so the larger blocks leave it out of the induction tasks and check
  // it over one half-iteration started in the first cycle out of reset.
  always @* begin
    if (started) assume (!(start && (busy || half_abort)));
`ifdef FIRST_ONLY
    assume (start == (started && !running) && !half_abort);
`endif
    assert (!addr_bad);
    assert (!bank_bad);
`ifndef NO_ONCE
    assert (!once_bad);
`endif
    assert (!reads_bad);
    assert (!helper_bad);
  end
endmodule
