#include <algorithm>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "loopback.h"
#include "nks_model_chest.h"
#include "nks_model_tonemap.h"

using namespace nks;
using namespace nks::top;

namespace {

constexpr int kStationNumber[kStations] = {0x11, 0x22};
constexpr int kKindPreamble = 0;
constexpr int kKindSound = 3;
constexpr int kKindPrs = 4;

constexpr uint32_t kRegTmeCtrl = 0x0500;
constexpr uint32_t kRegTmeMargin = 0x0504;
constexpr uint32_t kRegTmeThresh = 0x0508;
constexpr uint32_t kRegTmeCmd = 0x0518;
constexpr uint32_t kRegTmeStatus = 0x051C;
constexpr uint32_t kRegTmeRead = 0x0520;
constexpr uint32_t kRegTmeCodes = 0x0524;
constexpr uint32_t kRegTmeSnr0 = 0x0528;
constexpr uint32_t kRegTmeSnr1 = 0x052C;
constexpr uint32_t kRegTmeRegionA = 0x0580;

constexpr int kCrossingDelay = 4097;  // mains_zc rise to the crossing
constexpr int kUnitCycles = 4096;     // allocation unit
constexpr long kRegionGuard = 8000;   // cycles either side of a region boundary
constexpr int kTmeDoneIrq = 9;
constexpr long kAccessLead = 18000;   // descriptor ahead of the region, under the 29,000 to 46,000 of access seen

// Four tone-map regions, starts in allocation units
const std::vector<int> kRegionStart = {0, 24, 48, 72};

// A frame and its access delay outlast a region, so two regions apart share a line cycle
const std::vector<size_t> kSoundOrder = {0, 2, 1, 3};

// LINE-CYCLE POSITION OF STATION B

// Rises of B's mains_zc, polled every cycle by the sequence.
struct LineWatch {
  std::vector<long> rises;
  long line_cycles = 0;

  void poll(const Bench &bench) {
    const long rise = bench.mains_rise[kStationB];
    if (rise >= 0 && (rises.empty() || rises.back() != rise)) rises.push_back(rise);
  }

  // Offset of `cycle` from the start of its line cycle, -1 before the first crossing
  long offset(long cycle) const {
    for (auto it = rises.rbegin(); it != rises.rend(); ++it) {
      const long start = *it + kCrossingDelay + 1;
      if (start <= cycle) return cycle - start;
    }
    return -1;
  }

  // Tone-map region at `cycle`, -1 outside every region, -2 too near a boundary
  int region(long cycle) const {
    const long t = offset(cycle);
    if (t < 0) return -1;
    std::vector<long> edges;
    for (int start : kRegionStart) edges.push_back(long(start) * kUnitCycles);
    edges.push_back(line_cycles);
    for (long edge : edges) {
      if (std::labs(t - edge) < kRegionGuard) return -2;
    }
    if (t >= line_cycles) return -2;
    int found = -1;
    for (size_t r = 0; r < kRegionStart.size(); ++r) {
      if (t >= long(kRegionStart[r]) * kUnitCycles) found = int(r);
    }
    return found;
  }
};

// SOUND PATH MODEL

// The channel estimator model, fed B's own FFT output blocks, frame tokens
// and re-encode items at the boundary taps, gives the sound error stream
// that the tone-map estimator model accumulates. The region of each frame
// is that of the line cycle in the cycle its preamble block enters the FFT.
class SoundModel : public BoundaryTap {
 public:
  SoundModel(Bench &bench, const LineWatch &line) : bench_(bench), line_(line) { boundary_tap = this; }
  ~SoundModel() override {
    if (boundary_tap == this) boundary_tap = nullptr;
  }

