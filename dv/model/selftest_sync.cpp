#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "nks_model.h"
#include "nks_model_chest.h"
#include "nks_model_sync.h"
#include "tx_selftest.h"

using namespace nks;
using nks::selftest::Checker;
using nks::selftest::Random;

namespace {

// LINK

struct Link {
  double level = 0.3;     // analog scale of the DAC codes at gain 32
  double snr_db = 30;     // against the preamble's RMS
  double ppm = 0;         // positive when the transmitter's clock is slower
  long lead = 6000;       // idle samples ahead of the PPDU
  long tail = 12000;
  long burst_at = -1;     // first sample of a full-scale burst, -1 for none
  int burst_length = 24;
};

struct Received {
  std::vector<double> analog;
  long start = 0;         // first sample of the PPDU
  long length = 0;
};

double gaussian(Random &random) {
  const double u1 = std::max(random.uniform(), 1e-300);
  const double u2 = random.uniform();
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
}

// Windowed-sinc reading of the DAC stream at time t (in transmit samples).
double read_at(const std::vector<int32_t> &dac, double t) {
  const long centre = long(std::floor(t));
  double sum = 0;
  for (long j = centre - 15; j <= centre + 16; ++j) {
    if (j < 0 || j >= long(dac.size())) continue;
    const double d = t - j;
    const double sinc = std::fabs(d) < 1e-12 ? 1.0 : std::sin(M_PI * d) / (M_PI * d);
    const double window = 0.5 + 0.5 * std::cos(M_PI * d / 16.5);
    sum += dac[j] * sinc * window;
  }
  return sum;
}

Received receive(const std::vector<int32_t> &dac, const Link &link, Random &random) {
  Received rx;
  rx.start = link.lead;
  rx.length = long(dac.size());
  const long total = link.lead + long(dac.size() * (1 + link.ppm * 1e-6)) + link.tail;
  const double noise = 384.0 * link.level * std::pow(10.0, -link.snr_db / 20.0);
  rx.analog.resize(total);
  for (long n = 0; n < total; ++n) {
    const double t = double(n - link.lead) / (1 + link.ppm * 1e-6);
    double v = 0;
    if (t > -16 && t < double(dac.size()) + 16) {
      v = link.ppm == 0 ? (n - link.lead >= 0 && n - link.lead < long(dac.size()) ? dac[n - link.lead] : 0)
                        : read_at(dac, t);
    }
    rx.analog[n] = v * link.level + noise * gaussian(random);
  }
  return rx;
}

int adc(double analog, int gain) {
  const long v = std::lround(analog * std::pow(10.0, (gain - 32) / 20.0));
  return int(std::max(-2048L, std::min(2047L, v)));
}

// Runs the synchronizer over the samples with a simple AGC'd front end. Frame
// information follows each FC block `info_delay` samples later.
enum class Info { normal, none, fail };

void run(sync::Synchronizer &unit, const Received &rx, const Link &link, const FcFields &fc,
         long info_delay, const std::vector<uint8_t> *prs_slot = nullptr,
         const std::vector<Info> &policy = {}) {
  size_t informed = 0;
  long due = -1;
  for (long n = 0; n < long(rx.analog.size()); ++n) {
    double v = rx.analog[n];
    if (link.burst_at >= 0 && n >= link.burst_at && n < link.burst_at + link.burst_length) {
      v = (n & 1 ? 1 : -1) * 1e6;
    }
    unit.sample(adc(v, unit.gain_at(n)), prs_slot ? (*prs_slot)[n] != 0 : false);
    for (; informed < unit.blocks.size(); ++informed) {
      if (unit.blocks[informed].token.kind == chest::SymKind::fc) due = n + info_delay;
    }
    if (due >= 0 && n >= due) {
      const size_t index = unit.frames.size() - 1;
      const Info info = index < policy.size() ? policy[index] : Info::normal;
      if (info != Info::none) {
        unit.frame_info(unit.frames.back().frame_id, int(fc.type), info == Info::fail, fc.symbols, fc.gi, 0,
                        Robo::off, fc.band);
      }
      due = -1;
    }
  }
}

TxResult sound_frame(Random &random, int symbols, int gi) {
  TxFrame frame;
  frame.fc.type = FrameType::sound;
  frame.fc.symbols = symbols;
  frame.fc.frame_id = int(random.below(256));
  frame.map.gi = gi;
  frame.mask.band = Band::mhz30;
  frame.robo_gi = 756;
  return transmit(frame);
}

// A mask that notches every SYNCP carrier 8m but those of `kept`.
CarrierMask syncp_mask(Band band, const std::vector<int> &kept) {
  CarrierMask mask;
  mask.band = band;
  for (int m = kFirstSyncpM; m <= kLastSyncpM; ++m) mask.notched[size_t(8 * m)] = 1;
  for (int m : kept) mask.notched[size_t(8 * m)] = 0;
  return mask;
}

// Swaps in the mask's reference, kept set and level, as a commit does.
void commit_mask(sync::Synchronizer &unit, const CarrierMask &mask) {
  const std::vector<int32_t> period = syncp_period(mask);
  for (int k = 0; k < 512; ++k) unit.period_write(false, k, period[size_t(k)]);
  unit.set_staged_mask(mask);
  unit.set_staged_level(sync::syncp_level(mask));
  unit.mask_swap();
}

// CHECKS ON ONE FRAME

std::vector<long> window_starts(const sync::Synchronizer &unit) {
  std::vector<long> starts;
  for (const sync::FftInput &block : unit.blocks) {
    if (block.start >= 0) starts.push_back(block.start);
  }
  return starts;
}

struct FrameCheck {
  long start_error = 0;  // F against 32 before the PPDU
  int sco_q = 0;
  std::vector<int> offsets;
  std::vector<int> slips;  // sample_offset less the window shift of the GI
  std::vector<bool> erased;
};

FrameCheck check_frame(Checker &checker, const std::string &name, const sync::Synchronizer &unit,
                       const Received &rx, const TxResult &tx, double evm_limit) {
  FrameCheck result;
  checker.check(unit.frames.size() == 1, name + ": one frame");
  checker.check(unit.prs_detects.empty(), name + ": no PRS");
  if (unit.frames.size() != 1) return result;
  const sync::FrameTiming &frame = unit.frames[0];
  const FcFields &fc = tx.fc;
  result.start_error = frame.start - (rx.start - 32);
  result.sco_q = frame.sco_q;
  checker.check(std::labs(frame.boundary - (rx.start + 4863)) <= 24,
                name + ": first SYNCM period ends about 4,863 samples into the PPDU (" +
                    std::to_string(frame.boundary - rx.start) + ")");
  checker.check(frame.detect > rx.start && frame.detect < frame.boundary, name + ": detection inside the SYNCP");

  // Blocks: probe, preamble, FC, then the payload windows.
  std::vector<const sync::FftInput *> windows;
  const sync::FftInput *preamble = nullptr;
  for (const sync::FftInput &block : unit.blocks) {
    if (block.token.kind == chest::SymKind::preamble) preamble = &block;
    if (block.token.kind == chest::SymKind::fc || block.token.kind == chest::SymKind::sound ||
        block.token.kind == chest::SymKind::payload) {
      windows.push_back(&block);
    }
  }
  checker.check(preamble != nullptr, name + ": a preamble block");
  checker.check(windows.size() == size_t(fc.symbols + 1), name + ": FC and every payload window");
  if (!preamble || windows.size() != size_t(fc.symbols + 1)) return result;

  checker.check(frame.periods == 4 || frame.periods == 2, name + ": two or four periods averaged");

  for (size_t s = 0; s < windows.size(); ++s) {
    const sync::FftInput &w = *windows[s];
    const long nominal = s == 0 ? frame.start + 5120 + 756 - 248
                                : frame.start + 5120 + 4096 + 756 + long(s - 1) * (4096 + fc.gi) + fc.gi - 248;
    checker.check(w.start - nominal == w.token.sample_offset,
                  name + ": window " + std::to_string(s) + " starts at its slip");
    // Less its slip, the window starts where the symbol chapter places it after the
    // symbol's extended start, counted from F.
    const int gi = s == 0 ? 756 : fc.gi;
    const long extended = s == 0 ? 5120 : 5120 + 4096 + 756 + long(s - 1) * (4096 + fc.gi);
    const int slip = w.token.sample_offset - sync::window_shift(gi);
    checker.check(w.start - slip == frame.start + extended + fft_window_offset(gi),
                  name + ": window " + std::to_string(s) + " at the symbol chapter's place");
    checker.check(w.token.kind == (s == 0 ? chest::SymKind::fc : chest::SymKind::sound) &&
                      w.token.sym_idx == (s == 0 ? 0 : int(s) - 1) &&
                      w.token.last == (s == size_t(fc.symbols)) &&
                      w.token.gi == (s == 0 ? 756 : fc.gi) && w.token.frame_id == frame.frame_id,
                  name + ": token of window " + std::to_string(s));
    result.offsets.push_back(w.token.sample_offset);
    result.slips.push_back(w.token.sample_offset - sync::window_shift(w.token.gi));
    result.erased.push_back(w.token.erased);
  }

  checker.check(unit.ends.size() == 1, name + ": one frame end");
  if (!unit.ends.empty()) {
    const long true_last = rx.start + long(std::lround(rx.length * 1.0)) - 1;
    const long drift_last = result.slips.back();
    checker.check(std::labs(unit.ends[0].last_sample - (true_last - 32 + drift_last)) <= 24 + std::labs(drift_last),
                  name + ": frame end near the PPDU's last sample");
  }
  checker.check(unit.busy_spans.size() == 1 && unit.busy_spans[0].to > unit.busy_spans[0].from,
                name + ": carrier sense once, for the frame");

  // The FC decided through the FFT and the estimator gives the sent bits.
  {
    chest::ChannelEstimator chest;
    CarrierMask mask;
    mask.band = Band::mhz30;
    chest.set_mask(mask);
    auto to_fft = [](const sync::FftInput &block) {
      FftBlock in{std::vector<Cint>(kFftSize), std::vector<uint8_t>(kFftSize), block.exponent};
      for (int t = 0; t < kFftSize; ++t) in.x[t] = {block.re[t], block.im[t]};
      const FftBlock out = fft(in);
      return chest::FftOut{block.token, out.exponent, out.x};
    };
    chest.sco(frame.sco_q);
    chest.fft_block(to_fft(*preamble));
    chest.fft_block(to_fft(*windows[0]));
    checker.check(chest.outputs.size() == 1, name + ": the estimator equalizes the FC");
    if (chest.outputs.size() == 1) {
      const chest::SymbolOut &out = chest.outputs[0];
      const size_t used = out.beats.size();
      checker.check(tx.fc_item.size() == 2 * used, name + ": FC item covers the used carriers");
      int wrong = 0;
      double error = 0;
      for (size_t i = 0; i < used && 2 * i + 1 < tx.fc_item.size(); ++i) {
        const chest::Beat &beat = out.beats[i];
        wrong += (beat.point_i > 0) != (tx.fc_item[2 * i] != 0);
        wrong += (beat.point_q > 0) != (tx.fc_item[2 * i + 1] != 0);
        error += std::pow(std::fabs(beat.point_i) - 1448.2, 2) + std::pow(std::fabs(beat.point_q) - 1448.2, 2);
      }
      const double evm = 10 * std::log10(error / used / (2048.0 * 2048.0));
      std::printf("  %s: FC through the estimator, %d wrong bits, EVM %.1f dB\n", name.c_str(), wrong, evm);
      checker.check(wrong <= int(used / 200) && evm < evm_limit, name + ": FC bits through the preamble estimate");
    }

    // The sound symbols after the refinement, against their PN fill.
    chest.frame_info(frame.frame_id, Band::mhz30, false);
    chest.reencode(frame.frame_id, tx.fc_item);
    for (size_t w = 1; w < windows.size(); ++w) chest.fft_block(to_fft(*windows[w]));
    checker.check(chest.outputs.size() == windows.size() && chest.idle(), name + ": every sound symbol equalized");
    std::vector<double> evms;
    PnGenerator pn;
    for (size_t w = 1; w < chest.outputs.size(); ++w) {
      const chest::SymbolOut &out = chest.outputs[w];
      if (w == 1) pn.reset();
      double error = 0;
      int wrong = 0;
      for (const chest::Beat &beat : out.beats) {
        const int expected = pn.next() ? 2048 : -2048;
        error += std::pow(beat.point_i - expected, 2) + std::pow(beat.point_q, 2);
        wrong += (beat.point_i > 0) != (expected > 0);
      }
      const double evm = 10 * std::log10(error / std::max<size_t>(1, out.beats.size()) / (2048.0 * 2048.0));
      std::printf("  %s: sound symbol %zu EVM %.1f dB, %d wrong signs%s\n", name.c_str(), w - 1, evm, wrong,
                  out.token.erased ? ", erased" : "");
      if (!out.token.erased) {
        evms.push_back(evm);
        checker.check(evm < evm_limit && wrong <= int(out.beats.size() / 200),
                      name + ": sound symbol " + std::to_string(w - 1) + " through the estimator");
      }
    }
    if (!evms.empty()) {
      const auto range = std::minmax_element(evms.begin(), evms.end());
      checker.check(*range.second - *range.first < 4, name + ": no symbol stands out, slips included");
    }
  }
  std::printf("  %s: F %+ld against 32 early, M %d, q %d, offsets", name.c_str(), result.start_error,
              frame.periods, frame.sco_q);
  for (int o : result.offsets) std::printf(" %d", o);
  std::printf("\n");
  return result;
}

}  // namespace

