#include <algorithm>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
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
constexpr long kAccessLead = 18000;   // descriptor ahead of the region
constexpr long kLineStartLead = 1000;  // descriptor after the line cycle starts, for a region at 0
constexpr long kCifs = 4000;          // A's CIFS
constexpr long kAccessDelay = 28736;  // two priority slots and the start, with CIFS already idle
constexpr long kAccessSlack = 2000;

constexpr int kImpulseRegion = 1;

// Four tone-map regions, starts in allocation units (+region_au, 24 unless set)
std::vector<int> region_start = {0, 24, 48, 72};

// PBs a data frame of the loading loop at most (+data_pbs)
int data_pb_limit = 32;

// A frame of two symbols and its access delay outlast a region of 24 units,
// so two regions apart share a line cycle. With +in_order=1 the regions come
// in turn, for regions long enough to take a frame each.
std::vector<size_t> sound_order = {0, 2, 1, 3};

// A's priority-0 contention windows are set to 0 at every BPC level and its
// CIFS to 4,000 cycles, so each frame goes on air at a known time: two
// priority slots after its descriptor, or after CIFS from A's last frame if
// that ends later. The reset windows of 7 slots and more would scatter the
// start over more than a region, and the reset CIFS of 40,000 cycles would
// push a frame that follows one in the previous region past the guard.
void fixed_access(Bench &bench, int station) {
  for (int b = 0; b < 4; ++b) {
    const uint32_t address = kRegBackoff + 4 * uint32_t(b);
    bench.write_ok(station, address, bench.read_ok(station, address) & ~0xffu);
  }
  bench.write_ok(station, kRegCifs, uint32_t(kCifs));
}

// Start of a frame whose descriptor is queued at `queued`, when A's last
// transmission ended at `last_end`.
long expected_start(long queued, long last_end) { return std::max(queued, last_end + kCifs) + kAccessDelay; }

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
    for (int start : region_start) edges.push_back(long(start) * kUnitCycles);
    edges.push_back(line_cycles);
    for (long edge : edges) {
      if (std::labs(t - edge) < kRegionGuard) return -2;
    }
    if (t >= line_cycles) return -2;
    int found = -1;
    for (size_t r = 0; r < region_start.size(); ++r) {
      if (t >= long(region_start[r]) * kUnitCycles) found = int(r);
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
        region_[sym.frame_id] = line_.region(bench_.now());
        offset_[sym.frame_id] = line_.offset(bench_.now());
        last_preamble_cycle = bench_.now();
        last_preamble_region = region_[sym.frame_id];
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

  // B's latest preamble block into the FFT, and its region
  long last_preamble_cycle = -1;
  int last_preamble_region = -1;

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
      // Only a frame that is measured needs a preamble clear of the region
      // boundaries. An impulse may also start a preamble that leads nowhere.
      if (region == -2 && out.token.sym_idx == 0) {
        ++undecided;
        bench_.check(false, "frame " + std::to_string(out.token.frame_id) + ": preamble at line offset " +
                                std::to_string(offset_[out.token.frame_id]) + " too near a region boundary");
      }
      const bool valid = region >= 0 && ((enabled_regions >> region) & 1);
      for (const chest::SoundBeat &beat : out.sound) {
        estimator.beat(beat.carrier, beat.error, beat.last, out.token.frame_id, out.token.sym_idx,
                       out.token.kind == chest::SymKind::sound, out.token.erased, valid, valid ? region : 0,
                       false, 0, int(out.token.band));
      }
    }
  }

  Bench &bench_;
  const LineWatch &line_;
  chest::ChannelEstimator chest_;
  std::map<int, Bits> reenc_bits_;
  std::map<int, int> region_;
  std::map<int, long> offset_;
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
  bench.check(int((a >> 12) & 1) == expected.band, name + " band");
  bench.check(bool((a >> 13) & 1) == expected.band_refused, name + " band refused");
  bench.check(int((a >> 16) & 0xff) == sequence, name + " sequence number in A");
  bench.check(int((c >> 24) & 0xff) == sequence, name + " sequence number in C");
  bench.check(int(b & 0x7fff) == expected.bits, name + " coded bits a symbol");
  bench.check(int((b >> 16) & 0xfff) == expected.carriers, name + " seen carriers");
  bench.check(int(c & 0xfffff) == expected.snr_sum, name + " SNR sum");
}

// Every group of four carriers, codes, seen bits and SNRs
void compare_carriers(Bench &bench, const tonemap::Estimator &model, int r, int sequence, ToneMap *map = nullptr,
                      const CarrierMask *mask = nullptr) {
  long differ = 0;
  long coded = 0;
  long notched_seen = 0;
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
      if (map) map->code[size_t(4 * g + k)] = uint8_t(seen.lane[size_t(k)].code);
      if (mask && seen.lane[size_t(k)].seen && mask->notched[size_t(4 * g + k)]) ++notched_seen;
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
  bench.check(notched_seen == 0, "region " + std::to_string(r) + ": " + std::to_string(notched_seen) +
                                     " carriers of the committed notch mask read as seen");
}

