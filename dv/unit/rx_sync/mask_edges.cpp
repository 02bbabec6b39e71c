// Frames under notch masks at the edges of the commit limits, through the synchronizer model.

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "figures.h"
#include "mask_frames.h"
#include "nks_model.h"
#include "nks_model_sync.h"
#include "tx_selftest.h"

using namespace nks;
using nks::selftest::Random;

namespace {

constexpr int kSyncpMin = 18;   // SYNCP_MIN
constexpr int kProbeFloor = 16; // PROBE_FLOOR

struct EdgeMask {
  std::string name;
  std::vector<bool> kept;
};

std::vector<EdgeMask> edge_masks(Random &random, int random_masks) {
  std::vector<EdgeMask> masks;
  masks.push_back({"block of 18, low end", maskfig::runs_kept(18, 144, 1, kFirstSyncpM)});
  masks.push_back({"block of 18, high end", maskfig::runs_kept(18, 144, 1, kLastSyncpM - 17)});
  // Runs of r spread over the band and packed from its low end, U from 16 up
  for (int run : {3, 4, 6, 10, 18}) {
    const int least = (kProbeFloor + run - 3) / (run - 2);
    for (int runs = least; runs < least + 4; ++runs) {
      const int spread = 144 / runs;
      if (spread < run + 1) continue;
      const std::string label = std::to_string(runs) + " runs of " + std::to_string(run);
      masks.push_back({label + " every " + std::to_string(spread), maskfig::runs_kept(run, spread, runs)});
      if (spread != run + 1) {
        masks.push_back({label + " every " + std::to_string(run + 1), maskfig::runs_kept(run, run + 1, runs)});
      }
    }
  }
  masks.push_back({"alternate blocks of four", maskfig::runs_kept(4, 8, 18)});
  masks.push_back({"five kept pairs", maskfig::runs_kept(2, 28, 5, 12)});
  // Random runs of notched SYNCP carriers down to a drawn K, keeping both limits
  for (int r = 0; r < random_masks; ++r) {
    const int target = kSyncpMin + int(random.below(60));
    std::vector<bool> kept(144, true);
    for (int tries = 0; tries < 2000; ++tries) {
      std::vector<bool> next = kept;
      const int width = 1 + int(random.below(12));
      const int first = int(random.below(144));
      for (int i = first; i < std::min(144, first + width); ++i) next[size_t(i)] = false;
      const sync::SyncpKeep set = sync::syncp_keep(maskfig::syncp_only_mask(Band::mhz30, next));
      if (sync::syncp_kept(set) < kSyncpMin || sync::probe_usable(set) < kProbeFloor) continue;
      kept = next;
      if (sync::syncp_kept(set) <= target) break;
    }
    masks.push_back({"random " + std::to_string(r + 1), kept});
  }
  return masks;
}

struct Tally {
  int frames = 0;
  int found = 0;
  int found_kind[3] = {};
  int off_peak = 0;
  int mistimed = 0;  // a frame established, F more than 24 samples off
  int erased = 0;
  long clipped = 0;
  double highest = 0;
  int erased_without = 0;  // with D held at 0
  long clipped_without = 0;
  double highest_without = 0;
};

}  // namespace

