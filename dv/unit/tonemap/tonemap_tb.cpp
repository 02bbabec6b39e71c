#include <algorithm>
#include <array>
#include <deque>
#include <optional>
#include <string>
#include <vector>

#include "Vnks_tonemap_tb_top.h"
#include "nks_model_tonemap.h"
#include "nks_tb.h"

using namespace nks::tonemap;

namespace {

constexpr int kSymSound = 3;
constexpr int kSymPayload = 2;
constexpr int kFirstCarrier = 74;
constexpr int kLastCarrier30 = 1228;
constexpr int kLastCarrier50 = 2047;
constexpr int kGroups = kCarriers / 4;

struct SoundBeat {
  int carrier = 0;
  int error = 0;
  bool last = false;
  int frame = 0;
  int sym_idx = 0;
  int kind = kSymSound;
  bool erased = false;
  int band = 0;
};

struct PendingRead {
  uint64_t due = 0;
  int region = 0;
  int group = 0;
  ReadResponse expected;
};

class Harness {
 public:
  Harness(int argc, char **argv) : bench_(argc, argv, 3'000'000) {
    mode_ = bench_.plusarg("mode", 0);
    set_config(config_);
  }

  nks::Bench<Vnks_tonemap_tb_top> &bench() { return bench_; }
  Vnks_tonemap_tb_top &dut() { return bench_.dut(); }
  uint64_t mode() const { return mode_; }
  Estimator &model() { return model_; }
  Config &config() { return config_; }

  // CONFIGURATION

  // Changed only while no command runs and no read is outstanding, because
  // the unit reads the configuration at the response and at the walk.
  void set_config(const Config &config) {
    config_ = config;
    model_.set_config(config);
    auto &d = dut();
    d.cfg_enable = config.enable;
    d.cfg_average_log2 = config.average_log2;
    d.cfg_margin = config.margin;
    for (int word = 0; word < 3; ++word) d.cfg_threshold[word] = 0;
    for (int i = 0; i < kCodes; ++i) {
      for (int b = 0; b < 9; ++b) {
        int bit = 9 * i + b;
        if ((config.threshold[i] >> b) & 1) d.cfg_threshold[bit / 32] |= 1u << (bit % 32);
      }
    }
    d.cfg_rate_offset = (config.rate_offset[1] << 8) | config.rate_offset[0];
    d.cfg_rate_enable = config.rate_enable;
  }

  Config random_config(int max_average_log2) {
    Config config;
    config.enable = true;
    config.average_log2 = int(bench_.uniform(0, max_average_log2));
    config.margin = int(bench_.uniform(0, 40));
    int level = int(bench_.uniform(20, 60));
    bool ordered = bench_.chance(0.8);
    for (int i = 0; i < kCodes; ++i) {
      level += int(bench_.uniform(4, 30));
      config.threshold[i] = ordered ? std::min(level, 511) : int(bench_.uniform(0, 511));
    }
    config.rate_offset = {int(bench_.uniform(0, 40)), int(bench_.uniform(0, 80))};
    config.rate_enable = int(bench_.uniform(0, 7));
    return config;
  }

  // STIMULUS

  void add_symbol(int frame, int sym_idx, const std::vector<int> &carriers, const std::vector<int> &errors,
                  bool erased = false, int kind = kSymSound, double gap = 0.0, int band = 0) {
    for (size_t i = 0; i < carriers.size(); ++i) {
      while (bench_.chance(gap)) sound_.push_back(std::nullopt);
      SoundBeat beat;
      beat.carrier = carriers[i];
      beat.error = errors[i];
      beat.last = i + 1 == carriers.size();
      beat.frame = frame;
      beat.sym_idx = sym_idx;
      beat.kind = kind;
      beat.erased = erased;
      beat.band = band;
      sound_.push_back(beat);
    }
  }

  void add_idle(int cycles) {
    for (int i = 0; i < cycles; ++i) sound_.push_back(std::nullopt);
  }

  std::vector<int> band(int last, double notch) {
    std::vector<int> carriers;
    for (int k = kFirstCarrier; k <= last; ++k) {
      if (!bench_.chance(notch)) carriers.push_back(k);
    }
    if (carriers.empty()) carriers.push_back(kFirstCarrier);
    return carriers;
  }