int main(int argc, char **argv) {
  const uint64_t seed = nks::selftest::seed_from_args(argc, argv);
  Random random(seed);
  Checker checker("selftest_sync");

  // Arithmetic examples of the chapter.
  checker.check(sync::agc_level(1) == 0 && sync::agc_level(2) == 2 && sync::agc_level(3) == 3 &&
                    sync::agc_level(int64_t(1) << 27) == 54 && sync::agc_level(3 * (int64_t(1) << 26)) == 53 + 2,
                "AGC level examples");

  // De-taper: a tapered constant comes back within one step on both ramps at
  // every GI below 744, and nothing changes from 744 on.
  {
    const std::vector<int32_t> w = window_table();
    bool restored = true;
    bool untouched = true;
    for (int gi : {556, 557, 650, 743, 744, 756}) {
      const int start = gi < 744 ? (gi + kRampTail) / 2 : gi - kRampTail;
      const int extended = kFftSize + gi + kRampTail;
      const int level = 20000 - int(random.below(40000));
      std::vector<int32_t> re(kFftSize);
      std::vector<int32_t> im(kFftSize);
      for (int t = 0; t < kFftSize; ++t) {
        const int e = start + t;
        const int32_t value = e < kRolloff ? w[size_t(e)] : e >= extended - kRolloff ? w[size_t(extended - 1 - e)] : 32768;
        re[size_t(t)] = int32_t(std::lround(level * (value / 32768.0)));
        im[size_t(t)] = -re[size_t(t)];
      }
      const std::vector<int32_t> sent = re;
      sync::detaper_window(gi, re, im);
      for (int t = 0; t < kFftSize; ++t) {
        if (gi < 744) restored &= std::abs(re[size_t(t)] - level) <= 1 && std::abs(im[size_t(t)] + level) <= 1;
        if (gi >= 744) untouched &= re[size_t(t)] == sent[size_t(t)] && im[size_t(t)] == -sent[size_t(t)];
      }
    }
    checker.check(restored, "de-taper restores the ramp samples below GI 744");
    checker.check(untouched, "de-taper leaves windows from GI 744 unchanged");
  }

  // A clean frame.
  {
    const TxResult tx = sound_frame(random, 3, 556 + int(random.below(1500)));
    Link link;
    link.level = 0.15 + 0.4 * random.uniform();
    link.lead = 5000 + random.below(4000);
    const Received rx = receive(tx.dac, link, random);
    sync::Synchronizer unit;
    run(unit, rx, link, tx.fc, 3000);
    const FrameCheck result = check_frame(checker, "clean", unit, rx, tx, -20);
    checker.check(std::labs(result.start_error) <= 12, "clean: F within 12 samples of 32 before the start");
    checker.check(std::abs(result.sco_q) < 168, "clean: clock offset below 10 ppm");
    for (size_t s = 0; s < result.erased.size(); ++s) {
      checker.check(!result.erased[s] && result.slips[s] == 0, "clean: no erasure and no slip");
    }
  }

  // A steady tone at 9.765625 MHz alone is never detected.
  {
    sync::Synchronizer unit;
    const double amplitude = 50 + 400 * random.uniform();
    const double phase = 2 * M_PI * random.uniform();
    for (long n = 0; n < 60000; ++n) {
      const double v = amplitude * std::cos(2 * M_PI * 400.0 * n / 4096.0 + phase) + 2.0 * gaussian(random);
      unit.sample(adc(v, unit.gain_at(n)));
    }
    std::printf("  tone: %zu detections\n", unit.detections.size());
    checker.check(unit.detections.empty(), "tone: never detected");
    checker.check(unit.frames.empty() && unit.busy_spans.empty() && unit.prs_detects.empty(),
                  "tone: no frame, no carrier sense, no PRS");
    checker.check(unit.blocks.empty(), "tone: no block");
  }

  // An impulse inside payload symbol 0's window erases that symbol only.
  {
    const int gi = 556 + int(random.below(1500));
    const TxResult tx = sound_frame(random, 3, gi);
    Link link;
    link.lead = 5000 + random.below(4000);
    link.burst_at = link.lead + 5120 + 4096 + 756 + gi + 1000 + random.below(2000);
    const Received rx = receive(tx.dac, link, random);
    sync::Synchronizer unit;
    run(unit, rx, link, tx.fc, 3000);
    const FrameCheck result = check_frame(checker, "impulse", unit, rx, tx, -20);
    checker.check(result.erased.size() == 4 && !result.erased[0] && result.erased[1] && !result.erased[2] &&
                      !result.erased[3],
                  "impulse: only payload symbol 0 erased");
  }

  // A clock offset over five payload symbols gives at least two slips.
  for (int direction : {1, -1}) {
    const TxResult tx = sound_frame(random, 5, 556 + int(random.below(300)));
    Link link;
    link.ppm = 150.0 * direction;
    link.lead = 5000 + random.below(4000);
    const Received rx = receive(tx.dac, link, random);
    sync::Synchronizer unit;
    run(unit, rx, link, tx.fc, 3000);
    const std::string name = direction > 0 ? "slow transmitter" : "fast transmitter";
    // At 150 ppm the top carriers move by 0.18 bins in a symbol, and the
    // crosstalk between carriers alone is about 14 dB below the points.
    const FrameCheck result = check_frame(checker, name, unit, rx, tx, -10);
    if (result.slips.empty()) continue;
    const double expected = link.ppm * 1e-6 * 16777216.0;
    checker.check(std::fabs(result.sco_q - expected) <= 0.2 * std::fabs(expected),
                  name + ": q within 20% of the true offset (" + std::to_string(result.sco_q) + ")");
    const std::vector<long> starts = window_starts(unit);
    for (size_t w = 0; w < starts.size() && w < result.slips.size(); ++w) {
      const double drift = link.ppm * 1e-6 * double(starts[w] - result.offsets[w] - unit.frames[0].start);
      checker.check(std::fabs(result.slips[w] - drift) <= 0.6,
                    name + ": slip of window " + std::to_string(w) + " follows the true drift");
    }
    bool monotonic = true;
    for (size_t s = 1; s < result.slips.size(); ++s) {
      monotonic &= direction * (result.slips[s] - result.slips[s - 1]) >= 0;
    }
    checker.check(monotonic && direction * result.slips.back() >= 2,
                  name + ": at least two slips, all with the sign of the offset");
  }

  // Frame information that never comes, then a failed FC, then a good frame.
  {
    const int gi = 556 + int(random.below(300));
    const TxResult tx = sound_frame(random, 2, gi);
    std::vector<int32_t> dac;
    std::vector<long> starts;
    for (int copy = 0; copy < 3; ++copy) {
      starts.push_back(long(dac.size()));
      dac.insert(dac.end(), tx.dac.begin(), tx.dac.end());
      dac.insert(dac.end(), 6000, 0);
    }
    Link link;
    link.lead = 5000 + random.below(4000);
    const Received rx = receive(dac, link, random);
    sync::Synchronizer unit;
    run(unit, rx, link, tx.fc, 3000, nullptr, {Info::none, Info::fail, Info::normal});
    checker.check(unit.frames.size() == 3, "info: three frames found");
    if (unit.frames.size() == 3) {
      for (int f = 0; f < 3; ++f) {
        checker.check(unit.frames[f].frame_id == f &&
                          std::labs(unit.frames[f].start - (link.lead + starts[f] - 32)) <= 12,
                      "info: frame " + std::to_string(f) + " timing and ID");
      }
      int windows[3] = {0, 0, 0};
      for (const sync::FftInput &block : unit.blocks) {
        if (block.start >= 0) ++windows[block.token.frame_id % 3];
      }
      checker.check(windows[0] == 1 && windows[1] == 1 && windows[2] == 3,
                    "info: payload windows only for the frame with information");
      checker.check(unit.ends.size() == 1 && unit.ends[0].frame_id == 2, "info: frame end only for the last frame");
      const long fc_window = unit.frames[0].start + 5120 + 756 - 248;
      checker.check(unit.busy_spans.size() == 3 && unit.busy_spans[0].to == fc_window + 10241,
                    "info: carrier sense ends when the frame information times out");
      checker.check(unit.busy_spans.size() == 3 && unit.busy_spans[1].to > unit.busy_spans[1].from &&
                        unit.busy_spans[1].to < unit.frames[1].start + 5120 + 756 + 4096 + 3000 + 64 + 2,
                    "info: carrier sense ends at the failed FC's information");
    }
  }

  // A reset inside the payload, then a frame received as after power-up.
  {
    const TxResult tx = sound_frame(random, 3, 556 + int(random.below(300)));
    Link link;
    link.lead = 5000 + random.below(2000);
    const Received first = receive(tx.dac, link, random);
    sync::Synchronizer unit;
    const long cut = first.start + 5120 + 4096 + 756 + 2000;
    Received part = first;
    part.analog.resize(cut);
    run(unit, part, link, tx.fc, 3000);
    checker.check(unit.frames.size() == 1 && unit.ends.empty(), "reset: first frame cut in its payload");
    unit.reset();
    const Received second = receive(tx.dac, link, random);
    run(unit, second, link, tx.fc, 3000);
    check_frame(checker, "after reset", unit, second, tx, -20);
    checker.check(!unit.frames.empty() && unit.frames[0].frame_id == 0, "reset: frame IDs count from 0 again");
  }

  // A PRS in a listening slot is reported without carrier sense. The idle
  // medium sets the gain 6 to 40 dB below the PRS, so strong ones clip.
  {
    Link link;
    link.lead = 3000 + random.below(3000);
    link.level = 0.3;
    link.snr_db = 6 + 34 * random.uniform();
    const std::vector<int32_t> prs = shape_prs();
    const Received rx = receive(prs, link, random);
    std::vector<uint8_t> slot(rx.analog.size(), 0);
    for (long n = rx.start; n < rx.start + 3584 && n < long(slot.size()); ++n) slot[n] = 1;
    sync::Synchronizer unit;
    FcFields none;
    run(unit, rx, link, none, 3000, &slot);
    std::printf("  PRS: slot from %ld, detections", rx.start);
    for (const sync::Detection &d : unit.detections) std::printf(" %ld (%s, %d)", d.sample, d.prs ? "slot" : "idle", d.agreeing);
    std::printf(", gain %d\n", unit.gain_at(rx.start));
    checker.check(unit.prs_detects.size() == 1, "PRS: one detection");
    if (!unit.prs_detects.empty()) {
      checker.check(unit.prs_detects[0] > rx.start && unit.prs_detects[0] + 2612 < rx.start + 3584,
                    "PRS: reported before the slot ends");
    }
    checker.check(unit.frames.empty() && unit.busy_spans.empty(), "PRS: no frame and no carrier sense");
  }

  // The AGC target for the top mode: over a sweep of input levels the gain settles
  // anywhere in its keep band, and the payload is then measured at the ADC. The
  // error is the ADC code against the unrounded, unclipped input.
  for (Band band : {Band::mhz30, Band::mhz50}) {
    TxFrame frame;
    frame.fc.type = FrameType::data;
    frame.fc.frame_id = int(random.below(256));
    frame.pb_size = PbSize::large;
    frame.robo_gi = 756;
    frame.mask.band = band;
    frame.map.rate = CodeRate::r8_9;
    frame.map.gi = 556;
    frame.map.code.fill(uint8_t(ToneCode::qam4096));
    for (int p = 0; p < 32; ++p) {
      Bits pb(8 * geometry(PbSize::large, CodeRate::half).host_octets);
      for (auto &bit : pb) bit = uint8_t(random.bit());
      frame.pbs.push_back(pb);
    }
    const TxResult tx = transmit(frame);
    const std::string name = band == Band::mhz30 ? "AGC, 30 MHz band" : "AGC, 50 MHz band";
    long samples = 0;
    long clipped = 0;
    long worst_clipped = 0;
    double lowest_snr = 1e9;
    double lowest_rms = 0;
    double highest_rms = -1e9;
    int frames = 0;
    for (double level_db = -10; level_db <= 10; level_db += 0.5) {
      Link link;
      link.level = 0.3 * std::pow(10.0, level_db / 20.0);
      link.snr_db = 60;
      link.lead = 5000 + random.below(2000);
      const Received rx = receive(tx.dac, link, random);
      sync::Synchronizer unit;
      run(unit, rx, link, tx.fc, 3000);
      if (unit.frames.size() != 1) continue;
      ++frames;
      const long first = rx.start + 5120 + 4096 + 756;
      const long last = rx.start + rx.length - 248;
      const int gain = unit.gain_at(first);
      double power = 0;
      double error = 0;
      long clips = 0;
      for (long n = first; n < last; ++n) {
        const double v = rx.analog[n] * std::pow(10.0, (gain - 32) / 20.0);
        const int code = adc(rx.analog[n], gain);
        clips += code == 2047 || code == -2048;
        power += v * v;
        error += (code - v) * (code - v);
      }
      const double rms_db = 10 * std::log10(power / double(last - first) / (2048.0 * 2048.0));
      const double snr = 10 * std::log10(power / error);
      samples += last - first;
      clipped += clips;
      worst_clipped = std::max(worst_clipped, clips);
      lowest_snr = std::min(lowest_snr, snr);
      lowest_rms = std::min(lowest_rms, rms_db);
      highest_rms = std::max(highest_rms, rms_db);
    }
    std::printf("  %s: %d frames, payload RMS %.1f to %.1f dBFS, %ld of %ld samples clipped (at most %ld in a frame), "
                "ADC error at least %.1f dB below the payload\n",
                name.c_str(), frames, lowest_rms, highest_rms, clipped, samples, worst_clipped, lowest_snr);
    checker.check(frames == 41, name + ": every level received");
    checker.check(double(clipped) <= 1e-5 * double(samples), name + ": clipping negligible");
    checker.check(lowest_snr >= 55.0, name + ": ADC error at least 55 dB below the payload");
    checker.check(highest_rms <= -13.0, name + ": payload RMS at most -13 dBFS");
  }

  // Masked preambles: D by hand. 18 kept of 144 leave 1,029 used carriers on
  // the 30 MHz band (L 20 against L(144) = 14) and 1,848 on the 50 MHz band (21).
  {
    std::vector<int> low(18);
    for (int i = 0; i < 18; ++i) low[size_t(i)] = 10 + i;
    CarrierMask reset30;
    CarrierMask reset50;
    reset50.band = Band::mhz50;
    checker.check(sync::syncp_level(reset30) == 0 && sync::syncp_level(reset50) == 0, "D of the reset mask is 0");
    checker.check(sync::syncp_level(syncp_mask(Band::mhz30, low)) == 5, "D of 18 kept on the 30 MHz band is 5");
    checker.check(sync::syncp_level(syncp_mask(Band::mhz50, low)) == 6, "D of 18 kept on the 50 MHz band is 6");
    checker.check(sync::syncp_level(syncp_mask(Band::mhz50, {})) == 15, "D saturates at 15");
    const sync::SyncpKeep keep = sync::syncp_keep(syncp_mask(Band::mhz30, low));
    checker.check(sync::syncp_kept(keep) == 18 && sync::probe_usable(keep) == 16, "K 18 and U 16 of one block of 18");
  }

  // A masked reference whose sidelobe 64 samples early is strong: detection on
  // the sidelobe still times the frame on the true peak.
  {
    std::vector<int> blocks;
    for (int m = kFirstSyncpM; m <= kLastSyncpM; ++m) {
      if (((m - kFirstSyncpM) / 4) % 2 == 0) blocks.push_back(m);
    }
    TxFrame frame;
    frame.fc.type = FrameType::sound;
    frame.fc.symbols = 1;
    frame.map.gi = 756;
    frame.mask = syncp_mask(Band::mhz30, blocks);
    frame.preamble_mask = frame.mask;
    const TxResult tx = transmit(frame);
    int early = 0;
    int timed = 0;
    const int runs = 48;
    for (int r = 0; r < runs; ++r) {
      Link link;
      link.level = 0.15 + 0.4 * random.uniform();
      link.lead = 5000 + random.below(4000);
      const Received rx = receive(tx.dac, link, random);
      sync::Synchronizer unit;
      commit_mask(unit, frame.mask);
      run(unit, rx, link, tx.fc, 3000);
      if (unit.frames.size() != 1) continue;
      const sync::FrameTiming &timing = unit.frames[0];
      early += timing.peak - timing.detect > 8 ? 1 : 0;
      timed += std::labs(timing.start - (rx.start - 32)) <= 2 ? 1 : 0;
      if (timing.peak - timing.detect > 8) std::printf("  blocks of four: nd %ld, np %ld, F against 32 before the start %ld\n", timing.detect,
                  timing.peak, timing.start - (rx.start - 32));
    }
    checker.check(timed == runs, "blocks of four: every frame within 2 samples of 32 before the start");
    checker.check(early > 0, "blocks of four: a detection more than 8 samples before the peak");
  }

  // A masked preamble keeping 18 SYNCP carriers under the top mode on the 50 MHz
  // band: with D the payload neither clips nor reaches the impulse threshold.
  {
    std::vector<int> low(18);
    for (int i = 0; i < 18; ++i) low[size_t(i)] = 10 + i;
    TxFrame frame;
    frame.fc.type = FrameType::data;
    frame.fc.frame_id = int(random.below(256));
    frame.pb_size = PbSize::large;
    frame.robo_gi = 756;
    frame.mask = syncp_mask(Band::mhz50, low);
    frame.preamble_mask = frame.mask;
    frame.map.rate = CodeRate::r8_9;
    frame.map.gi = 556;
    frame.map.code.fill(uint8_t(ToneCode::qam4096));
    for (int p = 0; p < 8; ++p) {
      Bits pb(8 * geometry(PbSize::large, CodeRate::half).host_octets);
      for (auto &bit : pb) bit = uint8_t(random.bit());
      frame.pbs.push_back(pb);
    }
    const TxResult tx = transmit(frame);
    int frames = 0;
    int erased = 0;
    double highest_rms = -1e9;
    long clipped = 0;
    for (double level_db = -6; level_db <= 6; level_db += 3) {
      Link link;
      link.level = 0.3 * std::pow(10.0, level_db / 20.0);
      link.snr_db = 60;
      link.lead = 5000 + random.below(2000);
      const Received rx = receive(tx.dac, link, random);
      sync::Synchronizer unit;
      commit_mask(unit, frame.mask);
      run(unit, rx, link, tx.fc, 3000);
      if (unit.frames.size() != 1) continue;
      ++frames;
      for (const sync::FftInput &block : unit.blocks) erased += block.token.erased ? 1 : 0;
      const long first = rx.start + 5120 + 4096 + 756;
      const long last = rx.start + rx.length - 248;
      const int gain = unit.gain_at(first);
      double power = 0;
      for (long n = first; n < last; ++n) {
        const double v = rx.analog[n] * std::pow(10.0, (gain - 32) / 20.0);
        const int code = adc(rx.analog[n], gain);
        clipped += code == 2047 || code == -2048;
        power += v * v;
      }
      highest_rms = std::max(highest_rms, 10 * std::log10(power / double(last - first) / (2048.0 * 2048.0)));
    }
    std::printf("  18 kept, 50 MHz band, D %d: %d of 5 frames, %d erased windows, %ld clipped samples, "
                "payload RMS up to %.1f dBFS\n", sync::syncp_level(frame.mask), frames, erased, clipped, highest_rms);
    checker.check(frames == 5, "18 kept: every level received");
    checker.check(erased == 0, "18 kept: no window erased");
    checker.check(highest_rms <= -13.0, "18 kept: payload RMS at most -13 dBFS");
  }

  return checker.finish();
}
