// Mode settings, the pairwise plan and the full product, shared by the model and loopback tests.
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "nks_model.h"
#include "tx_selftest.h"

namespace nks::modes {

using nks::selftest::Random;

// FACTORS

constexpr int kPlanSeed = 7;
constexpr int kGuardIntervals[4] = {556, 756, 4712, 1500};
constexpr int kMapKinds = 10;     // codes 1 to 8 on every carrier, random loading, one carrier
constexpr int kRandomMap = 8;
constexpr int kSingleMap = 9;
constexpr int kSingleCarrierCode = 8;
constexpr int kNotchKinds = 3;    // none, a few random notches, many notches
constexpr int kNotchesMany = 2;
constexpr int kExactUsed = 1088;  // 2U = 2,176 coded bits of a 136-octet PB at rate 1/2

enum Factor { kSize, kRate, kRobo, kGi, kMap, kBand, kNotch, kFactors };
constexpr int kLevels[kFactors] = {2, 3, 4, 4, kMapKinds, 2, kNotchKinds};
constexpr const char *kFactorNames[kFactors] = {"size", "rate", "robo", "gi", "map", "band", "notch"};

struct FrameSetting {
  PbSize size = PbSize::small;  // of a frame with ROBO off
  CodeRate rate = CodeRate::half;
  Robo robo = Robo::off;
  int gi = 756;  // the map's GI, or ROBO_GI for a ROBO frame
  int map = 2;   // map kind, unused in ROBO frames
  int pbs = 1;
  Band band = Band::mhz30;
  int notches = 0;
  int pad = -1;  // a corner case's need: 1 pad bits in the last symbol, 0 none

  PbSize pb_size() const { return robo == Robo::off ? size : robo_pb_size(robo); }
  bool top_mode() const { return robo == Robo::off && map == 7 && rate == CodeRate::r8_9; }

