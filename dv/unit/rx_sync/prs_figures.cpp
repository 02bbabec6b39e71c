// PRS figures of the synchronizer model under notch masks: the probe alone on
// noise and on tones, and whole priority slots with and without a PRS.

#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "afe_model.h"
#include "channel_model.h"
#include "figures.h"
#include "nks_model.h"
#include "nks_model_sync.h"

namespace {

constexpr long kSlot = 3584;
constexpr int kCodeRms = 256;  // ADC RMS at the AGC target

// MASKS
struct NamedMask {
  std::string name;
  nks::CarrierMask mask;
};

void notch_syncp(nks::CarrierMask &mask, int m) { mask.notched[size_t(8 * m)] = 1; }

std::vector<NamedMask> masks() {
  std::vector<NamedMask> out;
  out.push_back({"none", nks::CarrierMask{}});

  nks::CarrierMask isolated;
  for (int i = 0; i < 12; ++i) notch_syncp(isolated, nks::kFirstSyncpM + 5 + 12 * i);
  out.push_back({"12 isolated", isolated});

  for (int every : {8, 6, 4}) {
    nks::CarrierMask dense;
    for (int m = nks::kFirstSyncpM; m <= nks::kLastSyncpM; m += every) notch_syncp(dense, m);
    out.push_back({"every " + std::to_string(every) + "th", dense});
  }

  // The masks of the top_review_mask_* runs
  for (bool odd : {true, false}) {
    nks::CarrierMask blocks;
    for (int m = nks::kFirstSyncpM; m <= nks::kLastSyncpM; ++m) {
      if ((((m - nks::kFirstSyncpM) / 4) % 2 == 1) == odd) notch_syncp(blocks, m);
    }
    out.push_back({odd ? "blocks, first kept" : "blocks, first notched", blocks});
  }
  for (bool upper : {true, false}) {
    nks::CarrierMask half;
    const int first = upper ? nks::kFirstCarrier : 652;
    const int last = upper ? 651 : nks::kLastCarrier30;
    for (int k = first; k <= last; ++k) half.notched[size_t(k)] = 1;
    out.push_back({upper ? "upper half kept" : "lower half kept", half});
  }
  // Runs of six kept SYNCP carriers, four usable products each, near the floor
  for (int runs : {4, 6}) {
    nks::CarrierMask few;
    for (int m = nks::kFirstSyncpM; m <= nks::kLastSyncpM; ++m) {
      if ((m - nks::kFirstSyncpM) % 24 >= 6 || (m - nks::kFirstSyncpM) / 24 >= runs) notch_syncp(few, m);
    }
    out.push_back({std::to_string(runs) + " runs of six", few});
  }
  const int kept_pairs[] = {17, 18, 53, 54, 97, 98, 131, 132, 150, 151};
  nks::CarrierMask sparse;
  for (int m = nks::kFirstSyncpM; m <= nks::kLastSyncpM; ++m) notch_syncp(sparse, m);
  for (int m : kept_pairs) sparse.notched[size_t(8 * m)] = 0;
  out.push_back({"sparse pairs", sparse});
  nks::CarrierMask over;
  for (int m : kept_pairs) {
    for (int k = 8 * m - 20; k <= 8 * m + 20; ++k) over.notched[size_t(k)] = 1;
  }
  out.push_back({"notches over pairs", over});

  // Three random notches of up to 60 carriers, as the review commits draw them
  std::mt19937_64 random(7);
  for (int r = 0; r < 3; ++r) {
    nks::CarrierMask notches;
    for (int notch = 0; notch < 3; ++notch) {
      const int width = 1 + int(random() % 60);
      const int first = nks::kFirstCarrier + int(random() % uint64_t(nks::kLastCarrier30 - nks::kFirstCarrier - width));
      for (int k = first; k < first + width; ++k) notches.notched[size_t(k)] = 1;
    }
    out.push_back({"3 random notches " + std::to_string(r + 1), notches});
  }
  return out;
}

int usable_of(const nks::sync::SyncpKeep &keep) {
  int usable = 0;
  for (int m = 12; m <= 153; ++m) usable += keep[size_t(m - 10)] && keep[size_t(m - 11)] && keep[size_t(m - 12)];
  return usable;
}

// PROBE ALONE
// The FFT output of a probe block of one period of ADC codes, as the unit builds it
std::vector<nks::Cint> probe_bins(const std::vector<int> &codes) {
  nks::FftBlock in{std::vector<nks::Cint>(nks::kFftSize), std::vector<uint8_t>(nks::kFftSize), -4};
  for (int t = 0; t < nks::kFftSize; ++t) in.x[size_t(t)] = {codes[size_t(t % 512)] * 16, 0};
  return nks::fft(in).x;
}

std::vector<int> noise_codes(std::mt19937_64 &random, double rms) {
  std::normal_distribution<double> normal(0.0, rms);
  std::vector<int> codes(512);
  for (int &c : codes) c = std::max(-2048, std::min(2047, int(std::lround(normal(random)))));
  return codes;
}

// A tone on a SYNCP carrier or at a random frequency over the SYNCP band,
// with noise 30 dB below it
std::vector<int> tone_codes(std::mt19937_64 &random, bool on_grid) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const double bin = on_grid ? double(10 + random() % 144) : 10.0 + 143.0 * unit(random);
  const double phase = 2.0 * M_PI * unit(random);
  std::vector<int> codes = noise_codes(random, kCodeRms * 0.0316);
  for (int t = 0; t < 512; ++t) {
    const double v = codes[size_t(t)] + kCodeRms * 1.41 * std::cos(2.0 * M_PI * bin * t / 512.0 + phase);
    codes[size_t(t)] = std::max(-2048, std::min(2047, int(std::lround(v))));
  }
  return codes;
}

