#include <cstdint>
#include <string>
#include <vector>

#include "Vnks_top.h"
#include "nks_tb.h"

namespace {

constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlverr = 2;
constexpr int kAfeGainReset = 32;

struct RegReset {
  uint32_t address;
  uint32_t value;
  const char* name;
};

// Reset values from the interface chapter's register table
std::vector<RegReset> reset_table() {
  std::vector<RegReset> table = {
      {0x0000, 0x4E4B5301, "ID"},        {0x0004, 0, "CTRL"},
      {0x0008, 0, "STATUS"},             {0x000C, 0, "IRQ_STATUS"},
      {0x0010, 0, "IRQ_ENABLE"},         {0x0018, 0x108, "RX_CFG"},
      {0x001C, 756, "ROBO_GI"},          {0x0024, 0, "TX_QUEUE"},
      {0x0030, 0, "MISSED_COUNT"},       {0x0034, 0, "DROPPED_COUNT"},
      {0x0038, 0, "FC_FAIL_COUNT"},      {0x003C, 0, "PB_LEN_ERR_COUNT"},
      {0x0100, 36000, "RIFS"},           {0x0104, 40000, "CIFS"},
      {0x0108, 1168256, "EIFS"},         {0x010C, 8000, "BIFS"},
      {0x0110, 100000, "RESP_WAIT"},     {0x0114, 0xACE1, "LFSR_SEED"},
      {0x0118, 8000000, "LINE_CFG"},     {0x011C, 0, "LINE_PERIOD"},
      {0x0300, 0, "TM_COMMIT"},          {0x0304, 0, "TM_STAGE_CFG"},
      {0x0308, 0, "BAND_STAGE"},         {0x030C, 1155, "MASK_INFO"},
      {0x1000, 0, "TM_STAGE[0]"},        {0x13FC, 0, "TM_STAGE[255]"},
      {0x1400, 0, "MASK_STAGE[0]"},      {0x14FC, 0, "MASK_STAGE[63]"},
  };

  // Back-off defaults: window and deferral limit by priority and BPC level
  const uint32_t window_low[4] = {7, 15, 31, 63};
  const uint32_t window_high[4] = {7, 15, 15, 31};
  const uint32_t deferral[4] = {0, 1, 3, 15};
  for (uint32_t priority = 0; priority < 4; ++priority) {
    for (uint32_t level = 0; level < 4; ++level) {
      uint32_t window = priority < 2 ? window_low[level] : window_high[level];
      table.push_back({0x0140 + 16 * priority + 4 * level, window | (deferral[level] << 8), "BACKOFF"});
    }
  }
  for (uint32_t n = 0; n < 16; ++n) table.push_back({0x0200 + 4 * n, 0, "ACCESS_REGION"});
  for (uint32_t n = 0; n < 8; ++n) table.push_back({0x0280 + 4 * n, 0, "TM_REGION"});
  for (uint32_t n = 0; n < 16; ++n) {
    table.push_back({0x0400 + 8 * n, 0, "MAP_INFO_A"});
    table.push_back({0x0404 + 8 * n, 0, "MAP_INFO_B"});
  }
  return table;
}

class TopBench : public nks::Bench<Vnks_top> {
 public:
  TopBench(int argc, char** argv) : nks::Bench<Vnks_top>(argc, argv, 200000) {
    tick_phase_ = static_cast<int>(uniform(0, 3));
    idle_inputs();
  }

  // One clock with the AFE tick, a random ADC sample, random stream readies
  // on the outputs that must stay empty, and the port rules checked.
  void step() {
    auto& d = dut();
    d.afe_tick = (cycle() + tick_phase_) % 4 == 0;
    d.adc_data = static_cast<uint16_t>(uniform(0, 63) - 32) & 0xFFF;
    d.m_axis_rxfc_tready = chance(0.5);
    d.m_axis_rxpb_tready = chance(0.5);
    d.eval();
    check_always();
    tick();
  }

  void idle_inputs() {
    auto& d = dut();
    d.s_axil_awvalid = 0;
    d.s_axil_awaddr = 0;
    d.s_axil_wvalid = 0;
    d.s_axil_wdata = 0;
    d.s_axil_wstrb = 0;
    d.s_axil_bready = 0;
    d.s_axil_arvalid = 0;
    d.s_axil_araddr = 0;
    d.s_axil_rready = 0;
    d.s_axis_txfc_tvalid = 0;
    d.s_axis_txfc_tdata = 0;
    d.s_axis_txfc_tlast = 0;
    d.s_axis_txpb_tvalid = 0;
    d.s_axis_txpb_tdata = 0;
    d.s_axis_txpb_tlast = 0;
    d.afe_tick = 0;
    d.adc_data = 0;
    d.mains_zc = 0;
  }

  // Rules that hold in every cycle
  void check_always() {
    auto& d = dut();
    check(!(d.afe_tx_en && d.afe_rx_en), "afe_tx_en and afe_rx_en both high");
    check(!d.m_axis_rxfc_tvalid, "m_axis_rxfc_tvalid high with no frame received");
    check(!d.m_axis_rxpb_tvalid, "m_axis_rxpb_tvalid high with no frame received");
    check(!d.irq, "irq high with every cause disabled");
  }

