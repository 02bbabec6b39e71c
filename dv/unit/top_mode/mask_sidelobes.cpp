// Correlation sidelobes of the SYNCP reference and frames through the synchronizer model under each sample run's mask.
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <vector>

#include "mask_frames.h"
#include "mode_plan.h"
#include "nks_model_sync.h"

using namespace nks;
using namespace nks::modes;

namespace {

constexpr double kDetectRatio = 32;  // DETECT_RATIO
constexpr int kOldPeakSpan = 8;      // PEAK_SPAN before it took the whole period
constexpr double kNoiseDb = 10;      // noise below the masked SYNCP, with the three taps

}  // namespace

// Every masked run sends one sound PPDU under its mask over the ideal channel
// without noise and one over three taps with noise, each at a channel gain
// from -20 to +10 dB, into the synchronizer model with the mask committed.
// +full=1 takes every run of the whole product instead of the sample.
// Exits 1 if a frame is not found.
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
  int frames = 0;
  int lost = 0;
  int off_peak = 0;  // frames detected more than 8 samples from the peak
  std::map<long, int> detect_lags;
  std::map<int, int> sidelobe_lags;
  for (size_t slot = 0; slot < runs.size(); ++slot) {
    const int run = runs[slot];
    const PlanRun &settings = plan.runs[size_t(run)];
    if (settings.notches == 0) continue;
    ++masked;
    selftest::Random random(1000 + uint64_t(run + 1));
    const CarrierMask mask = run_mask(random, settings.band, settings.notches);
    const maskfig::Sidelobe lobe = maskfig::sidelobes(mask, kDetectRatio);
    for (int lag : lobe.above) ++sidelobe_lags[lag];
    above += lobe.above.empty() ? 0 : 1;

    const TxResult tx = maskfig::masked_sound(mask);
    const double rms = maskfig::syncp_rms(tx);
    std::string outcome;
    for (int trial = 0; trial < 2; ++trial) {
      maskfig::FrameSetup setup;
      setup.seed = uint64_t(run + 1) * 4 + uint64_t(trial);
      setup.level_db = -20.0 + 30.0 * random.uniform();
      setup.lead = 4000 + long(random.below(4000));
      setup.taps = trial == 1;
      setup.noise_rms = trial == 1 ? rms * std::pow(10.0, (setup.level_db - kNoiseDb) / 20.0) : 0.0;
      const maskfig::FrameResult result = maskfig::run_frame(tx, mask, setup);
      ++frames;
      if (!result.found) {
        ++lost;
        outcome += trial == 0 ? ", clean frame lost" : ", noisy frame lost";
        continue;
      }
      const long lag = result.detect_to_peak;
      if (lag > kOldPeakSpan - 1) {
        ++off_peak;
        const long from_aligned = lag > 256 ? 512 - lag : -lag;
        ++detect_lags[from_aligned];
        outcome += ", detected at lag " + std::to_string(from_aligned);
      }
    }

    int kept = sync::syncp_kept(sync::syncp_keep(mask));
    if (!full) std::printf("sample run %2zu, ", slot + 1);
    std::printf("full run %4d: %s, %-14s %4zu used, %3d of 144 SYNCP kept, D %d, peak X^2/E2 %6.1f, "
                "largest positive sidelobe %5.1f at lag %4d%s%s\n",
                run + 1, settings.band == Band::mhz50 ? "50 MHz" : "30 MHz", notch_name(settings.notches),
                used_carriers(mask).size(), kept, sync::syncp_level(mask), lobe.peak, lobe.largest, lobe.lag,
                lobe.above.empty() ? "" : ", above DETECT_RATIO", outcome.c_str());
  }
  std::printf("%d of %d masked runs have a positive sidelobe at or above DETECT_RATIO\n", above, masked);
  std::printf("sidelobe lags at or above DETECT_RATIO (lag: runs):");
  for (const auto &[lag, count] : sidelobe_lags) std::printf(" %d: %d", lag, count);
  std::printf("\n%d of %d frames found, %d detected more than %d samples from the peak\n", frames - lost, frames,
              off_peak, kOldPeakSpan - 1);
  std::printf("detections more than %d samples from the peak, by lag from the nearest aligned sample "
              "(lag: frames):", kOldPeakSpan - 1);
  for (const auto &[lag, count] : detect_lags) std::printf(" %ld: %d", lag, count);
  std::printf("\n");
  return masked > 0 && lost == 0 ? 0 : 1;
}
