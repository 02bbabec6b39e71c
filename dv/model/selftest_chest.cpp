#include <cmath>
#include <complex>
#include <cstdio>
#include <string>
#include <vector>

#include "nks_model.h"
#include "nks_model_chest.h"
#include "tx_selftest.h"

using namespace nks;
using namespace nks::chest;
using nks::selftest::Checker;
using nks::selftest::Random;

namespace {

using Complex = std::complex<double>;

// SCENE

struct Scene {
  std::string name;
  Band band = Band::mhz30;
  bool sound = false;
  bool robo = false;
  int fc_gi = 756;
  int gi = 556;
  int symbols = 4;
  int sco_q = 0;                  // 2^-24 samples a sample, as sync gives it
  int true_q = 0;                 // the channel's own offset
  std::vector<Complex> channel;   // per carrier, 1.0 is unity gain
  std::vector<bool> erased;       // per payload symbol
  double sat_limit = 0;           // clip level of the synthesized samples
  double noise = 0;               // RMS of added noise, FFT input LSBs
  double start = 0;               // frame start error in samples, positive when early
  bool top_mode = false;          // 4096-QAM on every carrier
};

struct Frame {
  CarrierMask mask;
  ToneMap map;
  Bits fc_item;
  std::vector<std::vector<Cint>> points;  // mapper points, FC symbol first
  std::vector<int> offsets;               // sample_offset, FC symbol first
  std::vector<double> delays;             // true delay at the window centre
  double preamble_delay = 0;
};

// Sync's slip of a window from the predicted drift q * (W - F).
int slip(int64_t q, int64_t distance) {
  return int(saturate((q * distance + (int64_t(1) << 23)) >> 24, 13));
}

Frame build_frame(const Scene &scene, Random &random) {
  Frame frame;
  frame.mask.band = scene.band;
  const int last = scene.band == Band::mhz50 ? kLastCarrier50 : kLastCarrier30;
  for (int k = 0; k < kCarriers; ++k) {
    const bool notch = !scene.top_mode && ((k >= 300 && k < 340) || (k > kFirstCarrier && random.below(40) == 0));
    frame.mask.notched[k] = notch ? 1 : 0;
  }
  for (int k = kFirstCarrier; k <= last; ++k) {
    const uint32_t draw = random.below(20);
    frame.map.code[k] = uint8_t(draw == 0 ? 0 : draw == 1 ? 11 : 1 + random.below(8));
    if (scene.top_mode) frame.map.code[k] = 8;
  }

  FcFields fields;
  fields.type = scene.sound ? FrameType::sound : FrameType::data;
  fields.band = scene.band;
  fields.gi = scene.gi;
  fields.symbols = scene.symbols;
  fields.frame_id = 5;
  fields.host = uint32_t(random.next());
  const Bits block = fc_block(fields);
  const Loading fc_loading = qpsk_loading(frame.mask);
  frame.fc_item = fc_item(block, int(fc_loading.carrier.size()));

  Loading loading = scene.sound ? sound_loading(frame.mask)
                    : scene.robo ? qpsk_loading(frame.mask)
                                 : payload_loading(frame.map, frame.mask);
  Bits payload(size_t(loading.total) * scene.symbols);
  for (auto &bit : payload) bit = uint8_t(random.bit());
  frame.points = map_frame(frame.fc_item, payload, fc_loading, loading, scene.symbols);

  // Windows relative to F, and the slips sync would give them.
  const int64_t q = scene.sco_q;
  const double slope = double(scene.true_q) / 16777216.0;
  frame.preamble_delay = slope * 2560.0 + scene.start;
  int64_t start = 4872 + scene.fc_gi;
  for (int s = 0; s <= scene.symbols; ++s) {
    if (s == 1) start += 4096 + scene.gi;
    if (s > 1) start += 4096 + scene.gi;
    const int offset = slip(q, start);
    frame.offsets.push_back(offset);
    frame.delays.push_back(slope * double(start + 2048) - offset + scene.start);
  }
  return frame;
}

// SYNTHESIS

std::vector<Complex> inverse_dft(std::vector<Complex> spectrum) {
  for (auto &v : spectrum) v = std::conj(v);
  nks::selftest::fft_double(spectrum);
  for (auto &v : spectrum) v = std::conj(v);
  return spectrum;
}

// The FFT's output for a window holding `points` through the channel with
// `delay` samples and the 496-sample turn of the receiver's window.
FftOut window_block(const Scene &scene, const std::vector<Cint> &points, double delay,
                    const SymToken &token, int &clipped, Random &random) {
  std::vector<Complex> spectrum(kFftSize);
  for (int k = 1; k < kCarriers; ++k) {
    const double turn = -2.0 * M_PI * k * (delay + kRolloff) / kFftSize;
    spectrum[k] = Complex(points[k].re, points[k].im) * scene.channel[k] * std::polar(1.0, turn);
  }
  const std::vector<Complex> time = inverse_dft(spectrum);
  FftBlock in{std::vector<Cint>(kFftSize), std::vector<uint8_t>(kFftSize), -4};
  for (int t = 0; t < kFftSize; ++t) {
    double u = 2.0 * time[t].real() / 64.0;
    if (scene.noise > 0) {
      const double u1 = std::max(random.uniform(), 1e-300);
      u += scene.noise * std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * random.uniform());
    }
    if (std::fabs(u) > scene.sat_limit) {
      ++clipped;
      u = u > 0 ? scene.sat_limit : -scene.sat_limit;
    }
    in.x[t] = {int32_t(std::lround(u)), 0};
  }
  const FftBlock out = fft(in);
  return FftOut{token, out.exponent, out.x};
}