  // Every output that the interface chapter names for the reset state
  void check_in_reset(const std::string& where) {
    auto& d = dut();
    d.eval();
    check(!d.s_axil_awready, where + ": s_axil_awready high in reset");
    check(!d.s_axil_wready, where + ": s_axil_wready high in reset");
    check(!d.s_axil_arready, where + ": s_axil_arready high in reset");
    check(!d.s_axil_bvalid, where + ": s_axil_bvalid high in reset");
    check(!d.s_axil_rvalid, where + ": s_axil_rvalid high in reset");
    check(!d.s_axis_txfc_tready, where + ": s_axis_txfc_tready high in reset");
    check(!d.s_axis_txpb_tready, where + ": s_axis_txpb_tready high in reset");
    check(!d.m_axis_rxfc_tvalid, where + ": m_axis_rxfc_tvalid high in reset");
    check(!d.m_axis_rxpb_tvalid, where + ": m_axis_rxpb_tvalid high in reset");
    check(!d.irq, where + ": irq high in reset");
    check(!d.afe_tx_en, where + ": afe_tx_en high in reset");
    check(!d.afe_rx_en, where + ": afe_rx_en high in reset");
    check(d.dac_data == 0, where + ": dac_data " + std::to_string(d.dac_data) + " in reset");
    check(d.afe_gain == kAfeGainReset, where + ": afe_gain " + std::to_string(d.afe_gain) + " in reset");
  }

  // Offers a transfer on every input port, as a host would in the first
  // cycle after reset.
  void offer_all(bool with_write) {
    auto& d = dut();
    d.s_axil_arvalid = 1;
    d.s_axil_araddr = 0x0000;
    d.s_axil_awvalid = with_write;
    d.s_axil_awaddr = 0x0014;
    d.s_axil_wvalid = with_write;
    d.s_axil_wdata = 0x000000A5;
    d.s_axil_wstrb = 0xF;
    d.s_axil_bready = 0;  // the response is taken once the read is done
    d.s_axil_rready = 1;
    d.s_axis_txfc_tvalid = 1;
    d.s_axis_txfc_tdata = 0x12345678;
    d.s_axis_txpb_tvalid = 1;
    d.s_axis_txpb_tdata = 0x9ABCDEF0;
  }

  // Reset held for a random time, with every input offering a transfer
  void hold_reset(unsigned cycles, bool with_write, const std::string& where) {
    auto& d = dut();
    d.rst_n = 0;
    offer_all(with_write);
    for (unsigned i = 0; i < cycles; ++i) {
      check_in_reset(where + " cycle " + std::to_string(i));
      step();
    }
    check_in_reset(where + " last cycle");
  }

  // Releases rst_n with every input still offering, and checks that nothing
  // is taken in cycles 1 and 2 and that the register port and both TX streams
  // take their offers in cycle 3. Cycle n after rst_n rises is the cycle that
  // ends with the n-th rising edge at which rst_n is high, and a handshake in
  // cycle n is sampled at that edge.
  void release_and_check_first_cycles(bool check_write) {
    auto& d = dut();
    d.rst_n = 1;
    bool read_taken = false;
    bool aw_taken = false;
    bool w_taken = false;
    bool txfc_taken = false;
    bool txpb_taken = false;
    for (int n = 1; n <= 3; ++n) {
      d.eval();
      std::string where = "cycle " + std::to_string(n) + " after reset";
      bool ar = d.s_axil_arvalid && d.s_axil_arready;
      bool aw = d.s_axil_awvalid && d.s_axil_awready;
      bool w = d.s_axil_wvalid && d.s_axil_wready;
      bool fc = d.s_axis_txfc_tvalid && d.s_axis_txfc_tready;
      bool pb = d.s_axis_txpb_tvalid && d.s_axis_txpb_tready;
      if (n < 3) {
        check(!ar && !aw && !w && !fc && !pb, where + ": a port took a transfer while the block is in reset");
        check(!d.s_axil_bvalid && !d.s_axil_rvalid, where + ": a response before any request was taken");
      } else {
        check(ar, where + ": s_axil_arready low with a read offered");
        check(!check_write || (aw && w), where + ": the write address or data was not taken");
        check(fc, where + ": s_axis_txfc_tready low with a beat offered");
        check(pb, where + ": s_axis_txpb_tready low with a beat offered");
      }
      read_taken |= ar;
      aw_taken |= aw;
      w_taken |= w;
      txfc_taken |= fc;
      txpb_taken |= pb;
      step();
      if (ar) d.s_axil_arvalid = 0;
      if (aw) d.s_axil_awvalid = 0;
      if (w) d.s_axil_wvalid = 0;
      if (fc) d.s_axis_txfc_tvalid = 0;
      if (pb) d.s_axis_txpb_tvalid = 0;
    }

    // The read of ID offered across the release
    uint32_t data = 0;
    uint32_t resp = 0;
    wait_read(&data, &resp);
    check(resp == kOkay, "ID read across the release did not return OKAY");
    check(data == 0x4E4B5301, "ID read across the release returned " + hex(data));

    if (check_write) {
      check(aw_taken && w_taken, "write across the release not taken");
      wait_write_response(&resp);
      check(resp == kOkay, "STATION write across the release did not return OKAY");
    }
  }

