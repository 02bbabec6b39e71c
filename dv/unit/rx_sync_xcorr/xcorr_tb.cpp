#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "Vnks_rx_sync_xcorr.h"
#include "nks_model.h"
#include "nks_tb.h"

namespace {

constexpr int kPeriod = 512;
constexpr int kCorrWidth = 23;
constexpr int64_t kDetectFloor = 65536;
constexpr int64_t kDetectRatio = 32;
constexpr int64_t kFullHistory = 1535;

// What the correlator section of the receive chapter gives for one sample
struct Expected {
  uint64_t tick_cycle;
  uint32_t index;
  int sample;
  int64_t corr;
  bool positive;
  bool strong;
  bool detect;
};

enum class Content { noise, aligned, full_scale, tone, silence };

int64_t sign_extend(uint64_t value, int width) {
  const uint64_t mask = (uint64_t(1) << width) - 1;
  value &= mask;
  return (value >> (width - 1)) ? int64_t(value) - int64_t(mask) - 1 : int64_t(value);
}

int clamp12(int64_t value) { return int(std::max<int64_t>(-2048, std::min<int64_t>(2047, value))); }

// The correlator of the chapter, one sample at a time. The reference is the
// active copy as it stands when the sample is written.
class Correlator {
 public:
  void start_search() {
    y_.clear();
    p_.clear();
  }

  Expected push(int y, const std::array<int, kPeriod>& reference) {
    y_.push_back(y);
    const int64_t n = int64_t(y_.size()) - 1;  // samples since n0
    auto at = [&](int64_t m) -> int64_t { return m >= 0 ? y_[size_t(m)] : 0; };

    int64_t p = 0;
    for (int k = 0; k < kPeriod; ++k) p += int64_t(reference[k]) * at(n - (kPeriod - 1) + k);
    p_.push_back(p);
    const int64_t x = p + (n >= kPeriod ? p_[size_t(n - kPeriod)] : 0);

    int64_t e2 = 0;
    for (int64_t m = n - 2 * kPeriod + 1; m <= n; ++m) e2 += at(m) * at(m);

    Expected result{};
    result.sample = y;
    result.corr = x;
    result.positive = x > 0;
    result.strong = x * x >= kDetectRatio * e2 && e2 >= kDetectFloor;
    result.detect = result.positive && result.strong && n >= kFullHistory;
    return result;
  }

 private:
  std::vector<int> y_;
  std::vector<int64_t> p_;
};

}  // namespace