// The preamble block of the receive chapter for a SYNCP through the channel,
// without the SYNCP carriers that the mask notches.
FftOut preamble_block(const Scene &scene, const CarrierMask &mask, double delay, const SymToken &token) {
  FftBlock in{std::vector<Cint>(kFftSize), std::vector<uint8_t>(kFftSize), -4};
  std::vector<double> period(kShortSymbol);
  for (int i = 0; i < kShortSymbol; ++i) {
    Complex sum = 0;
    for (int m = 10; m <= 153; ++m) {
      const int k = 8 * m;
      if (mask.notched[k]) continue;
      const double angle = reference_phase(k) * M_PI / 4.0 + 2.0 * M_PI * m * (i + 256) / 512.0 -
                           2.0 * M_PI * k * delay / kFftSize;
      sum += 256.0 * std::sqrt(8.0) * scene.channel[k] * std::polar(1.0, angle);
    }
    period[i] = sum.real();
  }
  for (int t = 0; t < kFftSize; ++t) {
    in.x[t] = {int32_t(std::lround(period[(t + token.gi + 264) % kShortSymbol])), 0};
  }
  const FftBlock out = fft(in);
  return FftOut{token, out.exponent, out.x};
}

// DOUBLE-PRECISION CHAPTER

// The estimator's arithmetic without rounding: exact turns, an exact
// reciprocal and the real loop update. It starts from the same FFT bins.
class DoubleChest {
 public:
  void preamble(const FftOut &block, int sco_q, const CarrierMask &mask) {
    slope_ = double(sco_q) / 16777216.0;
    noise_floor_ = std::ldexp(1.0, 2 * block.exponent + 7);
    std::array<bool, 154> valid{};
    std::array<Complex, 154> raw{};
    for (int m = 10; m <= 153; ++m) {
      const Complex y = bin(block, 8 * m) *
                        std::polar(1.0, -2.0 * M_PI * m * (block.token.gi - 504) / 512.0);
      raw[m] = y / (std::sqrt(8.0) * phase(8 * m));
      valid[m] = carrier_used(mask, 8 * m);
    }

    // Delay from the phase step between unmasked neighbours, then the slope
    // removed and the masked carriers filled by straight lines.
    Complex step = 0;
    for (int m = 10; m < 153; ++m) {
      if (valid[m] && valid[m + 1]) step += raw[m + 1] * std::conj(raw[m]);
    }
    exact_delay_ = std::abs(step) > 0 ? -512.0 * std::arg(step) / (2.0 * M_PI) : 0.0;
    delay_ = std::round(8.0 * exact_delay_) / 8.0;
    for (int m = 10; m <= 153; ++m) {
      raw[m] *= std::polar(1.0, 2.0 * M_PI * 8 * m * delay_ / kFftSize);
    }
    for (int m = 10; m <= 153; ++m) {
      if (valid[m]) {
        hp_[m] = raw[m];
        continue;
      }
      int below = m - 1;
      while (below >= 10 && !valid[below]) --below;
      int above = m + 1;
      while (above <= 153 && !valid[above]) ++above;
      if (below >= 10 && above <= 153) {
        hp_[m] = raw[below] + (raw[above] - raw[below]) * double(m - below) / double(above - below);
      } else {
        hp_[m] = below >= 10 ? raw[below] : above <= 153 ? raw[above] : Complex(0, 0);
      }
    }
  }

  double delay() const { return delay_; }
  double exact_delay() const { return exact_delay_; }

  bool interpolated(int k, Band band, Complex &h) const {
    if (k < 80) {
      h = hp_[10];
    } else if (k <= 1224) {
      const int m = k / 8;
      const int r = k % 8;
      h = r == 0 ? hp_[m] : ((8.0 - r) * hp_[m] + double(r) * hp_[m + 1]) / 8.0;
    } else if (band == Band::mhz30 && k <= kLastCarrier30) {
      h = hp_[153];
    } else {
      return false;
    }
    return true;
  }

