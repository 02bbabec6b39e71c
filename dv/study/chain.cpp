#include <algorithm>
#include <atomic>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <thread>
#include <vector>

#include "afe_model.h"
#include "float_model.h"
#include "nks_model.h"
#include "nks_model_chest.h"
#include "nks_model_sync.h"
#include "nks_model_tonemap.h"
#include "tx_selftest.h"

using namespace nks;
using nks::selftest::Random;

namespace {

constexpr int kIterations = 4;
constexpr double kTargetPer = 1e-2;
constexpr double kTargetGap = 0.5;
constexpr double kLinkLevel = 0.3;  // analog level of the DAC's full scale at the ADC
constexpr long kLead = 3000;        // noise-only samples ahead of the PPDU
constexpr long kTail = 1500;
constexpr long kInfoDelay = 3000;   // FC block to frame information, in samples
constexpr int kAfeLatency = 2;
constexpr int kAverageLog2 = 3;     // estimator average of the threshold sweep
constexpr int kSoundSymbols = 1 << kAverageLog2;

struct Mode {
  const char *name;
  int code;
  CodeRate rate;
  Robo robo;
  double low;    // sweep in dB (Es/N0 per used carrier)
  double high;
  double quick;  // SNR of the quick run
};

const Mode kModes[] = {
    {"MINI-ROBO", 2, CodeRate::half, Robo::mini, 2.0, 10.0, 3.5},
    {"ROBO", 2, CodeRate::half, Robo::standard, 2.0, 10.0, 3.5},
    {"HS-ROBO", 2, CodeRate::half, Robo::high_speed, 2.0, 10.0, 3.5},
    {"64-QAM 16/21", 5, CodeRate::r16_21, Robo::off, 17.0, 22.0, 18.5},
    {"4096-QAM 8/9", 8, CodeRate::r8_9, Robo::off, 35.0, 44.0, 37.5},
};
constexpr int kModeCount = int(sizeof kModes / sizeof kModes[0]);

struct Options {
  enum class Run { chain, quick, thresholds } run = Run::chain;
  // Timing of the double chain: the fixed estimator's turn of every window
  // (drift from the clock-offset estimate and the tracking loop), or the
  // windows' integer slips only, which is exact in this channel.
  enum class Timing { shared, ideal } timing = Timing::shared;
  int threads = 3;
  int pbs = 600;          // PBs a sweep point
  int quick_pbs = 80;
  double quick_snr = NAN;  // overrides the modes' quick SNR
  int gi = 756;  // payload guard interval outside ROBO
  bool double_from_adc = false;
  bool exact_fft = false;  // fixed chain's FFT replaced by a double DFT at the same output scale
  int sound_frames = 6;
  int margin = 0;        // estimator margin of the map sweep
  std::vector<int> given;  // thresholds and rate offsets that skip the search
  double map_low = 8.0;  // SNR sweep of the proposed maps, dB
  double map_high = 44.0;
  double map_step = 4.0;
  double step = 0.5;
  uint64_t seed = 1;
  std::vector<int> modes;  // indices into kModes, empty for all
  rx::RxConfig config;
};

double gaussian(Random &random) {
  const double u1 = std::max(random.uniform(), 1e-300);
  const double u2 = random.uniform();
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
}

CarrierMask study_mask() {
  CarrierMask mask;
  mask.band = Band::mhz30;
  return mask;
}

// LINK

// Mean DAC power per used carrier, from the payload of a noise-free sound frame:
// a carrier's Es/N0 is this over the noise variance of a sample, times
// 4,096 / 2 because the samples are real.
double carrier_power() {
  TxFrame frame;
  frame.fc.type = FrameType::sound;
  frame.fc.symbols = 16;
  frame.mask = study_mask();
  const TxResult tx = transmit(frame);
  const long from = kPreambleLength + kFftSize + 756 + kRolloff;
  const long to = long(tx.dac.size()) - kRolloff;
  double sum = 0.0;
  for (long n = from; n < to; ++n) sum += double(tx.dac[n]) * tx.dac[n];
  const double power = sum / double(to - from);
  return power * kFftSize / 2.0 / double(used_carriers(frame.mask).size());
}

struct Link {
  std::vector<int> adc;         // ADC codes
  std::vector<double> ideal;    // the same before rounding and saturation
};

// Runs the synchronizer over the ADC samples of one PPDU in AWGN. Frame
// information is the transmitted FC's, given kInfoDelay samples after the FC
// block, so the FC decode is taken as correct.
struct Reception {
  sync::Synchronizer unit;
  Link link;
  bool found = false;
  sync::FrameTiming timing;
};

void receive(Reception &rx, const TxResult &tx, double snr_db, double power, Random &random) {
  top::AfeConfig afe_config;
  afe_config.gain_latency = kAfeLatency;
  top::Afe afe(afe_config);
  const double sigma = std::sqrt(power / std::pow(10.0, snr_db / 10.0));
  const long total = kLead + long(tx.dac.size()) + kTail;
  rx.link.adc.resize(total);
  rx.link.ideal.resize(total);
  long due = -1;
  size_t informed = 0;
  for (long n = 0; n < total; ++n) {
    const long j = n - kLead;
    const double code = (j >= 0 && j < long(tx.dac.size()) ? tx.dac[j] : 0.0) + sigma * gaussian(random);
    const double analog = kLinkLevel * code / 2048.0;
    const int gain = rx.unit.gain_at(n);
    const int applied = rx.unit.gain_at(std::max(0L, n - kAfeLatency));
    rx.link.adc[n] = afe.adc(analog, gain, true);
    rx.link.ideal[n] = analog * std::pow(10.0, afe.gain_db(applied) / 20.0) * 2048.0;
    rx.unit.sample(rx.link.adc[n]);
    for (; informed < rx.unit.blocks.size(); ++informed) {
      if (rx.unit.blocks[informed].token.kind == chest::SymKind::fc) due = n + kInfoDelay;
    }
    if (due >= 0 && n >= due) {
      rx.unit.frame_info(rx.unit.frames.back().frame_id, int(tx.fc.type), false, tx.fc.symbols, tx.fc.gi, 0,
                         tx.fc.robo, tx.fc.band);
      due = -1;
    }
  }
  rx.found = rx.unit.frames.size() == 1;
  if (rx.found) rx.timing = rx.unit.frames[0];
}

// FRONT ENDS

chest::FftOut fixed_fft(const sync::FftInput &block) {
  FftBlock in{std::vector<Cint>(kFftSize), std::vector<uint8_t>(kFftSize), block.exponent};
  for (int t = 0; t < kFftSize; ++t) in.x[t] = {block.re[t], block.im[t]};
  const FftBlock out = fft(in);
  return chest::FftOut{block.token, out.exponent, out.x};
}

// A double DFT of the same input, scaled to the fixed FFT's output by least
// squares and rounded, to separate the FFT's rounding from the rest of the chain.
chest::FftOut rounded_fft(const sync::FftInput &block) {
  chest::FftOut out = fixed_fft(block);
  // The synchronizer's interpolated windows have both rails.
  std::vector<flt::Complex> exact = flt::fft(std::vector<double>(block.re.begin(), block.re.end()));
  const std::vector<flt::Complex> imaginary = flt::fft(std::vector<double>(block.im.begin(), block.im.end()));
  for (int k = 0; k < kFftSize; ++k) exact[k] += flt::Complex(0.0, 1.0) * imaginary[k];
  std::complex<double> cross = 0.0;
  double power = 0.0;
  for (int k = 0; k < kFftSize; ++k) {
    cross += std::complex<double>(out.bins[k].re, out.bins[k].im) * std::conj(exact[k]);
    power += std::norm(exact[k]);
  }
  const double scale = power > 0.0 ? std::real(cross) / power : 0.0;
  for (int k = 0; k < kFftSize; ++k) {
    out.bins[k].re = int32_t(std::lround(scale * exact[k].real()));
    out.bins[k].im = int32_t(std::lround(scale * exact[k].imag()));
  }
  return out;
}

// The double chain's block: the same samples before the ADC's rounding and
// clipping (or the ADC codes themselves), taken as the synchronizer takes them.
std::vector<double> ideal_block(const Reception &rx, const sync::FftInput &block, bool adc) {
  auto sample = [&](long n) { return adc ? double(rx.link.adc[n]) : rx.link.ideal[n]; };
  std::vector<double> re(kFftSize);
  if (block.token.kind == chest::SymKind::preamble) {
    const int periods = rx.timing.periods;
    const long s0 = rx.timing.start + 3584 - 512 * periods;
    const int scale = periods == 4 ? 4 : periods == 2 ? 8 : 16;
    for (int t = 0; t < kFftSize; ++t) {
      const int i = (t + block.token.gi + 264) % 512;
      double sum = 0.0;
      for (int p = 0; p < periods; ++p) sum += sample(s0 + 512 * p + i);
      re[t] = sum * scale;
    }
  } else {
    for (int t = 0; t < kFftSize; ++t) re[t] = sample(block.start + t) * 16.0;
  }
  return re;
}

double ideal_tau(const sync::FftInput &block) { return double(kRolloff - block.token.sample_offset); }

// ONE FRAME

struct Outcome {
  bool found = false;
  bool fixed_error = true;
  bool double_error = true;
  long clipped = 0;  // ADC samples clipped from the FC window on
};

TxFrame data_frame(const Mode &mode, const ToneMap *map, int gi, Random &random, Bits &host) {
  TxFrame frame;
  frame.fc.type = FrameType::data;
  frame.fc.frame_id = int(random.below(256));
  frame.mask = study_mask();
  frame.robo = mode.robo;
  frame.pb_size = mode.robo == Robo::off ? PbSize::large : robo_pb_size(mode.robo);
  if (map) {
    frame.map = *map;
  } else {
    for (int k = 0; k < kCarriers; ++k) frame.map.code[k] = uint8_t(mode.code);
    frame.map.rate = mode.rate;
  }
  frame.map.gi = gi;
  frame.robo_gi = 756;
  const int host_bits = (frame.pb_size == PbSize::large ? 516 : 132) * 8;
  host.resize(host_bits);
  for (auto &bit : host) bit = uint8_t(random.bit());
  frame.pbs = {host};
  return frame;
}

Outcome run_frame(const Mode &mode, const ToneMap *map, double snr_db, uint64_t seed, double power,
                  const Options &options) {
  Random random(seed);
  Bits host;
  const TxFrame frame = data_frame(mode, map, options.gi, random, host);
  const TxResult tx = transmit(frame);
  const std::vector<int> carriers = used_carriers(frame.mask);

  Reception rx;
  receive(rx, tx, snr_db, power, random);
  Outcome outcome;
  const sync::FftInput *preamble = nullptr;
  const sync::FftInput *fc = nullptr;
  std::vector<const sync::FftInput *> payload;
  for (const sync::FftInput &block : rx.unit.blocks) {
    if (block.token.kind == chest::SymKind::preamble) preamble = &block;
    if (block.token.kind == chest::SymKind::fc) fc = &block;
    if (block.token.kind == chest::SymKind::payload) payload.push_back(&block);
  }
  if (!rx.found || !preamble || !fc || int(payload.size()) != tx.fc.symbols) return outcome;
  outcome.found = true;

  // ADC samples clipped from the FC window on, found against the samples before the ADC
  for (size_t n = size_t(std::max(0L, fc->start)); n < rx.link.adc.size(); ++n) {
    outcome.clipped += std::fabs(rx.link.ideal[n] - rx.link.adc[n]) > 0.5;
  }

  auto body_of = [&host](const Bits &decisions) {
    Bits body = rx::descramble(decisions);
    body.resize(host.size());
    return body;
  };
  const rx::FrameFormat format{tx.fc.pb_size, tx.fc.rate, tx.fc.robo, 1, int(carriers.size())};
  const bool qpsk = mode.robo != Robo::off;

  // Bit-true chain. The window turn of every block is kept, in samples, for
  // the double chain's shared timing.
  chest::ChestConfig chest_config;
  chest_config.eq_width = options.config.eq_width;
  chest::ChannelEstimator estimator(chest_config);
  estimator.set_mask(frame.mask);
  estimator.set_map(0, frame.map);
  estimator.sco(rx.timing.sco_q);
  auto transform = [&options](const sync::FftInput &block) {
    return options.exact_fft ? rounded_fft(block) : fixed_fft(block);
  };
  estimator.fft_block(transform(*preamble));
  estimator.fft_block(transform(*fc));
  std::vector<double> turns = {double(int32_t(estimator.drift())) / (1 << 20) + ideal_tau(*fc)};
  estimator.frame_info(rx.timing.frame_id, Band::mhz30, false);
  estimator.reencode(rx.timing.frame_id, tx.fc_item);
  for (const sync::FftInput *block : payload) {
    const int64_t step = chest::rh(estimator.slope() * (kFftSize + block->token.gi), 12);
    const int64_t predicted = wrap(estimator.drift() + step, 32);
    turns.push_back(double(predicted) / (1 << 20) + ideal_tau(*block));
    estimator.fft_block(transform(*block));
  }
  std::vector<int32_t> stream;
  for (size_t s = 1; s < estimator.outputs.size(); ++s) {
    const chest::SymbolOut &out = estimator.outputs[s];
    std::vector<rx::Carrier> points;
    for (const chest::Beat &beat : out.beats) points.push_back({beat.point_i, beat.point_q, beat.weight, beat.code});
    const std::vector<int32_t> llrs = rx::demap_symbol(points, qpsk, out.token.erased, options.config);
    stream.insert(stream.end(), llrs.begin(), llrs.end());
  }
  rx::InputBuffer buffer(rx::block_size(format), rx::block_rate(format), options.config);
  for (const rx::RowBeat &row : rx::payload_rows(stream, format, options.config)) buffer.write(row);
  const rx::DecodeResult fixed = rx::turbo_decode_crc(buffer.llrs(), kIterations, false, options.config);
  outcome.fixed_error = body_of(fixed.bits) != host;

  // Double chain
  flt::ChannelEstimate channel;
  const bool adc = options.double_from_adc;
  const bool shared = options.timing == Options::Timing::shared;
  // The shared turns hold the delay that the fixed estimator took out of its
  // preamble estimate, so the double estimate loses the same delay.
  const double delay = shared ? double(estimator.preamble_delay()) / (1 << 20) : 0.0;
  channel.preamble(flt::fft(ideal_block(rx, *preamble, adc)), preamble->token.gi, delay);
  const double fc_tau = shared ? turns[0] : ideal_tau(*fc);
  channel.refine(flt::turn(flt::fft(ideal_block(rx, *fc, adc)), fc_tau), carriers, tx.fc_item, Band::mhz30);
  std::vector<double> soft;
  for (size_t s = 0; s < payload.size(); ++s) {
    const sync::FftInput *block = payload[s];
    const double tau = shared ? turns[s + 1] : ideal_tau(*block);
    const std::vector<flt::Complex> turned = flt::turn(flt::fft(ideal_block(rx, *block, adc)), tau);
    for (int k : carriers) {
      const int code = qpsk ? 2 : frame.map.code[k];
      const flt::Equalized point = channel.equalize(turned[k], k);
      std::vector<double> llrs = flt::demap_carrier(point.point, code, point.noise);
      if (block->token.erased || point.noise == 0.0) std::fill(llrs.begin(), llrs.end(), 0.0);
      soft.insert(soft.end(), llrs.begin(), llrs.end());
    }
  }
  const std::vector<flt::BlockLlrs> blocks =
      flt::deinterleave(soft, tx.fc.pb_size, tx.fc.rate, tx.fc.robo, 1, int(carriers.size()));
  if (!blocks.empty()) {
    const flt::DecodeResult exact = flt::turbo_decode(
        blocks[0], kIterations, [](const Bits &d) { return rx::stream_passes(d, false); });
    outcome.double_error = body_of(exact.bits) != host;
  }
  return outcome;
}

// SWEEP

struct Point {
  double snr = 0.0;
  int pbs = 0;
  int missed = 0;  // frames the synchronizer did not deliver, errors in both chains
  int fixed_errors = 0;
  int double_errors = 0;
  long clipped = 0;  // clipped ADC samples from the FC window on, over all frames
  double per(bool fixed) const { return double(fixed ? fixed_errors : double_errors) / pbs; }
};

uint64_t frame_seed(const Options &options, int mode_index, double snr, int index) {
  return options.seed * 1000003ull + uint64_t(mode_index) * 7919ull +
         uint64_t(std::lround(snr * 100.0) + 10000) * 104729ull + uint64_t(index) * 15485863ull;
}

template <typename Job>
void parallel(int count, int threads, const Job &job) {
  std::atomic<int> next{0};
  auto worker = [&]() {
    for (int k; (k = next++) < count;) job(k);
  };
  std::vector<std::thread> pool;
  for (int t = 0; t < threads; ++t) pool.emplace_back(worker);
  for (auto &thread : pool) thread.join();
}

Point run_point(const Mode &mode, int mode_index, double snr, int pbs, double power, const Options &options,
                const ToneMap *map = nullptr) {
  std::vector<Outcome> outcomes(pbs);
  parallel(pbs, options.threads, [&](int k) {
    outcomes[k] = run_frame(mode, map, snr, frame_seed(options, mode_index, snr, k), power, options);
  });
  Point point;
  point.snr = snr;
  point.pbs = pbs;
  for (const Outcome &o : outcomes) {
    point.missed += !o.found;
    point.fixed_errors += o.fixed_error;
    point.double_errors += o.double_error;
    point.clipped += o.clipped;
  }
  return point;
}

// SNR at the target PER by log-linear interpolation between the points that
// bracket it. NaN when the sweep does not bracket it.
double crossing(const std::vector<Point> &points, bool fixed) {
  for (size_t k = 1; k < points.size(); ++k) {
    double a = points[k - 1].per(fixed);
    double b = points[k].per(fixed);
    if (a >= kTargetPer && b < kTargetPer) {
      if (b == 0.0) b = 0.5 / points[k].pbs;
      const double fraction = (std::log10(a) - std::log10(kTargetPer)) / (std::log10(a) - std::log10(b));
      return points[k - 1].snr + fraction * (points[k].snr - points[k - 1].snr);
    }
  }
  return NAN;
}

// Two-sided 95 % Clopper-Pearson-like bound by the Wilson score, as a PER range.
void wilson(int errors, int n, double &low, double &high) {
  const double z = 1.96;
  const double p = double(errors) / n;
  const double centre = (p + z * z / (2 * n)) / (1 + z * z / n);
  const double half = z * std::sqrt(p * (1 - p) / n + z * z / (4.0 * n * n)) / (1 + z * z / n);
  low = std::max(0.0, centre - half);
  high = std::min(1.0, centre + half);
}

std::vector<int> selected_modes(const Options &options) {
  if (!options.modes.empty()) return options.modes;
  std::vector<int> all;
  for (int m = 0; m < kModeCount; ++m) all.push_back(m);
  return all;
}

int chain_study(const Options &options, double power) {
  bool ok = true;
  std::vector<std::string> lines;
  for (int m : selected_modes(options)) {
    const Mode &mode = kModes[m];
    std::vector<Point> points;
    std::printf("%s, PB error rate against Es/N0, %d PBs a point\n", mode.name, options.pbs);
    std::printf("%8s %6s %7s %12s %12s %18s %8s\n", "SNR dB", "PBs", "missed", "fixed PER", "double PER",
                "fixed PER 95 %", "clipped");
    for (double snr = mode.low; snr <= mode.high + 1e-9; snr += options.step) {
      const Point point = run_point(mode, m, snr, options.pbs, power, options);
      double low = 0.0;
      double high = 0.0;
      wilson(point.fixed_errors, point.pbs, low, high);
      std::printf("%8.2f %6d %7d %12.4f %12.4f %8.4f to %.4f %8ld\n", snr, point.pbs, point.missed,
                  point.per(true), point.per(false), low, high, point.clipped);
      std::fflush(stdout);
      points.push_back(point);
      if (point.fixed_errors == 0 && point.double_errors == 0) break;
    }
    std::printf("\n");
    const double fixed = crossing(points, true);
    const double exact = crossing(points, false);
    const double gap = fixed - exact;
    const bool pass = !std::isnan(gap) && gap <= kTargetGap;
    ok = ok && pass;
    char line[160];
    std::snprintf(line, sizeof line, "%-14s %10.2f %10.2f %9.2f  %s", mode.name, fixed, exact, gap,
                  pass ? "within 0.5 dB" : "MISSED");
    lines.push_back(line);
  }
  std::printf("SNR at PB error rate 1e-2 through the whole receive chain, %d iterations\n", kIterations);
  std::printf("%-14s %10s %10s %9s\n", "mode", "fixed dB", "double dB", "gap dB");
  for (const std::string &line : lines) std::printf("%s\n", line.c_str());
  return ok ? 0 : 1;
}

// At one SNR per mode the fixed chain, given 0.5 dB more, must see no more
// PB errors than the double chain at the SNR itself. The double chain must
// see some errors and some passes there, or the point is off the waterfall
// and the comparison says nothing.
int quick_study(const Options &options, double power) {
  bool ok = true;
  const std::vector<int> modes = options.modes.empty() ? std::vector<int>{1, 3, 4} : options.modes;
  for (int m : modes) {
    const Mode &mode = kModes[m];
    const double snr = std::isnan(options.quick_snr) ? mode.quick : options.quick_snr;
    const Point reference = run_point(mode, m, snr, options.quick_pbs, power, options);
    const Point shifted = run_point(mode, m, snr + kTargetGap, options.quick_pbs, power, options);
    const bool pass = reference.double_errors > 0 && reference.double_errors < reference.pbs &&
                      shifted.fixed_errors <= reference.double_errors;
    ok = ok && pass;
    std::printf("%-14s double PER %.3f at %.2f dB, fixed PER %.3f at %.2f dB (%d PBs each, %d and %d missed, "
                "%ld clipped samples)  %s\n",
                mode.name, reference.per(false), reference.snr, shifted.per(true), shifted.snr, reference.pbs,
                reference.missed, shifted.missed, reference.clipped + shifted.clipped, pass ? "PASS" : "FAIL");
    std::fflush(stdout);
  }
  return ok ? 0 : 1;
}

// TONE-MAP THRESHOLDS

// The estimator's carrier SNRs s (sixteenths of an octave) from one sound
// frame of 2^K symbols, averaged as the estimator averages them. Carriers
// that the frame did not reach read -1.
std::vector<int> sound_snrs(double snr_db, uint64_t seed, double power, int gi) {
  Random random(seed);
  TxFrame frame;
  frame.fc.type = FrameType::sound;
  frame.map.gi = gi;
  frame.fc.symbols = kSoundSymbols;
  frame.fc.frame_id = int(random.below(256));
  frame.mask = study_mask();
  const TxResult tx = transmit(frame);
  Reception rx;
  receive(rx, tx, snr_db, power, random);
  std::vector<int> snrs(kCarriers, -1);
  if (!rx.found) return snrs;
  chest::ChannelEstimator estimator;
  estimator.set_mask(frame.mask);
  estimator.sco(rx.timing.sco_q);
  for (const sync::FftInput &block : rx.unit.blocks) {
    const chest::SymKind kind = block.token.kind;
    if (kind != chest::SymKind::preamble && kind != chest::SymKind::fc && kind != chest::SymKind::sound) continue;
    estimator.fft_block(fixed_fft(block));
    if (kind == chest::SymKind::fc) {
      estimator.frame_info(rx.timing.frame_id, Band::mhz30, false);
      estimator.reencode(rx.timing.frame_id, tx.fc_item);
    }
  }
  std::vector<int> sums(kCarriers, 0);
  std::vector<int> powers(kCarriers, 0);
  std::vector<uint8_t> seen(kCarriers, 0);
  int symbols = 0;
  for (const chest::SymbolOut &out : estimator.outputs) {
    if (out.token.kind != chest::SymKind::sound || out.token.erased) continue;
    ++symbols;
    for (const chest::SoundBeat &beat : out.sound) {
      const int log = tonemap::log_noise(beat.error);
      powers[beat.carrier] = seen[beat.carrier] ? tonemap::log_add(powers[beat.carrier], log) : log;
      sums[beat.carrier] += log;
      seen[beat.carrier] = 1;
    }
  }
  if (symbols != (1 << kAverageLog2)) return snrs;
  tonemap::Config config;
  config.average_log2 = kAverageLog2;
  for (int k = 0; k < kCarriers; ++k) {
    if (seen[k]) snrs[k] = tonemap::evaluate_carrier(config, sums[k], powers[k], true).snr;
  }
  return snrs;
}

// The first `frames` sound frames that the synchronizer delivers, of at most
// four times as many sent.
std::vector<std::vector<int>> sound_frames(double snr_db, int frames, int salt, double power, const Options &options) {
  std::vector<std::vector<int>> sent(4 * frames);
  parallel(4 * frames, options.threads, [&](int f) {
    sent[f] = sound_snrs(snr_db, frame_seed(options, salt, snr_db, f), power, options.gi);
  });
  std::vector<std::vector<int>> delivered;
  for (auto &frame : sent) {
    if (int(delivered.size()) < frames && std::any_of(frame.begin(), frame.end(), [](int s) { return s >= 0; })) {
      delivered.push_back(std::move(frame));
    }
  }
  return delivered;
}

struct Reading {
  double mean = 0.0;
  double spread = 0.0;  // standard deviation over carriers and frames
  int frames = 0;
};

Reading sound_reading(double snr_db, int frames, double power, const Options &options) {
  const std::vector<std::vector<int>> values = sound_frames(snr_db, frames, 90, power, options);
  Reading reading;
  double sum = 0.0;
  double squares = 0.0;
  long count = 0;
  for (const auto &frame : values) {
    bool any = false;
    for (int s : frame) {
      if (s < 0) continue;
      any = true;
      sum += s;
      squares += double(s) * s;
      ++count;
    }
    reading.frames += any;
  }
  if (count == 0) return reading;
  reading.mean = sum / count;
  reading.spread = std::sqrt(std::max(0.0, squares / count - reading.mean * reading.mean));
  return reading;
}

// The map and rate that the estimator proposes from one sound frame.
ToneMap proposed_map(const tonemap::Config &config, const std::vector<int> &snrs, int &rate, int &bits) {
  static constexpr int kThroughput[3] = {63, 96, 112};
  std::array<std::array<uint8_t, kCarriers>, 3> codes{};
  std::array<long, 3> totals{};
  for (int k = 0; k < kCarriers; ++k) {
    if (snrs[k] < 0) continue;
    // s already holds the power sum's part, so the sum is given alone
    const int mean = 288 - snrs[k];
    const tonemap::Carrier carrier = tonemap::evaluate_carrier(config, mean << config.average_log2, 0, true);
    for (int q = 0; q < 3; ++q) {
      codes[q][k] = uint8_t(carrier.code[q]);
      totals[q] += tonemap::code_bits(carrier.code[q]);
    }
  }
  rate = 0;
  for (int q = 1; q < 3; ++q) {
    if ((config.rate_enable >> q & 1) && kThroughput[q] * totals[q] > kThroughput[rate] * totals[rate]) rate = q;
  }
  bits = int(totals[rate]);
  ToneMap map;
  map.code = codes[rate];
  map.rate = CodeRate(rate);
  return map;
}

// Rate 1/2 SNR guesses of codes 1 to 8, dB, to centre each search.
constexpr double kGuess[8] = {2.0, 5.0, 8.5, 11.0, 17.0, 22.5, 28.0, 33.5};
constexpr double kRateGuess[3] = {0.0, 2.0, 4.0};
const char *const kRateName[3] = {"1/2", "16/21", "8/9"};

// Least SNR on a 0.25 dB grid whose PER, over `pbs` PBs, is at most the
// target, by bisection over [low, high].
double threshold_snr(const Mode &mode, int index, double low, double high, int pbs, double power,
                     const Options &options, int &errors_at) {
  // Frames that the synchronizer misses are left out, because no threshold changes them.
  auto passes = [&](double snr, int &errors) {
    const Point point = run_point(mode, index, snr, pbs, power, options);
    errors = point.fixed_errors - point.missed;
    const int delivered = point.pbs - point.missed;
    return delivered > 0 && errors <= kTargetPer * delivered;
  };
  // The top of the range moves up 3 dB at a time, at most three times.
  int errors = 0;
  int raised = 0;
  while (!passes(high, errors)) {
    if (++raised > 3) {
      errors_at = errors;
      return NAN;
    }
    low = high;
    high += 3.0;
  }
  errors_at = errors;
  while (high - low > 0.25 + 1e-9) {
    const double middle = std::round((low + high) / 2.0 * 4.0) / 4.0;
    if (passes(middle, errors)) {
      high = middle;
      errors_at = errors;
    } else {
      low = middle;
    }
  }
  return high;
}

// Threshold of code i at rate 1/2 from the reading at its PER target, and one
// offset per rate that covers every code.
// Returns false when no set could be formed. `complete` is cleared when a
// search or a reading failed.
bool search_thresholds(tonemap::Config &config, const Options &options, double power, bool &complete) {
  std::printf("Tone-map thresholds. Each code alone on every carrier, one PB a frame, %d PBs a probe,\n",
              options.pbs);
  std::printf("bisection on a 0.25 dB grid for PB error rate %.0e or less in the fixed chain, over the frames\n",
              kTargetPer);
  std::printf("that the synchronizer delivers. The reading is the estimator's mean s over %d sound frames\n"
              "of %d symbols (K = %d) at that SNR.\n\n",
              options.sound_frames, kSoundSymbols, kAverageLog2);
  std::printf("%5s %6s %9s %7s %9s %9s\n", "code", "rate", "SNR dB", "errors", "s mean", "s spread");
  std::array<std::array<double, 3>, 8> readings{};
  complete = true;
  for (int code = 1; code <= 8; ++code) {
    for (int q = 0; q < 3; ++q) {
      const Mode mode{"map", code, CodeRate(q), Robo::off, 0.0, 0.0, 0.0};
      const double centre = kGuess[code - 1] + kRateGuess[q];
      int errors = 0;
      const double snr = threshold_snr(mode, 20 + 3 * code + q, centre - 3.0, centre + 5.0, options.pbs, power,
                                       options, errors);
      Reading reading;
      if (!std::isnan(snr)) reading = sound_reading(snr, options.sound_frames, power, options);
      readings[code - 1][q] = std::isnan(snr) ? NAN : reading.mean;
      complete = complete && !std::isnan(snr) && reading.frames == options.sound_frames;
      std::printf("%5d %6s %9.2f %7d %9.1f %9.1f\n", code, kRateName[q], snr, errors, reading.mean, reading.spread);
      std::fflush(stdout);
    }
  }
  // A code whose search failed at 16/21 or 8/9 is left out of that offset,
  // and the sweep still fails. Without every rate 1/2 threshold there is no set.
  for (int code = 1; code <= 8; ++code) {
    if (std::isnan(readings[code - 1][0])) {
      std::printf("No rate 1/2 threshold for code %d, so no threshold set is given.\n", code);
      return false;
    }
    config.threshold[code - 1] = int(std::ceil(readings[code - 1][0]));
  }
  for (int q = 1; q < 3; ++q) {
    int offset = 0;
    for (int code = 1; code <= 8; ++code) {
      if (std::isnan(readings[code - 1][q])) {
        std::printf("Code %d at rate %s is left out of the rate offset.\n", code, kRateName[q]);
        continue;
      }
      offset = std::max(offset, int(std::ceil(readings[code - 1][q])) - config.threshold[code - 1]);
    }
    config.rate_offset[q - 1] = offset;
  }
  std::printf("\n");
  return true;

}

int threshold_study(const Options &options, double power) {
  tonemap::Config config;
  config.average_log2 = kAverageLog2;
  config.margin = options.margin;
  bool ok = true;
  if (options.given.empty()) {
    if (!search_thresholds(config, options, power, ok)) return 1;
  } else {
    for (int i = 0; i < 8; ++i) config.threshold[i] = options.given[i];
    config.rate_offset = {options.given[8], options.given[9]};
  }
  std::printf("threshold[0..7] =");
  for (int t : config.threshold) std::printf(" %d", t);
  std::printf("\nrate_offset[0..1] = %d %d, margin %d, average_log2 %d\n\n", config.rate_offset[0],
              config.rate_offset[1], config.margin, config.average_log2);

  // Maps proposed from one sound frame each, then data PBs on them
  std::printf("Maps from the estimator at these settings, each from one sound frame, then %d data PBs a point\n",
              options.pbs);
  std::printf("on maps from %d sound frames in turn.\n", options.sound_frames);
  std::printf("%8s %6s %10s %7s %7s %10s %18s\n", "SNR dB", "rate", "bits/sym", "PBs", "missed", "fixed PER",
              "95 %");
  for (double snr = options.map_low; snr <= options.map_high + 1e-9; snr += options.map_step) {
    std::vector<ToneMap> maps;
    std::vector<int> rates;
    std::vector<int> totals;
    for (const std::vector<int> &snrs : sound_frames(snr, options.sound_frames, 91, power, options)) {
      int rate = 0;
      int bits = 0;
      maps.push_back(proposed_map(config, snrs, rate, bits));
      rates.push_back(rate);
      totals.push_back(bits);
    }
    if (maps.empty()) {
      std::printf("%8.2f no sound frame delivered\n", snr);
      ok = false;
      continue;
    }
    std::vector<Outcome> outcomes(options.pbs);
    const Mode mode{"map", 0, CodeRate::half, Robo::off, 0.0, 0.0, 0.0};
    parallel(options.pbs, options.threads, [&](int k) {
      const ToneMap &map = maps[k % maps.size()];
      outcomes[k] = run_frame(mode, &map, snr, frame_seed(options, 92, snr, k), power, options);
    });
    // Frames that the synchronizer misses are counted apart, because no map changes them.
    int errors = 0;
    int delivered = 0;
    for (const Outcome &o : outcomes) {
      delivered += o.found;
      errors += o.found && o.fixed_error;
    }
    const int missed = options.pbs - delivered;
    double low = 0.0;
    double high = 0.0;
    if (delivered > 0) wilson(errors, delivered, low, high);
    const double per = delivered > 0 ? double(errors) / delivered : 1.0;
    const bool pass = delivered > 0 && per <= kTargetPer;
    ok = ok && pass;
    std::printf("%8.2f %6s %10d %7d %7d %10.4f %8.4f to %.4f  %s\n", snr, kRateName[rates[0]], totals[0], delivered,
                missed, per, low, high, pass ? "" : "above 1e-2");
    std::fflush(stdout);
  }
  return ok ? 0 : 1;
}

}  // namespace