int main(int argc, char** argv) {
  nks::Bench<Vnks_rx_sync_xcorr> bench(argc, argv, 4000000);
  Vnks_rx_sync_xcorr& dut = bench.dut();

  const uint64_t samples = bench.plusarg("samples", 60000);
  const uint64_t reset_at = bench.uniform(samples / 3, samples / 2);

  // Reference copies as the chapter has them after reset
  std::array<int, kPeriod> reset_reference{};
  const std::vector<int32_t> table = nks::syncp_table();
  for (int k = 0; k < kPeriod; ++k) reset_reference[k] = table[k] < 0 ? -1 : 1;
  std::array<int, kPeriod> active = reset_reference;
  std::array<int, kPeriod> shadow = reset_reference;

  Correlator correlator;
  std::deque<Expected> expected;
  uint32_t sample_index = 0;
  uint64_t latency = 0;
  uint64_t checked = 0, strong = 0, detects = 0, searches = 0, short_searches = 0, blanks = 0;
  uint64_t active_writes = 0, shadow_writes = 0, swaps = 0, search_swaps = 0, resets = 0;

  // A new period for the shadow copy, written one sign a cycle while samples
  // go on, as the shaper builds one, and swapped in once complete
  std::deque<std::pair<int, int>> build;
  bool building = false;
  bool built = false;
  auto start_build = [&]() {
    nks::CarrierMask mask;
    for (int m = 10; m <= 153; ++m) mask.notched[8 * m] = bench.chance(0.3);
    const std::vector<int32_t> period = nks::syncp_period(mask);
    for (int k = 0; k < kPeriod; ++k) build.emplace_back(k, period[k]);
    building = true;
  };

  dut.enable = 0;
  dut.write_en = 0;
  dut.write_index = 0;
  dut.write_sample = 0;
  dut.write_blank = 0;
  dut.write_first = 0;
  dut.period_wr_valid = 0;
  dut.period_wr_active = 0;
  dut.period_wr_addr = 0;
  dut.period_wr_sample = 0;
  dut.mask_swap = 0;
  bench.reset();

  // Output port: one result a sample, in order, at one latency
  auto watch = [&]() {
    if (!dut.out_valid) return;
    bench.check(!expected.empty(), "result with no sample written");
    const Expected want = expected.front();
    expected.pop_front();
    const uint64_t delay = bench.cycle() - want.tick_cycle;
    if (latency == 0) latency = delay;
    bench.check(delay == latency, "result " + std::to_string(delay) + " cycles after its write, not " +
                                      std::to_string(latency));
    const std::string where = " at sample index " + std::to_string(want.index);
    bench.check(dut.out_index == want.index, "out_index " + std::to_string(dut.out_index) + where);
    bench.check(sign_extend(dut.out_sample, 12) == want.sample, "out_sample" + where);
    bench.check(sign_extend(dut.out_corr, kCorrWidth) == want.corr,
                "X " + std::to_string(sign_extend(dut.out_corr, kCorrWidth)) + " expected " +
                    std::to_string(want.corr) + where);
    bench.check(bool(dut.out_positive) == want.positive, "out_positive" + where);
    bench.check(bool(dut.out_strong) == want.strong, "out_strong" + where);
    bench.check(bool(dut.out_detect) == want.detect, "out_detect" + where);
    ++checked;
    strong += want.strong;
    detects += want.detect;
  };

  auto cycle = [&]() {
    if (!dut.mask_swap && !dut.period_wr_valid && !build.empty()) {
      dut.period_wr_valid = 1;
      dut.period_wr_active = 0;
      dut.period_wr_addr = build.front().first;
      dut.period_wr_sample = uint16_t(build.front().second);
      shadow[build.front().first] = build.front().second < 0 ? -1 : 1;
      build.pop_front();
      ++shadow_writes;
    }
    dut.eval();
    watch();
    bench.tick();
    dut.write_en = 0;
    dut.write_first = 0;
    dut.period_wr_valid = 0;
    dut.mask_swap = 0;
  };

  // One sample slot of four cycles, the sample offered in the first. A swap
  // in the first cycle applies to this sample, a later one to the next.
  auto swap = [&]() {
    dut.mask_swap = 1;
    std::swap(active, shadow);
    ++swaps;
  };
  auto slot = [&](bool enabled, bool first, int value, bool blank, int swap_at) {
    if (swap_at == 0) swap();
    dut.enable = enabled;
    dut.write_en = 1;
    dut.write_index = sample_index;
    dut.write_sample = uint16_t(value) & 0xfff;
    dut.write_blank = blank;
    dut.write_first = first;
    if (enabled) {
      if (first) correlator.start_search();
      Expected want = correlator.push(blank ? 0 : value, active);
      want.tick_cycle = bench.cycle();
      want.index = sample_index;
      expected.push_back(want);
    }
    ++sample_index;
    sample_index &= 0xffff;
    cycle();
    for (int c = 1; c < 4; ++c) {
      if (c == swap_at) swap();
      cycle();
    }
  };

  uint64_t written = 0;
  bool reset_done = false;
  while (written < samples) {
    // SEARCH
    const uint64_t length = bench.chance(0.3) ? bench.uniform(1, 1600) : bench.uniform(1600, 5000);
    short_searches += length < kFullHistory;
    ++searches;
    for (uint64_t s = 0; s < length;) {
      const Content content = Content(bench.uniform(0, 4));
      const uint64_t run = std::min<uint64_t>(length - s, bench.uniform(64, 1500));
      const int amplitude = int(bench.uniform(40, 2047));
      const int noise = int(bench.uniform(0, 300));
      const int offset = int(bench.uniform(0, kPeriod - 1));
      const uint64_t tone_period = bench.uniform(5, 200);
      const bool blanking = bench.chance(0.2);
      for (uint64_t i = 0; i < run; ++i, ++s, ++written) {
        int value = 0;
        const int jitter = noise ? int(bench.uniform(0, 2 * noise)) - noise : 0;
        switch (content) {
          case Content::noise: value = clamp12(jitter * 4); break;
          case Content::aligned:
            value = clamp12(int64_t(amplitude) * active[(written + offset) % kPeriod] + jitter);
            break;
          case Content::full_scale: value = bench.chance(0.5) ? 2047 : -2048; break;
          case Content::tone: value = clamp12(((written % tone_period) * 2 < tone_period ? amplitude : -amplitude) + jitter); break;
          case Content::silence: value = 0; break;
        }
        const bool blank = blanking && bench.chance(0.05);
        blanks += blank;
        if (building && build.empty()) {
          building = false;
          built = true;
        }
        if (!building && !built && bench.chance(0.002)) start_build();
        int swap_at = -1;
        if (built && bench.chance(0.01)) {
          swap_at = int(bench.uniform(0, 3));
          built = false;
          ++search_swaps;
        }
        slot(true, s == 0, value, blank, swap_at);

        // Reset in mid-search, after which the copies hold the SYNCP signs again
        if (!reset_done && written >= reset_at) {
          dut.rst_n = 0;
          dut.eval();
          bench.tick();
          bench.tick();
          dut.rst_n = 1;
          expected.clear();
          build.clear();
          building = false;
          built = false;
          active = reset_reference;
          shadow = reset_reference;
          reset_done = true;
          ++resets;
          s = length;
          break;
        }
      }
    }

    // IDLE
    // Samples go on with the unit disabled. Once the last sum is done and any
    // build is written, the active copy is written, or a build is written
    // and swapped in, so that no sum sees a write to the copy it uses.
    const uint64_t idle = bench.uniform(4, 200);
    for (int c = 0; c < 16 || !build.empty(); ++c) {
      dut.enable = 0;
      cycle();
    }
    building = false;
    built = false;
    const int action = int(bench.uniform(0, 3));
    if (action == 1 || action == 2) {
      // A new mask's period into the shadow copy, swapped in for action 2
      start_build();
      while (!build.empty()) cycle();
      building = false;
      if (action == 2) {
        swap();
        cycle();
      }
    } else if (action == 3) {
      // Single signs straight into the active copy
      const int count = int(bench.uniform(1, 64));
      for (int i = 0; i < count; ++i) {
        const int k = int(bench.uniform(0, kPeriod - 1));
        const int value = int(bench.uniform(0, 0xffff));
        dut.period_wr_valid = 1;
        dut.period_wr_active = 1;
        dut.period_wr_addr = k;
        dut.period_wr_sample = uint16_t(value);
        active[k] = (value & 0x8000) ? -1 : 1;
        ++active_writes;
        cycle();
      }
    }
    for (uint64_t i = 0; i < idle; ++i) slot(false, false, int(bench.uniform(0, 4095)) - 2048, false, -1);
  }

  for (int c = 0; c < 32; ++c) cycle();
  bench.check(expected.empty(), std::to_string(expected.size()) + " samples without a result");
  bench.check(strong > 0 && detects > 0, "no strong or no detecting sample in the run");
  bench.check(short_searches > 0 && blanks > 0, "no short search or no blanked sample in the run");
  bench.check(search_swaps > 0 && swaps > search_swaps && active_writes > 0,
              "no swap in a search, none between searches or no write to the active copy in the run");
  bench.check(resets == 1, "mid-search reset not reached");
  bench.pass("results=" + std::to_string(checked) + " strong=" + std::to_string(strong) +
             " detects=" + std::to_string(detects) + " searches=" + std::to_string(searches) +
             " swaps=" + std::to_string(swaps) + " in_search=" + std::to_string(search_swaps) + " active_writes=" + std::to_string(active_writes) +
             " shadow_writes=" + std::to_string(shadow_writes) + " latency=" + std::to_string(latency));
}