  void tables(int station, const ToneMap &map, const CarrierMask &mask) override {
    if (station != kStationB) return;
    chest_.set_mask(mask);
    for (int slot = 0; slot < 32; ++slot) chest_.set_map(slot, map);
  }
  void sample(int, int, bool, bool) override {}
  void sco(int station, int q) override {
    if (station == kStationB) chest_.sco(q);
  }
  void frame(int station, const FrameFields &frame) override {
    if (station == kStationB) chest_.frame_info(frame.frame_id, Band(frame.band), frame.fc_fail);
  }
  void reenc(int station, int data, int count, bool last, int frame_id) override {
    if (station != kStationB) return;
    Bits &bits = reenc_bits_[frame_id];
    for (int k = 0; k < count; ++k) bits.push_back(uint8_t((data >> k) & 1));
    if (last) {
      chest_.reencode(frame_id, bits);
      reenc_bits_.erase(frame_id);
    }
  }

  void fft_in(int station, Cint, bool last, int, const SymFields &sym) override {
    if (station != kStationB) return;
    if (!filling_) {
      filling_ = true;
      pending_.push_back(sym);
      if (sym.kind == kKindPreamble) {
        const int region = line_.region(bench_.now());
        if (region == -2) {
          ++undecided;
          bench_.check(false, "frame " + std::to_string(sym.frame_id) + ": preamble at line offset " +
                                  std::to_string(line_.offset(bench_.now())) + " too near a region boundary");
        }
        region_[sym.frame_id] = region;
      }
    }
    if (last) filling_ = false;
  }

  void fft_out(int station, int bin, Cint sample, bool last, bool, int exponent) override {
    if (station != kStationB) return;
    if (bins_.empty()) bins_.assign(kFftSize, Cint{});
    bins_[size_t(bin & (kFftSize - 1))] = sample;
    if (!last) return;
    std::vector<Cint> bins;
    bins.swap(bins_);
    if (pending_.empty()) {
      bench_.check(false, "an FFT output block with no input block");
      return;
    }
    const SymFields sym = pending_.front();
    pending_.pop_front();
    if (sym.kind != kKindPrs) chest_.fft_block(chest::FftOut{token(sym), exponent, bins});
    drain();
  }

  void eq(int, const chest::Beat &, const SymFields &) override {}
  void row(int, const RowFields &) override {}
  void hd(int, uint32_t, bool, int, int, bool, int) override {}
  void done(int, int, int, bool, bool, int, int) override {}

  tonemap::Estimator estimator;
  int enabled_regions = 0;
  long sound_symbols = 0;
  long undecided = 0;

 private:
  static chest::SymToken token(const SymFields &sym) {
    static const chest::SymKind kinds[] = {chest::SymKind::preamble, chest::SymKind::fc, chest::SymKind::payload,
                                           chest::SymKind::sound, chest::SymKind::prs};
    chest::SymToken token;
    token.frame_id = sym.frame_id;
    token.kind = kinds[std::min(std::max(sym.kind, 0), kKindPrs)];
    token.sym_idx = sym.sym_idx;
    token.map_slot = sym.map_slot;
    token.robo = Robo(sym.robo);
    token.band = Band(sym.band);
    token.gi = sym.gi;
    token.last = sym.last;
    token.erased = sym.erased;
    token.sample_offset = sym.sample_offset;
    return token;
  }

  // Sound beats go to the estimator model in order, with the kept region
  void drain() {
    while (!chest_.outputs.empty()) {
      const chest::SymbolOut out = chest_.outputs.front();
      chest_.outputs.pop_front();
      if (out.sound.empty()) continue;
      ++sound_symbols;
      const auto kept = region_.find(out.token.frame_id);
      const int region = kept == region_.end() ? -1 : kept->second;
      const bool valid = region >= 0 && ((enabled_regions >> region) & 1);
      for (const chest::SoundBeat &beat : out.sound) {
        estimator.beat(beat.carrier, beat.error, beat.last, out.token.frame_id, out.token.sym_idx,
                       out.token.kind == chest::SymKind::sound, out.token.erased, valid, valid ? region : 0,
                       false, 0);
      }
    }
  }

