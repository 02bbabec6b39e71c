#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "Vnks_top_fft_tb_top.h"
#include "nks_tb.h"

// The shared FFT under random transmit and receive traffic. The transmit side
// behaves as the mapper (offers only while the engine wants the FFT, drains a
// few cycles after its last sample) and the receive side as the sync unit
// (requests, sends only with the grant, drains the cycle after its last
// sample and drops the request the cycle after). Every block must come out
// whole, in order within its direction, at the destination its token names.
// Mode 1 instead places one probe block at offsets around a contention sizing
// and checks the deadlines of the frame's first two symbols.
namespace {

constexpr int kBlock = 4096;
constexpr int kSymPreamble = 0;
constexpr int kSymFc = 1;
constexpr int kSymPayload = 2;
constexpr int kSymSound = 3;
constexpr int kSymPrs = 4;

// Transmit start after a contention slot (access, symbol and top chapters)
constexpr int kGuard = 2048;          // engine's fft_guard before the first sizing cycle
constexpr int kFirstSample = 48;      // sizing, switch gap and two ticks to sample 0
constexpr int kCommand = 42;          // frame token to the mapper with the shaper command
constexpr int kFcStrobe = 10240;      // FC deadline strobe after the first sample
constexpr int kSymbolCycles = 16384;  // next strobe at least one symbol later

struct Block {
  uint32_t seq = 0;
  int kind = kSymPayload;
};

class FftBench : public nks::Bench<Vnks_top_fft_tb_top> {
 public:
  FftBench(int argc, char** argv) : nks::Bench<Vnks_top_fft_tb_top>(argc, argv, 3000000) {
    auto& d = dut();
    d.tx_want = 0;
    d.tx_valid = 0;
    d.tx_last = 0;
    d.tx_seq = 0;
    d.tx_drain = 0;
    d.rx_req = 0;
    d.rx_valid = 0;
    d.rx_last = 0;
    d.rx_seq = 0;
    d.rx_kind = 0;
    d.rx_drain = 0;
    d.rx_hold = 0;
  }

  // Transmit episodes: the engine wants the FFT, the mapper sends its blocks,
  // and the engine lets go some time after the last one.
  void plan_tx(int blocks) {
    for (int i = 0; i < blocks; ++i) tx_queue.push_back({tx_next_seq++, kSymPayload});
    tx_want = true;
    tx_release_wait = static_cast<int>(uniform(0, 6000));
  }

  void plan_rx(int blocks) {
    static const int kinds[] = {kSymPreamble, kSymFc, kSymPayload, kSymSound, kSymPrs};
    for (int i = 0; i < blocks; ++i) rx_queue.push_back({rx_next_seq++, kinds[uniform(0, 4)]});
  }

  void plan_probe() { rx_queue.push_back({rx_next_seq++, kSymPrs}); }

  bool busy() const {
    return !tx_queue.empty() || !rx_queue.empty() || tx_want || tx_sent != tx_seen || rx_sent != rx_seen;
  }

