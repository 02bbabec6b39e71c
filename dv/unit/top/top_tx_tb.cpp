#include <algorithm>
#include <array>
#include <cstdlib>
#include <cstdint>
#include <string>
#include <vector>

#include "Vnks_top.h"
#include "nks_model.h"
#include "nks_tb.h"

// One frame from the host ports to dac_data through the whole block, every
// DAC sample compared with the model's transmitter. A single station, so the
// channel-access engine contends on an idle medium.
namespace {

constexpr uint32_t kAccessRegion0 = 0x0200;
constexpr uint32_t kCtrl = 0x0004;
constexpr uint32_t kIrqEnable = 0x0010;
constexpr uint32_t kIrqStatus = 0x000C;
constexpr uint32_t kPbLenErrCount = 0x003C;
constexpr uint32_t kTmCommit = 0x0300;
constexpr uint32_t kTmStageCfg = 0x0304;
constexpr uint32_t kTmStage = 0x1000;
constexpr uint32_t kRoboGi = 756;  // reset value of ROBO_GI
constexpr uint64_t kFirstCrossing = 60000;

class TxBench : public nks::Bench<Vnks_top> {
 public:
  TxBench(int argc, char** argv) : nks::Bench<Vnks_top>(argc, argv, 4000000) {
    auto& d = dut();
    d.s_axil_awvalid = 0;
    d.s_axil_wvalid = 0;
    d.s_axil_bready = 0;
    d.s_axil_arvalid = 0;
    d.s_axil_rready = 0;
    d.s_axis_txfc_tvalid = 0;
    d.s_axis_txpb_tvalid = 0;
    d.m_axis_rxfc_tready = 1;
    d.m_axis_rxpb_tready = 1;
    d.adc_data = 0;
    d.afe_tick = 0;
    d.mains_zc = 0;
  }

  // One clock: AFE tick every fourth cycle, one mains crossing, the stream
  // sources, DAC capture and the port rules.
  void step() {
    auto& d = dut();
    d.afe_tick = cycle() % 4 == 0;
    d.mains_zc = cycle() >= kFirstCrossing;
    d.s_axis_txfc_tvalid = fc_next < fc_words.size();
    if (d.s_axis_txfc_tvalid) {
      d.s_axis_txfc_tdata = fc_words[fc_next];
      d.s_axis_txfc_tlast = fc_next + 1 == fc_words.size();
    }
    d.s_axis_txpb_tvalid = pb_next < pb_words.size();
    if (d.s_axis_txpb_tvalid) {
      d.s_axis_txpb_tdata = pb_words[pb_next];
      d.s_axis_txpb_tlast = (pb_next + 1) % body_words == 0;
    }
    d.eval();

    check(!(d.afe_tx_en && d.afe_rx_en), "afe_tx_en and afe_rx_en both high");
    check(d.afe_tx_en || d.dac_data == 0, "dac_data " + std::to_string(d.dac_data) + " with afe_tx_en low");
    if (d.afe_tx_en) {
      if (!tx_was_high) ++tx_intervals;
      if (tick_before) dac.push_back(static_cast<int16_t>(d.dac_data << 4) >> 4);
    }
    tx_was_high = d.afe_tx_en;
    tick_before = d.afe_tick;

    bool fc_beat = d.s_axis_txfc_tvalid && d.s_axis_txfc_tready;
    bool pb_beat = d.s_axis_txpb_tvalid && d.s_axis_txpb_tready;
    if (d.m_axis_rxfc_tvalid && d.m_axis_rxfc_tready) {
      record.push_back(d.m_axis_rxfc_tdata);
      check(!d.m_axis_rxfc_tuser, "tuser set on an RX FC stream word");
      if (d.m_axis_rxfc_tlast) record_done = true;
    }
    check(!d.m_axis_rxpb_tvalid, "RX PB stream word with nothing received");
    tick();
    if (fc_beat) ++fc_next;
    if (pb_beat) ++pb_next;
  }