// Waits for an offset of B's line cycle.
void wait_offset(Bench &bench, LineWatch &line, long target, const std::string &what) {
  const bool placed = wait_polled(
      bench, line,
      [&] {
        const long t = line.offset(bench.now());
        return t >= target && t < target + 1000;
      },
      3 * line.line_cycles);
  if (!placed) bench.fail("line cycle of station B never reached the offset for " + what);
}

// Descriptor offset for a frame in region r. The first region's descriptor
// waits for the line cycle to start, because a contention round that meets a
// beacon period start ends there.
long descriptor_offset(size_t r) {
  return region_start[r] == 0 ? kLineStartLead : long(region_start[r]) * kUnitCycles - kAccessLead;
}

long region_end(const LineWatch &line, size_t r) {
  return r + 1 < region_start.size() ? long(region_start[r + 1]) * kUnitCycles : line.line_cycles;
}

// Both stations: QPSK map 0 in every region, regions over the line cycle.
void setup_stations(Bench &bench, LineWatch &line) {
  for (int s = 0; s < kStations; ++s) bench.set_reset(s, false);
  run_polled(bench, line, 3);
  for (int s = 0; s < kStations; ++s) {
    StationSetup setup;
    setup.station_number = kStationNumber[s];
    setup.line_cycles = int(line.line_cycles);
    setup.map = qpsk_map(CodeRate::half, 756);
    bench.setup(s, setup);
    for (size_t r = 0; r < region_start.size(); ++r) {
      bench.write_ok(s, kRegTmRegion + 4 * uint32_t(r), (1u << 31) | uint32_t(region_start[r]));
    }
  }
  fixed_access(bench, kStationA);
}

// Sound frames a little after each sounded region starts, each checked to
// start a fixed time after its descriptor and to count in its region at B.
void sound_one(Bench &bench, LineWatch &line, const SoundModel &model, size_t r, int symbols, int &tag,
               long &last_end, const std::function<void(const DacBurst &)> &during = nullptr) {
  wait_offset(bench, line, descriptor_offset(r), "region " + std::to_string(r));
  const int frame_tag = tag++ & 0xff;
  bench.tx[kStationA].push(sound_frame(frame_tag, symbols));
  const long start = bench.now();
  wait_polled(bench, line, [&] { return !bench.bursts[kStationA].empty(); }, 400000);
  if (bench.bursts[kStationA].empty()) bench.fail("sound frame " + std::to_string(frame_tag) + " never sent");
  const DacBurst burst = bench.bursts[kStationA].front();
  bench.bursts[kStationA].clear();
  std::fprintf(stderr, "  sound frame %d for region %zu: descriptor at line offset %ld, on air from %ld for %ld cycles\n",
               frame_tag, r, line.offset(start), line.offset(burst.start), burst.cycles);
  const long expected = expected_start(start, last_end);
  bench.check(std::labs(burst.start - expected) < kAccessSlack,
              "sound frame " + std::to_string(frame_tag) + " on air " + std::to_string(burst.start - start) +
                  " cycles after its descriptor, expected " + std::to_string(expected - start));
  last_end = burst.start + burst.cycles;
  if (during) during(burst);
  run_polled(bench, line, std::max(0L, burst.start + 40000 - bench.now()));
  const bool heard = model.last_preamble_cycle > burst.start;
  bench.check(heard && model.last_preamble_region == int(r),
              "sound frame " + std::to_string(frame_tag) + " counted in region " +
                  (heard ? std::to_string(model.last_preamble_region) : std::string("none")) + " at B");
}

// Sound frames in every sounded region, round after round. A burst is seen
// only when it ends, so each descriptor is queued at its offset whether or
// not the frame before it is still on air, and the bursts are checked as
// they end.
void sound_regions(Bench &bench, LineWatch &line, const SoundModel &model, int symbols, int rounds, int sounded,
                   int &tag, long &last_end) {
  struct Queued {
    int tag;
    size_t region;
    long cycle;
  };
  std::deque<Queued> queued;
  auto collect = [&] {
    while (!bench.bursts[kStationA].empty()) {
      const DacBurst burst = bench.bursts[kStationA].front();
      bench.bursts[kStationA].pop_front();
      if (queued.empty()) bench.fail("a burst from A with no sound frame queued");
      const Queued frame = queued.front();
      queued.pop_front();
      std::fprintf(stderr, "  sound frame %d for region %zu: descriptor at line offset %ld, on air from %ld for %ld cycles\n",
                   frame.tag, frame.region, line.offset(frame.cycle), line.offset(burst.start), burst.cycles);
      const long expected = expected_start(frame.cycle, last_end);
      bench.check(std::labs(burst.start - expected) < kAccessSlack,
                  "sound frame " + std::to_string(frame.tag) + " on air " + std::to_string(burst.start - frame.cycle) +
                      " cycles after its descriptor, expected " + std::to_string(expected - frame.cycle));
      last_end = burst.start + burst.cycles;
      const bool heard = model.last_preamble_cycle > burst.start;
      bench.check(heard && model.last_preamble_region == int(frame.region),
                  "sound frame " + std::to_string(frame.tag) + " counted in region " +
                      (heard ? std::to_string(model.last_preamble_region) : std::string("none")) + " at B");
    }
  };

  for (int round = 0; round < rounds; ++round) {
    for (size_t r : sound_order) {
      if (!((sounded >> r) & 1)) continue;
      const long target = descriptor_offset(r);
      const bool placed = wait_polled(
          bench, line,
          [&] {
            collect();
            const long t = line.offset(bench.now());
            return t >= target && t < target + 1000;
          },
          3 * line.line_cycles);
      if (!placed) bench.fail("line cycle of station B never reached the offset for region " + std::to_string(r));
      queued.push_back({tag & 0xff, r, bench.now()});
      bench.tx[kStationA].push(sound_frame(tag++ & 0xff, symbols));
    }
  }
  const bool sent = wait_polled(
      bench, line,
      [&] {
        collect();
        return queued.empty();
      },
      2 * line.line_cycles);
  if (!sent) bench.fail(std::to_string(queued.size()) + " sound frames never sent");
  run_polled(bench, line, 60000);
  std::fprintf(stderr, "  %ld sound symbols modelled\n", model.sound_symbols);
}