  std::vector<int> errors_for(const std::vector<int> &carriers, int region, double spread) {
    std::vector<int> errors;
    for (int k : carriers) {
      int base = 8 + (k * 13 + region * 37) % 180;
      int jitter = int(bench_.uniform(0, uint64_t(spread)));
      errors.push_back(std::min(255, base + jitter));
    }
    return errors;
  }

  void set_region(bool valid, int region) {
    dut().tm_region_valid = valid;
    dut().tm_region = region;
  }

  // An offered command stays unchanged until it is taken.
  void offer_command(int kind, int mask) {
    if (!command_) command_ = std::make_pair(kind, mask);
  }

  void offer_read(int region, int group) { reads_.push_back(std::make_pair(region, group)); }

  // CYCLE

  void cycle() {
    auto &d = dut();

    // Inputs of this cycle
    std::optional<SoundBeat> beat;
    if (!sound_.empty()) {
      beat = sound_.front();
      sound_.pop_front();
    }
    d.sound_valid = beat.has_value();
    if (beat) {
      d.sound_carrier = beat->carrier;
      d.sound_error = beat->error;
      d.sound_last = beat->last;
      d.sound_frame_id = beat->frame;
      d.sound_sym_idx = beat->sym_idx;
      d.sound_kind = beat->kind;
      d.sound_erased = beat->erased;
      d.sound_band = beat->band;
    }
    d.cmd_valid = command_.has_value();
    if (command_) {
      d.cmd_kind = command_->first;
      d.cmd_regions = command_->second;
    }
    d.rd_valid = !reads_.empty();
    if (!reads_.empty()) {
      d.rd_region = reads_.front().first;
      d.rd_group = reads_.front().second;
    }
    d.eval();

    // Handshakes and the model, in the unit's order: a read sees the beats
    // offered before its cycle, then this cycle's beat is added.
    bool busy = d.busy;
    if (busy) watch_command();
    if (d.rd_valid && d.rd_ready) {
      read_taken_cycle_ = bench_.cycle();
      PendingRead read;
      read.due = bench_.cycle() + 3;
      read.region = reads_.front().first;
      read.group = reads_.front().second;
      read.expected = model_.read(read.region, read.group);
      responses_.push_back(read);
      reads_.pop_front();
      ++reads_done_;
    }
    if (beat) {
      model_.beat(beat->carrier, beat->error, beat->last, beat->frame, beat->sym_idx, beat->kind == kSymSound,
                  beat->erased, d.tm_region_valid, d.tm_region, busy, running_mask_, beat->band);
      count_hits(*beat);
    }
    if (d.cmd_valid && d.cmd_ready) {
      running_kind_ = command_->first;
      running_mask_ = command_->second;
      command_.reset();
      ++commands_done_;
      command_taken_cycle_ = bench_.cycle();
      for (int r = 0; r < kRegions; ++r) {
        before_[r] = model_.region(r);
        changed_[r] = false;
      }
    }

    bench_.tick();

    // Outputs of the next cycle
    d.eval();
    if (busy && !d.busy) complete_command();
    if (d.rsp_valid) {
      bench_.check(!responses_.empty(), "response without a read");
      PendingRead read = responses_.front();
      responses_.pop_front();
      bench_.check(read.due == bench_.cycle(), "response latency");
      check_response(read);
    } else {
      bench_.check(responses_.empty() || responses_.front().due > bench_.cycle(), "missing response");
    }
  }

  // Hits of every carrier by the symbols that the model accumulates, kept
  // apart from the model's sums.
  void count_hits(const SoundBeat &beat) {
    const int region = model_.accumulating();
    if (region >= 0) ++hits_[size_t(region)][size_t(beat.carrier)];
  }

  // While a command runs, each region of its mask shows its old result and
  // then its new one, changing in one cycle.
  void watch_command() {
    for (int r = 0; r < kRegions; ++r) {
      if (!((running_mask_ >> r) & 1)) continue;
      const RegionResult now = probe(r);
      if (!changed_[r]) {
        if (now == before_[r]) continue;
        changed_[r] = true;
        after_[r] = now;
        ++updates_watched_;
      } else if (!(now == after_[r])) {
        bench_.fail("region " + std::to_string(r) + " changed twice during one command, count " +
                    std::to_string(now.count) + " bits " + std::to_string(now.bits));
      }
    }
  }

