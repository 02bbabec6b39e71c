// Reset test of nks_top in four states, for the RTL and for its netlist.
`timescale 1ns / 1ps

module nks_gls_tb;

  localparam int unsigned ADDR_W = 16;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned STREAM_W = 32;
  localparam int unsigned ADC_W = 12;
  localparam int unsigned DAC_W = 12;
  localparam int unsigned GAIN_W = 6;

  localparam realtime PERIOD = 20ns;  // zero-delay cells, so any period will do
  localparam realtime DRIVE_DELAY = 1ns;
  localparam realtime SETTLE_DELAY = 1ns;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4E4B_5301;
  localparam logic [GAIN_W-1:0] AFE_GAIN_RESET = 6'd32;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [ADDR_W-1:0] s_axil_awaddr;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [DATA_W-1:0] s_axil_wdata;
  logic [DATA_W/8-1:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [ADDR_W-1:0] s_axil_araddr;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  logic s_axis_txfc_tvalid;
  logic s_axis_txfc_tready;
  logic [STREAM_W-1:0] s_axis_txfc_tdata;
  logic s_axis_txfc_tlast;
  logic s_axis_txpb_tvalid;
  logic s_axis_txpb_tready;
  logic [STREAM_W-1:0] s_axis_txpb_tdata;
  logic s_axis_txpb_tlast;

  logic m_axis_rxfc_tvalid;
  logic m_axis_rxfc_tready;
  logic [STREAM_W-1:0] m_axis_rxfc_tdata;
  logic m_axis_rxfc_tuser;
  logic m_axis_rxfc_tlast;
  logic m_axis_rxpb_tvalid;
  logic m_axis_rxpb_tready;
  logic [STREAM_W-1:0] m_axis_rxpb_tdata;
  logic m_axis_rxpb_tuser;
  logic m_axis_rxpb_tlast;

  logic afe_tick;
  logic [ADC_W-1:0] adc_data;
  logic [DAC_W-1:0] dac_data;
  logic [GAIN_W-1:0] afe_gain;
  logic afe_tx_en;
  logic afe_rx_en;
  logic mains_zc;
  logic irq;

  nks_top u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axis_txfc_tvalid(s_axis_txfc_tvalid),
      .s_axis_txfc_tready(s_axis_txfc_tready),
      .s_axis_txfc_tdata (s_axis_txfc_tdata),
      .s_axis_txfc_tlast (s_axis_txfc_tlast),
      .s_axis_txpb_tvalid(s_axis_txpb_tvalid),
      .s_axis_txpb_tready(s_axis_txpb_tready),
      .s_axis_txpb_tdata (s_axis_txpb_tdata),
      .s_axis_txpb_tlast (s_axis_txpb_tlast),
      .m_axis_rxfc_tvalid(m_axis_rxfc_tvalid),
      .m_axis_rxfc_tready(m_axis_rxfc_tready),
      .m_axis_rxfc_tdata (m_axis_rxfc_tdata),
      .m_axis_rxfc_tuser (m_axis_rxfc_tuser),
      .m_axis_rxfc_tlast (m_axis_rxfc_tlast),
      .m_axis_rxpb_tvalid(m_axis_rxpb_tvalid),
      .m_axis_rxpb_tready(m_axis_rxpb_tready),
      .m_axis_rxpb_tdata (m_axis_rxpb_tdata),
      .m_axis_rxpb_tuser (m_axis_rxpb_tuser),
      .m_axis_rxpb_tlast (m_axis_rxpb_tlast),
      .afe_tick          (afe_tick),
      .adc_data          (adc_data),
      .dac_data          (dac_data),
      .afe_gain          (afe_gain),
      .afe_tx_en         (afe_tx_en),
      .afe_rx_en         (afe_rx_en),
      .mains_zc          (mains_zc),
      .irq               (irq)
  );

  // ---------------------------------------------------------------------------
  // CLOCK AND CYCLE COUNT
  // ---------------------------------------------------------------------------
  // Inputs change DRIVE_DELAY after a rising edge and outputs are read
  // SETTLE_DELAY later, both well before the falling edge.
  int unsigned cycle;
  int unsigned seed;
  int unsigned tick_phase;
  int unsigned checked_cycles;
  realtime last_edge;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  function automatic void fail(string reason);
    $display("FAIL gls_top_reset: %s (seed %0d, cycle %0d)", reason, seed, cycle);
    $fatal(1, "gls_top_reset failed");
  endfunction

  function automatic void check(bit condition, string reason);
    if (!condition) fail(reason);
  endfunction

  function automatic string hex(logic [DATA_W-1:0] value);
    return $sformatf("0x%08X", value);
  endfunction

  task automatic tick();
    @(posedge clk);
    last_edge = $realtime;
    #(DRIVE_DELAY);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
  endtask

  task automatic settle();
    #(SETTLE_DELAY);
    if ($realtime - last_edge >= PERIOD / 2) fail("inputs and outputs crossed the falling edge");
  endtask

  // ---------------------------------------------------------------------------
  // OUTPUT CHECKS
  // ---------------------------------------------------------------------------
  // Control outputs must be known in every cycle once the first edge has seen
  // reset. Payload fields must be known while their valid is high.
  function automatic void check_output_known(logic value, string name, string where);
    check(!$isunknown(value), $sformatf("%s: %s is %b", where, name, value));
  endfunction

  function automatic void check_known(string where);
    check_output_known(s_axil_awready, "s_axil_awready", where);
    check_output_known(s_axil_wready, "s_axil_wready", where);
    check_output_known(s_axil_bvalid, "s_axil_bvalid", where);
    check_output_known(s_axil_arready, "s_axil_arready", where);
    check_output_known(s_axil_rvalid, "s_axil_rvalid", where);
    check_output_known(s_axis_txfc_tready, "s_axis_txfc_tready", where);
    check_output_known(s_axis_txpb_tready, "s_axis_txpb_tready", where);
    check_output_known(m_axis_rxfc_tvalid, "m_axis_rxfc_tvalid", where);
    check_output_known(m_axis_rxpb_tvalid, "m_axis_rxpb_tvalid", where);
    check_output_known(afe_tx_en, "afe_tx_en", where);
    check_output_known(afe_rx_en, "afe_rx_en", where);
    check_output_known(irq, "irq", where);
    check(!$isunknown(afe_gain), $sformatf("%s: afe_gain %b", where, afe_gain));
    check(!$isunknown(dac_data), $sformatf("%s: dac_data %b", where, dac_data));
    check(!s_axil_bvalid || !$isunknown(s_axil_bresp), $sformatf("%s: bresp %b with bvalid", where, s_axil_bresp));
    check(!s_axil_rvalid || !$isunknown({s_axil_rresp, s_axil_rdata}), $sformatf(
          "%s: rresp %b rdata %h with rvalid", where, s_axil_rresp, s_axil_rdata));
    check(!m_axis_rxfc_tvalid || !$isunknown({m_axis_rxfc_tdata, m_axis_rxfc_tuser, m_axis_rxfc_tlast}), $sformatf(
          "%s: rxfc payload unknown with tvalid", where));
    check(!m_axis_rxpb_tvalid || !$isunknown({m_axis_rxpb_tdata, m_axis_rxpb_tuser, m_axis_rxpb_tlast}), $sformatf(
          "%s: rxpb payload unknown with tvalid", where));
    checked_cycles++;
  endfunction

  // Rules that hold in every cycle
  function automatic void check_always(string where);
    check_known(where);
    check(!(afe_tx_en && afe_rx_en), "afe_tx_en and afe_rx_en both high");
    check(!m_axis_rxfc_tvalid, "m_axis_rxfc_tvalid high with no frame received");
    check(!m_axis_rxpb_tvalid, "m_axis_rxpb_tvalid high with no frame received");
    check(!irq, "irq high with every cause disabled");
  endfunction

  // Every output that the interface chapter names for the reset state
  task automatic check_in_reset(string where);
    settle();
    check_known(where);
    check(!s_axil_awready, {where, ": s_axil_awready high in reset"});
    check(!s_axil_wready, {where, ": s_axil_wready high in reset"});
    check(!s_axil_arready, {where, ": s_axil_arready high in reset"});
    check(!s_axil_bvalid, {where, ": s_axil_bvalid high in reset"});
    check(!s_axil_rvalid, {where, ": s_axil_rvalid high in reset"});
    check(!s_axis_txfc_tready, {where, ": s_axis_txfc_tready high in reset"});
    check(!s_axis_txpb_tready, {where, ": s_axis_txpb_tready high in reset"});
    check(!m_axis_rxfc_tvalid, {where, ": m_axis_rxfc_tvalid high in reset"});
    check(!m_axis_rxpb_tvalid, {where, ": m_axis_rxpb_tvalid high in reset"});
    check(!irq, {where, ": irq high in reset"});
    check(!afe_tx_en, {where, ": afe_tx_en high in reset"});
    check(!afe_rx_en, {where, ": afe_rx_en high in reset"});
    check(dac_data == '0, $sformatf("%s: dac_data %0d in reset", where, dac_data));
    check(afe_gain == AFE_GAIN_RESET, $sformatf("%s: afe_gain %0d in reset", where, afe_gain));
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function automatic int unsigned uniform(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // One clock with the AFE tick, a random ADC sample, random stream readies
  // on the outputs that must stay empty, and the port rules checked
  task automatic step();
    afe_tick = ((cycle + tick_phase) % 4) == 0;
    adc_data = ADC_W'(uniform(0, 63) - 32);
    m_axis_rxfc_tready = uniform(0, 1);
    m_axis_rxpb_tready = uniform(0, 1);
    settle();
    check_always($sformatf("cycle %0d", cycle));
    tick();
  endtask

  task automatic idle_inputs();
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_rready = 1'b0;
    s_axis_txfc_tvalid = 1'b0;
    s_axis_txfc_tdata = '0;
    s_axis_txfc_tlast = 1'b0;
    s_axis_txpb_tvalid = 1'b0;
    s_axis_txpb_tdata = '0;
    s_axis_txpb_tlast = 1'b0;
    m_axis_rxfc_tready = 1'b0;
    m_axis_rxpb_tready = 1'b0;
    afe_tick = 1'b0;
    adc_data = '0;
    mains_zc = 1'b0;
  endtask

  // A transfer offered on every input port, as a host would in the first
  // cycle after reset
  task automatic offer_all(bit with_write);
    s_axil_arvalid = 1'b1;
    s_axil_araddr = 16'h0000;
    s_axil_awvalid = with_write;
    s_axil_awaddr = 16'h0014;
    s_axil_wvalid = with_write;
    s_axil_wdata = 32'h0000_00A5;
    s_axil_wstrb = 4'hF;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b1;
    s_axis_txfc_tvalid = 1'b1;
    s_axis_txfc_tdata = 32'h1234_5678;
    s_axis_txpb_tvalid = 1'b1;
    s_axis_txpb_tdata = 32'h9ABC_DEF0;
  endtask

  task automatic hold_reset(int unsigned cycles, bit with_write, string where);
    rst_n = 1'b0;
    offer_all(with_write);
    for (int unsigned i = 0; i < cycles; i++) begin
      check_in_reset($sformatf("%s cycle %0d", where, i));
      step();
    end
    check_in_reset({where, " last cycle"});
  endtask

  // ---------------------------------------------------------------------------
  // REGISTER ACCESS
  // ---------------------------------------------------------------------------
  task automatic wait_read(output logic [DATA_W-1:0] data, output logic [1:0] resp);
    s_axil_rready = 1'b1;
    forever begin
      settle();
      if (s_axil_rvalid) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
        step();
        s_axil_rready = 1'b0;
        return;
      end
      step();
    end
  endtask

  task automatic wait_write_response(output logic [1:0] resp);
    s_axil_bready = 1'b1;
    forever begin
      settle();
      if (s_axil_bvalid) begin
        resp = s_axil_bresp;
        step();
        s_axil_bready = 1'b0;
        return;
      end
      step();
    end
  endtask

  task automatic read_register(input logic [ADDR_W-1:0] address, output logic [DATA_W-1:0] data,
                               output logic [1:0] resp);
    bit taken;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = address;
    do begin
      settle();
      taken = s_axil_arready;
      step();
    end while (!taken);
    s_axil_arvalid = 1'b0;
    wait_read(data, resp);
  endtask

  task automatic write_register(input logic [ADDR_W-1:0] address, input logic [DATA_W-1:0] data,
                                output logic [1:0] resp);
    bit address_taken;
    bit data_taken;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = address;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    while (s_axil_awvalid || s_axil_wvalid) begin
      settle();
      address_taken = s_axil_awready;
      data_taken = s_axil_wready;
      step();
      if (address_taken) s_axil_awvalid = 1'b0;
      if (data_taken) s_axil_wvalid = 1'b0;
    end
    wait_write_response(resp);
  endtask

  task automatic expect_register(logic [ADDR_W-1:0] address, logic [DATA_W-1:0] value, string name);
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    read_register(address, data, resp);
    check(resp === RESP_OKAY, $sformatf("%s at 0x%04X did not return OKAY", name, address));
    check(data === value, $sformatf("%s at 0x%04X read %s, reset value %s", name, address, hex(data), hex(value)));
  endtask

  // Releases rst_n with every input still offering. Nothing may be taken in
  // cycles 1 and 2, and the register port and both TX streams take their
  // offers in cycle 3. Cycle n after the release ends with the n-th rising
  // edge at which rst_n is high.
  task automatic release_and_check_first_cycles(bit check_write);
    bit read_handshake;
    bit address_handshake;
    bit data_handshake;
    bit fc_handshake;
    bit pb_handshake;
    bit address_taken;
    bit data_taken;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    string where;

    rst_n = 1'b1;
    address_taken = 1'b0;
    data_taken = 1'b0;
    for (int n = 1; n <= 3; n++) begin
      settle();
      where = $sformatf("cycle %0d after reset", n);
      read_handshake = s_axil_arvalid && s_axil_arready;
      address_handshake = s_axil_awvalid && s_axil_awready;
      data_handshake = s_axil_wvalid && s_axil_wready;
      fc_handshake = s_axis_txfc_tvalid && s_axis_txfc_tready;
      pb_handshake = s_axis_txpb_tvalid && s_axis_txpb_tready;
      if (n < 3) begin
        check(!read_handshake && !address_handshake && !data_handshake && !fc_handshake && !pb_handshake, {
              where, ": a port took a transfer while the block is in reset"});
        check(!s_axil_bvalid && !s_axil_rvalid, {where, ": a response before any request was taken"});
      end else begin
        check(read_handshake, {where, ": s_axil_arready low with a read offered"});
        check(!check_write || (address_handshake && data_handshake), {where, ": the write address or data was not taken"
              });
        check(fc_handshake, {where, ": s_axis_txfc_tready low with a beat offered"});
        check(pb_handshake, {where, ": s_axis_txpb_tready low with a beat offered"});
      end
      address_taken |= address_handshake;
      data_taken |= data_handshake;
      step();
      if (read_handshake) s_axil_arvalid = 1'b0;
      if (address_handshake) s_axil_awvalid = 1'b0;
      if (data_handshake) s_axil_wvalid = 1'b0;
      if (fc_handshake) s_axis_txfc_tvalid = 1'b0;
      if (pb_handshake) s_axis_txpb_tvalid = 1'b0;
    end

    // The read of ID offered across the release
    wait_read(data, resp);
    check(resp === RESP_OKAY, "ID read across the release did not return OKAY");
    check(data === ID_VALUE, {"ID read across the release returned ", hex(data)});

    if (check_write) begin
      check(address_taken && data_taken, "write across the release not taken");
      wait_write_response(resp);
      check(resp === RESP_OKAY, "STATION write across the release did not return OKAY");
    end
  endtask

  // ---------------------------------------------------------------------------
  // RESET VALUES
  // ---------------------------------------------------------------------------
  // From the register table of the interface chapter
  typedef struct {
    logic [ADDR_W-1:0] address;
    logic [DATA_W-1:0] value;
    string name;
  } reg_reset_t;

  reg_reset_t reset_table[$];

  function automatic void add_reset(logic [ADDR_W-1:0] address, logic [DATA_W-1:0] value, string name);
    reg_reset_t entry;
    entry.address = address;
    entry.value = value;
    entry.name = name;
    reset_table.push_back(entry);
  endfunction

  function automatic void build_reset_table();
    int unsigned window_low[4] = '{7, 15, 31, 63};
    int unsigned window_high[4] = '{7, 15, 15, 31};
    int unsigned deferral[4] = '{0, 1, 3, 15};
    int unsigned window;

    add_reset(16'h0000, ID_VALUE, "ID");
    add_reset(16'h0004, 0, "CTRL");
    add_reset(16'h0008, 0, "STATUS");
    add_reset(16'h000C, 0, "IRQ_STATUS");
    add_reset(16'h0010, 0, "IRQ_ENABLE");
    add_reset(16'h0018, 32'h108, "RX_CFG");
    add_reset(16'h001C, 756, "ROBO_GI");
    add_reset(16'h0024, 0, "TX_QUEUE");
    add_reset(16'h0030, 0, "MISSED_COUNT");
    add_reset(16'h0034, 0, "DROPPED_COUNT");
    add_reset(16'h0038, 0, "FC_FAIL_COUNT");
    add_reset(16'h003C, 0, "PB_LEN_ERR_COUNT");
    add_reset(16'h0100, 36000, "RIFS");
    add_reset(16'h0104, 40000, "CIFS");
    add_reset(16'h0108, 1168256, "EIFS");
    add_reset(16'h010C, 8000, "BIFS");
    add_reset(16'h0110, 100000, "RESP_WAIT");
    add_reset(16'h0114, 32'hACE1, "LFSR_SEED");
    add_reset(16'h0118, 8000000, "LINE_CFG");
    add_reset(16'h011C, 0, "LINE_PERIOD");
    add_reset(16'h0300, 0, "TM_COMMIT");
    add_reset(16'h0304, 0, "TM_STAGE_CFG");
    add_reset(16'h0308, 0, "BAND_STAGE");
    add_reset(16'h030C, 1155, "MASK_INFO");
    add_reset(16'h1000, 0, "TM_STAGE[0]");
    add_reset(16'h13FC, 0, "TM_STAGE[255]");
    add_reset(16'h1400, 0, "MASK_STAGE[0]");
    add_reset(16'h14FC, 0, "MASK_STAGE[63]");

    // Back-off defaults: window and deferral limit by priority and BPC level
    for (int unsigned access_priority = 0; access_priority < 4; access_priority++) begin
      for (int unsigned level = 0; level < 4; level++) begin
        window = access_priority < 2 ? window_low[level] : window_high[level];
        add_reset(ADDR_W'(16'h0140 + 16 * access_priority + 4 * level), window | (deferral[level] << 8), "BACKOFF");
      end
    end
    for (int unsigned n = 0; n < 16; n++) add_reset(ADDR_W'(16'h0200 + 4 * n), 0, "ACCESS_REGION");
    for (int unsigned n = 0; n < 8; n++) add_reset(ADDR_W'(16'h0280 + 4 * n), 0, "TM_REGION");
    for (int unsigned n = 0; n < 16; n++) begin
      add_reset(ADDR_W'(16'h0400 + 8 * n), 0, "MAP_INFO_A");
      add_reset(ADDR_W'(16'h0404 + 8 * n), 0, "MAP_INFO_B");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // TEST
  // ---------------------------------------------------------------------------
  logic [DATA_W-1:0] read_data;
  logic [1:0] read_resp;
  logic [ADDR_W-1:0] unmapped[4] = '{16'h0028, 16'h0120, 16'h2000, 16'hFFFC};

  initial begin
    reg_reset_t  swap_entry;
    int unsigned pick;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    tick_phase = uniform(0, 3);
    cycle = 0;
    checked_cycles = 0;
    idle_inputs();

    // Before the first edge and the first reset the state is unknown, which
    // also shows that the check of the outputs can fail
    rst_n = 1'b1;
    #(DRIVE_DELAY);
    check($isunknown({s_axil_awready, s_axil_wready, s_axil_arready, s_axis_txfc_tready, s_axis_txpb_tready, afe_tx_en}
          ), "every control output known before the first reset, so the state did not start unknown");

    // Power-up reset with every input offering a transfer. Outputs are checked
    // from the first edge on.
    rst_n = 1'b0;
    tick();
    hold_reset(uniform(3, 40), 1'b1, "power-up reset");
    release_and_check_first_cycles(1'b1);

    read_register(16'h0014, read_data, read_resp);
    check(read_resp === RESP_OKAY && read_data === 32'hA5, {
          "STATION after the write across the release read ", hex(read_data)});

    // Every listed register at its reset value, in random order
    build_reset_table();
    for (int unsigned i = reset_table.size(); i > 1; i--) begin
      pick = uniform(0, i - 1);
      swap_entry = reset_table[i-1];
      reset_table[i-1] = reset_table[pick];
      reset_table[pick] = swap_entry;
    end
    foreach (reset_table[i]) expect_register(reset_table[i].address, reset_table[i].value, reset_table[i].name);

    // Unmapped addresses
    foreach (unmapped[i]) begin
      read_register(unmapped[i], read_data, read_resp);
      check(read_resp === RESP_SLVERR && read_data === '0, $sformatf(
            "unmapped read at 0x%04X gave %s with response %0d", unmapped[i], hex(read_data), read_resp));
    end

    // The receive side runs on noise, and the RX streams stay empty
    repeat (2000) step();

    // A register changed, then an asynchronous reset in the middle of a read
    write_register(16'h0004, 32'h3, read_resp);
    check(read_resp === RESP_OKAY, "CTRL write not OKAY");
    expect_register(16'h0004, 32'h3, "CTRL after its write");
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = 16'h0004;
    s_axil_rready  = 1'b0;
    repeat (3) step();
    rst_n = 1'b0;
    check_in_reset("asynchronous reset, same cycle");
    hold_reset(uniform(1, 20), 1'b0, "second reset");
    release_and_check_first_cycles(1'b0);
    expect_register(16'h0004, 32'h0, "CTRL after the second reset");
    expect_register(16'h0014, 32'h0, "STATION after the second reset");
    repeat (200) step();

    $display("PASS gls_top_reset seed=%0d cycles=%0d registers=%0d checked_cycles=%0d", seed, cycle,
             reset_table.size(), checked_cycles);
    $finish;
  end

endmodule
