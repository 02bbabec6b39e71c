#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <vector>

#include "afe_model.h"
#include "chain_steps.h"
#include "channel_model.h"
#include "nks_model.h"
#include "mask_frames.h"
#include "nks_model_sync.h"
#include "tx_selftest.h"

using namespace nks;
using nks::chain::arg;
using nks::selftest::Random;

namespace {

constexpr int kPbs = 32;
constexpr int kGainSteps = 50;  // channel gains 0 to -4.9 dB
constexpr int kWindow = 16;
constexpr double kThreshold = double(int64_t(3) << 23);
constexpr double kTarget16 = double(int64_t(1) << 20);  // AGC target over 16 samples
constexpr double kFormerThreshold = double(int64_t(1) << 23);

double db(double ratio) { return 10.0 * std::log10(std::max(ratio, 1e-30)); }

struct Tally {
  long frames = 0;
  long missed = 0;     // frames the synchronizer never found
  long windows = 0;
  long erased = 0;
  long former = 0;     // windows that the former threshold would erase
  double highest = 0;  // largest 16-sample power in a window's read range
  double preamble_low = 1e9;
  double preamble_high = -1e9;
  double payload_high = -1e9;
};

// ONE CLEAN FRAME

void run_frame(Tally &tally, const CarrierMask &mask, bool taps, double gain_db, uint64_t seed) {
  const Band band = mask.band;
  Random random(seed);
  ToneMap map;
  map.rate = CodeRate::r8_9;
  map.gi = 556;
  map.code.fill(uint8_t(ToneCode::qam4096));
  TxFrame frame;
  frame.fc.type = FrameType::data;
  frame.fc.frame_id = int(random.below(256));
  frame.fc.source = int(random.below(256));
  frame.fc.destination = int(random.below(256));
  frame.pb_size = PbSize::large;
  frame.map = map;
  frame.mask = mask;
  frame.preamble_mask = mask;
  const int octets = geometry(PbSize::large, CodeRate::r8_9).host_octets;
  for (int p = 0; p < kPbs; ++p) {
    std::vector<uint8_t> bytes(static_cast<size_t>(octets));
    for (auto &byte : bytes) byte = uint8_t(random.next() >> 56);
    frame.pbs.push_back(bits_from_octets(bytes));
  }
  const TxResult tx = transmit(frame);

  // Medium, converter and synchronizer
  top::ChannelConfig channel_config;
  if (taps) channel_config.taps = {{0, 1.0}, {9, 0.3}, {23, -0.12}};
  for (top::Tap &tap : channel_config.taps) tap.gain *= std::pow(10.0, gain_db / 20.0);
  channel_config.seed = seed;
  top::Channel channel(channel_config);
  top::Afe afe;
  sync::Synchronizer synchronizer;
  maskfig::commit_mask(synchronizer, mask);
  const long lead = 4000 + long(random.below(3000));
  const long total = lead + long(tx.dac.size()) + 12000;
  std::vector<int32_t> x;
  std::vector<int64_t> power;
  int64_t sum = 0;
  size_t handled = 0;
  bool informed = false;
  for (long n = 0; n < total; ++n) {
    const long k = n - lead;
    const int code = k >= 0 && k < long(tx.dac.size()) ? tx.dac[size_t(k)] : 0;
    const int sample = afe.adc(channel.step(afe.dac(code, true)), synchronizer.gain(), true);
    x.push_back(sample);
    sum += int64_t(sample) * sample;
    if (n >= kWindow) sum -= int64_t(x[size_t(n - kWindow)]) * x[size_t(n - kWindow)];
    power.push_back(sum);
    synchronizer.sample(sample);

    // Frame information straight from the transmitter, without decoding the FC
    for (; handled < synchronizer.blocks.size(); ++handled) {
      const sync::FftInput &block = synchronizer.blocks[handled];
      if (block.token.kind != chest::SymKind::fc || informed) continue;
      informed = true;
      synchronizer.frame_info(block.token.frame_id, int(FrameType::data), false, tx.fc.symbols, map.gi, 0,
                              Robo::off, band);
    }
  }

  ++tally.frames;
  if (synchronizer.frames.empty()) {
    ++tally.missed;
    return;
  }

  // Levels against the AGC target
  const long start = synchronizer.frames.front().start;
  double preamble = 0;
  for (long n = start + 1536; n < start + 3584; ++n) preamble += double(x[size_t(n)]) * x[size_t(n)];
  const double preamble_db = db(preamble / 2048.0 * kWindow / kTarget16);
  tally.preamble_low = std::min(tally.preamble_low, preamble_db);
  tally.preamble_high = std::max(tally.preamble_high, preamble_db);

  for (const sync::FftInput &block : synchronizer.blocks) {
    if (block.token.kind != chest::SymKind::fc && block.token.kind != chest::SymKind::payload) continue;
    // Every sample of the 64-sample blocks that decide the erasure
    const long first = sync::window_first(block.start) / 64 * 64;
    const long last = sync::window_last(block.start) / 64 * 64 + 63;
    double mean = 0;
    double window_highest = 0;
    for (long n = first; n <= last; ++n) {
      window_highest = std::max(window_highest, double(power[size_t(n)]));
      mean += double(x[size_t(n)]) * x[size_t(n)];
    }
    const long length = last - first + 1;
    tally.highest = std::max(tally.highest, window_highest);
    tally.former += window_highest >= kFormerThreshold ? 1 : 0;
    if (block.token.kind == chest::SymKind::payload) {
      tally.payload_high = std::max(tally.payload_high, db(mean / double(length) * kWindow / kTarget16));
    }
    ++tally.windows;
    tally.erased += block.token.erased ? 1 : 0;
  }
}

}  // namespace