  std::vector<Complex> fc(const FftOut &block, const std::vector<int> &carriers) {
    drift_ = slope_ * (4360 + block.token.gi) + delay_;
    fc_rotated_ = ramp(block);
    std::vector<Complex> z;
    for (int k : carriers) {
      Complex h;
      z.push_back(interpolated(k, block.token.band, h) ? 2048.0 * fc_rotated_[k] / (h * phase(k))
                                                        : Complex(0, 0));
    }
    return z;
  }

  void refine(const Bits &item, const std::vector<int> &carriers, Band band) {
    channel_.assign(kCarriers, Complex(0, 0));
    std::vector<double> sums(256, 0.0);
    std::vector<int> counts(256, 0);
    Complex previous = 0;
    for (size_t i = 0; i < carriers.size(); ++i) {
      const int k = carriers[i];
      const int bit_i = item[2 * i];
      const int bit_q = item[2 * i + 1];
      const Complex x = Complex(bit_i ? 1 : -1, bit_q ? 1 : -1) / std::sqrt(2.0) * phase(k);
      const Complex hf = fc_rotated_[k] / x;
      Complex hi;
      const bool has = interpolated(k, band, hi);
      channel_[k] = has ? 0.5 * (hi + hf) : hf;
      sums[k / 8] += std::norm(has ? hf - hi : hf - previous);
      ++counts[k / 8];
      previous = hf;
    }
    noise_.assign(256, 0.0);
    for (int group = 0; group < 256; ++group) {
      if (counts[group] > 0) noise_[group] = sums[group] / counts[group];
      if (counts[group] > 0 && counts[group] <= 2) noise_[group] = std::max(noise_[group], noise_floor_);
    }
  }

  std::vector<Complex> payload(const FftOut &block, const std::vector<int> &carriers,
                               const std::vector<uint8_t> &codes) {
    drift_ += slope_ * (4096 + block.token.gi);
    const std::vector<Complex> rotated = ramp(block);
    std::vector<Complex> z;
    for (int k : carriers) z.push_back(2048.0 * rotated[k] / (channel_[k] * phase(k)));
    if (!block.token.erased) track(block, carriers, codes, z);
    return z;
  }

  Complex channel(int k) const { return channel_[k]; }
  double noise(int k) const { return noise_[k / 8]; }

 private:
  static Complex bin(const FftOut &block, int k) {
    return Complex(block.bins[k].re, block.bins[k].im) * std::ldexp(1.0, block.exponent);
  }
  static Complex phase(int k) { return std::polar(1.0, reference_phase(k) * M_PI / 4.0); }

  std::vector<Complex> ramp(const FftOut &block) const {
    const double tau = drift_ - block.token.sample_offset + kRolloff;
    std::vector<Complex> out(kCarriers);
    for (int k = 0; k < kCarriers; ++k) {
      out[k] = bin(block, k) * std::polar(1.0, 2.0 * M_PI * k * tau / kFftSize);
    }
    return out;
  }

  void track(const FftOut &block, const std::vector<int> &carriers,
             const std::vector<uint8_t> &codes, const std::vector<Complex> &z) {
    static const double energy[9] = {0, 1, 2, 6, 10, 42, 170, 682, 2730};
    static const int bits_i[9] = {1, 1, 1, 2, 2, 3, 4, 5, 6};
    static const int bits_q[9] = {0, 0, 1, 1, 2, 3, 4, 5, 6};
    double sum = 0;
    for (size_t i = 0; i < carriers.size(); ++i) {
      int code = codes[i];
      if (block.token.robo != Robo::off) code = 2;
      else if (block.token.kind == SymKind::sound || code == 0 || code > 8) code = 1;
      const double scale = std::sqrt(energy[code]) / 2048.0;
      const double u_i = z[i].real() * scale;
      const double u_q = z[i].imag() * scale;
      auto decide = [](double u, int bits) {
        if (bits == 0) return 0.0;
        const double limit = std::ldexp(1.0, bits) - 1;
        return std::min(limit, std::max(-limit, 2.0 * std::floor(u / 2.0) + 1.0));
      };
      const double n_i = decide(u_i, bits_i[code]);
      const double n_q = decide(u_q, bits_q[code]);
      sum += carriers[i] * 256.0 * (u_q * n_i - u_i * n_q) / energy[code];
    }
    const double b = std::ldexp(1.0, block.token.band == Band::mhz50 ? 31 : 29);
    drift_ -= sum / (2.0 * M_PI) * 8.0 / b;
    slope_ -= sum / (2.0 * M_PI) / 1024.0 / b;
  }

  std::array<Complex, 154> hp_{};
  std::vector<Complex> fc_rotated_;
  std::vector<Complex> channel_;
  std::vector<double> noise_;
  double noise_floor_ = 0;  // 2,048 units of H squared at the preamble's exponent
  double slope_ = 0;
  double drift_ = 0;
  double delay_ = 0;        // samples, from the preamble's phase slope, in eighths
  double exact_delay_ = 0;  // the same before rounding
};