  void step() {
    auto& d = dut();

    // Transmit side
    d.tx_want = tx_want;
    d.tx_drain = tx_drain_countdown == 1;
    if (tx_drain_countdown > 0) --tx_drain_countdown;
    d.rx_hold = rx_hold;
    bool tx_offer = tx_want && !tx_queue.empty() && tx_drain_countdown == 0 && cycle() >= tx_offer_from &&
                    (tx_holding || eager || chance(0.8));
    d.tx_valid = tx_offer;
    if (!tx_queue.empty()) {
      d.tx_seq = tx_queue.front().seq;
      d.tx_last = tx_position == kBlock - 1;
    }

    // Receive side
    d.rx_drain = rx_drain_pulse;
    d.rx_req = rx_active;
    if (!rx_active && !rx_queue.empty() && !rx_drain_pulse && (eager || chance(0.01))) {
      rx_active = true;
      d.rx_req = 1;
    }
    if (!rx_queue.empty()) {
      d.rx_seq = rx_queue.front().seq;
      d.rx_kind = rx_queue.front().kind;
      d.rx_last = rx_position == kBlock - 1;
    }
    d.eval();
    bool rx_has = rx_active && rx_position < kBlock && (rx_holding || eager || chance(0.9));
    d.rx_valid = rx_has && d.rx_gnt;
    d.eval();

    if (tx_want && !d.tx_owner && d.rx_gnt) tx_waited = true;
    if (rx_active && !d.rx_gnt && d.tx_owner) rx_waited = true;
    if (d.tx_owner != tx_owner_before) ++switches;
    if (d.tx_owner && !tx_owner_before) tx_owner_cycles.push_back(cycle());
    if (d.rx_gnt && !rx_gnt_before) rx_grant_cycles.push_back(cycle());
    rx_gnt_before = d.rx_gnt;
    tx_owner_before = d.tx_owner;

    // Outputs
    int destinations = d.shaper_valid + d.chest_valid + d.sync_valid;
    check(destinations <= 1, "an output sample went to two units");
    if (destinations == 1) {
      if (out_count == 0) {
        out_inverse = d.out_inverse;
        out_seq = d.out_seq;
        out_kind = d.out_kind;
      }
      check(d.out_inverse == out_inverse && d.out_seq == out_seq, "token changed inside an output block");
      bool want_shaper = d.out_inverse;
      bool want_sync = !d.out_inverse && d.out_kind == kSymPrs;
      bool want_chest = !d.out_inverse && d.out_kind != kSymPrs;
      check(d.shaper_valid == want_shaper && d.sync_valid == want_sync && d.chest_valid == want_chest,
            "block " + std::to_string(d.out_seq) + " went to the wrong unit");
      ++out_count;
      if (d.out_last) {
        check(out_count == kBlock, "output block of " + std::to_string(out_count) + " samples");
        if (out_inverse) {
          check(out_seq == tx_seen, "transmit block " + std::to_string(out_seq) + " out of order");
          ++tx_seen;
        } else {
          check(out_seq == rx_seen, "receive block " + std::to_string(out_seq) + " out of order");
          check(out_kind == rx_kinds[out_seq], "receive block kind changed");
          ++rx_seen;
        }
        out_count = 0;
      }
    }

    bool tx_fire = d.tx_valid && d.tx_ready;
    bool rx_fire = d.rx_valid && d.rx_ready;
    tx_holding = d.tx_valid && !d.tx_ready;
    rx_holding = d.rx_valid && !d.rx_ready;
    bool rx_drop_request = rx_drain_pulse;
    rx_drain_pulse = false;
    tick();

    if (tx_fire) {
      if (tx_position == kBlock - 1) tx_last_cycles.push_back(cycle() - 1);
      if (++tx_position == kBlock) {
        tx_position = 0;
        tx_queue.pop_front();
        ++tx_sent;
        tx_drain_countdown = static_cast<int>(uniform(2, 6));
      }
    }
    if (tx_want && tx_queue.empty() && tx_drain_countdown == 0) {
      if (tx_release_wait-- <= 0) tx_want = false;
    }
    if (rx_fire) {
      if (++rx_position == kBlock) {
        rx_kinds.push_back(rx_queue.front().kind);
        rx_queue.pop_front();
        ++rx_sent;
        rx_drain_pulse = true;
      }
    }
    if (rx_drop_request) {
      rx_active = false;
      rx_position = 0;
    }
  }

  std::deque<Block> tx_queue;
  std::deque<Block> rx_queue;
  bool tx_want = false;
  bool rx_hold = false;
  bool eager = false;  // both sources offer in every cycle they can
  uint64_t tx_offer_from = 0;
  int tx_release_wait = 0;
  std::vector<uint64_t> tx_last_cycles;   // last sample of each transmit block taken
  std::vector<uint64_t> tx_owner_cycles;  // transmit grant rises
  std::vector<uint64_t> rx_grant_cycles;  // receive grant rises
  bool tx_waited = false;
  bool rx_waited = false;
  int switches = 0;
  uint32_t tx_sent = 0;
  uint32_t rx_sent = 0;
  uint32_t tx_seen = 0;
  uint32_t rx_seen = 0;