  // Level of each factor, -1 where a ROBO frame has none.
  std::vector<int> levels() const {
    const bool robo_on = robo != Robo::off;
    int gi_level = 0;
    for (int k = 0; k < 4; ++k) gi_level = kGuardIntervals[k] == gi ? k : gi_level;
    return {robo_on ? int(robo_pb_size(robo)) - 1 : int(size) - 1,
            robo_on ? -1 : int(rate),
            int(robo),
            gi_level,
            robo_on ? -1 : map,
            int(band),
            notches};
  }
};

inline std::string map_text(int map) {
  static const char *kCodes[8] = {"BPSK", "QPSK", "8-QAM", "16-QAM", "64-QAM", "256-QAM", "1024-QAM", "4096-QAM"};
  if (map < 8) return kCodes[map];
  return map == kRandomMap ? "random loading" : "one carrier at 4096-QAM";
}

inline const char *notch_name(int notches) {
  return notches == 0 ? "no notch" : notches == 1 ? "random notches" : "many notches";
}

inline std::string setting_text(const FrameSetting &s) {
  static const char *kRates[3] = {"1/2", "16/21", "8/9"};
  static const char *kRoboModes[4] = {"ROBO off", "MINI-ROBO", "ROBO", "HS-ROBO"};
  std::string text = std::to_string(geometry(s.pb_size(), CodeRate::half).octets) + " octets, ";
  if (s.robo == Robo::off) {
    text += std::string(kRates[int(s.rate)]) + ", " + map_text(s.map);
  } else {
    text += kRoboModes[int(s.robo)];
  }
  text += ", GI " + std::to_string(s.gi) + ", " + std::to_string(s.pbs) + " PB" + (s.pbs > 1 ? "s" : "");
  return text;
}

inline std::string level_text(int factor, int level) {
  static const char *kRates[3] = {"1/2", "16/21", "8/9"};
  static const char *kRoboModes[4] = {"off", "MINI-ROBO", "ROBO", "HS-ROBO"};
  switch (factor) {
    case kSize: return level == 0 ? "136" : "520";
    case kRate: return kRates[level];
    case kRobo: return kRoboModes[level];
    case kGi: return "GI " + std::to_string(kGuardIntervals[level]);
    case kMap: return map_text(level);
    case kBand: return level ? "50 MHz" : "30 MHz";
    default: return notch_name(level);
  }
}

// MASKS AND MAPS

// Random notches stay inside the 30 MHz band. Many notches take about a
// third of the band in 12 runs, with one at each end of the used carriers.
inline CarrierMask run_mask(Random &random, Band band, int notches) {
  CarrierMask mask;
  mask.band = band;
  const int last = band == Band::mhz50 ? kLastCarrier50 : kLastCarrier30;
  const int count = notches == 0 ? 0 : notches == 1 ? 3 : 12;
  for (int notch = 0; notch < count; ++notch) {
    const int width = 1 + int(random.below(notches == 1 ? 60 : 50));
    int first = kFirstCarrier + int(random.below(uint32_t(last - kFirstCarrier - width)));
    if (notches == kNotchesMany && notch == 0) first = kFirstCarrier;
    if (notches == kNotchesMany && notch == 1) first = last + 1 - width;
    for (int k = first; k < first + width; ++k) mask.notched[size_t(k)] = 1;
  }
  return mask;
}

// A 30 MHz mask with exactly kExactUsed used carriers.
inline CarrierMask exact_mask(Random &random) {
  CarrierMask mask;
  int to_notch = kLastCarrier30 - kFirstCarrier + 1 - kExactUsed;
  while (to_notch > 0) {
    const int k = kFirstCarrier + int(random.below(kLastCarrier30 - kFirstCarrier + 1));
    if (!mask.notched[size_t(k)]) {
      mask.notched[size_t(k)] = 1;
      --to_notch;
    }
  }
  return mask;
}

inline ToneMap uniform_map(ToneCode code, CodeRate rate, int gi) {
  ToneMap map;
  map.rate = rate;
  map.gi = gi;
  map.code.fill(uint8_t(code));
  return map;
}

// The map of a frame. Random loading draws codes 0 to 8 on every carrier, and
// the single loaded carrier is a used one drawn at random.
inline ToneMap frame_map(Random &random, const FrameSetting &s, const CarrierMask &mask) {
  if (s.robo != Robo::off) return uniform_map(ToneCode::qpsk, CodeRate::half, 756);
  ToneMap map = uniform_map(ToneCode(s.map < 8 ? s.map + 1 : 0), s.rate, s.gi);
  if (s.map == kRandomMap) {
    for (auto &code : map.code) code = uint8_t(random.below(9));
  } else if (s.map == kSingleMap) {
    const std::vector<int> used = used_carriers(mask);
    map.code[size_t(used[random.below(uint32_t(used.size()))])] = uint8_t(kSingleCarrierCode);
  }
  return map;
}

// Payload symbols of a frame on a nominal carrier count, for planning only.
inline long planned_symbols(const FrameSetting &s) {
  static const double kBits[10] = {1, 2, 3, 4, 6, 8, 10, 12, 5.1, 0};
  const double carriers = s.band == Band::mhz50 ? 1900 : 1100;
  const double bits = s.robo != Robo::off ? 2 * carriers : s.map == kSingleMap ? 12 : kBits[s.map] * carriers;
  const double coded = s.pbs * pb_coded_bits(s.pb_size(), s.rate, s.robo);
  return long(coded / bits) + 1;
}

inline long planned_samples(const FrameSetting &s) {
  return ppdu_samples(756, int(planned_symbols(s)), s.gi);
}

// THE PLAN

struct PlanRun {
  Band band = Band::mhz30;
  int notches = 0;
  std::vector<FrameSetting> frames;
  std::vector<std::string> pairs;  // pairs first covered by this run
};

struct Plan {
  std::vector<PlanRun> runs;
  long pairs = 0;
};

// Every valid combination of the factors. ROBO frames take their mode's PB
// size at rate 1/2 and ignore the map.
inline std::vector<FrameSetting> all_settings(bool with_single) {
  std::vector<FrameSetting> all;
  for (int band = 0; band < 2; ++band) {
    for (int notches = 0; notches < kNotchKinds; ++notches) {
      for (int gi : kGuardIntervals) {
        for (int robo = 0; robo < 4; ++robo) {
          FrameSetting s;
          s.band = Band(band);
          s.notches = notches;
          s.gi = gi;
          s.robo = Robo(robo);
          if (s.robo != Robo::off) {
            all.push_back(s);
            continue;
          }
          for (int size = 1; size <= 2; ++size) {
            for (int rate = 0; rate < 3; ++rate) {
              for (int map = 0; map < kMapKinds; ++map) {
                if (map == kSingleMap && !with_single) continue;
                s.size = PbSize(size);
                s.rate = CodeRate(rate);
                s.map = map;
                all.push_back(s);
              }
            }
          }
        }
      }
    }
  }
  return all;
}

using Pair = std::pair<std::pair<int, int>, std::pair<int, int>>;

inline std::vector<Pair> setting_pairs(const FrameSetting &s) {
  std::vector<Pair> pairs;
  const std::vector<int> level = s.levels();
  for (int a = 0; a < kFactors; ++a) {
    for (int b = a + 1; b < kFactors; ++b) {
      if (level[size_t(a)] >= 0 && level[size_t(b)] >= 0) {
        pairs.push_back({{a, level[size_t(a)]}, {b, level[size_t(b)]}});
      }
    }
  }
  return pairs;
}

inline std::string pair_text(const Pair &pair) {
  return level_text(pair.first.first, pair.first.second) + " with " + level_text(pair.second.first, pair.second.second);
}

// Cycles between two frames of a run: the last records, the map writes and
// BIFS. The plan weighs a frame by its air time plus this gap.
constexpr long kFrameGap = 25000;
constexpr long kRunSamples = 120000;  // planned air time of a run

inline long frame_cost(const FrameSetting &s) { return kCyclesPerSample * planned_samples(s) + kFrameGap; }

// Greedy covering array: each step takes the combination that covers the
// most pairs not yet covered per cycle of its frame, the cheaper one on a tie,
// then the first in an order shuffled from `seed`. Frames of one band and mask
// are packed into runs of at most `budget` planned samples, and 4096-QAM
// frames at rate 8/9 get runs of their own.
inline Plan pairwise_plan(uint64_t seed, long budget = kRunSamples) {
  std::vector<FrameSetting> candidates = all_settings(false);
  Random random(seed);
  for (size_t k = candidates.size(); k > 1; --k) std::swap(candidates[k - 1], candidates[random.below(uint32_t(k))]);

  std::set<Pair> needed;
  for (const FrameSetting &s : candidates) {
    for (const Pair &pair : setting_pairs(s)) needed.insert(pair);
  }
  Plan plan;
  plan.pairs = long(needed.size());

  std::vector<std::pair<FrameSetting, std::vector<Pair>>> chosen;
  while (!needed.empty()) {
    int best = -1;
    long best_count = 0;
    long best_cost = 1;
    for (size_t c = 0; c < candidates.size(); ++c) {
      long count = 0;
      for (const Pair &pair : setting_pairs(candidates[c])) count += needed.count(pair) ? 1 : 0;
      const long cost = frame_cost(candidates[c]);
      if (count > 0 && (best < 0 || count * best_cost > best_count * cost ||
                        (count * best_cost == best_count * cost && cost < best_cost))) {
        best = int(c);
        best_count = count;
        best_cost = cost;
      }
    }
    std::vector<Pair> covered;
    for (const Pair &pair : setting_pairs(candidates[size_t(best)])) {
      if (needed.erase(pair)) covered.push_back(pair);
    }
    chosen.push_back({candidates[size_t(best)], covered});
  }

  // Pack into runs, longest frames first
  std::stable_sort(chosen.begin(), chosen.end(), [](const auto &a, const auto &b) {
    return planned_samples(a.first) > planned_samples(b.first);
  });
  for (int top = 0; top < 2; ++top) {
    for (int band = 0; band < 2; ++band) {
      for (int notches = 0; notches < kNotchKinds; ++notches) {
        std::vector<PlanRun> group;
        std::vector<long> filled;
        for (const auto &entry : chosen) {
          const FrameSetting &s = entry.first;
          if (int(s.band) != band || s.notches != notches || int(s.top_mode()) != top) continue;
          size_t r = 0;
          while (r < group.size() && filled[r] + planned_samples(s) > budget) ++r;
          if (r == group.size()) {
            group.emplace_back();
            group.back().band = Band(band);
            group.back().notches = notches;
            filled.push_back(0);
          }
          group[r].frames.push_back(s);
          filled[r] += planned_samples(s);
          for (const Pair &pair : entry.second) group[r].pairs.push_back(pair_text(pair));
        }
        for (const PlanRun &run : group) plan.runs.push_back(run);
      }
    }
  }
  return plan;
}

// Runs of the plan whose frames are all or none of the top mode.
inline std::vector<int> plan_runs(const Plan &plan, bool top_mode) {
  std::vector<int> runs;
  for (size_t r = 0; r < plan.runs.size(); ++r) {
    if (plan.runs[r].frames.front().top_mode() == top_mode) runs.push_back(int(r));
  }
  return runs;
}

// The whole product, one frame a run.
inline Plan full_plan() {
  Plan plan;
  for (const FrameSetting &s : all_settings(true)) {
    PlanRun run;
    run.band = s.band;
    run.notches = s.notches;
    run.frames.push_back(s);
    plan.runs.push_back(run);
  }
  return plan;
}

// THE SAMPLE

constexpr uint64_t kSampleSeed = 23;
constexpr int kSampleRuns = 48;
constexpr int kSampleRoboRuns = 4;  // of each ROBO mode

// A fixed random sample of the whole product, as run numbers of full_plan()
// from 0. The map with one loaded carrier is left out, because its frames
// take 102 to about 700 payload symbols. Each factor's levels are spread
// evenly over the runs and shuffled on their own, so every level appears:
// the ROBO modes in kSampleRoboRuns runs each, PB size, rate and map evenly
// over the runs with ROBO off, and GI, band and notches over all runs. A
// draw that repeats a combination is drawn again from the same generator.
inline std::vector<int> sample_runs(uint64_t seed, int count) {
  const std::vector<FrameSetting> all = all_settings(true);
  Random random(seed);
  const auto spread = [&](int levels, int size, int first) {
    std::vector<int> values(size_t(size), 0);
    for (int k = 0; k < size; ++k) values[size_t(k)] = first + k % levels;
    for (size_t k = values.size(); k > 1; --k) std::swap(values[k - 1], values[random.below(uint32_t(k))]);
    return values;
  };
  const int off = count - 3 * kSampleRoboRuns;
  for (;;) {
    std::vector<int> robo(size_t(off), 0);
    for (int mode = 1; mode <= 3; ++mode) robo.insert(robo.end(), size_t(kSampleRoboRuns), mode);
    for (size_t k = robo.size(); k > 1; --k) std::swap(robo[k - 1], robo[random.below(uint32_t(k))]);
    const std::vector<int> size = spread(2, off, 1);
    const std::vector<int> rate = spread(3, off, 0);
    const std::vector<int> map = spread(kSingleMap, off, 0);
    const std::vector<int> gi = spread(4, count, 0);
    const std::vector<int> band = spread(2, count, 0);
    const std::vector<int> notches = spread(kNotchKinds, count, 0);

    std::vector<int> runs;
    int next_off = 0;
    for (int k = 0; k < count; ++k) {
      FrameSetting s;
      s.robo = Robo(robo[size_t(k)]);
      if (s.robo == Robo::off) {
        s.size = PbSize(size[size_t(next_off)]);
        s.rate = CodeRate(rate[size_t(next_off)]);
        s.map = map[size_t(next_off)];
        ++next_off;
      }
      s.gi = kGuardIntervals[gi[size_t(k)]];
      s.band = Band(band[size_t(k)]);
      s.notches = notches[size_t(k)];
      for (size_t r = 0; r < all.size(); ++r) {
        if (all[r].levels() == s.levels()) runs.push_back(int(r));
      }
    }
    const std::set<int> distinct(runs.begin(), runs.end());
    if (int(distinct.size()) == count && int(runs.size()) == count) return runs;
  }
}

inline void print_run(const Plan &plan, int index) {
  const PlanRun &run = plan.runs[size_t(index)];
  std::fprintf(stderr, "  run %d of %zu: %s, %s\n", index + 1, plan.runs.size(),
               run.band == Band::mhz50 ? "50 MHz" : "30 MHz", notch_name(run.notches));
  for (const FrameSetting &s : run.frames) {
    const long symbols = planned_symbols(s);
    std::fprintf(stderr, "    frame: %s, about %ld payload symbol%s and %ld cycles on air\n", setting_text(s).c_str(),
                 symbols, symbols == 1 ? "" : "s", kCyclesPerSample * planned_samples(s));
  }
  if (!run.pairs.empty()) {
    std::fprintf(stderr, "    first covers %zu pairs:", run.pairs.size());
    for (const std::string &pair : run.pairs) std::fprintf(stderr, " [%s]", pair.c_str());
    std::fprintf(stderr, "\n");
  }
}

inline void print_plan(const Plan &plan) {
  std::fprintf(stderr, "%zu runs cover %ld pairs\n", plan.runs.size(), plan.pairs);
  for (size_t r = 0; r < plan.runs.size(); ++r) print_run(plan, int(r));
}

}  // namespace nks::modes