// RUN

struct Result {
  double worst_excess = -1e9;   // largest error minus the bound, LSBs
  double rms_vs_sent = 0;       // RMS distance to the sent point, LSBs
  std::vector<double> mean_turn;  // per symbol, radians against the sent points
  std::vector<double> residual;   // per symbol, timing error in samples from the phase slope
  int last_offset = 0;
  double delay = 0;  // samples, the unit's preamble delay
  double worst_evm_db = -200;  // payload symbols against the sent points
};

double decoded_snr(uint32_t weight) {
  return (16.0 + (weight & 15)) * std::ldexp(1.0, int(weight >> 4)) / 128.0;
}

// The preamble block, then the FC and payload windows of a frame.
std::vector<FftOut> make_blocks(const Scene &scene, const Frame &frame, int frame_id, int slot,
                                int &clipped, Random &random) {
  SymToken token;
  token.frame_id = frame_id;
  token.kind = SymKind::preamble;
  token.gi = scene.fc_gi;
  std::vector<FftOut> blocks{preamble_block(scene, frame.mask, frame.preamble_delay, token)};
  for (int s = 0; s <= scene.symbols; ++s) {
    SymToken t;
    t.frame_id = frame_id;
    t.kind = s == 0 ? SymKind::fc : scene.sound ? SymKind::sound : SymKind::payload;
    t.sym_idx = s == 0 ? 0 : s - 1;
    t.map_slot = s == 0 ? 0 : slot;
    t.robo = s == 0 || !scene.robo ? Robo::off : Robo::standard;
    t.band = s == 0 ? Band::mhz30 : scene.band;
    t.gi = s == 0 ? scene.fc_gi : scene.gi;
    t.last = s == scene.symbols;
    t.erased = s > 0 && s - 1 < int(scene.erased.size()) && scene.erased[s - 1];
    t.sample_offset = frame.offsets[s];
    blocks.push_back(window_block(scene, frame.points[s], frame.delays[s], t, clipped, random));
  }
  return blocks;
}