  void write(uint32_t address, uint32_t data) {
    auto& d = dut();
    d.s_axil_awvalid = 1;
    d.s_axil_awaddr = address;
    d.s_axil_wvalid = 1;
    d.s_axil_wdata = data;
    d.s_axil_wstrb = 0xF;
    d.s_axil_bready = 1;
    bool response = false;
    while (!response) {
      d.eval();
      bool aw = d.s_axil_awready;
      bool w = d.s_axil_wready;
      response = d.s_axil_bvalid;
      if (response) check(d.s_axil_bresp == 0, "write to " + std::to_string(address) + " not OKAY");
      step();
      if (aw) d.s_axil_awvalid = 0;
      if (w) d.s_axil_wvalid = 0;
    }
    d.s_axil_bready = 0;
  }

  uint32_t read(uint32_t address) {
    auto& d = dut();
    d.s_axil_arvalid = 1;
    d.s_axil_araddr = address;
    d.s_axil_rready = 1;
    for (;;) {
      d.eval();
      bool taken = d.s_axil_arready;
      step();
      if (taken) break;
    }
    d.s_axil_arvalid = 0;
    for (;;) {
      d.eval();
      if (d.s_axil_rvalid) {
        uint32_t data = d.s_axil_rdata;
        check(d.s_axil_rresp == 0, "read not OKAY");
        step();
        d.s_axil_rready = 0;
        return data;
      }
      step();
    }
  }

  std::vector<uint32_t> fc_words;
  std::vector<uint32_t> pb_words;
  size_t body_words = 129;
  size_t fc_next = 0;
  size_t pb_next = 0;
  std::vector<int32_t> dac;
  std::vector<uint32_t> record;
  bool record_done = false;
  int tx_intervals = 0;

 private:
  bool tx_was_high = false;
  bool tick_before = false;
};

}  // namespace