  RegionResult probe(int r) {
    auto &d = dut();
    d.probe_region = r;
    d.eval();
    RegionResult unit;
    unit.count = d.probe_count;
    unit.full = d.probe_full;
    unit.evaluated = d.probe_evaluated;
    unit.rate = d.probe_rate;
    unit.bits = d.probe_bits;
    unit.snr_sum = int(d.probe_snr_sum);
    unit.carriers = d.probe_carriers;
    unit.band = d.probe_band;
    unit.band_refused = d.probe_band_refused;
    return unit;
  }

  void complete_command() {
    if (running_kind_ == 0) {
      for (int r = 0; r < kRegions; ++r) {
        if ((running_mask_ >> r) & 1) hits_[size_t(r)].fill(0);
      }
    }
    if (running_kind_ == 0) {
      model_.clear(running_mask_);
    } else {
      model_.evaluate(running_mask_);
    }
    check_regions();
  }

  bool quiet() {
    return sound_.empty() && !command_ && reads_.empty() && responses_.empty() && !dut_busy();
  }

  bool dut_busy() { return dut().busy; }

  void run_until_quiet() {
    int guard = 0;
    while (!quiet()) {
      cycle();
      bench_.check(++guard < 2'000'000, "unit never went quiet");
    }
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) cycle();
  }

  void command(int kind, int mask) {
    offer_command(kind, mask);
    run_until_quiet();
  }

  void read_region(int region) {
    for (int group = 0; group < kGroups; ++group) offer_read(region, group);
    run_until_quiet();
  }

  // Reset in the current cycle. The unit starts its own clear of every
  // region, which the model sees as a reset.
  void reset(unsigned cycles) {
    auto &d = dut();
    d.rst_n = 0;
    d.eval();
    for (unsigned i = 0; i < cycles; ++i) {
      bench_.check(!d.cmd_ready && !d.rd_ready && !d.rsp_valid, "port open in reset");
      bench_.tick();
    }
    d.rst_n = 1;
    d.eval();
    model_.reset();
    for (auto &row : hits_) row.fill(0);
    responses_.clear();
    running_kind_ = 0;
    running_mask_ = 0xff;
    for (int r = 0; r < kRegions; ++r) {
      before_[r] = model_.region(r);
      changed_[r] = false;
    }
  }

  // CHECKS

  void check_response(const PendingRead &read) {
    auto &d = dut();
    ReadResponse seen_response;
    seen_response.rate = d.rsp_rate;
    for (int lane = 0; lane < 4; ++lane) {
      seen_response.lane[lane].seen = (d.rsp_seen >> lane) & 1;
      seen_response.lane[lane].code = (d.rsp_codes >> (4 * lane)) & 15;
      seen_response.lane[lane].snr = int((d.rsp_snr >> (9 * lane)) & 511);
    }
    if (seen_response != read.expected) {
      int lane = 0;
      while (lane < 3 && seen_response.lane[lane] == read.expected.lane[lane]) ++lane;
      bench_.fail("read of region " + std::to_string(read.region) + " group " + std::to_string(read.group) +
                  ": lane " + std::to_string(lane) + " code " + std::to_string(seen_response.lane[lane].code) +
                  " snr " + std::to_string(seen_response.lane[lane].snr) + " seen " +
                  std::to_string(seen_response.lane[lane].seen) + ", model code " +
                  std::to_string(read.expected.lane[lane].code) + " snr " +
                  std::to_string(read.expected.lane[lane].snr) + " seen " +
                  std::to_string(read.expected.lane[lane].seen) + ", rate " + std::to_string(seen_response.rate) +
                  " model " + std::to_string(read.expected.rate));
    }
    if (full_hits_ && model_.region(read.region).full) {
      for (int lane = 0; lane < 4; ++lane) {
        const int carrier = 4 * read.group + lane;
        const int hits = hits_[size_t(read.region)][size_t(carrier)];
        if (seen_response.lane[lane].seen && hits != 1 << config_.average_log2) {
          bench_.fail("region " + std::to_string(read.region) + " carrier " + std::to_string(carrier) +
                      " reads seen with SNR " + std::to_string(seen_response.lane[lane].snr) + " after " +
                      std::to_string(hits) + " of " + std::to_string(1 << config_.average_log2) + " symbols");
        }
      }
    }
    ++responses_checked_;
  }

