#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <string>
#include <vector>

#include "afe_model.h"
#include "channel_model.h"
#include "nks_model.h"
#include "nks_model_sync.h"

namespace nks::maskfig {

constexpr double kImpulseThreshold = double(int64_t(3) << 23);
constexpr int kShortWindow = 16;
constexpr int kMainLobe = 8;

inline double db(double ratio) { return 10.0 * std::log10(std::max(ratio, 1e-30)); }

// MASKS

// Notches the SYNCP carriers 8m of every m for which `kept` is false.
inline CarrierMask syncp_only_mask(Band band, const std::vector<bool> &kept) {
  CarrierMask mask;
  mask.band = band;
  for (int m = kFirstSyncpM; m <= kLastSyncpM; ++m) {
    if (!kept[size_t(m - kFirstSyncpM)]) mask.notched[size_t(8 * m)] = 1;
  }
  return mask;
}

// Runs of `run` kept SYNCP carriers starting every `pitch`, `runs` of them from m = `first`.
inline std::vector<bool> runs_kept(int run, int pitch, int runs, int first = kFirstSyncpM) {
  std::vector<bool> kept(144, false);
  for (int r = 0; r < runs; ++r) {
    for (int i = 0; i < run; ++i) {
      const int m = first + r * pitch + i;
      if (m <= kLastSyncpM) kept[size_t(m - kFirstSyncpM)] = true;
    }
  }
  return kept;
}

// Swaps in the mask's reference signs, kept set and D, as a mask commit does.
inline void commit_mask(sync::Synchronizer &unit, const CarrierMask &mask, bool with_level = true) {
  const std::vector<int32_t> period = syncp_period(mask);
  for (int k = 0; k < 512; ++k) unit.period_write(false, k, period[size_t(k)]);
  unit.set_staged_mask(mask);
  unit.set_staged_level(with_level ? sync::syncp_level(mask) : 0);
  unit.mask_swap();
}

// The largest X^2 / E2 of the clean periodic preamble at a lag from the
// aligned sample, over positive X only, as a detection needs, outside the
// main lobe of 7 samples either side. X = 2 sum
// p[i + lag] sign(p[i]) and E2 = 2 sum p^2 over the period p.
struct Sidelobe {
  double peak = 0;
  double largest = 0;
  int lag = 0;
  std::vector<int> above;  // lags with X > 0 and X^2 / E2 >= DETECT_RATIO
};

inline Sidelobe sidelobes(const CarrierMask &mask, double ratio_limit = 32) {
  const std::vector<int32_t> period = syncp_period(mask);
  double energy = 0;
  for (int32_t v : period) energy += double(v) * v;
  Sidelobe result;
  for (int lag = -256; lag < 256; ++lag) {
    double x = 0;
    for (int i = 0; i < 512; ++i) {
      const int32_t shifted = period[size_t((i + lag + 512) % 512)];
      x += period[size_t(i)] < 0 ? -shifted : shifted;
    }
    const double ratio = 4 * x * x / (2 * energy);
    if (lag == 0) {
      result.peak = ratio;
      continue;
    }
    if (x <= 0 || std::abs(lag) < kMainLobe) continue;
    if (ratio > result.largest) {
      result.largest = ratio;
      result.lag = lag;
    }
    if (ratio >= ratio_limit) result.above.push_back(lag);
  }
  return result;
}

// ONE MASKED FRAME

struct FrameResult {
  bool found = false;        // F within 24 samples of 32 before the PPDU's first sample
  long frames = 0;           // frames established
  long detect_to_peak = 0;   // np - nd of the frame found
  int gain = 0;              // frozen gain
  int erased = 0;            // FC and payload windows erased
  long clipped = 0;          // ADC codes at either rail from the FC window on
  double highest = 0;        // largest 16-sample power over the FC and payload windows' erasure blocks
  double preamble = 0;       // mean SYNCP power over 16 samples, averaged periods
  std::string story;         // detections, failures and frames against the PPDU's arrival
};

struct FrameSetup {
  double level_db = 0;       // channel gain
  double noise_rms = 0;      // full scale
  bool taps = false;
  bool with_level = true;    // D on syncp_level, else 0
  uint64_t seed = 1;
  long lead = 5000;
};

// The PPDU through the channel and converter models into a synchronizer with
// the mask committed, frame information straight from the transmitter.
inline FrameResult run_frame(const TxResult &tx, const CarrierMask &mask, const FrameSetup &setup) {
  top::ChannelConfig channel_config;
  if (setup.taps) channel_config.taps = {{0, 1.0}, {9, 0.3}, {23, -0.12}};
  for (top::Tap &tap : channel_config.taps) tap.gain *= std::pow(10.0, setup.level_db / 20.0);
  channel_config.noise_rms = setup.noise_rms;
  channel_config.seed = setup.seed;
  top::Channel channel(channel_config);
  top::AfeConfig afe_config;
  afe_config.seed = setup.seed + 7;
  top::Afe afe(afe_config);
  sync::Synchronizer unit;
  commit_mask(unit, mask, setup.with_level);

  const long total = setup.lead + long(tx.dac.size()) + 6000;
  std::vector<int32_t> x;
  std::vector<int64_t> power;
  int64_t sum = 0;
  size_t handled = 0;
  for (long n = 0; n < total; ++n) {
    const long k = n - setup.lead;
    const int code = k >= 0 && k < long(tx.dac.size()) ? tx.dac[size_t(k)] : 0;
    const int sample = afe.adc(channel.step(afe.dac(code, true)), unit.gain(), true);
    x.push_back(sample);
    sum += int64_t(sample) * sample;
    if (n >= kShortWindow) sum -= int64_t(x[size_t(n - kShortWindow)]) * x[size_t(n - kShortWindow)];
    power.push_back(sum);
    unit.sample(sample);
    for (; handled < unit.blocks.size(); ++handled) {
      const sync::FftInput &block = unit.blocks[handled];
      if (block.token.kind != chest::SymKind::fc) continue;
      unit.frame_info(block.token.frame_id, int(tx.fc.type), false, tx.fc.symbols, tx.fc.gi, 0, Robo::off,
                      mask.band);
    }
  }

  FrameResult result;
  result.frames = long(unit.frames.size());
  const long expected = setup.lead + channel_config.latency - 32;
  const sync::FrameTiming *frame = nullptr;
  for (const sync::FrameTiming &f : unit.frames) {
    if (std::labs(f.start - expected) <= 24) frame = &f;
  }
  const long arrival = setup.lead + channel_config.latency;
  for (const sync::Detection &d : unit.detections) result.story += " nd " + std::to_string(d.sample - arrival);
  for (const sync::Failure &f : unit.failures) {
    result.story += " fail " + std::to_string(f.sample - arrival) +
                    (f.cause == sync::FailCause::boundary ? " boundary" : f.cause == sync::FailCause::gain ? " gain" : " impulse");
  }
  for (const sync::FrameTiming &f : unit.frames) {
    result.story += " frame np " + std::to_string(f.peak - arrival) + " F " + std::to_string(f.start - arrival) +
                    " M " + std::to_string(f.periods);
  }
  for (const sync::GainStep &g : unit.gains) {
    if (g.sample > arrival - 1024) result.story += " gain " + std::to_string(g.gain) + "@" + std::to_string(g.sample - arrival);
  }
  if (!frame) return result;
  result.found = true;
  result.detect_to_peak = frame->peak - frame->detect;
  result.gain = unit.gain_at(frame->frozen + 2);
  const long s0 = frame->start + 3584 - 512 * frame->periods;
  double preamble = 0;
  for (long n = s0; n < frame->start + 3584; ++n) preamble += double(x[size_t(n)]) * x[size_t(n)];
  result.preamble = preamble / double(512 * frame->periods) * kShortWindow;
  for (const sync::FftInput &block : unit.blocks) {
    if (block.token.frame_id != frame->frame_id || block.start < 0) continue;
    const long first = sync::window_first(block.start) / 64 * 64;
    const long last = sync::window_last(block.start) / 64 * 64 + 63;
    for (long n = first; n <= last && n < total; ++n) result.highest = std::max(result.highest, double(power[size_t(n)]));
    result.erased += block.token.erased ? 1 : 0;
  }
  const long fc_first = frame->start + 5120;
  for (long n = fc_first; n < std::min(total, setup.lead + long(tx.dac.size()) + channel_config.latency); ++n) {
    result.clipped += x[size_t(n)] >= afe.code_max() || x[size_t(n)] <= afe.code_min() ? 1 : 0;
  }
  return result;
}

// A one-symbol sound PPDU under the mask, its preamble built for the mask.
inline TxResult masked_sound(const CarrierMask &mask) {
  TxFrame frame;
  frame.fc.type = FrameType::sound;
  frame.fc.symbols = 1;
  frame.map.gi = 756;
  frame.robo_gi = 756;
  frame.mask = mask;
  frame.preamble_mask = mask;
  return transmit(frame);
}

// RMS of the PPDU's SYNCP periods (samples 512 to 3,583), full scale.
inline double syncp_rms(const TxResult &tx) {
  double power = 0;
  for (long n = 512; n < 3584; ++n) power += double(tx.dac[size_t(n)]) * tx.dac[size_t(n)];
  return std::sqrt(power / 3072.0) / 2048.0;
}

}  // namespace nks::maskfig
