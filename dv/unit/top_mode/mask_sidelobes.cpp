// Correlation sidelobes of the SYNCP reference under each sample run's mask.
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "mode_plan.h"
#include "nks_model_sync.h"

using namespace nks;
using namespace nks::modes;

namespace {

constexpr double kDetectRatio = 32;  // DETECT_RATIO
constexpr int kPeakSpan = 8;         // PEAK_SPAN

}  // namespace

// A detection that fires on a positive sidelobe more than PEAK_SPAN samples
// before the aligned sample locks the period phase there. The clean preamble
// gives X = 2 * sum(p[i + lag] * sign(p[i])) over the period p, and E2 = 2 * sum(p^2).
// +full=1 takes every run of the whole product instead of the sample.
int main(int argc, char **argv) {
  const Plan plan = full_plan();
  std::vector<int> runs = sample_runs(kSampleSeed, kSampleRuns);
  const bool full = argc > 1 && std::string(argv[1]) == "+full=1";
  if (full) {
    runs.clear();
    for (size_t run = 0; run < plan.runs.size(); ++run) runs.push_back(int(run));
  }
  int above = 0;
  int masked = 0;
  for (size_t slot = 0; slot < runs.size(); ++slot) {
    const int run = runs[slot];
    const PlanRun &settings = plan.runs[size_t(run)];
    if (settings.notches == 0) continue;
    ++masked;
    selftest::Random random(1000 + uint64_t(run + 1));
    const CarrierMask mask = run_mask(random, settings.band, settings.notches);
    const std::vector<int32_t> period = syncp_period(mask);

    double energy = 0;
    for (int i = 0; i < kShortSymbol; ++i) energy += double(period[size_t(i)]) * period[size_t(i)];
    double peak = 0;
    double largest = 0;
    int largest_lag = 0;
    for (int lag = -kShortSymbol / 2; lag <= 0; ++lag) {
      double x = 0;
      for (int i = 0; i < kShortSymbol; ++i) {
        const int32_t shifted = period[size_t((i + lag + kShortSymbol) % kShortSymbol)];
        x += period[size_t(i)] < 0 ? -shifted : shifted;
      }
      const double ratio = 4 * x * x / (2 * energy);
      if (lag == 0) peak = ratio;
      if (lag < -kPeakSpan && x > 0 && ratio > largest) {
        largest = ratio;
        largest_lag = lag;
      }
    }

    int kept = 0;
    for (uint8_t k : sync::syncp_keep(mask)) kept += k;
    const bool detects = largest >= kDetectRatio;
    above += detects ? 1 : 0;
    if (!full) std::printf("sample run %2zu, ", slot + 1);
    std::printf("full run %4d: %s, %-14s %4zu used, %3d of 144 SYNCP kept, peak X^2/E2 %6.1f, "
                "largest sidelobe before it %5.1f at lag %4d%s\n",
                run + 1, settings.band == Band::mhz50 ? "50 MHz" : "30 MHz", notch_name(settings.notches),
                used_carriers(mask).size(), kept, peak, largest, largest_lag,
                detects ? ", above DETECT_RATIO" : "");
  }
  std::printf("%d of %d masked runs have a sidelobe above DETECT_RATIO outside PEAK_SPAN\n", above, masked);
  return masked > 0 ? 0 : 1;
}