  void check_regions() {
    for (int r = 0; r < kRegions; ++r) {
      RegionResult unit = probe(r);
      RegionResult expected = model_.region(r);
      if (!(unit == expected)) {
        bench_.fail("region " + std::to_string(r) + ": count " + std::to_string(unit.count) + " rate " +
                    std::to_string(unit.rate) + " bits " + std::to_string(unit.bits) + " snr_sum " +
                    std::to_string(unit.snr_sum) + " carriers " + std::to_string(unit.carriers) +
                    " evaluated " + std::to_string(unit.evaluated) + " band " + std::to_string(unit.band) +
                    " refused " + std::to_string(unit.band_refused) + ", model count " +
                    std::to_string(expected.count) + " rate " + std::to_string(expected.rate) + " bits " +
                    std::to_string(expected.bits) + " snr_sum " + std::to_string(expected.snr_sum) +
                    " carriers " + std::to_string(expected.carriers) + " evaluated " +
                    std::to_string(expected.evaluated) + " band " + std::to_string(expected.band) + " refused " +
                    std::to_string(expected.band_refused));
      }
      if (expected.evaluated) ++regions_checked_;
    }
  }

  std::string summary() const {
    return "reads=" + std::to_string(responses_checked_) + " commands=" + std::to_string(commands_done_) +
           " evaluated_regions=" + std::to_string(regions_checked_);
  }

  uint64_t responses_checked() const { return responses_checked_; }
  uint64_t updates_watched() const { return updates_watched_; }
  void require_full_hits(bool on) { full_hits_ = on; }
  uint64_t read_taken_cycle() const { return read_taken_cycle_; }
  uint64_t command_taken_cycle() const { return command_taken_cycle_; }
  int hits(int region, int carrier) const { return hits_[size_t(region)][size_t(carrier)]; }
  uint64_t regions_checked() const { return regions_checked_; }

 private:
  nks::Bench<Vnks_tonemap_tb_top> bench_;
  uint64_t mode_ = 0;
  Estimator model_;
  Config config_;
  std::deque<std::optional<SoundBeat>> sound_;
  std::optional<std::pair<int, int>> command_;
  std::deque<std::pair<int, int>> reads_;
  std::deque<PendingRead> responses_;
  int running_kind_ = 0;
  int running_mask_ = 0xff;
  uint64_t reads_done_ = 0;
  uint64_t commands_done_ = 0;
  uint64_t responses_checked_ = 0;
  uint64_t regions_checked_ = 0;
  uint64_t updates_watched_ = 0;
  bool full_hits_ = false;
  uint64_t read_taken_cycle_ = ~uint64_t(0);
  uint64_t command_taken_cycle_ = ~uint64_t(0);
  std::array<RegionResult, kRegions> before_{};
  std::array<RegionResult, kRegions> after_{};
  std::array<bool, kRegions> changed_{};
  std::array<std::array<int, kCarriers>, kRegions> hits_{};
};

// TESTS