int main(int argc, char **argv) {
  Options options;
  for (int k = 1; k < argc; ++k) {
    const char *arg = argv[k];
    if (std::strcmp(arg, "--quick") == 0) options.run = Options::Run::quick;
    else if (std::strcmp(arg, "--thresholds") == 0) options.run = Options::Run::thresholds;
    else if (std::strncmp(arg, "--threads=", 10) == 0) options.threads = std::atoi(arg + 10);
    else if (std::strcmp(arg, "--ideal-timing") == 0) options.timing = Options::Timing::ideal;
    else if (std::strcmp(arg, "--double-from-adc") == 0) options.double_from_adc = true;
    else if (std::strcmp(arg, "--exact-fft") == 0) options.exact_fft = true;
    else if (std::strncmp(arg, "--set=", 6) == 0) {
      const char *text = arg + 6;
      for (;;) {
        char *end = nullptr;
        const long value = std::strtol(text, &end, 10);
        if (end == text) break;
        options.given.push_back(int(value));
        if (*end != ',') break;
        text = end + 1;
      }
      if (options.given.size() != 10) {
        std::fprintf(stderr, "--set takes eight thresholds and two rate offsets\n");
        return 2;
      }
    }
    else if (std::strncmp(arg, "--margin=", 9) == 0) options.margin = std::atoi(arg + 9);
    else if (std::strncmp(arg, "--sound-frames=", 15) == 0) options.sound_frames = std::atoi(arg + 15);
    else if (std::strncmp(arg, "--gi=", 5) == 0) options.gi = std::atoi(arg + 5);
    else if (std::strncmp(arg, "--pbs=", 6) == 0) options.pbs = std::atoi(arg + 6);
    else if (std::strncmp(arg, "--quick-snr=", 12) == 0) options.quick_snr = std::atof(arg + 12);
    else if (std::strncmp(arg, "--quick-pbs=", 12) == 0) options.quick_pbs = std::atoi(arg + 12);
    else if (std::strncmp(arg, "--step=", 7) == 0) options.step = std::atof(arg + 7);
    else if (std::strncmp(arg, "--mode=", 7) == 0) options.modes.push_back(std::atoi(arg + 7));
    else if (std::strncmp(arg, "--eq-width=", 11) == 0) options.config.eq_width = std::atoi(arg + 11);
    else if (std::strncmp(arg, "--llr-width=", 12) == 0) options.config.llr_width = std::atoi(arg + 12);
    else if (std::strncmp(arg, "--acc-width=", 12) == 0) options.config.llr_acc_width = std::atoi(arg + 12);
    else if (std::strncmp(arg, "--ext-width=", 12) == 0) options.config.ext_width = std::atoi(arg + 12);
    else if (std::strncmp(arg, "--metric-width=", 15) == 0) options.config.metric_width = std::atoi(arg + 15);
    else if (std::strncmp(arg, "+seed=", 6) == 0) options.seed = std::strtoull(arg + 6, nullptr, 0);
    else {
      std::fprintf(stderr,
                   "usage: %s [--quick | --thresholds] [--ideal-timing] [--double-from-adc] [--exact-fft] [--gi=N]\n"
                   "       [--sound-frames=N] [--margin=N] [--set=T1,..,T8,O1,O2] [--threads=N] [--pbs=N]\n"
                   "       [--quick-pbs=N] [--quick-snr=DB] [--step=DB] [--mode=N]... [+seed=N]\n"
                   "       [--eq-width=N] [--llr-width=N] [--acc-width=N] [--ext-width=N] [--metric-width=N]\n",
                   argv[0]);
      return 2;
    }
  }
  for (int m : options.modes) {
    if (m < 0 || m >= kModeCount) {
      std::fprintf(stderr, "mode %d: there are %d modes\n", m, kModeCount);
      return 2;
    }
  }
  options.threads = std::clamp(options.threads, 1, 3);
  const double power = carrier_power();
  std::printf("Whole receive chain, fixed-point model against the double-precision model\n");
  std::printf("Run as:");
  for (int k = 0; k < argc; ++k) std::printf(" %s", argv[k]);
  std::printf("\n");
  std::printf("Transmit model DAC codes, AWGN at the ADC, the AFE model's 12-bit ADC, the synchronizer model.\n");
  std::printf("Fixed: %s, channel estimator, demapper and decoder models. Double: %s,\n",
              options.exact_fft ? "double DFT rounded at the FFT model's output scale" : "FFT",
              options.double_from_adc ? "the same ADC codes" : "the same samples before the ADC's rounding and clipping");
  std::printf("at the synchronizer's windows, through a double FFT, the same channel estimate\n");
  std::printf("in double, the float demapper and decoder. Double timing: %s.\n",
              options.timing == Options::Timing::shared
                  ? "the fixed estimator's window turns (same clock-offset estimate and tracking)"
                  : "ideal, the windows' integer slips only (no clock offset in this channel)");
  std::printf("FC decoding is taken as correct. One PB a frame, 30 MHz band without notches, %d iterations,\n",
              kIterations);
  std::printf("payload guard interval %d samples outside ROBO.\n\n", options.gi);
  int status = 1;
  const char *name = "study_chain";
  switch (options.run) {
    case Options::Run::chain: status = chain_study(options, power); break;
    case Options::Run::quick: status = quick_study(options, power); name = "chain_quick"; break;
    case Options::Run::thresholds: status = threshold_study(options, power); name = "study_thresholds"; break;
  }
  const char *missed = options.run == Options::Run::quick ? "a mode outside 0.5 dB at its quick point"
                       : options.run == Options::Run::chain ? "a mode outside 0.5 dB or not bracketed"
                                                            : "a search or a map point above 1e-2";
  std::printf("%s %s: %s\n", status == 0 ? "PASS" : "FAIL", name, status == 0 ? "every figure met" : missed);
  return status;
}