Result run_scene(const Scene &scene, Random &random, Checker &checker) {
  const Frame frame = build_frame(scene, random);
  ChannelEstimator unit;
  DoubleChest reference;
  unit.set_mask(frame.mask);
  const int slot = 3;
  unit.set_map(slot, frame.map);

  int clipped = 0;
  std::vector<FftOut> blocks = make_blocks(scene, frame, 5, slot, clipped, random);
  const FftOut pre = blocks.front();
  blocks.erase(blocks.begin());
  checker.check(clipped < 4 * (scene.symbols + 1), scene.name + ": synthesized samples rarely clip");
  unit.sco(scene.sco_q);
  CarrierMask preamble_mask = frame.mask;
  preamble_mask.band = Band::mhz30;
  reference.preamble(pre, scene.sco_q, preamble_mask);
  unit.fft_block(pre);

  CarrierMask fc_mask = frame.mask;
  fc_mask.band = Band::mhz30;
  const std::vector<int> fc_carriers = used_carriers(fc_mask);
  const std::vector<int> carriers = used_carriers(frame.mask);

  // Arrival order: FC, payload 0, then the frame information and item.
  unit.fft_block(blocks[0]);
  if (scene.symbols > 0) unit.fft_block(blocks[1]);
  checker.check(unit.outputs.size() == 1, scene.name + ": payload waits for the refinement");
  unit.frame_info(5, scene.band, false);
  checker.check(unit.outputs.size() == 1, scene.name + ": refinement waits for its item");
  unit.reencode(5, frame.fc_item);
  for (int s = 2; s <= scene.symbols; ++s) unit.fft_block(blocks[s]);
  checker.check(unit.idle(), scene.name + ": every bank released");
  checker.check(unit.outputs.size() == size_t(scene.symbols + 1), scene.name + ": one output per symbol");
  if (unit.outputs.size() != size_t(scene.symbols + 1)) return {};

  Result result;
  result.delay = double(unit.preamble_delay()) / 1048576.0;
  // The two round to eighths of a sample and can fall on either side of a half.
  const double delay_error = result.delay - reference.exact_delay();
  checker.check(std::fabs(delay_error) <= 0.0625 + 0.005,
                scene.name + ": preamble delay " + std::to_string(result.delay) + " within 1/16 sample of " +
                    std::to_string(reference.exact_delay()));
  double sent_error = 0;
  long sent_count = 0;
  std::vector<Complex> fc_z = reference.fc(blocks[0], fc_carriers);
  reference.refine(frame.fc_item, carriers, scene.band);
  PnGenerator pn;
  for (int s = 0; s <= scene.symbols; ++s) {
    const SymbolOut &out = unit.outputs[s];
    const std::vector<int> &list = s == 0 ? fc_carriers : carriers;
    checker.check(out.token == blocks[s].token, scene.name + ": token of symbol " + std::to_string(s));
    checker.check(out.beats.size() == list.size(), scene.name + ": one beat per used carrier");
    if (out.beats.size() != list.size()) continue;
    std::vector<uint8_t> codes;
    for (int k : list) codes.push_back(frame.map.code[k]);
    const std::vector<Complex> z = s == 0 ? fc_z : reference.payload(blocks[s], list, codes);

    Complex turn_sum = 0;
    double symbol_error = 0;
    double symbol_power = 0;
    double slope_num = 0;
    double slope_den = 0;
    for (size_t i = 0; i < list.size(); ++i) {
      const int k = list[i];
      const Beat &beat = out.beats[i];
      checker.check(beat.carrier == k && beat.last == (i + 1 == list.size()),
                    scene.name + ": carrier order and last");
      const uint8_t code = s == 0 || scene.robo ? 2 : scene.sound ? 0 : frame.map.code[k];
      checker.check(beat.code == code, scene.name + ": code of carrier " + std::to_string(k));

      // Accuracy against the double-precision chapter.
      Complex h;
      const bool has = s == 0 ? reference.interpolated(k, Band::mhz30, h) : true;
      if (s > 0) h = reference.channel(k);
      const double magnitude = std::abs(h) / std::ldexp(1.0, blocks[s].exponent);
      if (has && magnitude >= 256.0) {
        const double bound = 2.0 + std::abs(z[i]) / 400.0;
        const double excess = std::max(std::fabs(beat.point_i - z[i].real()),
                                       std::fabs(beat.point_q - z[i].imag())) - bound;
        result.worst_excess = std::max(result.worst_excess, excess);
        checker.check(excess <= 0, scene.name + ": symbol " + std::to_string(s) + " carrier " +
                                       std::to_string(k) + " within the bound (" +
                                       std::to_string(beat.point_i) + "," + std::to_string(beat.point_q) +
                                       " against " + std::to_string(z[i].real()) + "," +
                                       std::to_string(z[i].imag()) + ")");
      }
      if (!has) {
        checker.check(beat.point_i == 0 && beat.point_q == 0 && beat.weight == 0,
                      scene.name + ": FC-only carrier has no information");
        continue;
      }

      // Distance to the point that was sent, 2,048 for 1.0.
      const Cint point = frame.points[s][k];
      const Complex sent = Complex(point.re, point.im) / 4.0 / std::polar(1.0, reference_phase(k) * M_PI / 4.0);
      const Complex got(beat.point_i, beat.point_q);
      sent_error += std::norm(got - sent);
      ++sent_count;
      symbol_error += std::norm(got - sent);
      symbol_power += std::norm(sent);
      if (std::abs(sent) > 0) {
        turn_sum += got / sent * std::norm(sent);
        slope_num += k * std::arg(got / sent) * std::norm(sent);
        slope_den += double(k) * k * std::norm(sent);
      }

      // Payload weights are |H|^2 over the group's FC residual.
      if (s > 0 && magnitude >= 256.0) {
        const double snr = std::norm(h) / reference.noise(k);
        const double snr_db = 10 * std::log10(snr);
        bool close;
        if (snr_db > 39.5) close = beat.weight == 0xff || std::fabs(10 * std::log10(decoded_snr(beat.weight) / snr)) <= 1.0;
        else close = std::fabs(10 * std::log10(decoded_snr(beat.weight) / snr)) <= 1.0;
        checker.check(close, scene.name + ": payload weight within 1 dB on carrier " + std::to_string(k) +
                                 " (" + std::to_string(beat.weight) + " for " + std::to_string(snr_db) + " dB)");
      }

      // FC weights rank the carriers by |Hi|^2 against the preamble power.
      if (s == 0 && magnitude >= 256.0) {
        double preamble_power = 0;
        for (int m = 10; m <= 153; ++m) {
          Complex hm;
          reference.interpolated(8 * m, Band::mhz30, hm);
          preamble_power += std::norm(hm);
        }
        const double snr = 512.0 * std::norm(h) / preamble_power;
        checker.check(std::fabs(10 * std::log10(decoded_snr(beat.weight) / snr)) <= 1.0,
                      scene.name + ": FC weight within 1 dB on carrier " + std::to_string(k));
      }
    }
    result.mean_turn.push_back(std::arg(turn_sum));
    if (s > 0 && symbol_power > 0) {
      result.worst_evm_db = std::max(result.worst_evm_db, 10 * std::log10(symbol_error / symbol_power));
    }
    result.residual.push_back(slope_den > 0 ? -slope_num / slope_den * kFftSize / (2 * M_PI) : 0);

    if (s > 0) {
      checker.check(out.token.erased == blocks[s].token.erased, scene.name + ": erased flag kept");
    }
    if (scene.sound && s > 0) {
      if (s == 1) pn.reset();
      checker.check(out.sound.size() == list.size(), scene.name + ": one sound error per carrier");
      for (size_t i = 0; i < out.sound.size() && i < list.size(); ++i) {
        const int expected = pn.next() ? 2048 : -2048;
        const Beat &beat = out.beats[i];
        checker.check((beat.point_i > 0) == (expected > 0),
                      scene.name + ": PN fill matches the point on carrier " + std::to_string(list[i]));
        const double energy = std::pow(beat.point_i - expected, 2) + std::pow(beat.point_q, 2);
        const uint8_t error = out.sound[i].error;
        bool consistent;
        if (energy < 16) consistent = error == 0;
        else if (error == 0xff) consistent = energy >= 65536.0 * 31.0;
        else {
          const double low = (16 + (error & 15)) * std::ldexp(1.0, error >> 4);
          consistent = energy >= low && energy < low + std::ldexp(1.0, error >> 4);
        }
        checker.check(consistent && out.sound[i].carrier == list[i],
                      scene.name + ": sound error of carrier " + std::to_string(list[i]));
      }
    }
  }
  result.last_offset = frame.offsets.back();
  result.rms_vs_sent = sent_count ? std::sqrt(sent_error / sent_count / 2.0) : 0;
  std::printf("  %s: worst excess %.2f LSB, RMS to the sent points %.2f LSB, worst payload EVM %.1f dB, delay %.4f (double %.4f), offsets",
              scene.name.c_str(), result.worst_excess, result.rms_vs_sent, result.worst_evm_db, result.delay,
              reference.exact_delay());
  for (int o : frame.offsets) std::printf(" %d", o);
  std::printf("\n");
  return result;
}