// Clean top-mode frames (4096-QAM, rate 8/9, GI 556, 32 PBs) through the
// channel, converter and synchronizer models, at channel gains that spread
// the settled SYNCP over the AGC's window. +frames sets the frames at each
// gain. +masks=1 runs four masks at the edges of the commit limits instead of
// the reset mask, each committed with its D. Exits 1 if any window is erased
// or any frame is not found.
int main(int argc, char **argv) {
  const long frames = arg(argc, argv, "frames", 10);
  const uint64_t seed = uint64_t(arg(argc, argv, "seed", 1));
  const bool edges = arg(argc, argv, "masks", 0) != 0;
  struct Kept {
    const char *name;
    std::vector<bool> kept;
  };
  std::vector<Kept> sets = {{"reset mask", std::vector<bool>(144, true)}};
  if (edges) {
    sets = {{"block of 18, low end", maskfig::runs_kept(18, 144, 1, kFirstSyncpM)},
            {"block of 18, high end", maskfig::runs_kept(18, 144, 1, kLastSyncpM - 17)},
            {"4 runs of 6 every 36", maskfig::runs_kept(6, 36, 4)},
            {"alternate blocks of four", maskfig::runs_kept(4, 8, 18)}};
  }
  long erased = 0;
  long windows = 0;
  long missed = 0;
  std::printf("mask                      band    channel     D  frames  windows  erased  at 2^23  SYNCP (dB)      "
              "payload (dB)  highest s (dB)\n");
  for (const Kept &set : sets) {
    for (bool taps : {false, true}) {
      for (Band band : {Band::mhz30, Band::mhz50}) {
        const CarrierMask mask = maskfig::syncp_only_mask(band, set.kept);
        Tally tally;
        for (int step = 0; step < kGainSteps; ++step) {
          for (long f = 0; f < frames; ++f) {
            run_frame(tally, mask, taps, -0.1 * step, seed * 1000003u + uint64_t(step) * 7919u + uint64_t(f));
          }
        }
        std::printf("%-25s %-7s %-11s %2d %6ld  %7ld  %6ld  %7ld  %+5.2f to %+5.2f  up to %+5.2f  %+5.2f\n", set.name,
                    band == Band::mhz50 ? "50 MHz" : "30 MHz", taps ? "three taps" : "ideal",
                    sync::syncp_level(mask), tally.frames, tally.windows, tally.erased, tally.former,
                    tally.preamble_low, tally.preamble_high, tally.payload_high, db(tally.highest / kTarget16));
        std::fflush(stdout);
        erased += tally.erased;
        windows += tally.windows;
        missed += tally.missed;
      }
    }
  }
  std::printf("levels in dB against the AGC target over 16 samples; the threshold is %+.2f dB\n",
              db(kThreshold / kTarget16));
  std::printf("%ld of %ld clean windows erased, %ld frames not found\n", erased, windows, missed);
  return erased == 0 && missed == 0 ? 0 : 1;
}