// WHOLE SLOTS
// Idle medium, then a priority slot that holds a PRS of `mask` at `snr_db`
// below the reset mask's SYNCP power, a tone or noise alone. The model's
// reference and kept set follow the mask. Returns the PRS reports.
enum class SlotContent { prs, noise, tone };

int slot_reports(const nks::CarrierMask &mask, SlotContent content, double snr_db, uint64_t seed) {
  static std::vector<double> cached_prs;
  static const nks::CarrierMask *cached_mask = nullptr;
  if (cached_mask != &mask) {
    const std::vector<int32_t> prs = nks::shape_prs(nks::syncp_period(mask));
    cached_prs.assign(prs.size(), 0.0);
    for (size_t i = 0; i < prs.size(); ++i) cached_prs[i] = prs[i] / 2048.0;
    cached_mask = &mask;
  }
  nks::top::ChannelConfig channel;
  channel.seed = seed;
  channel.noise_rms = kSyncpRms * std::pow(10.0, -snr_db / 20.0);
  if (content == SlotContent::tone) {
    std::mt19937_64 random(seed);
    const double hz = 195312.5 * (10.0 + 143.0 * double(random() % 10000) / 10000.0);
    channel.interferers.push_back({hz, kSyncpRms * 1.41, 0.7});
  }
  nks::top::Channel medium(channel);
  nks::top::AfeConfig afe_config;
  afe_config.seed = seed + 7;
  nks::top::Afe afe(afe_config);

  nks::sync::Synchronizer model;
  const std::vector<int32_t> period = nks::syncp_period(mask);
  for (int k = 0; k < 512; ++k) model.period_write(false, k, period[size_t(k)]);
  model.set_staged_mask(mask);
  model.mask_swap();

  const long lead = 3000 + long(seed % 3000);
  const long slot_start = lead + channel.latency;
  const long total = slot_start + 2 * kSlot;
  for (long n = 0; n < total; ++n) {
    const long k = n - lead;
    const double sent =
        content == SlotContent::prs && k >= 0 && k < long(cached_prs.size()) ? cached_prs[size_t(k)] : 0.0;
    const bool slot = n >= slot_start && n < slot_start + kSlot;
    model.sample(afe.adc(medium.step(sent), model.gain(), true), slot);
  }
  return int(model.prs_detects.size());
}

}  // namespace

int main(int argc, char **argv) {
  const uint64_t seed = uint64_t(argument(argc, argv, "seed", 1));
  const long blocks = long(argument(argc, argv, "blocks", 100000));
  const int slots = int(argument(argc, argv, "slots", 200));
  const std::vector<NamedMask> all = masks();

  std::printf("probe alone: passes of %ld blocks each of noise, a tone on a SYNCP carrier and a tone off the grid\n",
              blocks);
  std::printf("%-24s %7s %7s %7s %7s %7s\n", "mask", "kept", "usable", "noise", "on", "off");
  std::vector<nks::sync::SyncpKeep> keeps;
  for (const NamedMask &m : all) keeps.push_back(nks::sync::syncp_keep(m.mask));
  std::vector<std::array<long, 3>> passes(all.size(), std::array<long, 3>{0, 0, 0});
  std::mt19937_64 random(seed);
  for (long b = 0; b < blocks; ++b) {
    const std::vector<nks::Cint> bins[3] = {probe_bins(noise_codes(random, kCodeRms)),
                                            probe_bins(tone_codes(random, true)),
                                            probe_bins(tone_codes(random, false))};
    for (size_t i = 0; i < all.size(); ++i) {
      for (int c = 0; c < 3; ++c) {
        passes[i][size_t(c)] += nks::sync::probe_passes(nks::sync::probe_agreeing(bins[c], keeps[i]));
      }
    }
  }
  for (size_t i = 0; i < all.size(); ++i) {
    int kept = 0;
    for (uint8_t k : keeps[i]) kept += k;
    std::printf("%-24s %7d %7d %7ld %7ld %7ld\n", all[i].name.c_str(), kept, usable_of(keeps[i]), passes[i][0],
                passes[i][1], passes[i][2]);
  }
  std::fflush(stdout);

  std::printf("whole slots: PRS reported in %d slots a row, SNR against the reset mask's SYNCP\n", slots);
  std::printf("%-24s %7s %7s %7s %7s %7s %7s\n", "mask", "usable", "10 dB", "5 dB", "0 dB", "noise", "tone");
  for (const NamedMask &m : all) {
    std::printf("%-24s %7d", m.name.c_str(), usable_of(nks::sync::syncp_keep(m.mask)));
    for (double snr : {10.0, 5.0, 0.0}) {
      int found = 0;
      for (int s = 0; s < slots; ++s) found += slot_reports(m.mask, SlotContent::prs, snr, seed * 100000 + s) > 0;
      std::printf(" %7d", found);
    }
    int noise = 0;
    int tone = 0;
    for (int s = 0; s < slots; ++s) {
      noise += slot_reports(m.mask, SlotContent::noise, 0.0, seed * 200000 + s);
      tone += slot_reports(m.mask, SlotContent::tone, 30.0, seed * 300000 + s);
    }
    std::printf(" %7d %7d\n", noise, tone);
    std::fflush(stdout);
  }
  return 0;
}