// Every region gets 2^K full-band symbols with its own errors, then each
// rate choice is evaluated and every group read.
void test_basic(Harness &h) {
  Config config = h.random_config(2);
  config.average_log2 = 2;
  config.rate_enable = 7;
  h.set_config(config);
  h.run_until_quiet();
  int frame = 1;
  for (int r = 0; r < kRegions; ++r) {
    h.set_region(true, r);
    std::vector<int> carriers = h.band(r % 2 ? kLastCarrier50 : kLastCarrier30, 0.05 * r);
    for (int s = 0; s < 5; ++s) {
      h.add_symbol(frame, s, carriers, h.errors_for(carriers, r, 24), false, kSymSound, 0.0, r % 2);
      h.add_idle(int(h.bench().uniform(0, 40)));
    }
    h.run_until_quiet();
    ++frame;
  }
  for (int enable : {1, 2, 4, 7, 3, 0}) {
    config.rate_enable = enable;
    h.set_config(config);
    h.command(1, 0xff);
    h.read_region(int(h.bench().uniform(0, 7)));
  }
  for (int r = 0; r < kRegions; ++r) h.read_region(r);
  h.command(0, 0x0f);
  h.read_region(2);
  h.command(1, 0xff);

  // Commands on the region of an open symbol wait for it, and a symbol that
  // begins during them is skipped. Frame 8 again, in a new region, restarts
  // the capture at sym_idx 0.
  h.set_region(true, 2);
  std::vector<int> carriers = h.band(kLastCarrier30, 0.0);
  for (int s = 0; s < 3; ++s) h.add_symbol(8, s, carriers, h.errors_for(carriers, 2, 40), false, kSymSound, 0.4);
  for (int kind : {1, 0, 1}) {
    h.run(int(h.bench().uniform(300, 900)));
    h.offer_command(kind, 0x04);
  }
  h.run_until_quiet();
  h.command(1, 0xff);
  h.read_region(2);
  if (h.regions_checked() == 0) h.bench().fail("no region evaluated");
}

// Random frames, regions, notches, erasures and commands on fixed seeds,
// with reads and commands offered during sound traffic.
void test_random(Harness &h) {
  auto &bench = h.bench();
  h.set_config(h.random_config(5));
  h.run_until_quiet();
  int frame = 0;
  for (int round = 0; round < 30; ++round) {
    if (bench.chance(0.2) && !h.dut_busy()) {
      h.run_until_quiet();
      h.set_config(h.random_config(5));
    }
    if (bench.chance(0.8)) frame = (frame + 1) & 255;
    int symbols = int(bench.uniform(1, 5));
    int region = int(bench.uniform(0, 7));
    const int band = bench.chance(0.85) ? region % 2 : int(bench.uniform(0, 1));
    std::vector<int> carriers = h.band(band ? kLastCarrier50 : kLastCarrier30, bench.uniform(0, 30) / 100.0);
    h.set_region(bench.chance(0.9), region);
    for (int s = 0; s < symbols; ++s) {
      int kind = bench.chance(0.05) ? kSymPayload : kSymSound;
      h.add_symbol(frame, s, carriers, h.errors_for(carriers, region, 60), bench.chance(0.1), kind, 0.02, band);
      if (bench.chance(0.5)) h.add_idle(int(bench.uniform(0, 50)));
    }
    // Commands and reads during the frame
    int traffic = int(bench.uniform(200, 2000));
    int command_at = int(bench.uniform(0, 2000));
    for (int c = 0; c < traffic; ++c) {
      if (c == command_at) h.offer_command(int(bench.uniform(0, 1)), int(bench.uniform(1, 255)));
      if (bench.chance(0.02)) h.offer_read(int(bench.uniform(0, 7)), int(bench.uniform(0, kGroups - 1)));
      if (bench.chance(0.001)) h.set_region(true, int(bench.uniform(0, 7)));
      h.cycle();
    }
    if (round % 10 == 9) {
      h.run_until_quiet();
      h.command(1, 0xff);
      h.read_region(int(bench.uniform(0, 7)));
    }
  }
  h.run_until_quiet();
  h.command(1, 0xff);
  for (int r = 0; r < kRegions; ++r) h.read_region(r);
  if (h.regions_checked() == 0) bench.fail("no region evaluated");
}