// CHECKS

void check_arithmetic(Checker &checker) {
  checker.check(rh(5, 1) == 3 && rh(-5, 1) == -2 && rh(7, 0) == 7 && rh(-6, 2) == -1,
                "Rh rounds halves up");
  const Float5 a = float5(1);
  const Float5 b = float5(100);
  checker.check(a.f == 16 && a.x == -4 && b.f == 25 && b.x == 2 && float5(0).zero(), "F examples");
  const Cint r0 = ramp_entry(0);
  const Cint r1 = ramp_entry(1024);
  const Cint r2 = ramp_entry(512);
  checker.check(r0.re == 16384 && r0.im == 0 && r1.re == 0 && r1.im == 16384 && r2.re == 11585 &&
                    r2.im == 11585,
                "ramp table corners");
  bool table = true;
  for (int a2 = 0; a2 < 4096; ++a2) {
    const Cint t = ramp_entry(a2);
    table &= t.re == std::lround(16384 * std::cos(2 * M_PI * a2 / 4096)) &&
             t.im == std::lround(16384 * std::sin(2 * M_PI * a2 / 4096));
  }
  checker.check(table, "ramp table by symmetry equals the formula");

  // The reciprocal against 1/G, within 2^-12 relative.
  Random random(7);
  bool close = true;
  bool range = true;
  for (int n = 0; n < 20000; ++n) {
    const int bits = 1 + int(random.below(17));
    const Cint g{int32_t(random.below(1u << bits)) - (1 << (bits - 1)),
                 int32_t(random.below(1u << bits)) - (1 << (bits - 1))};
    if (g.re == 0 && g.im == 0) continue;
    const Coefficient c = reciprocal(g);
    const Complex exact = 1.0 / Complex(g.re, g.im);
    const Complex got = Complex(c.cr, c.ci) * std::ldexp(1.0, -(c.h + 14));
    close &= std::abs(got - exact) <= std::abs(exact) * std::ldexp(1.0, -12);
    const double size = std::abs(Complex(c.cr, c.ci));
    range &= size >= 11585 - 2 && size <= 23170 + 2;
  }
  checker.check(close, "reciprocal within 2^-12 of 1/G");
  checker.check(range, "coefficient magnitude between 11,585 and 23,170");

  checker.check(snr_weight(Float5{16, 0}, Float5{16, 0}, 0) == 0x30 &&
                    snr_weight(Float5{16, 0}, Float5{16, 0}, 9) == 0xc0 &&
                    snr_weight(Float5{}, Float5{16, 0}, 0) == 0 &&
                    snr_weight(Float5{16, 0}, Float5{}, 0) == 0xff &&
                    snr_weight(Float5{16, 0}, Float5{16, 8}, 0) == 0x01 &&
                    snr_weight(Float5{16, 20}, Float5{16, 0}, 0) == 0xff,
                "weight examples");
}

