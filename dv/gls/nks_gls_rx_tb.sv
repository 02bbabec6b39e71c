// Receive chain of demapper, turbo decoder and back end in four states, for the RTL and for the units' netlists.
`timescale 1ns / 1ps

module nks_gls_rx_tb;

  import nks_pkg::*;

  localparam realtime PERIOD = 20ns;  // zero-delay cells, so any period will do
  localparam realtime DRIVE_DELAY = 1ns;
  localparam realtime SETTLE_DELAY = 1ns;
  localparam int unsigned RESET_CYCLES = 4;
  localparam logic [ITER_W-1:0] ITER_LIMIT = ITER_W'(8);

  // Results of the harness calls
  localparam int HARNESS_CONTINUE = 0;
  localparam int HARNESS_FAILED = 1;
  localparam int HARNESS_FINISHED = 2;

  import "DPI-C" function void gls_rx_start(
    input int seed,
    input int frames,
    input int strong_weights
  );
  import "DPI-C" function int gls_rx_drive(
    input  int mq_valid,
    output int in_valid,
    output int point_i,
    output int point_q,
    output int weight,
    output int code,
    output int in_last,
    output int kind,
    output int sym_last,
    output int frame_id,
    output int mr_valid,
    output int mr_bits,
    output int mr_used,
    output int rxpb_tready,
    output int rxfc_tready
  );
  import "DPI-C" function int gls_rx_observe(
    input int in_ready,
    input int rxpb_tvalid,
    input int rxpb_tdata,
    input int rxpb_tuser,
    input int rxpb_tlast,
    input int rxfc_tvalid,
    input int rxfc_tdata,
    input int rxfc_tlast,
    input int frame_done
  );
  import "DPI-C" function void gls_rx_reset_cycle();
  import "DPI-C" function void gls_rx_counts(
    output int cycles,
    output int pbs
  );

  // ---------------------------------------------------------------------------
  // CHAIN
  // ---------------------------------------------------------------------------
  logic                                 clk;
  logic                                 rst_n;

  logic                                 in_valid;
  logic                                 in_ready;
  eq_carrier_t                          carrier;
  logic                                 in_last;
  sym_tok_t                             sym;

  frame_tok_t                           frame;
  logic                                 frame_valid;
  logic                                 frame_done;
  logic           [FRAME_ID_W-1:0]      frame_done_id;
  logic                                 row_valid;
  logic                                 row_ready;
  logic           [           3:0][7:0] row_data;
  logic                                 row_last;
  llr_row_tok_t                         row_tok;
  logic                                 hd_valid;
  logic           [          31:0]      hd_data;
  logic                                 hd_last;
  hd_tok_t                              hd_tok;
  logic                                 verdict_valid;
  logic                                 verdict_pass;
  logic                                 done_valid;
  dec_tok_t                             done_tok;
  map_query_req_t                       query_req;
  map_query_rsp_t                       query_rsp;
  axis_req_t                            rxpb_req;
  axis_rsp_t                            rxpb_rsp;
  axis_req_t                            rxfc_req;
  axis_rsp_t                            rxfc_rsp;

  nks_demapper u_demapper (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_data      (carrier),
      .in_last      (in_last),
      .in_tok       (sym),
      .frame_valid  (frame_valid),
      .frame_tok    (frame),
      .fc_iter_limit(ITER_LIMIT),
      .frame_end    (1'b0),
      .frame_end_id ('0),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_data     (row_data),
      .row_last     (row_last),
      .row_tok      (row_tok),
      .frame_done   (frame_done),
      .frame_done_id(frame_done_id),
      .orphan_count ()
  );

  nks_turbo_dec u_decoder (
      .clk          (clk),
      .rst_n        (rst_n),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_tok      (row_tok),
      .row_data     (row_data),
      .row_last     (row_last),
      .frame_end    (1'b0),
      .frame_end_id ('0),
      .early_stop   (1'b0),
      .hd_valid     (hd_valid),
      .hd_data      (hd_data),
      .hd_last      (hd_last),
      .hd_tok       (hd_tok),
      .verdict_valid(verdict_valid),
      .verdict_pass (verdict_pass),
      .done_valid   (done_valid),
      .done_tok     (done_tok)
  );

  nks_rx_back u_back (
      .clk            (clk),
      .rst_n          (rst_n),
      .hd_valid       (hd_valid),
      .hd_data        (hd_data),
      .hd_last        (hd_last),
      .hd_tok         (hd_tok),
      .verdict_valid  (verdict_valid),
      .verdict_pass   (verdict_pass),
      .done_valid     (done_valid),
      .done_tok       (done_tok),
      .rx_iter_limit  (ITER_LIMIT),
      .map_query_req  (query_req),
      .map_query_rsp  (query_rsp),
      .frame_valid    (frame_valid),
      .frame_tok      (frame),
      .frame_fc       (),
      .reenc_valid    (),
      .reenc_ready    (1'b1),
      .reenc_req      (),
      .sack_valid     (),
      .sack_status    (),
      .m_axis_rxpb_req(rxpb_req),
      .m_axis_rxpb_rsp(rxpb_rsp),
      .m_axis_rxfc_req(rxfc_req),
      .m_axis_rxfc_rsp(rxfc_rsp),
      .missed         (),
      .dropped        (),
      .fc_failed      ()
  );

  // ---------------------------------------------------------------------------
  // CLOCK AND CHECKS
  // ---------------------------------------------------------------------------
  int unsigned cycle;
  int unsigned seed;
  int unsigned frames;
  int unsigned strong_weights;
  int unsigned checked_cycles;
  realtime last_edge;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  function automatic void fail(string reason);
    $display("FAIL gls_rx_chain: %s (seed %0d, cycle %0d)", reason, seed, cycle);
    $fatal(1, "gls_rx_chain failed");
  endfunction

  function automatic void check(bit condition, string reason);
    if (!condition) fail(reason);
  endfunction

  task automatic tick();
    @(posedge clk);
    last_edge = $realtime;
    #(DRIVE_DELAY);
    cycle++;
  endtask

  task automatic settle();
    #(SETTLE_DELAY);
    if ($realtime - last_edge >= PERIOD / 2) fail("inputs and outputs crossed the falling edge");
  endtask

  // Control outputs are known in every cycle from the first edge in reset,
  // and payloads while their valid is high
  function automatic void check_known(string where);
    check(!$isunknown({in_ready, query_req.valid, frame_done, rxpb_req.tvalid, rxfc_req.tvalid}), $sformatf(
          "%s: control output unknown (in_ready %b, mq_valid %b, frame_done %b, rxpb_tvalid %b, rxfc_tvalid %b)",
          where,
          in_ready,
          query_req.valid,
          frame_done,
          rxpb_req.tvalid,
          rxfc_req.tvalid
          ));
    check(!frame_done || !$isunknown(frame_done_id), $sformatf("%s: frame_done_id %b", where, frame_done_id));
    check(!rxpb_req.tvalid || !$isunknown({rxpb_req.tdata, rxpb_req.tuser, rxpb_req.tlast}), $sformatf(
          "%s: rxpb payload %b with tvalid", where, {rxpb_req.tdata, rxpb_req.tuser, rxpb_req.tlast}));
    check(!rxfc_req.tvalid || !$isunknown({rxfc_req.tdata, rxfc_req.tlast}), $sformatf(
          "%s: rxfc payload %b with tvalid", where, {rxfc_req.tdata, rxfc_req.tlast}));
    checked_cycles++;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  int in_valid_next;
  int point_i;
  int point_q;
  int weight;
  int code;
  int in_last_next;
  int kind;
  int sym_last;
  int frame_id;
  int mr_valid;
  int mr_bits;
  int mr_used;
  int rxpb_tready;
  int rxfc_tready;

  // The carrier fields keep their last value while nothing is offered, as
  // in the unit harness
  task automatic apply_inputs();
    in_valid = in_valid_next[0];
    if (in_valid_next != 0) begin
      carrier         = '0;
      carrier.point_i = point_i[$bits(carrier.point_i)-1:0];
      carrier.point_q = point_q[$bits(carrier.point_q)-1:0];
      carrier.weight  = weight[$bits(carrier.weight)-1:0];
      carrier.code    = code[$bits(carrier.code)-1:0];
      in_last         = in_last_next[0];
      sym             = '0;
      sym.frame_id    = frame_id[FRAME_ID_W-1:0];
      sym.kind        = sym_kind_e'(kind[$bits(sym.kind)-1:0]);
      sym.last        = sym_last[0];
    end
    query_rsp = '0;
    query_rsp.valid = mr_valid[0];
    if (mr_valid != 0) begin
      query_rsp.bits_per_sym  = mr_bits[BITS_PER_SYM_W-1:0];
      query_rsp.used_carriers = mr_used[USED_CARRIERS_W-1:0];
    end
    rxpb_rsp.tready = rxpb_tready[0];
    rxfc_rsp.tready = rxfc_tready[0];
  endtask

  task automatic idle_inputs();
    in_valid = 1'b0;
    carrier = '0;
    in_last = 1'b0;
    sym = '0;
    query_rsp = '0;
    rxpb_rsp = '0;
    rxfc_rsp = '0;
    point_i = 0;
    point_q = 0;
    weight = 0;
    code = 0;
    in_last_next = 0;
    kind = 0;
    sym_last = 0;
    frame_id = 0;
    mr_bits = 0;
    mr_used = 0;
  endtask

  // ---------------------------------------------------------------------------
  // TEST
  // ---------------------------------------------------------------------------
  initial begin
    int status;
    int harness_cycles;
    int pbs;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 6;
    if (!$value$plusargs("strong=%d", strong_weights)) strong_weights = 0;
    gls_rx_start(seed, frames, strong_weights);
    cycle = 0;
    checked_cycles = 0;
    idle_inputs();

    // Before the first edge and the first reset the state is unknown, which
    // also shows that the check of the outputs can fail
    rst_n = 1'b1;
    #(DRIVE_DELAY);
    check($isunknown({in_ready, query_req.valid, frame_done, rxpb_req.tvalid, rxfc_req.tvalid}),
          "every control output known before the first reset, so the state did not start unknown");

    rst_n = 1'b0;
    for (int unsigned i = 0; i < RESET_CYCLES; i++) begin
      tick();
      settle();
      check_known($sformatf("reset cycle %0d", i));
      gls_rx_reset_cycle();
    end
    rst_n = 1'b1;

    forever begin
      check(!$isunknown(query_req.valid), $sformatf("cycle %0d: mq_valid unknown", cycle));
      status = gls_rx_drive(
          int'(query_req.valid),
          in_valid_next,
          point_i,
          point_q,
          weight,
          code,
          in_last_next,
          kind,
          sym_last,
          frame_id,
          mr_valid,
          mr_bits,
          mr_used,
          rxpb_tready,
          rxfc_tready
      );
      if (status == HARNESS_FINISHED) break;
      check(status == HARNESS_CONTINUE, "the harness stopped the run");
      apply_inputs();
      settle();
      check_known($sformatf("cycle %0d", cycle));
      status = gls_rx_observe(
          int'(in_ready),
          int'(rxpb_req.tvalid),
          int'(rxpb_req.tdata),
          int'(rxpb_req.tuser),
          int'(rxpb_req.tlast),
          int'(rxfc_req.tvalid),
          int'(rxfc_req.tdata),
          int'(rxfc_req.tlast),
          int'(frame_done)
      );
      check(status == HARNESS_CONTINUE, "the harness stopped the run");
      tick();
    end

    gls_rx_counts(harness_cycles, pbs);
    check(harness_cycles == int'(cycle), $sformatf("the harness counted %0d cycles", harness_cycles));
    check(pbs > 0, "no PB received");
    $display("PASS gls_rx_chain seed=%0d cycles=%0d pbs=%0d frames=%0d checked_cycles=%0d", seed, cycle, pbs, frames,
             checked_cycles);
    $finish;
  end

endmodule