// Reset in mid-symbol, reset during the reset clear and during an
// evaluation, each followed by a command, a read and a beat offered in the
// first cycle after it.
void test_reset(Harness &h) {
  auto &bench = h.bench();
  Config config = h.random_config(2);
  config.average_log2 = 1;
  h.set_config(config);
  h.set_region(true, 3);
  std::vector<int> carriers = h.band(kLastCarrier30, 0.1);
  h.add_symbol(1, 0, carriers, h.errors_for(carriers, 3, 20));
  h.run(int(bench.uniform(1200, 3000)));  // reset clear, then part of the symbol

  auto first_cycle = [&]() {
    h.offer_command(1, 0x08);
    h.offer_read(3, 30);
    auto &d = h.dut();
    h.cycle();
    bench.check(d.busy, "reset clear not running after reset");
  };

  for (int trial = 0; trial < 3; ++trial) {
    h.reset(unsigned(bench.uniform(1, 5)));
    first_cycle();
    h.run_until_quiet();
    h.set_region(true, 3);
    h.add_symbol(2 + trial, 0, carriers, h.errors_for(carriers, 3, 20));
    h.add_symbol(2 + trial, 1, carriers, h.errors_for(carriers, 3, 20));
    h.run(int(bench.uniform(100, 3000)));
    if (trial == 1) {
      // Reset during the reset clear
      h.reset(2);
      h.run(int(bench.uniform(10, 2000)));
      h.reset(3);
      first_cycle();
    }
    if (trial == 2) {
      h.run_until_quiet();
      h.offer_command(1, 0xff);
      h.run(int(bench.uniform(50, 1500)));
      h.reset(2);
      first_cycle();
    }
    h.run_until_quiet();
    h.command(1, 0x08);
    h.read_region(3);
  }
  h.check_regions();
  if (h.responses_checked() == 0) bench.fail("no read checked");
}

// Store hazards: symbols of one used carrier back to back, carriers of one
// word on consecutive cycles, and reads of the word being written.
void test_hazard(Harness &h) {
  auto &bench = h.bench();
  Config config = h.random_config(0);
  config.average_log2 = 7;
  h.set_config(config);
  h.set_region(true, 5);
  h.run_until_quiet();
  for (int s = 0; s < 128; ++s) {
    h.add_symbol(9, s, {1000}, {int(bench.uniform(0, 255))});
    if (s % 3 == 0) h.add_symbol(9, s, {1001}, {int(bench.uniform(0, 255))});
  }
  for (int c = 0; c < 300; ++c) {
    if (c % 2 == 0) h.offer_read(5, 250);
    h.cycle();
  }
  h.run_until_quiet();
  h.command(1, 0x20);
  h.read_region(5);

  config.average_log2 = 3;
  h.set_config(config);
  h.command(0, 0xff);
  h.set_region(true, 6);
  std::vector<int> carriers = {96, 97, 98, 99, 100, 101, 102, 103, 2044, 2045, 2046, 2047};
  for (int s = 0; s < 8; ++s) h.add_symbol(10, s, carriers, h.errors_for(carriers, 6, 200));
  for (int c = 0; c < 200; ++c) {
    h.offer_read(6, 24 + (c % 2));
    h.cycle();
  }
  h.run_until_quiet();
  h.command(1, 0x40);
  h.read_region(6);
}