// Three taps, the outer two up to 30 samples late
std::vector<Complex> multipath_channel(Random &random) {
  std::vector<Complex> channel(kCarriers);
  const double delay1 = 2.0 + random.below(8);
  const double delay2 = 10.0 + random.below(21);
  const double phase1 = random.uniform() * 2 * M_PI;
  const double phase2 = random.uniform() * 2 * M_PI;
  for (int k = 0; k < kCarriers; ++k) {
    channel[k] = Complex(0.9, 0.1) + 0.25 * std::polar(1.0, phase1 - 2 * M_PI * k * delay1 / kFftSize) +
                 0.12 * std::polar(1.0, phase2 - 2 * M_PI * k * delay2 / kFftSize);
  }
  return channel;
}

std::vector<Complex> flat_channel() { return std::vector<Complex>(kCarriers, Complex(1.0, 0.0)); }

std::vector<Complex> smooth_channel(Random &random) {
  std::vector<Complex> channel(kCarriers);
  const double period = 300.0 + random.below(600);
  const double start = random.uniform() * 2 * M_PI;
  const double delay = 5.0 + random.below(30);
  const double phase = random.uniform() * 2 * M_PI;
  for (int k = 0; k < kCarriers; ++k) {
    const double level = 1.15 + 0.15 * std::cos(2 * M_PI * k / period + start);
    channel[k] = std::polar(level, phase - 2 * M_PI * k * delay / kFftSize);
  }
  return channel;
}

// The next frame's preamble and slope may arrive while the previous frame's
// payload waits for its refinement, and a failed FC releases its bank.
bool same_output(const SymbolOut &a, const SymbolOut &b) {
  if (a.token != b.token || a.beats.size() != b.beats.size() || a.sound.size() != b.sound.size()) return false;
  for (size_t i = 0; i < a.beats.size(); ++i) {
    const Beat &x = a.beats[i];
    const Beat &y = b.beats[i];
    if (x.point_i != y.point_i || x.point_q != y.point_q || x.weight != y.weight || x.code != y.code ||
        x.carrier != y.carrier || x.last != y.last) {
      return false;
    }
  }
  return true;
}

void check_two_frames(Checker &checker, Random &random) {
  Scene a;
  a.name = "first";
  a.symbols = 2;
  a.sco_q = 300;
  a.true_q = 300;
  a.channel = smooth_channel(random);
  a.sat_limit = 32767;
  Scene b = a;
  b.channel = smooth_channel(random);
  b.sco_q = -900;
  const Frame fa = build_frame(a, random);
  const Frame fb = build_frame(b, random);
  int clipped = 0;
  const std::vector<FftOut> ba = make_blocks(a, fa, 5, 3, clipped, random);
  const std::vector<FftOut> bb = make_blocks(b, fb, 6, 3, clipped, random);

  ChannelEstimator first;
  ChannelEstimator second;
  ChannelEstimator both;
  for (ChannelEstimator *unit : {&first, &second, &both}) {
    unit->set_mask(fa.mask);
    unit->set_map(3, fa.map);
  }
  first.sco(a.sco_q);
  first.fft_block(ba[0]);
  first.fft_block(ba[1]);
  first.frame_info(5, a.band, false);
  first.reencode(5, fa.fc_item);
  first.fft_block(ba[2]);
  first.fft_block(ba[3]);

  second.sco(b.sco_q);
  second.fft_block(bb[0]);
  second.fft_block(bb[1]);
  second.frame_info(6, b.band, true);

  both.sco(a.sco_q);
  both.fft_block(ba[0]);
  both.fft_block(ba[1]);
  both.fft_block(ba[2]);
  both.sco(b.sco_q);
  both.fft_block(bb[0]);
  both.frame_info(5, a.band, false);
  both.reencode(5, fa.fc_item);
  both.fft_block(ba[3]);
  both.fft_block(bb[1]);
  both.frame_info(6, b.band, true);

  checker.check(first.outputs.size() == 3 && second.outputs.size() == 1 && both.outputs.size() == 4,
                "two frames: every symbol equalized");
  if (both.outputs.size() == 4 && first.outputs.size() == 3 && second.outputs.size() == 1) {
    bool equal = true;
    for (int s = 0; s < 3; ++s) equal &= same_output(both.outputs[s], first.outputs[s]);
    checker.check(equal, "two frames: the next preamble leaves the waiting frame alone");
    checker.check(same_output(both.outputs[3], second.outputs[0]), "two frames: the next FC uses its own preamble");
  }
  checker.check(both.idle() && second.idle(), "two frames: a failed FC releases its bank");
}

}  // namespace