// Each mask notches SYNCP carriers only, the largest excess of used over SYNCP
// carriers for its kept set. Per band, +frames sound PPDUs of each kind: no
// noise over the ideal channel, noise +snr dB below the masked SYNCP over three
// taps, and noise +reset_snr dB below the reset mask's SYNCP over three taps, at
// channel gains from -20 to +10 dB, with D on syncp_level. The same frames with
// D held at 0 give the last columns. Exits 1 if a frame of an accepted mask
// without noise or at the masked SNR is not found, or a window of one is
// erased, with D.
int main(int argc, char **argv) {
  const uint64_t seed = uint64_t(argument(argc, argv, "seed", 1));
  const int per_kind = int(argument(argc, argv, "frames", 4));
  const double snr_db = argument(argc, argv, "snr", 10);
  const double reset_snr_db = argument(argc, argv, "reset_snr", 5);
  const int random_masks = int(argument(argc, argv, "random", 10));
  const bool verbose = argument(argc, argv, "verbose", 0) != 0;
  Random random(seed);
  const std::vector<EdgeMask> masks = edge_masks(random, random_masks);
  const double reset_rms = kSyncpRms;

  std::printf("levels against the impulse threshold over 16 samples; frames found of each kind "
              "(no noise, masked SNR, reset SNR) with D, then erased windows, clipped samples and highest s with D "
              "and with D held at 0\n");
  std::printf("%-34s %-6s %3s %3s %5s %2s %-16s %-8s %4s %4s %6s %6s %7s %6s %6s %7s\n", "mask", "band", "K", "U", "N",
              "D", "sidelobe", "found", "far", "off", "erased", "clip", "s dB", "erased", "clip", "s dB");
  int failures = 0;
  int total[3] = {};
  int found[3] = {};
  int mistimed = 0;
  int erased_pairs = 0;
  int erased_pairs_without = 0;
  double highest = 0;
  for (const EdgeMask &edge : masks) {
    for (Band band : {Band::mhz30, Band::mhz50}) {
      const CarrierMask mask = maskfig::syncp_only_mask(band, edge.kept);
      const sync::SyncpKeep set = sync::syncp_keep(mask);
      const int kept = sync::syncp_kept(set);
      const int usable = sync::probe_usable(set);
      const bool accepted = kept >= kSyncpMin && usable >= kProbeFloor;
      const maskfig::Sidelobe lobe = maskfig::sidelobes(mask);
      const TxResult tx = maskfig::masked_sound(mask);
      const double rms = maskfig::syncp_rms(tx);
      Tally tally;
      for (int kind = 0; kind < 3; ++kind) {
        for (int f = 0; f < per_kind; ++f) {
          maskfig::FrameSetup setup;
          setup.seed = random.next();
          setup.level_db = -20.0 + 30.0 * random.uniform();
          setup.lead = 4000 + long(random.below(4000));
          setup.taps = kind > 0;
          const double gain = std::pow(10.0, setup.level_db / 20.0);
          if (kind == 1) setup.noise_rms = gain * rms * std::pow(10.0, -snr_db / 20.0);
          if (kind == 2) setup.noise_rms = gain * reset_rms * std::pow(10.0, -reset_snr_db / 20.0);
          const maskfig::FrameResult with = maskfig::run_frame(tx, mask, setup);
          if (verbose && !with.found) {
            std::printf("  lost: %s, %s, kind %d, level %.1f dB:%s\n", edge.name.c_str(),
                        band == Band::mhz50 ? "50 MHz" : "30 MHz", kind, setup.level_db, with.story.c_str());
          }
          setup.with_level = false;
          const maskfig::FrameResult without = maskfig::run_frame(tx, mask, setup);
          ++tally.frames;
          tally.found += with.found ? 1 : 0;
          tally.found_kind[kind] += with.found ? 1 : 0;
          tally.off_peak += with.found && with.detect_to_peak > 7 ? 1 : 0;
          tally.mistimed += !with.found && with.frames > 0 ? 1 : 0;
          tally.erased += with.erased;
          tally.clipped += with.clipped;
          tally.highest = std::max(tally.highest, with.highest);
          tally.erased_without += without.erased;
          tally.clipped_without += without.clipped;
          tally.highest_without = std::max(tally.highest_without, without.highest);
        }
      }
      // Noise against the reset mask's SYNCP is a sensitivity figure, not a pass mark
      const bool passed = tally.found_kind[0] == per_kind && tally.found_kind[1] == per_kind && tally.erased == 0;
      if (accepted) {
        failures += passed ? 0 : 1;
        for (int kind = 0; kind < 3; ++kind) {
          total[kind] += per_kind;
          found[kind] += tally.found_kind[kind];
        }
        mistimed += tally.mistimed;
        erased_pairs += tally.erased > 0 ? 1 : 0;
        erased_pairs_without += tally.erased_without > 0 ? 1 : 0;
        highest = std::max(highest, tally.highest);
      }
      char found_text[32];
      std::snprintf(found_text, sizeof found_text, "%d %d %d", tally.found_kind[0], tally.found_kind[1],
                    tally.found_kind[2]);
      char lobe_text[32];
      std::snprintf(lobe_text, sizeof lobe_text, "%.1f at %d", lobe.largest, lobe.lag);
      std::printf("%-34s %-6s %3d %3d %5zu %2d %-16s %-8s %4d %4d %6d %6ld %+7.2f %6d %6ld %+7.2f%s\n",
                  edge.name.c_str(), band == Band::mhz50 ? "50 MHz" : "30 MHz", kept, usable,
                  used_carriers(mask).size(), sync::syncp_level(mask), lobe_text, found_text,
                  tally.off_peak, tally.mistimed, tally.erased, tally.clipped,
                  maskfig::db(tally.highest / maskfig::kImpulseThreshold), tally.erased_without, tally.clipped_without,
                  maskfig::db(tally.highest_without / maskfig::kImpulseThreshold), accepted ? "" : "  (refused)");
      std::fflush(stdout);
    }
  }
  std::printf("noise %.1f dB below the masked SYNCP, and %.1f dB below the reset mask's SYNCP\n", snr_db,
              reset_snr_db);
  std::printf("accepted masks: %d of %d frames found without noise, %d of %d at the masked SNR, %d of %d at the "
              "reset SNR, %d frames established more than 24 samples off\n",
              found[0], total[0], found[1], total[1], found[2], total[2], mistimed);
  std::printf("accepted masks: windows erased under %d mask and band pairs with D and %d with D held at 0, highest s "
              "%+.2f dB against the threshold with D\n", erased_pairs, erased_pairs_without,
              maskfig::db(highest / maskfig::kImpulseThreshold));
  std::printf("%d accepted mask and band pairs lost a frame without noise or at the masked SNR, or erased a window\n",
              failures);
  return failures == 0 ? 0 : 1;
}