  Bench &bench_;
  const LineWatch &line_;
  chest::ChannelEstimator chest_;
  std::map<int, Bits> reenc_bits_;
  std::map<int, int> region_;
  std::deque<SymFields> pending_;
  std::vector<Cint> bins_;
  bool filling_ = false;
};

// SEQUENCE

tonemap::Config estimator_config(int average_log2, int margin) {
  tonemap::Config config;
  config.enable = true;
  config.average_log2 = average_log2;
  config.margin = margin;
  config.threshold = {43, 55, 64, 68, 86, 113, 142, 171};
  config.rate_offset = {27, 44};
  config.rate_enable = 7;
  return config;
}

void write_estimator(Bench &bench, const tonemap::Config &config, int regions) {
  // The clear after reset still runs, and settings written meanwhile are refused
  uint32_t status = 1;
  for (int k = 0; k < 200 && (status & 1); ++k) {
    status = bench.read_ok(kStationB, kRegTmeStatus);
    if (status & 1) bench.run(100);
  }
  if (status & 1) bench.fail("estimator still busy 20,000 cycles after reset");

  for (int i = 0; i < 4; ++i) {
    bench.write_ok(kStationB, kRegTmeThresh + 4 * i,
                   uint32_t(config.threshold[size_t(2 * i)]) | (uint32_t(config.threshold[size_t(2 * i + 1)]) << 16));
  }
  bench.write_ok(kStationB, kRegTmeMargin,
                 uint32_t(config.margin) | (uint32_t(config.rate_offset[0]) << 8) |
                     (uint32_t(config.rate_offset[1]) << 16));
  bench.write_ok(kStationB, kRegTmeCtrl,
                 1u | (uint32_t(config.average_log2) << 4) | (uint32_t(config.rate_enable) << 8) |
                     (uint32_t(regions) << 16));
}

HostFrame sound_frame(int tag, int symbols) {
  HostFrame frame;
  frame.descriptor[0] = uint32_t(tag & 0xff) | (2u << 8) | (1u << 10) | (uint32_t(symbols) << 18);
  frame.descriptor[1] = uint32_t(kStationNumber[kStationB]);
  frame.descriptor[2] = 0x50554e44u ^ uint32_t(tag);
  return frame;
}

void run_polled(Bench &bench, LineWatch &line, long cycles) {
  for (long k = 0; k < cycles; ++k) {
    bench.cycle();
    line.poll(bench);
  }
}

template <typename Done>
bool wait_polled(Bench &bench, LineWatch &line, Done done, long limit) {
  for (long k = 0; k < limit; ++k) {
    if (done()) return true;
    bench.cycle();
    line.poll(bench);
  }
  return done();
}

void compare_region(Bench &bench, const tonemap::Estimator &model, int r, int sequence) {
  const tonemap::RegionResult expected = model.region(r);
  const uint32_t a = bench.read_ok(kStationB, kRegTmeRegionA + 16 * uint32_t(r));
  const uint32_t b = bench.read_ok(kStationB, kRegTmeRegionA + 16 * uint32_t(r) + 4);
  const uint32_t c = bench.read_ok(kStationB, kRegTmeRegionA + 16 * uint32_t(r) + 8);
  const std::string name = "region " + std::to_string(r);
  std::fprintf(stderr, "  %s: A %s B %s C %s, model count %d rate %d bits %d carriers %d SNR sum %d\n",
               name.c_str(), hex(a).c_str(), hex(b).c_str(), hex(c).c_str(), expected.count, expected.rate,
               expected.bits, expected.carriers, expected.snr_sum);
  bench.check(int(a & 0xff) == expected.count, name + " count");
  bench.check(bool((a >> 8) & 1) == expected.full, name + " full");
  bench.check(bool((a >> 9) & 1) == expected.evaluated, name + " evaluated");
  bench.check(int((a >> 10) & 3) == expected.rate, name + " rate");
  bench.check(int((a >> 16) & 0xff) == sequence, name + " sequence number in A");
  bench.check(int((c >> 24) & 0xff) == sequence, name + " sequence number in C");
  bench.check(int(b & 0x7fff) == expected.bits, name + " coded bits a symbol");
  bench.check(int((b >> 16) & 0xfff) == expected.carriers, name + " seen carriers");
  bench.check(int(c & 0xfffff) == expected.snr_sum, name + " SNR sum");
}

// Every group of four carriers, codes, seen bits and SNRs
void compare_carriers(Bench &bench, const tonemap::Estimator &model, int r, int sequence) {
  long differ = 0;
  long coded = 0;
  for (int g = 0; g < tonemap::kCarriers / 4; ++g) {
    bench.write_ok(kStationB, kRegTmeRead, uint32_t(r) | (uint32_t(g) << 16));
    uint32_t status = 0;
    for (int k = 0; k < 64; ++k) {
      status = bench.read_ok(kStationB, kRegTmeStatus);
      if (!(status & 2)) break;
    }
    if (status & 2) bench.fail("carrier read of region " + std::to_string(r) + " group " + std::to_string(g) +
                               " still pending after 64 status reads");
    const uint32_t codes = bench.read_ok(kStationB, kRegTmeCodes);
    const uint32_t snr0 = bench.read_ok(kStationB, kRegTmeSnr0);
    const uint32_t snr1 = bench.read_ok(kStationB, kRegTmeSnr1);
    const tonemap::ReadResponse expected = model.read(r, g);
    tonemap::ReadResponse seen;
    seen.rate = int((codes >> 20) & 3);
    const uint32_t snr_words[2] = {snr0, snr1};
    for (int k = 0; k < 4; ++k) {
      seen.lane[size_t(k)].code = int((codes >> (4 * k)) & 0xf);
      seen.lane[size_t(k)].seen = (codes >> (16 + k)) & 1;
      seen.lane[size_t(k)].snr = int((snr_words[k / 2] >> (16 * (k % 2))) & 0x1ff);
      if (expected.lane[size_t(k)].seen) ++coded;
    }
    if (int((codes >> 24) & 0xff) != sequence) {
      bench.check(false, "region " + std::to_string(r) + " group " + std::to_string(g) + " sequence number " +
                             std::to_string((codes >> 24) & 0xff));
    }
    if (seen != expected) {
      if (differ == 0) {
        std::fprintf(stderr, "  region %d group %d: codes %s SNR %s %s, model", r, g, hex(codes).c_str(),
                     hex(snr0).c_str(), hex(snr1).c_str());
        for (const tonemap::ReadLane &lane : expected.lane) {
          std::fprintf(stderr, " (%d %d %d)", lane.seen, lane.code, lane.snr);
        }
        std::fprintf(stderr, " rate %d\n", expected.rate);
      }
      ++differ;
    }
  }
  std::fprintf(stderr, "  region %d: %ld carriers compared, %ld groups differ\n", r, coded, differ);
  bench.check(differ == 0, "region " + std::to_string(r) + ": " + std::to_string(differ) + " carrier groups differ");
  bench.check(coded > 0, "region " + std::to_string(r) + ": no carrier seen by the model");
}

void estimate(Bench &bench, const BenchConfig &config, int average_log2, int margin, int symbols, int rounds) {
  LineWatch line;
  line.line_cycles = long(config.mains_period * kCyclesPerSample);
  SoundModel model(bench, line);
  const int regions = (1 << int(kRegionStart.size())) - 1;
  model.enabled_regions = regions;
  const tonemap::Config tme = estimator_config(average_log2, margin);
  model.estimator.set_config(tme);

  // Both stations: QPSK map 0 in every region, regions over the line cycle
  for (int s = 0; s < kStations; ++s) bench.set_reset(s, false);
  run_polled(bench, line, 3);
  for (int s = 0; s < kStations; ++s) {
    StationSetup setup;
    setup.station_number = kStationNumber[s];
    setup.line_cycles = int(line.line_cycles);
    setup.map = qpsk_map(CodeRate::half, 756);
    bench.setup(s, setup);
    for (size_t r = 0; r < kRegionStart.size(); ++r) {
      bench.write_ok(s, kRegTmRegion + 4 * uint32_t(r), (1u << 31) | uint32_t(kRegionStart[r]));
    }
  }
  write_estimator(bench, tme, regions);

  // Sound frames placed a little after each region starts
  int tag = 1;
  for (int round = 0; round < rounds; ++round) {
    for (size_t r : kSoundOrder) {
      const long target =
          (long(kRegionStart[r]) * kUnitCycles - kAccessLead + line.line_cycles) % line.line_cycles;
      const bool placed = wait_polled(
          bench, line,
          [&] {
            const long t = line.offset(bench.now());
            return t >= target && t < target + 1000;
          },
          3 * line.line_cycles);
      if (!placed) bench.fail("line cycle of station B never reached region " + std::to_string(r));
      const HostFrame frame = sound_frame(tag++, symbols);
      bench.tx[kStationA].push(frame);
      const long start = bench.now();
      wait_polled(bench, line, [&] { return !bench.bursts[kStationA].empty(); }, 400000);
      if (bench.bursts[kStationA].empty()) bench.fail("sound frame " + std::to_string(tag - 1) + " never sent");
      const DacBurst burst = bench.bursts[kStationA].front();
      bench.bursts[kStationA].clear();
      std::fprintf(stderr, "  sound frame %d for region %zu: descriptor at line offset %ld, on air from %ld for %ld cycles\n",
                   tag - 1, r, line.offset(start), line.offset(burst.start), burst.cycles);
      run_polled(bench, line, 40000);
    }
  }
  run_polled(bench, line, 60000);
  std::fprintf(stderr, "  %ld sound symbols modelled\n", model.sound_symbols);

  // Every region full, then one evaluate of all of them
  const uint32_t status = bench.read_ok(kStationB, kRegTmeStatus);
  for (size_t r = 0; r < kRegionStart.size(); ++r) {
    const tonemap::RegionResult expected = model.estimator.region(int(r));
    bench.check(bool((status >> (8 + r)) & 1) == expected.full,
                "region " + std::to_string(r) + " full bit " + hex(status) + " against model count " +
                    std::to_string(expected.count));
  }
  bench.write_ok(kStationB, kRegTmeCmd, 1u | (uint32_t(regions) << 8));
  const bool done = wait_polled(
      bench, line, [&] { return (bench.read_ok(kStationB, kRegIrqStatus) >> kTmeDoneIrq) & 1; }, 200000);
  if (!done) bench.fail("evaluate command never completed");
  bench.write_ok(kStationB, kRegIrqStatus, 1u << kTmeDoneIrq);
  model.estimator.evaluate(regions);

  // The clear after reset leaves 2 and the evaluate moves it on by two
  for (size_t r = 0; r < kRegionStart.size(); ++r) compare_region(bench, model.estimator, int(r), 4);
  for (size_t r = 0; r < kRegionStart.size(); ++r) compare_carriers(bench, model.estimator, int(r), 4);
}

}  // namespace