int main(int argc, char** argv) {
  TxBench bench(argc, argv);
  auto& d = bench.dut();
  bench.reset(4);

  // Descriptor: a data frame in a ROBO mode, or on a tone map committed
  // through the staging registers, priority 0, no response
  const bool mapped = bench.plusarg("mapped", 0) != 0;
  const uint32_t tag = static_cast<uint32_t>(bench.uniform(0, 255));
  const uint32_t robo = mapped ? 0 : static_cast<uint32_t>(bench.uniform(1, 3));
  const uint32_t pb_size = robo == 1 ? 1 : robo != 0 ? 2 : static_cast<uint32_t>(bench.uniform(1, 2));
  const uint32_t pb_count = static_cast<uint32_t>(bench.uniform(1, mapped ? 3 : 2));
  const uint32_t map_number = mapped ? static_cast<uint32_t>(bench.uniform(0, 15)) : 0;
  const uint32_t body_words = pb_size == 1 ? 33 : 129;
  std::array<uint32_t, 3> descriptor = {
      tag | (pb_size << 10) | (robo << 12) | (map_number << 14) | (pb_count << 18),
      static_cast<uint32_t>(bench.uniform(0, 255)),
      static_cast<uint32_t>(bench.uniform(0, 0xFFFFFFFFu)),
  };
  std::vector<std::vector<uint32_t>> bodies(pb_count);
  for (auto& body : bodies) {
    for (uint32_t w = 0; w < body_words; ++w) body.push_back(static_cast<uint32_t>(bench.uniform(0, 0xFFFFFFFFu)));
  }

  // Random tone map of codes 0 to 8, rate and GI, committed before the frame
  nks::ToneMap map;
  if (mapped) {
    for (auto& code : map.code) code = static_cast<uint8_t>(bench.uniform(0, 8));
    map.rate = static_cast<nks::CodeRate>(bench.uniform(0, 2));
    map.gi = static_cast<int>(bench.uniform(556, 4712));
    for (uint32_t w = 0; w < 256; ++w) {
      uint32_t word = 0;
      for (uint32_t k = 0; k < 8; ++k) word |= uint32_t(map.code[8 * w + k]) << (4 * k);
      bench.write(kTmStage + 4 * w, word);
    }
    bench.write(kTmStageCfg, uint32_t(map.rate) | (uint32_t(map.gi) << 16));
    bench.write(kTmCommit, map_number);
    uint32_t commit = 0;
    do {
      commit = bench.read(kTmCommit);
    } while (commit & (1u << 31));
    bench.check((commit & (1u << 30)) == 0, "tone-map commit refused");
  }

  // Expected DAC codes from the model, reset mask and band, ROBO_GI at reset
  nks::CarrierMask mask;
  const nks::TxFrame frame = nks::frame_from_descriptor(descriptor, bodies, 0, map, mask, kRoboGi);
  const nks::TxResult expected = nks::transmit(frame);

  // One CSMA region over the whole beacon period, TX on, TX status interrupt
  bench.write(kAccessRegion0, (1u << 31) | (1u << 12));
  bench.write(kIrqEnable, 1);
  bench.write(kCtrl, 1);
  bench.check(bench.cycle() < kFirstCrossing, "setup passed the first mains crossing at cycle " +
                                                  std::to_string(bench.cycle()));

  bench.fc_words.assign(descriptor.begin(), descriptor.end());
  bench.body_words = body_words;
  for (const auto& body : bodies) bench.pb_words.insert(bench.pb_words.end(), body.begin(), body.end());

  while (!bench.record_done) bench.step();
  for (int i = 0; i < 20; ++i) bench.step();

  // TX status record of the interface chapter: kind 2, tag, sent, no response
  bench.check(bench.record.size() == 2, "TX status record of " + std::to_string(bench.record.size()) + " words");
  const uint32_t word0 = bench.record[0];
  bench.check((word0 & 0xF) == 2, "record kind " + std::to_string(word0 & 0xF));
  bench.check(((word0 >> 8) & 0xFF) == tag, "record tag " + std::to_string((word0 >> 8) & 0xFF));
  bench.check(((word0 >> 16) & 3) == 0, "result " + std::to_string((word0 >> 16) & 3) + ", not sent");
  bench.check(((word0 >> 18) & 3) == 0, "response bits set on a frame that expects none");
  bench.check(bench.record[1] == 0, "PB results without a SACK");
  bench.check(d.irq, "irq low after a TX status record with its cause enabled");
  bench.check((bench.read(kIrqStatus) & 1) == 1, "IRQ_STATUS[0] clear after a TX status record");
  bench.check(bench.fc_next == 3 && bench.pb_next == bench.pb_words.size(), "descriptor or bodies not all taken");
  bench.check(bench.read(kPbLenErrCount) == 0, "PB_LEN_ERR_COUNT not 0 after bodies of the right length");

  // The PPDU on dac_data, sample by sample
  bench.check(bench.tx_intervals == 1, std::to_string(bench.tx_intervals) + " transmit intervals");
  bench.check(bench.dac.size() == expected.dac.size(), std::to_string(bench.dac.size()) + " DAC samples, model " +
                                                           std::to_string(expected.dac.size()));
  size_t mismatches = 0;
  size_t first = 0;
  int worst = 0;
  for (size_t n = 0; n < expected.dac.size(); ++n) {
    int error = std::abs(bench.dac[n] - expected.dac[n]);
    if (error != 0 && mismatches++ == 0) first = n;
    worst = std::max(worst, error);
  }
  bench.check(mismatches == 0, std::to_string(mismatches) + " DAC samples differ from the model, the first at " +
                                   std::to_string(first) + " (" + std::to_string(bench.dac[first]) + ", model " +
                                   std::to_string(expected.dac[first]) + "), at most by " + std::to_string(worst) +
                                   ", robo=" + std::to_string(robo) + " pbs=" + std::to_string(pb_count) +
                                   " map=" + std::to_string(mapped));
  bench.pass("robo=" + std::to_string(robo) + " pbs=" + std::to_string(pb_count) + " map=" + std::to_string(mapped) +
             " samples=" + std::to_string(expected.dac.size()));
}