// Every region's full bit against the model, then one evaluate of all of
// them, the region words and, for sounded regions, every carrier group.
// `maps` takes the codes read for each region.
void evaluate_regions(Bench &bench, LineWatch &line, SoundModel &model, int regions, int sounded,
                      std::vector<ToneMap> *maps) {
  const uint32_t status = bench.read_ok(kStationB, kRegTmeStatus);
  for (size_t r = 0; r < region_start.size(); ++r) {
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
  for (size_t r = 0; r < region_start.size(); ++r) compare_region(bench, model.estimator, int(r), 4);
  for (size_t r = 0; r < region_start.size(); ++r) {
    if (!((sounded >> r) & 1)) continue;
    compare_carriers(bench, model.estimator, int(r), 4, maps ? &(*maps)[r] : nullptr);
  }
}

void estimate(Bench &bench, const BenchConfig &config, int average_log2, int margin, int symbols, int rounds,
              int sounded) {
  LineWatch line;
  line.line_cycles = long(config.mains_period * kCyclesPerSample);
  SoundModel model(bench, line);
  const int regions = (1 << int(region_start.size())) - 1;
  model.enabled_regions = regions;
  const tonemap::Config tme = estimator_config(average_log2, margin);
  model.estimator.set_config(tme);

  setup_stations(bench, line);
  write_estimator(bench, tme, regions);
  int tag = 1;
  long last_end = 0;
  sound_regions(bench, line, model, symbols, rounds, sounded, tag, last_end);
  evaluate_regions(bench, line, model, regions, sounded, nullptr);
}

// LOADING LOOP

// The reset thresholds, offsets and margin of the interface chapter
const std::array<int, 8> kResetThreshold = {43, 55, 64, 68, 86, 113, 142, 171};
constexpr int kResetOffset1621 = 27;
constexpr int kResetOffset89 = 44;
// Each region-map data frame is placed to end this many cycles, less its
// walk, before its region does. Region 1's payload then lies under the
// bursts, which fall late in that region.
constexpr long kFrameSlack = 16000;
constexpr long kWalkCycles = 223;  // first sizing of a region-map frame, eight tone-map entries

// B's estimator on its reset thresholds and offsets, read back and checked
// against the interface chapter, and on the margin `margin` (0 at reset).
tonemap::Config reset_estimator(Bench &bench, int average_log2, int margin, int regions) {
  tonemap::Config config;
  config.enable = true;
  config.average_log2 = average_log2;
  config.rate_enable = 7;
  for (int i = 0; i < 4; ++i) {
    const uint32_t word = bench.read_ok(kStationB, kRegTmeThresh + 4 * uint32_t(i));
    config.threshold[size_t(2 * i)] = int(word & 0x1ff);
    config.threshold[size_t(2 * i + 1)] = int((word >> 16) & 0x1ff);
  }
  const uint32_t margin_word = bench.read_ok(kStationB, kRegTmeMargin);
  config.margin = int(margin_word & 0xff);
  config.rate_offset = {int((margin_word >> 8) & 0xff), int((margin_word >> 16) & 0xff)};
  bench.check(config.threshold == kResetThreshold, "TME_THRESH reset values differ from the interface chapter");
  bench.check(config.margin == 0 && config.rate_offset[0] == kResetOffset1621 &&
                  config.rate_offset[1] == kResetOffset89,
              "TME_MARGIN reset value " + hex(margin_word) + " differs from the interface chapter");

  uint32_t status = 1;
  for (int k = 0; k < 200 && (status & 1); ++k) {
    status = bench.read_ok(kStationB, kRegTmeStatus);
    if (status & 1) bench.run(100);
  }
  if (status & 1) bench.fail("estimator still busy 20,000 cycles after reset");
  bench.write_ok(kStationB, kRegTmeCtrl,
                 1u | (uint32_t(average_log2) << 4) | (uint32_t(config.rate_enable) << 8) |
                     (uint32_t(regions) << 16));
  if (margin != config.margin) {
    config.margin = margin;
    bench.write_ok(kStationB, kRegTmeMargin,
                   uint32_t(margin) | (uint32_t(config.rate_offset[0]) << 8) | (uint32_t(config.rate_offset[1]) << 16));
  }
  return config;
}

// Map r of both stations (A sends with it, B receives with it) for every
// sounded region r. A map commit takes effect between frames, where a change
// of TM_REGION would wait for the next line cycle, so the regions point at
// their maps from the start.
void load_maps(Bench &bench, const std::vector<ToneMap> &maps, int sounded) {
  for (int s = 0; s < kStations; ++s) {
    for (size_t r = 0; r < region_start.size(); ++r) {
      if (!((sounded >> r) & 1)) continue;
      const ToneMap &map = maps[r];
      for (int w = 0; w < kCarriers / 8; ++w) {
        uint32_t word = 0;
        for (int k = 0; k < 8; ++k) word |= uint32_t(map.code[size_t(8 * w + k)] & 0xf) << (4 * k);
        bench.write_ok(s, kRegTmStage + 4 * uint32_t(w), word);
      }
      bench.write_ok(s, kRegTmStageCfg, uint32_t(map.rate) | (uint32_t(map.gi) << 16));
      bench.commit(s, uint32_t(r));
      const MapTotals totals = map_totals(map, CarrierMask{});
      const uint32_t info = bench.read_ok(s, kRegMapInfoA + 8 * uint32_t(r));
      bench.check(int(info & 0x7fff) == totals.bits_per_symbol,
                  "MAP_INFO_A of map " + std::to_string(r) + " reads " + hex(info));
    }
  }
}

struct RegionLoad {
  int bits = 0;  // coded bits a symbol of the region's map
  int rate = 0;
  long frames = 0;
  long pbs = 0;
  long failed = 0;
};

// The largest PB count, up to data_pb_limit, whose PPDU fits `cycles`, 0
// when none does, and the PPDU's length in `air`.
int fitting_pbs(Random &random, const ToneMap &map, long cycles, long &air) {
  StationSetup setup;
  setup.map = map;
  int best = 0;
  for (int count = 1; count <= data_pb_limit; ++count) {
    const HostFrame frame = random_data_frame(random, 1, count, 0, 0, false, kStationNumber[kStationB]);
    const TxResult model = model_ppdu(frame, kStationNumber[kStationA], setup);
    if (long(model.dac.size()) * kCyclesPerSample > cycles) break;
    best = count;
    air = long(model.dac.size()) * kCyclesPerSample;
  }
  return best;
}

// A's TX status record for `tag` as text, for a frame that never went on air
std::string tx_status_text(const Bench &bench, int tag) {
  static const char *const kResult[] = {"sent", "underrun", "rejected", "aborted"};
  for (const RxRecord &record : bench.rx[kStationA].records) {
    const uint32_t word = record.words[0];
    if ((word & 0xf) != kRecordTxStatus || int((word >> 8) & 0xff) != tag) continue;
    return "TX status " + hex(word) + ", result " + std::to_string((word >> 16) & 3) + " (" +
           kResult[(word >> 16) & 3] + ")";
  }
  return "no TX status";
}

// Region-map data frames from A in every sounded region, each PB's status
// at B counted.
void send_data(Bench &bench, LineWatch &line, const std::vector<ToneMap> &maps, std::vector<RegionLoad> &load,
               int sounded, int data_rounds, int &tag, long &last_end) {
  Random sizing(7);
  std::vector<int> counts(region_start.size(), 0);
  std::vector<long> queue_at(region_start.size(), 0);
  for (size_t r = 0; r < region_start.size(); ++r) {
    if (!((sounded >> r) & 1)) continue;
    // A region-map frame's round must open inside its tone-map region, so
    // the descriptor is never queued before the region starts.
    const long earliest = std::max(descriptor_offset(r), long(region_start[r]) * kUnitCycles);

    // The first region's frame may follow one that ended as the last region ended
    const long start = expected_start(earliest + kWalkCycles, r == 0 ? -kFrameSlack : 0);
    long air = 0;
    counts[r] = fitting_pbs(sizing, maps[r], region_end(line, r) - start - kFrameSlack, air);
    // Each frame ends about as its region ends, which puts region 1's payload under the impulses
    queue_at[r] = std::max(earliest, region_end(line, r) - kFrameSlack - air - kAccessDelay);
    std::fprintf(stderr, "  region %zu: map of %d coded bits a symbol at rate %d, %d PBs a frame\n", r,
                 load[r].bits, load[r].rate, counts[r]);
    if (counts[r] == 0) bench.fail("region " + std::to_string(r) + ": no PB fits the region with its map");
  }

  // The rounds start at the first region still ahead in the line cycle
  std::vector<size_t> order;
  const long now = line.offset(bench.now());
  for (size_t k = 0; k < sound_order.size(); ++k) {
    if (queue_at[sound_order[k]] > now + 1000) {
      order.assign(sound_order.begin() + long(k), sound_order.end());
      order.insert(order.end(), sound_order.begin(), sound_order.begin() + long(k));
      break;
    }
  }
  if (order.empty()) order = sound_order;

  for (int round = 0; round < data_rounds; ++round) {
    for (size_t r : order) {
      if (!((sounded >> r) & 1)) continue;
      wait_offset(bench, line, queue_at[r], "data in region " + std::to_string(r));
      const int frame_tag = tag++ & 0xff;
      HostFrame frame = random_data_frame(bench.random, frame_tag, counts[r], 0, 0, false, kStationNumber[kStationB]);
      frame.descriptor[0] |= 1u << 28;  // map of the tone-map region
      bench.tx[kStationA].push(frame);
      const long queued = bench.now();
      wait_polled(bench, line, [&] { return !bench.bursts[kStationA].empty(); }, 400000);
      if (bench.bursts[kStationA].empty()) {
        bench.fail("data frame " + std::to_string(frame_tag) + " never sent, " + tx_status_text(bench, frame_tag));
      }
      const DacBurst burst = bench.bursts[kStationA].front();
      bench.bursts[kStationA].clear();
      const long on_air = line.offset(burst.start);
      const long expected = expected_start(queued + kWalkCycles, last_end);
      bench.check(std::labs(burst.start - expected) < kAccessSlack,
                  "data frame " + std::to_string(frame_tag) + " on air " + std::to_string(burst.start - queued) +
                      " cycles after its descriptor, expected " + std::to_string(expected - queued));
      last_end = burst.start + burst.cycles;
      bench.check(on_air >= long(region_start[r]) * kUnitCycles && on_air + burst.cycles <= region_end(line, r),
                  "data frame " + std::to_string(frame_tag) + " on air from " + std::to_string(on_air) + " for " +
                      std::to_string(burst.cycles) + " cycles, outside region " + std::to_string(r));

      auto &packets = bench.rx[kStationB].packets;
      wait_polled(bench, line, [&] { return int(packets.size()) >= counts[r]; }, 200000);
      long failed = 0;
      const int arrived = int(packets.size());
      for (int i = 0; i < counts[r] && !packets.empty(); ++i) {
        const RxPacket packet = packets.front();
        packets.pop_front();
        const bool passed = (packet.status & 0x7fff) == status_low(frame_tag, i, rx::PbResult::pass);
        bench.check((packet.status & 0x1fff) == (status_low(frame_tag, i, rx::PbResult::pass) & 0x1fff),
                    "data frame " + std::to_string(frame_tag) + " PB " + std::to_string(i) + ": status " +
                        hex(packet.status) + " names another frame or index");
        if (passed) {
          bench.check(packet.body == frame.bodies[size_t(i)], "data frame " + std::to_string(frame_tag) + " PB " +
                                                                  std::to_string(i) + " passed with another body");
        } else {
          ++failed;
        }
      }
      failed += std::max(0, counts[r] - arrived);  // a PB with no status counts as failed
      packets.clear();
      bench.rx[kStationB].records.clear();
      bench.rx[kStationA].records.clear();
      ++load[r].frames;
      load[r].pbs += counts[r];
      load[r].failed += failed;
      std::fprintf(stderr, "  data frame %d in region %zu: on air from %ld for %ld cycles, %ld of %d PBs failed\n",
                   frame_tag, r, on_air, burst.cycles, failed, counts[r]);
    }
  }
}

// A sends sound frames in every sounded region, B's estimate is checked
// against the model, and B's result becomes A's map for each region. A's
// data frames must then pass at a PB error rate of 10^-2 or less in every
// region, and the region with impulses must get fewer bits than the others.
void loading(Bench &bench, const BenchConfig &config, int average_log2, int margin, int symbols, int rounds,
             int sounded, int data_rounds, int impulse_region) {
  LineWatch line;
  line.line_cycles = long(config.mains_period * kCyclesPerSample);
  const int regions = (1 << int(region_start.size())) - 1;
  std::vector<ToneMap> maps(region_start.size());
  std::vector<RegionLoad> load(region_start.size());
  int tag = 1;
  long last_end = 0;
  {
    SoundModel model(bench, line);
    model.enabled_regions = regions;
    setup_stations(bench, line);
    // Only region-map frames use these entries, and none is sent before
    // its map is loaded
    for (int s = 0; s < kStations; ++s) {
      for (size_t r = 0; r < region_start.size(); ++r) {
        bench.write_ok(s, kRegTmRegion + 4 * uint32_t(r),
                       (1u << 31) | (uint32_t(r) << 16) | uint32_t(region_start[r]));
      }
    }
    model.estimator.set_config(reset_estimator(bench, average_log2, margin, regions));
    sound_regions(bench, line, model, symbols, rounds, sounded, tag, last_end);
    evaluate_regions(bench, line, model, regions, sounded, &maps);
    for (size_t r = 0; r < region_start.size(); ++r) {
      const tonemap::RegionResult result = model.estimator.region(int(r));
      maps[r].rate = CodeRate(result.rate);
      maps[r].gi = 756;
      load[r].bits = result.bits;
      load[r].rate = result.rate;
      if ((sounded >> r) & 1) bench.check(result.full, "region " + std::to_string(r) + " not full after sounding");
    }
  }
  if (bench.failures() > 0) bench.fail("the estimate failed, so no map is loaded");

  load_maps(bench, maps, sounded);
  std::fprintf(stderr, "  maps loaded at line offset %ld\n", line.offset(bench.now()));
  send_data(bench, line, maps, load, sounded, data_rounds, tag, last_end);

  for (size_t r = 0; r < region_start.size(); ++r) {
    if (!((sounded >> r) & 1)) continue;
    std::fprintf(stderr, "  region %zu: %d coded bits a symbol at rate %d, %ld frames, %ld of %ld PBs failed\n", r,
                 load[r].bits, load[r].rate, load[r].frames, load[r].failed, load[r].pbs);
    bench.check(load[r].pbs > 0 && 100 * load[r].failed <= load[r].pbs,
                "region " + std::to_string(r) + ": " + std::to_string(load[r].failed) + " of " +
                    std::to_string(load[r].pbs) + " PBs failed, above 10^-2");
  }
  const size_t hit = size_t(impulse_region);
  if (impulse_region >= 0 && ((sounded >> hit) & 1)) {
    for (size_t r = 0; r < region_start.size(); ++r) {
      if (r == hit || !((sounded >> r) & 1)) continue;
      bench.check(load[hit].bits < load[r].bits, "region " + std::to_string(hit) + " with impulses has " +
                                                     std::to_string(load[hit].bits) + " coded bits a symbol, region " +
                                                     std::to_string(r) + " has " + std::to_string(load[r].bits));
    }
  }
}

// RACES

// The model's state after each update of a region, by the sequence number
// that the update left. Only regions that take no symbols between updates
// are checked against it.
class History {
 public:
  explicit History(const tonemap::Estimator &model) {
    for (int r = 0; r < tonemap::kRegions; ++r) {
      sequence_[size_t(r)] = 2;
      states_[{r, 2}] = model;
    }
  }

  void update(const tonemap::Estimator &model, int mask) {
    for (int r = 0; r < tonemap::kRegions; ++r) {
      if (!((mask >> r) & 1)) continue;
      sequence_[size_t(r)] = (sequence_[size_t(r)] + 2) & 0xff;
      states_[{r, sequence_[size_t(r)]}] = model;
    }
  }

  int sequence(int r) const { return sequence_[size_t(r)]; }

  // The states that a read with sequence number `seq` may show: its own when
  // even, the one before or after the running update when odd.
  std::vector<const tonemap::Estimator *> states(int r, int seq) const {
    std::vector<const tonemap::Estimator *> found;
    for (int s : seq % 2 ? std::vector<int>{(seq + 255) & 0xff, (seq + 1) & 0xff} : std::vector<int>{seq}) {
      const auto it = states_.find({r, s});
      if (it != states_.end()) found.push_back(&it->second);
    }
    return found;
  }

 private:
  std::array<int, tonemap::kRegions> sequence_{};
  std::map<std::pair<int, int>, tonemap::Estimator> states_;
};

struct RegionWords {
  uint32_t a = 0, b = 0, c = 0;
};

struct CarrierRead {
  int region = 0, group = 0;
  uint32_t codes = 0, snr0 = 0, snr1 = 0;
};

RegionWords read_region_words(Bench &bench, int r) {
  RegionWords words;
  words.a = bench.read_ok(kStationB, kRegTmeRegionA + 16 * uint32_t(r));
  words.b = bench.read_ok(kStationB, kRegTmeRegionA + 16 * uint32_t(r) + 4);
  words.c = bench.read_ok(kStationB, kRegTmeRegionA + 16 * uint32_t(r) + 8);
  return words;
}

// The three words of a region read with one sequence number show one update.
// The count and full bits are live and are not compared.
void check_words(Bench &bench, const History &history, int r, const RegionWords &words, long &odd) {
  const int seq = int((words.a >> 16) & 0xff);
  bench.check(int((words.c >> 24) & 0xff) == seq,
              "region " + std::to_string(r) + ": sequence numbers " + hex(words.a) + " and " + hex(words.c) + " differ");
  if (seq % 2) ++odd;
  bool matched = false;
  for (const tonemap::Estimator *state : history.states(r, seq)) {
    const tonemap::RegionResult expected = state->region(r);
    matched |= bool((words.a >> 9) & 1) == expected.evaluated && int((words.a >> 10) & 3) == expected.rate &&
               int(words.b & 0x7fff) == expected.bits && int((words.b >> 16) & 0xfff) == expected.carriers &&
               int(words.c & 0xfffff) == expected.snr_sum;
  }
  bench.check(matched, "region " + std::to_string(r) + " words " + hex(words.a) + " " + hex(words.b) + " " +
                           hex(words.c) + " are no update of sequence number " + std::to_string(seq));
}

tonemap::ReadResponse parse_read(const CarrierRead &read) {
  tonemap::ReadResponse seen;
  seen.rate = int((read.codes >> 20) & 3);
  const uint32_t snr_words[2] = {read.snr0, read.snr1};
  for (int k = 0; k < 4; ++k) {
    seen.lane[size_t(k)].code = int((read.codes >> (4 * k)) & 0xf);
    seen.lane[size_t(k)].seen = (read.codes >> (16 + k)) & 1;
    seen.lane[size_t(k)].snr = int((snr_words[k / 2] >> (16 * (k % 2))) & 0x1ff);
  }
  return seen;
}

void check_read(Bench &bench, const History &history, const CarrierRead &read, long &odd) {
  const int seq = int((read.codes >> 24) & 0xff);
  if (seq % 2) ++odd;
  bool matched = false;
  for (const tonemap::Estimator *state : history.states(read.region, seq)) {
    matched |= state->read(read.region, read.group) == parse_read(read);
  }
  bench.check(matched, "carrier read of region " + std::to_string(read.region) + " group " +
                           std::to_string(read.group) + ": " + hex(read.codes) + " " + hex(read.snr0) + " " +
                           hex(read.snr1) + " is no update of sequence number " + std::to_string(seq));
}

void wait_idle(Bench &bench, LineWatch &line) {
  const bool idle = wait_polled(
      bench, line, [&] { return (bench.read_ok(kStationB, kRegTmeStatus) & 3) == 0; }, 20000);
  if (!idle) bench.fail("estimator busy or carrier read pending after 20,000 cycles");
}

void write_ctrl(Bench &bench, const tonemap::Config &config, int regions) {
  bench.write_ok(kStationB, kRegTmeCtrl,
                 1u | (uint32_t(config.average_log2) << 4) | (uint32_t(config.rate_enable) << 8) |
                     (uint32_t(regions) << 16));
}

CarrierMask notch_mask(Random &random) {
  CarrierMask mask;
  for (int n = 0; n < 6; ++n) {
    const int first = 100 + int(random.below(1080));
    for (int k = first; k < first + 12 + int(random.below(20)) && k < kCarriers; ++k) mask.notched[size_t(k)] = 1;
  }
  return mask;
}

constexpr int kRacePairs = 16;

// Host reads and commands that meet updates of the same region, and a mask
// and band commit that meets partial averages, on B. Every read with an even
// sequence number must show the model's update of that number, and one
// with an odd number the update before or after it.
void races(Bench &bench, const BenchConfig &config) {
  LineWatch line;
  line.line_cycles = long(config.mains_period * kCyclesPerSample);
  SoundModel model(bench, line);
  const int regions = (1 << int(region_start.size())) - 1;
  model.enabled_regions = regions;
  tonemap::Config tme = estimator_config(1, 4);
  model.estimator.set_config(tme);
  setup_stations(bench, line);
  write_estimator(bench, tme, regions);
  History history(model.estimator);
  int tag = 1;
  long last_end = 0;
  long odd_words = 0;
  long odd_reads = 0;
  long same_updates = 0;

  // Region 0 full, region 2 half full
  sound_one(bench, line, model, 0, 2, tag, last_end);
  sound_one(bench, line, model, 2, 1, tag, last_end);
  run_polled(bench, line, 40000);

  // Region words read back to back while an evaluation of their region runs
  std::vector<RegionWords> seen_words;
  bench.write_ok(kStationB, kRegTmeCmd, 1u | (0x05u << 8));
  for (int k = 0; k < 400; ++k) {
    seen_words.push_back(read_region_words(bench, 0));
    if (!(bench.read_ok(kStationB, kRegTmeStatus) & 1) && k > 8) break;
  }
  wait_idle(bench, line);
  model.estimator.evaluate(0x05);
  history.update(model.estimator, 0x05);
  for (const RegionWords &words : seen_words) check_words(bench, history, 0, words, odd_words);
  std::fprintf(stderr, "  %zu reads of region 0 during its evaluation, %ld with an odd sequence number\n",
               seen_words.size(), odd_words);
  bench.check(odd_words > 0, "no region read met the evaluation");

  // Carrier reads of region 2 paired with evaluations and a last clear of
  // it, in both orders, while region 0 takes a sound frame whose beats hold
  // the read port. Region 2 takes no symbol meanwhile.
  bench.write_ok(kStationB, kRegTmeCmd, 0u | (0x01u << 8));
  wait_idle(bench, line);
  model.estimator.clear(0x01);
  history.update(model.estimator, 0x01);
  long pairs = 0;
  sound_one(bench, line, model, 0, 2, tag, last_end, [&](const DacBurst &burst) {
    run_polled(bench, line, std::max(0L, burst.start + 30000 - bench.now()));
    // An evaluation walks only in cycles without beats, so the first pairs
    // last as long as a symbol's beats.
    for (int pair = 0; pair < kRacePairs; ++pair) {
      const bool clear = pair == kRacePairs - 1;
      const int group = 20 + int(bench.random.below(280));
      const uint32_t command = (clear ? 0u : 1u) | (0x04u << 8);
      if (!clear) {
        tme.rate_enable = tme.rate_enable == 7 ? 1 : 7;
        write_ctrl(bench, tme, regions);
        model.estimator.set_config(tme);
      }
      if (pairs % 2 == 0) {
        bench.write_ok(kStationB, kRegTmeRead, 2u | (uint32_t(group) << 16));
        bench.write_ok(kStationB, kRegTmeCmd, command);
      } else {
        bench.write_ok(kStationB, kRegTmeCmd, command);
        bench.write_ok(kStationB, kRegTmeRead, 2u | (uint32_t(group) << 16));
      }
      wait_idle(bench, line);
      CarrierRead read{2, group, bench.read_ok(kStationB, kRegTmeCodes), bench.read_ok(kStationB, kRegTmeSnr0),
                       bench.read_ok(kStationB, kRegTmeSnr1)};
      const tonemap::ReadResponse before = model.estimator.read(2, group);
      if (clear) {
        model.estimator.clear(0x04);
      } else {
        model.estimator.evaluate(0x04);
      }
      history.update(model.estimator, 0x04);
      if (model.estimator.read(2, group) == before) ++same_updates;
      check_read(bench, history, read, odd_reads);
      ++pairs;
    }
  });
  std::fprintf(stderr, "  %ld carrier reads paired with a command on their region, %ld left the read unchanged\n",
               pairs, same_updates);
  bench.check(pairs >= 8 && same_updates < pairs, "too few carrier reads met a command that changed them");
  bench.check(odd_reads == 0, "a carrier read returned an odd sequence number");

  // A mask and band commit at both stations, written while B takes a sound
  // frame for the half-full region 2 and with region 0 full: it takes effect
  // after the frame, and B's host unit then clears all eight regions.
  CarrierMask mask = notch_mask(bench.random);
  mask.band = Band::mhz50;
  for (int s = 0; s < kStations; ++s) {
    for (int w = 0; w < kCarriers / 32; ++w) {
      uint32_t word = 0;
      for (int k = 0; k < 32; ++k) word |= uint32_t(mask.notched[size_t(32 * w + k)] & 1) << k;
      bench.write_ok(s, kRegMaskStage + 4 * uint32_t(w), word);
    }
    bench.write_ok(s, kRegBandStage, uint32_t(mask.band));
  }
  sound_one(bench, line, model, 2, 1, tag, last_end, [&](const DacBurst &burst) {
    run_polled(bench, line, std::max(0L, burst.start + 30000 - bench.now()));
    for (int s = 0; s < kStations; ++s) bench.write_ok(s, kRegTmCommit, 1u << 8);
  });
  for (int s = 0; s < kStations; ++s) {
    const bool committed = wait_polled(
        bench, line, [&] { return !(bench.read_ok(s, kRegTmCommit) & (1u << 31)); }, 200000);
    if (!committed) bench.fail("mask commit of station " + std::to_string(s) + " still pending");
    bench.check(!(bench.read_ok(s, kRegTmCommit) & (1u << 30)), "mask commit refused");
  }
  wait_idle(bench, line);
  bench.check(model.estimator.region(0).full && model.estimator.region(2).count == 1,
              "regions 0 and 2 not full and half full when the mask commit took effect");
  model.estimator.clear(0xff);
  history.update(model.estimator, 0xff);
  model.tables(kStationB, qpsk_map(CodeRate::half, 756), mask);
  for (int r = 0; r < tonemap::kRegions; ++r) {
    const uint32_t a = bench.read_ok(kStationB, kRegTmeRegionA + 16 * uint32_t(r));
    bench.check((a & 0xff) == 0 && int((a >> 16) & 0xff) == history.sequence(r),
                "region " + std::to_string(r) + " after the mask commit: " + hex(a) + ", expected sequence " +
                    std::to_string(history.sequence(r)));
  }

  // New averages on the new mask and band: no notched carrier may read
  sound_one(bench, line, model, 0, 2, tag, last_end);
  sound_one(bench, line, model, 2, 2, tag, last_end);
  run_polled(bench, line, 60000);
  bench.write_ok(kStationB, kRegTmeCmd, 1u | (0x05u << 8));
  wait_idle(bench, line);
  model.estimator.evaluate(0x05);
  history.update(model.estimator, 0x05);
  for (size_t r = 0; r < region_start.size(); ++r) {
    compare_region(bench, model.estimator, int(r), history.sequence(int(r)));
  }
  compare_carriers(bench, model.estimator, 0, history.sequence(0), nullptr, &mask);
  compare_carriers(bench, model.estimator, 2, history.sequence(2), nullptr, &mask);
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
  config.channel.impulses.window_start = double(plusarg(argc, argv, "impulse_from_milli", 380)) / 1000.0;
  config.channel.impulses.window_end = double(plusarg(argc, argv, "impulse_to_milli", 480)) / 1000.0;
  config.channel.impulses.bursts_per_cycle = 4;
  config.channel.impulses.burst_length = 300;
  config.channel.impulses.amplitude = 0.3;

  // Four regions, or two that make the line cycle
  const int region_au = int(plusarg(argc, argv, "region_au", 24));
  data_pb_limit = int(plusarg(argc, argv, "data_pbs", 32));
  if (plusarg(argc, argv, "regions", 4) == 2) {
    region_start = {0, region_au};
    sound_order = {0, 1};
  } else {
    region_start = {0, region_au, 2 * region_au, 3 * region_au};
    if (plusarg(argc, argv, "in_order", 0)) sound_order = {0, 1, 2, 3};
  }

  Bench bench(argc, argv, name.c_str(), config);
  try {
    bench.run(8);
    if (name == "top_tonemap" || name == "top_tonemap_long") {
      estimate(bench, config, int(plusarg(argc, argv, "average_log2", 1)), int(plusarg(argc, argv, "margin", 4)),
               int(plusarg(argc, argv, "symbols", 2)), int(plusarg(argc, argv, "rounds", 1)),
               int(plusarg(argc, argv, "sounded", 15)));
    } else if (name == "top_tonemap_race") {
      races(bench, config);
    } else if (name == "top_tonemap_loading") {
      loading(bench, config, int(plusarg(argc, argv, "average_log2", 3)), int(plusarg(argc, argv, "margin", 0)),
              int(plusarg(argc, argv, "symbols", 2)),
              int(plusarg(argc, argv, "rounds", 4)), int(plusarg(argc, argv, "sounded", 15)),
              int(plusarg(argc, argv, "data_rounds", 1)),
              config.channel.impulses.enabled ? kImpulseRegion : -1);
    } else {
      bench.fail("no test named " + name);
    }
  } catch (const Failure &) {
  }
  return bench.finish();
}