 private:
  uint32_t tx_next_seq = 0;
  uint32_t rx_next_seq = 0;
  int tx_position = 0;
  int rx_position = 0;
  int tx_drain_countdown = 0;
  bool tx_holding = false;
  bool rx_holding = false;
  bool rx_active = false;
  bool rx_drain_pulse = false;
  bool tx_owner_before = false;
  bool rx_gnt_before = false;
  int out_count = 0;
  bool out_inverse = false;
  uint32_t out_seq = 0;
  int out_kind = 0;
  std::deque<int> rx_kinds;
};

// A probe block that asks for the FFT at one offset from a contention
// sizing. The engine raises fft_guard for the kGuard cycles before the first
// sizing cycle E and wants the FFT from E on, and the mapper offers the FC
// symbol from the shaper command and the first payload symbol after it.
void run_sizing(FftBench& bench, int64_t offset) {
  const uint64_t sizing = bench.cycle() + 9200;
  const uint64_t fc_strobe = sizing + kFirstSample + kFcStrobe;
  const size_t tx_before = bench.tx_last_cycles.size();
  const size_t owner_before = bench.tx_owner_cycles.size();
  const size_t grant_before = bench.rx_grant_cycles.size();
  const uint64_t request = static_cast<uint64_t>(static_cast<int64_t>(sizing) + offset);
  const std::string at = "probe request at " + std::to_string(offset) + " from the sizing: ";

  while (bench.cycle() < sizing + 100 || bench.busy()) {
    const uint64_t t = bench.cycle();
    if (t == request) bench.plan_probe();
    bench.rx_hold = t + kGuard >= sizing && t < sizing;
    if (t == sizing) {
      bench.plan_tx(2);
      bench.tx_release_wait = 0;
      bench.tx_offer_from = sizing + kCommand;
    }
    bench.step();
  }
  bench.rx_hold = false;
  bench.tx_offer_from = 0;

  bench.check(bench.tx_last_cycles.size() == tx_before + 2, at + "transmit blocks missing");
  const uint64_t fc_last = bench.tx_last_cycles[tx_before];
  const uint64_t payload_last = bench.tx_last_cycles[tx_before + 1];
  bench.check(fc_last < fc_strobe, at + "FC symbol placed " + std::to_string(int64_t(fc_last - fc_strobe)) +
                                       " cycles after its deadline strobe");
  bench.check(payload_last < fc_strobe + kSymbolCycles, at + "first payload symbol placed after its deadline strobe");
  bench.check(bench.tx_owner_cycles.size() > owner_before &&
                  bench.tx_owner_cycles[owner_before] <= fc_strobe - kBlock,
              at + "transmit grant later than the FC symbol needs it");
  bench.check(bench.rx_grant_cycles.size() == grant_before + 1, at + "probe block not granted exactly once");
  const uint64_t grant = bench.rx_grant_cycles[grant_before];
  bench.check(grant + kGuard < sizing + 1 || grant > sizing, at + "probe block granted " +
                                                             std::to_string(int64_t(sizing - grant)) +
                                                             " cycles before the sizing, inside the guard");
  for (int i = 0; i < 200; ++i) bench.step();
}

}  // namespace

int main(int argc, char** argv) {
  FftBench bench(argc, argv);
  bench.reset(4);

  // Probe blocks near a contention sizing: every offset of a coarse sweep
  // from 9,000 cycles before the sizing to 64 after it, and every offset
  // around the start of the guard
  if (bench.plusarg("mode", 0) == 1) {
    bench.eager = true;
    const int64_t step = static_cast<int64_t>(bench.plusarg("step", 128));
    const int64_t phase = static_cast<int64_t>(bench.plusarg("phase", 0));
    int scenarios = 0;
    for (int64_t offset = -9000 + phase; offset <= 64; offset += step, ++scenarios) run_sizing(bench, offset);
    for (int64_t offset = -kGuard - 24; offset <= -kGuard + 8; ++offset, ++scenarios) run_sizing(bench, offset);
    bench.check(bench.tx_seen == bench.tx_sent && bench.rx_seen == bench.rx_sent, "blocks lost");
    bench.pass("scenarios=" + std::to_string(scenarios) + " tx_blocks=" + std::to_string(bench.tx_sent) +
               " rx_blocks=" + std::to_string(bench.rx_sent));
  }

  // Episodes of either direction, often planned while the other is running
  const int episodes = static_cast<int>(bench.plusarg("episodes", 16));
  for (int e = 0; e < episodes; ++e) {
    if (bench.chance(0.5)) {
      bench.plan_rx(static_cast<int>(bench.uniform(1, 3)));
    } else if (!bench.tx_want) {
      bench.plan_tx(static_cast<int>(bench.uniform(1, 3)));
    }
    const uint64_t gap = bench.uniform(0, 12000);
    for (uint64_t i = 0; i < gap; ++i) bench.step();
  }
  while (bench.busy()) bench.step();
  for (int i = 0; i < 5000; ++i) bench.step();

  bench.check(bench.tx_seen == bench.tx_sent && bench.rx_seen == bench.rx_sent, "blocks lost");
  bench.check(bench.switches >= 2, "the FFT never changed hands");
  bench.check(bench.tx_waited || bench.rx_waited, "neither side ever waited for the other");
  bench.pass("tx_blocks=" + std::to_string(bench.tx_sent) + " rx_blocks=" + std::to_string(bench.rx_sent) +
             " switches=" + std::to_string(bench.switches) + " tx_waited=" + std::to_string(bench.tx_waited) +
             " rx_waited=" + std::to_string(bench.rx_waited));
}