// Reads and commands taken in the same cycle, reads held by a command, region
// results watched in every cycle of each command, a clear that meets an open
// symbol before the carrier set changes (as at a mask commit), and symbols of
// the other band.
void test_race(Harness &h) {
  auto &bench = h.bench();
  Config config = h.random_config(0);
  config.average_log2 = 2;
  config.rate_enable = 6;
  h.set_config(config);
  h.run_until_quiet();
  const int symbols = 1 << config.average_log2;
  int frame = 20;

  auto fill = [&](int region, int band, const std::vector<int> &carriers) {
    h.set_region(true, region);
    for (int s = 0; s < symbols; ++s) {
      h.add_symbol(frame, s, carriers, h.errors_for(carriers, region, 30), false, kSymSound, 0.0, band);
    }
    ++frame;
    h.run_until_quiet();
  };

  // Full averages in regions 0 to 3, two of them on the 50 MHz band
  for (int r = 0; r < 4; ++r) fill(r, r / 2, h.band(r / 2 ? kLastCarrier50 : kLastCarrier30, 0.1));

  // A read and a command taken in one cycle see the old result. A read
  // offered in the next cycle waits for the command and sees the new one.
  long differ = 0;
  for (int trial = 0; trial < 8; ++trial) {
    const int region = trial % 4;
    const int kind = trial < 6 ? 1 : 0;
    const int group = 20 + int(bench.uniform(0, 200));
    const ReadResponse before = h.model().read(region, group);
    h.run(2);  // the store is busy in the cycle after a beat
    h.offer_read(region, group);
    h.offer_command(kind, (1 << region) | int(bench.uniform(0, 255)));
    const uint64_t offered = bench.cycle();
    h.cycle();
    bench.check(h.read_taken_cycle() == offered && h.command_taken_cycle() == offered,
                "read and command not taken in the same cycle: offered " + std::to_string(offered) + ", read " +
                    std::to_string(h.read_taken_cycle()) + ", command " + std::to_string(h.command_taken_cycle()));
    h.offer_read(region, group);
    h.run_until_quiet();
    if (!(h.model().read(region, group) == before)) ++differ;
    if (kind == 1 && trial % 2) config.rate_enable = config.rate_enable == 6 ? 1 : 6;
    h.set_config(config);
  }
  bench.check(differ > 0, "no command changed the read result it met");

  // Reads offered in every cycle while commands run and symbols of another
  // region accumulate
  for (int r = 0; r < 2; ++r) fill(r, 0, h.band(kLastCarrier30, 0.1));
  h.set_region(true, 6);
  std::vector<int> other = h.band(kLastCarrier30, 0.0);
  for (int s = 0; s < 2; ++s) h.add_symbol(frame, s, other, h.errors_for(other, 6, 30), false, kSymSound, 0.3);
  ++frame;
  for (int c = 0; c < 6000; ++c) {
    if (c == 100) h.offer_command(1, 0x03);
    if (c == 2500) h.offer_command(0, 0x01);
    h.offer_read(c % 2, int(bench.uniform(0, kGroups - 1)));
    h.cycle();
  }
  h.run_until_quiet();

  // A clear of every region that meets an open symbol of a partial average,
  // then a new carrier set, as a mask commit gives. No carrier seen by fewer
  // than 2^K symbols of the new average may read.
  h.require_full_hits(true);
  std::vector<int> first = h.band(kLastCarrier30, 0.2);
  std::vector<int> second = h.band(kLastCarrier30, 0.2);
  h.set_region(true, 4);
  for (int s = 0; s < symbols - 1; ++s) h.add_symbol(frame, s, first, h.errors_for(first, 4, 30));
  h.add_symbol(frame, symbols - 1, first, h.errors_for(first, 4, 30), false, kSymSound, 0.1);
  ++frame;
  int until = 0;
  for (int s = 0; s < symbols - 1; ++s) until += int(first.size());
  h.run(until + int(bench.uniform(10, first.size() - 10)));
  h.offer_command(0, 0xff);
  for (int s = 0; s < symbols + 8; ++s) {
    h.add_symbol(frame, s, second, h.errors_for(second, 4, 30), false, kSymSound, 0.05);
  }
  ++frame;
  h.run_until_quiet();
  bench.check(h.model().region(4).full, "region 4 not full after the clear");
  h.command(1, 0x10);
  h.read_region(4);

  // Symbols of the 50 MHz band in a 30 MHz average are refused until a clear
  std::vector<int> low = h.band(kLastCarrier30, 0.0);
  std::vector<int> high = h.band(kLastCarrier50, 0.0);
  h.command(0, 0x20);
  h.set_region(true, 5);
  for (int s = 0; s < symbols + 2; ++s) {
    const bool wide = s == 1 || s == 2;
    const std::vector<int> &carriers = wide ? high : low;
    h.add_symbol(frame, s, carriers, h.errors_for(carriers, 5, 30), false, kSymSound, 0.0, wide ? 1 : 0);
  }
  ++frame;
  h.run_until_quiet();
  bench.check(h.model().region(5).band_refused && h.model().region(5).full, "region 5 refused no symbol");
  h.command(1, 0x20);
  h.read_region(5);
  h.command(0, 0x20);
  fill(5, 1, high);
  h.command(1, 0x20);
  h.read_region(5);
  bench.check(h.updates_watched() > 0, "no region update watched");
}

}  // namespace

int main(int argc, char **argv) {
  Harness h(argc, argv);
  h.bench().reset();
  h.reset(4);
  switch (h.mode()) {
    case 0: test_basic(h); break;
    case 1: test_random(h); break;
    case 2: test_reset(h); break;
    case 4: test_race(h); break;
    default: test_hazard(h); break;
  }
  h.run_until_quiet();
  h.check_regions();
  h.bench().pass(h.summary());
}