int main(int argc, char **argv) {
  const uint64_t seed = nks::selftest::seed_from_args(argc, argv);
  Random random(seed);
  Checker checker("selftest_chest");
  check_arithmetic(checker);

  Scene flat;
  flat.name = "flat";
  flat.channel = flat_channel();
  flat.sat_limit = 32767;
  const Result flat_result = run_scene(flat, random, checker);
  // The FFT's 1.5 LSB RMS on a unity bin of 256 is 8.5 LSB a rail at 2,048.
  checker.check(flat_result.rms_vs_sent < 8.5, "flat: close to the sent points");

  Scene known = flat;
  known.name = "channel";
  known.channel = smooth_channel(random);
  known.fc_gi = 556 + int(random.below(400));
  known.gi = 556 + int(random.below(2000));
  known.robo = random.bit();
  run_scene(known, random, checker);

  Scene wide = flat;
  wide.name = "50 MHz";
  wide.band = Band::mhz50;
  wide.channel = smooth_channel(random);
  for (auto &h : wide.channel) h *= 0.9;
  run_scene(wide, random, checker);

  // Two or more slips over the frame must not turn the points (DR-01).
  Scene sco = flat;
  sco.name = "slips";
  sco.symbols = 6;
  sco.sco_q = (random.bit() ? 1 : -1) * int(2400 + random.below(200));
  sco.true_q = sco.sco_q;
  sco.erased = {false, false, true};
  const Result slip_result = run_scene(sco, random, checker);
  checker.check(std::abs(slip_result.last_offset) >= 2, "slips: at least two slips by the last symbol");
  double jump = 0;
  for (size_t s = 2; s < slip_result.mean_turn.size(); ++s) {
    jump = std::max(jump, std::fabs(std::remainder(slip_result.mean_turn[s] - slip_result.mean_turn[s - 1], 2 * M_PI)));
  }
  checker.check(slip_result.mean_turn.size() == size_t(sco.symbols + 1) && jump < 0.01,
                "slips: no phase jump between payload symbols (" + std::to_string(jump) + " rad)");

  // A slope estimate 10% short leaves a ramp that the loop must take out.
  Scene loop = flat;
  loop.name = "loop";
  loop.robo = true;
  loop.symbols = 10;
  loop.true_q = (random.bit() ? 1 : -1) * 2500;
  loop.sco_q = loop.true_q * 9 / 10;
  const Result loop_result = run_scene(loop, random, checker);
  if (loop_result.residual.size() == size_t(loop.symbols + 1)) {
    double largest = 0;
    for (double r : loop_result.residual) largest = std::max(largest, std::fabs(r));
    std::printf("  loop: residual timing %.4f samples at payload 0, %.4f at the last, largest %.4f\n",
                loop_result.residual[1], loop_result.residual.back(), largest);
    checker.check(std::fabs(loop_result.residual.back()) < 0.5 * std::fabs(loop_result.residual[1]) &&
                      largest < 0.15,
                  "loop: the timing error stays small and halves by the last symbol");
  } else {
    checker.check(false, "loop: every symbol came out");
  }

  check_two_frames(checker, random);

  // A frame start 28 to 36 samples early through three taps (the start
  // error and the channel's own delay, minus the slope the estimate removes)
  Scene early = flat;
  early.name = "early start";
  early.channel = multipath_channel(random);
  early.start = 28.0 + random.below(9) + random.uniform();
  early.sco_q = 1200;
  early.true_q = 1200;
  const Result early_result = run_scene(early, random, checker);
  checker.check(std::fabs(early_result.delay - early.start) < 4.0,
                "early start: preamble delay within the channel's spread of the start error");

  // The top mode's conditions without noise: 4096-QAM on every carrier,
  // three taps, the frame start 32 samples early, 150 ppm with the sync
  // unit's slope 1 ppm off, eleven payload symbols at GI 556, in both bands.
  // The worst payload symbol, with the FFT's rounding, must stay below the
  // 36.8 dB at which make study puts PER 10^-2 for 4096-QAM at rate 8/9.
  // Each window holds one delay, so the clock offset's interference within a
  // window is not in these scenes.
  for (Band band : {Band::mhz30, Band::mhz50}) {
    Scene top = flat;
    top.name = band == Band::mhz30 ? "top mode 30 MHz" : "top mode 50 MHz";
    top.band = band;
    top.top_mode = true;
    top.symbols = 11;
    top.channel = multipath_channel(random);
    top.start = 32.0;
    top.true_q = (random.bit() ? 1 : -1) * 2517;
    top.sco_q = top.true_q + (random.bit() ? 1 : -1) * 17;
    const Result top_result = run_scene(top, random, checker);
    checker.check(top_result.worst_evm_db < -36.8,
                  top.name + ": worst payload EVM " + std::to_string(top_result.worst_evm_db) + " dB below -36.8 dB");
  }

  // Noise 25 dB below the points gives weights inside the format's range.
  Scene noisy = flat;
  noisy.name = "noise";
  noisy.robo = true;
  noisy.channel = smooth_channel(random);
  noisy.noise = 6150.0 * std::pow(10.0, -25.0 / 20.0);
  run_scene(noisy, random, checker);

  Scene sound = flat;
  sound.name = "sound";
  sound.sound = true;
  sound.symbols = 3;
  sound.channel = smooth_channel(random);
  run_scene(sound, random, checker);

  return checker.finish();
}