int main(int argc, char **argv) {
  const std::string name = test_name(argc, argv, "top_tonemap");
  BenchConfig config;
  config.mains_period = double(plusarg(argc, argv, "mains_period", 100000));
  config.max_cycles = plusarg(argc, argv, "max_cycles", 6000000);

  // Multipath, coloured noise, a tone, and impulses in region 1 only
  config.channel.taps = {{0, 1.0}, {7, 0.35}, {19, -0.15}, {41, 0.06}};
  config.channel.noise_rms = double(plusarg(argc, argv, "noise_milli", 3)) / 1000.0;
  config.channel.noise_filter = {1.0, 0.7, 0.3};
  config.channel.interferers = {{9.765625e6, 0.01, 0.3}};
  config.channel.impulses.enabled = plusarg(argc, argv, "impulses", 1) != 0;
  config.channel.impulses.mains_period = config.mains_period;
  // Late in region 1, after A has taken the medium for that region's frame
  config.channel.impulses.window_start = 0.38;
  config.channel.impulses.window_end = 0.48;
  config.channel.impulses.bursts_per_cycle = 4;
  config.channel.impulses.burst_length = 300;
  config.channel.impulses.amplitude = 0.3;

  Bench bench(argc, argv, name.c_str(), config);
  try {
    bench.run(8);
    if (name == "top_tonemap" || name == "top_tonemap_long") {
      estimate(bench, config, int(plusarg(argc, argv, "average_log2", 1)), int(plusarg(argc, argv, "margin", 4)),
               int(plusarg(argc, argv, "symbols", 2)),
               int(plusarg(argc, argv, "rounds", 1)));
    } else {
      bench.fail("no test named " + name);
    }
  } catch (const Failure &) {
  }
  return bench.finish();
}