  void wait_read(uint32_t* data, uint32_t* resp) {
    auto& d = dut();
    d.s_axil_rready = 1;
    for (;;) {
      d.eval();
      if (d.s_axil_rvalid) {
        *data = d.s_axil_rdata;
        *resp = d.s_axil_rresp;
        step();
        d.s_axil_rready = 0;
        return;
      }
      step();
    }
  }

  void wait_write_response(uint32_t* resp) {
    auto& d = dut();
    d.s_axil_bready = 1;
    for (;;) {
      d.eval();
      if (d.s_axil_bvalid) {
        *resp = d.s_axil_bresp;
        step();
        d.s_axil_bready = 0;
        return;
      }
      step();
    }
  }

  void read(uint32_t address, uint32_t* data, uint32_t* resp) {
    auto& d = dut();
    d.s_axil_arvalid = 1;
    d.s_axil_araddr = address;
    for (;;) {
      d.eval();
      bool taken = d.s_axil_arready;
      step();
      if (taken) break;
    }
    d.s_axil_arvalid = 0;
    wait_read(data, resp);
  }

  void write(uint32_t address, uint32_t data, uint32_t* resp) {
    auto& d = dut();
    d.s_axil_awvalid = 1;
    d.s_axil_awaddr = address;
    d.s_axil_wvalid = 1;
    d.s_axil_wdata = data;
    d.s_axil_wstrb = 0xF;
    while (d.s_axil_awvalid || d.s_axil_wvalid) {
      d.eval();
      bool aw = d.s_axil_awready;
      bool w = d.s_axil_wready;
      step();
      if (aw) d.s_axil_awvalid = 0;
      if (w) d.s_axil_wvalid = 0;
    }
    wait_write_response(resp);
  }

  void expect_register(uint32_t address, uint32_t value, const std::string& name) {
    uint32_t data = 0;
    uint32_t resp = 0;
    read(address, &data, &resp);
    check(resp == kOkay, name + " at " + hex(address) + " did not return OKAY");
    check(data == value, name + " at " + hex(address) + " read " + hex(data) + ", reset value " + hex(value));
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%08X", value);
    return text;
  }

 private:
  int tick_phase_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  TopBench bench(argc, argv);
  auto& d = bench.dut();

  // First reset from power-up, every input offering a transfer. The simulator
  // applies an asynchronous reset only at an edge, so outputs are checked
  // from the first clock edge on.
  bench.tick();
  bench.hold_reset(static_cast<unsigned>(bench.uniform(3, 40)), true, "power-up reset");
  bench.release_and_check_first_cycles(true);

  uint32_t data = 0;
  uint32_t resp = 0;
  bench.read(0x0014, &data, &resp);
  bench.check(resp == kOkay && data == 0xA5, "STATION after the write across the release read " + TopBench::hex(data));

  // Every listed register at its reset value, in random order
  std::vector<RegReset> table = reset_table();
  for (size_t i = table.size(); i > 1; --i) std::swap(table[i - 1], table[bench.uniform(0, i - 1)]);
  for (const RegReset& entry : table) bench.expect_register(entry.address, entry.value, entry.name);

  // Unmapped addresses
  for (uint32_t address : {0x0028u, 0x0120u, 0x2000u, 0xFFFCu}) {
    bench.read(address, &data, &resp);
    bench.check(resp == kSlverr && data == 0, "unmapped read at " + TopBench::hex(address) + " gave " +
                                                  TopBench::hex(data) + " with response " + std::to_string(resp));
  }

  // Let the receive side run on noise for a while, RX streams stay empty
  for (int i = 0; i < 2000; ++i) bench.step();

  // Change a register, then reset asynchronously in the middle of a read
  bench.write(0x0004, 0x3, &resp);
  bench.check(resp == kOkay, "CTRL write not OKAY");
  bench.expect_register(0x0004, 0x3, "CTRL after its write");
  d.s_axil_arvalid = 1;
  d.s_axil_araddr = 0x0004;
  d.s_axil_rready = 0;
  for (int i = 0; i < 3; ++i) bench.step();
  d.rst_n = 0;
  bench.check_in_reset("asynchronous reset, same cycle");
  bench.hold_reset(static_cast<unsigned>(bench.uniform(1, 20)), false, "second reset");
  bench.release_and_check_first_cycles(false);
  bench.expect_register(0x0004, 0x0, "CTRL after the second reset");
  bench.expect_register(0x0014, 0x0, "STATION after the second reset");
  for (int i = 0; i < 200; ++i) bench.step();

  bench.pass("registers=" + std::to_string(table.size()));
}
