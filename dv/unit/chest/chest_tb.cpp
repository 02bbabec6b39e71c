#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdlib>
#include <deque>
#include <string>
#include <vector>

#include "Vnks_chest_tb_top.h"
#include "nks_model.h"
#include "nks_model_chest.h"
#include "nks_tb.h"

namespace {

using Complex = std::complex<double>;
using Bench = nks::Bench<Vnks_chest_tb_top>;
namespace chest = nks::chest;

constexpr double kPi = 3.14159265358979323846;
constexpr int kKindPreamble = 0;
constexpr int kKindFc = 1;
constexpr int kKindPayload = 2;
constexpr int kKindSound = 3;
constexpr double kUnit = 2048.0;  // equalized 1.0
constexpr double kGain = 600.0;   // FFT LSBs for a unity point on a unity channel at kExponent
constexpr int kExponent = 5;      // receive FFT output exponent

// -----------------------------------------------------------------------------
// SCENARIO
// -----------------------------------------------------------------------------
struct Scenario {
  bool band50 = false;
  int notches = 20;
  bool single = false;
  bool sound = false;
  bool robo = false;
  int payload_symbols = 4;
  double ppm = 20.0;
  double ppm_error = 1.0;
  // High enough that the fixed-point and double slicers agree, so their
  // tracking loops stay together.
  double snr_db = 45.0;
  int erased = -1;
  bool fc_fail = false;
  int reset_at = -1;  // payload symbol during whose output reset is asserted
  double ready = 0.7;
  bool fc_band50 = false;  // FC token in the 50 MHz band, which the sync unit never sends
  int preamble_exponent = kExponent;  // block exponents
  int symbol_exponent = kExponent;
  int wide_notches = 0;  // notches of 40 to 200 carriers, which mask runs of SYNCP carriers
  bool edge_notches = false;  // the lowest and highest SYNCP carriers masked
  bool odd_used = false;  // an odd used-carrier count, so the FC item ends in a beat of two bits
  int periods = 4;  // averaged SYNCP periods, M of the receive chapter
  bool fc_erased = false;  // FC symbol erased while its FC passes the check
};

struct Frame {
  int id = 0;
  Scenario sc;
  nks::CarrierMask mask;
  nks::ToneMap map;
  std::vector<int> used;
  nks::Bits fc_item;
  std::vector<std::vector<nks::Cint>> points;  // FC symbol first
  std::array<Complex, 2048> channel{};
  int fc_gi = 756;
  int gi = 556;
  int16_t sco_q = 0;  // sync unit's estimate, 2^-24 samples a sample
  std::vector<int> offsets;  // window offset of each symbol, FC first
  std::vector<double> drift;  // true drift of each symbol, FC first
  std::vector<std::vector<nks::Cint>> blocks;  // FFT bins, preamble first
  double start_error = 0;  // samples the frame start comes early, as the sync unit's does
};

int sign14(int value) { return (value & 0x2000) ? (value & 0x3fff) - 0x4000 : (value & 0x3fff); }

int bitrev12(int value) {
  int result = 0;
  for (int i = 0; i < 12; ++i) result |= ((value >> i) & 1) << (11 - i);
  return result;
}

int16_t quantize(double value) {
  return static_cast<int16_t>(std::max(-32768.0, std::min(32767.0, std::round(value))));
}

Frame build_frame(Bench &tb, int id, const Scenario &sc) {
  Frame f;
  f.id = id;
  f.sc = sc;
  f.mask.band = sc.band50 ? nks::Band::mhz50 : nks::Band::mhz30;
  int last = sc.band50 ? nks::kLastCarrier50 : nks::kLastCarrier30;
  for (int n = 0; n < sc.notches; ++n) {
    int start = static_cast<int>(tb.uniform(100, last - 40));
    int width = static_cast<int>(tb.uniform(1, 12));
    for (int k = start; k < start + width && k <= last; ++k) f.mask.notched[k] = 1;
  }
  if (sc.edge_notches) {
    for (int k = 60; k <= 130; ++k) f.mask.notched[k] = 1;
    for (int k = 1180; k <= 1228; ++k) f.mask.notched[k] = 1;
  }
  for (int n = 0; n < sc.wide_notches; ++n) {
    int start = static_cast<int>(tb.uniform(70, 1150));
    int width = static_cast<int>(tb.uniform(40, 200));
    for (int k = start; k < start + width && k <= last; ++k) f.mask.notched[k] = 1;
  }
  f.used = nks::used_carriers(f.mask);
  if (sc.odd_used && f.used.size() % 2 == 0) {
    f.mask.notched[f.used.back()] = 1;
    f.used = nks::used_carriers(f.mask);
  }

  int single_carrier = f.used[tb.uniform(0, f.used.size() - 1)];
  for (int k = 0; k < nks::kCarriers; ++k) {
    if (sc.single) {
      f.map.code[k] = k == single_carrier ? 8 : 0;
    } else {
      static const uint8_t codes[] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 8, 8, 6, 12};
      f.map.code[k] = codes[tb.uniform(0, 12)];
    }
  }

  nks::FcFields fc;
  fc.type = sc.sound ? nks::FrameType::sound : nks::FrameType::data;
  fc.frame_id = id;
  fc.band = f.mask.band;
  fc.symbols = sc.payload_symbols;
  fc.host = static_cast<uint32_t>(tb.uniform(0, 0xffffffff));
  nks::Bits block = nks::fc_block(fc);
  f.fc_item = nks::fc_item(block, static_cast<int>(f.used.size()));

  nks::Loading loading = sc.sound ? nks::sound_loading(f.mask)
                         : sc.robo ? nks::qpsk_loading(f.mask)
                                   : nks::payload_loading(f.map, f.mask);
  nks::Bits payload;
  if (!sc.sound) {
    payload.resize(static_cast<size_t>(loading.total) * sc.payload_symbols);
    for (auto &bit : payload) bit = static_cast<uint8_t>(tb.uniform(0, 1));
  }
  f.points = nks::map_frame(f.fc_item, payload, nks::qpsk_loading(f.mask), loading, sc.payload_symbols);

  // Channel: three taps, never below 0.5 in magnitude
  double delay1 = static_cast<double>(tb.uniform(2, 9));
  double delay2 = static_cast<double>(tb.uniform(10, 30));
  double phase1 = static_cast<double>(tb.uniform(0, 628)) / 100.0;
  double phase2 = static_cast<double>(tb.uniform(0, 628)) / 100.0;
  for (int k = 0; k < nks::kCarriers; ++k) {
    f.channel[k] = Complex(0.9, 0.1) + 0.25 * std::polar(1.0, phase1 - 2 * kPi * k * delay1 / 4096) +
                   0.12 * std::polar(1.0, phase2 - 2 * kPi * k * delay2 / 4096);
  }

  // Sample clock: the true drift and the sync unit's slips
  double eps = sc.ppm * 1e-6;
  static const int guards[] = {556, 756, 1000};
  f.fc_gi = guards[tb.uniform(0, 2)];
  f.gi = guards[tb.uniform(0, 1)];
  // With one averaged period the sync unit has no estimate and gives 0.
  f.sco_q = sc.periods == 1 ? 0 : static_cast<int16_t>(std::lround((sc.ppm + sc.ppm_error) * 1e-6 * 16777216.0));
  // Frame start up to 40 samples early, which turns every block by the same slope
  f.start_error = static_cast<double>(tb.uniform(0, 40)) + static_cast<double>(tb.uniform(0, 99)) / 100.0;
  // Drift from the centre of the averaged SYNCP periods to the FC window's
  // centre. Two periods end their average 512 samples later than four, and one
  // 768 samples later. Below a guard interval of 744 the window sits
  // floor((744 - G) / 2) samples later, which the token's offset carries.
  int centre_later = sc.periods == 1 ? 768 : sc.periods == 2 ? 512 : 0;
  double drift = eps * (4360 - centre_later + f.fc_gi);
  for (size_t s = 0; s < f.points.size(); ++s) {
    if (s > 0) drift += eps * (4096 + f.gi);
    int guard = s == 0 ? f.fc_gi : f.gi;
    int later = guard < 744 ? (744 - guard) / 2 : 0;
    f.drift.push_back(drift);
    f.offsets.push_back(static_cast<int>(std::lround(drift)) + later);
  }

  // Preamble block: SYNCP carriers at sqrt(8) with their reference phase,
  // aligned with the FC window as the sync unit feeds it
  std::normal_distribution<double> noise(0.0, sc.snr_db > 0 ? kGain * std::pow(10.0, -sc.snr_db / 20) / std::sqrt(2.0) : 0.0);
  auto window = [&](int k) { return std::polar(1.0, -2 * kPi * k * 496.0 / 4096); };
  auto start_turn = [&](int k) { return std::polar(1.0, -2 * kPi * k * f.start_error / 4096); };
  std::vector<nks::Cint> pre(4096);
  for (int m = 10; m <= 153; ++m) {
    int k = 8 * m;
    // The average of M periods leaves 1/M of a symbol's noise power.
    // The preamble obeys the notch mask.
    double level = f.mask.notched[k] ? 0.0 : 1.0;
    Complex y = level * kGain * std::sqrt(8.0) * f.channel[k] * std::polar(1.0, nks::reference_phase(k) * kPi / 4) *
                    std::polar(1.0, 2 * kPi * k * (f.fc_gi - 504) / 4096) * start_turn(k) +
                Complex(noise(tb.rng()), noise(tb.rng())) / std::sqrt(static_cast<double>(sc.periods));
    y = std::ldexp(1.0, kExponent - sc.preamble_exponent) * y;
    pre[k] = {quantize(y.real()), quantize(y.imag())};
  }
  f.blocks.push_back(pre);

  for (size_t s = 0; s < f.points.size(); ++s) {
    std::vector<nks::Cint> bins(4096);
    double late = f.offsets[s] - f.drift[s];
    for (int k = 1; k < nks::kCarriers; ++k) {
      Complex x(f.points[s][k].re / 8192.0, f.points[s][k].im / 8192.0);
      Complex y = kGain * f.channel[k] * x * window(k) * start_turn(k) * std::polar(1.0, 2 * kPi * k * late / 4096);
      if (std::abs(x) > 0) y += Complex(noise(tb.rng()), noise(tb.rng()));
      y = std::ldexp(1.0, kExponent - sc.symbol_exponent) * y;
      bins[k] = {quantize(y.real()), quantize(y.imag())};
    }
    f.blocks.push_back(bins);
  }
  return f;
}

// -----------------------------------------------------------------------------
// DOUBLE-PRECISION ESTIMATOR
// -----------------------------------------------------------------------------
// The estimator chapter without rounding: exact reciprocal, ramp phases and
// loop update. The RTL must stay within the chapter's accuracy bound of it.
struct Expected {
  std::vector<Complex> z;
  std::vector<double> snr;  // -1 for weight 0
  std::vector<int> code;
  std::vector<double> sound;  // error energy in LSB^2
};

class Reference {
 public:
  explicit Reference(const Frame &frame) : f_(frame) {
    band50_ = frame.sc.band50;
    std::array<Complex, 154> raw{};
    std::array<bool, 154> valid{};
    nks::CarrierMask fc_mask = frame.mask;
    fc_mask.band = nks::Band::mhz30;
    for (int m = 10; m <= 153; ++m) {
      const nks::Cint &y = frame.blocks[0][8 * m];
      raw[m] = std::ldexp(1.0, frame.sc.preamble_exponent - kExponent) * Complex(y.re, y.im) * std::polar(1.0, -nks::reference_phase(8 * m) * kPi / 4) *
               std::polar(1.0, -2 * kPi * 8 * m * (frame.fc_gi - 504) / 4096) / std::sqrt(8.0);
      preamble_power_ += std::norm(raw[m]);
      valid[m] = nks::carrier_used(fc_mask, 8 * m);
    }

    // Delay from the phase step between unmasked neighbours, removed before
    // the masked carriers are filled by straight lines. The same estimate on
    // the noiseless channel gives the delay that the slope truly has.
    Complex step = 0;
    Complex true_step = 0;
    for (int m = 10; m < 153; ++m) {
      if (!valid[m] || !valid[m + 1]) continue;
      step += raw[m + 1] * std::conj(raw[m]);
      true_step += start(8 * m + 8) * frame.channel[8 * m + 8] * std::conj(start(8 * m) * frame.channel[8 * m]);
    }
    delay_ = std::abs(step) > 0 ? -512.0 * std::arg(step) / (2 * kPi) : 0.0;
    true_delay_ = std::abs(true_step) > 0 ? -512.0 * std::arg(true_step) / (2 * kPi) : 0.0;
    for (int m = 10; m <= 153; ++m) raw[m] *= std::polar(1.0, 2 * kPi * 8 * m * delay_ / 4096);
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
        hp_[m] = raw[below] + (raw[above] - raw[below]) * static_cast<double>(m - below) / static_cast<double>(above - below);
      } else {
        hp_[m] = below >= 10 ? raw[below] : above <= 153 ? raw[above] : Complex(0, 0);
      }
    }
    eps_ = frame.sco_q / 16777216.0;
  }

  double delay() const { return delay_; }
  double true_delay() const { return true_delay_; }

  static Complex turn(int k) { return std::polar(1.0, nks::reference_phase(k) * kPi / 4); }
  Complex start(int k) const { return std::polar(1.0, -2 * kPi * k * f_.start_error / 4096); }

  bool has_preamble(int k) const { return !(band50_ && k > 1224); }

  Complex interpolated(int k) const {
    if (k < 80) return hp_[10];
    if (k > 1224) return hp_[153];
    int m = k / 8, r = k % 8;
    if (r == 0) return hp_[m];
    return ((8.0 - r) * hp_[m] + static_cast<double>(r) * hp_[m + 1]) / 8.0;
  }

  Complex ramped(int symbol, int k) const {
    const nks::Cint &y = f_.blocks[symbol + 1][k];
    double tau = drift_ - f_.offsets[symbol] + 496;
    return std::ldexp(1.0, f_.sc.symbol_exponent - kExponent) * Complex(y.re, y.im) * std::polar(1.0, 2 * kPi * k * tau / 4096);
  }

  Expected fc_symbol() {
    drift_ = eps_ * (4360 + f_.fc_gi) + delay_;
    Expected e;
    bool fc_band50 = f_.sc.fc_band50;
    for (int k : f_.used) {
      if (!fc_band50 && k > nks::kLastCarrier30) break;
      if (fc_band50 && k > 1224) {
        e.z.push_back(0);
        e.snr.push_back(-1);
      } else {
        Complex h = interpolated(k);
        e.z.push_back(kUnit * ramped(0, k) / (h * turn(k)));
        // The chapter limits the FC weight to 14, 6 dB above the mean carrier's.
        e.snr.push_back(std::min(14.0, 512.0 * std::norm(h) / preamble_power_));
      }
      e.code.push_back(2);
    }
    return e;
  }

  void refine() {
    refined_ = true;
    Complex previous_fc = 0;
    std::vector<double> group_sum(256, 0.0);
    std::vector<int> group_count(256, 0);
    for (size_t i = 0; i < f_.used.size(); ++i) {
      int k = f_.used[i];
      int bit_i = f_.fc_item[2 * i], bit_q = f_.fc_item[2 * i + 1];
      int angle = bit_i ? (bit_q ? 1 : 7) : (bit_q ? 3 : 5);
      int n = (nks::reference_phase(k) + angle) % 8;
      Complex hf = ramped(0, k) * std::polar(1.0, -n * kPi / 4);
      Complex e;
      if (has_preamble(k)) {
        Complex hi = interpolated(k);
        h_[k] = (hi + hf) / 2.0;
        e = hf - hi;
      } else {
        h_[k] = hf;
        e = hf - previous_fc;
      }
      previous_fc = hf;
      group_sum[k / 8] += std::norm(e);
      group_count[k / 8] += 1;
    }
    // Groups of one or two used carriers are held at the noise floor of
    // 2,048 units of H squared, H's unit being a quarter of a preamble LSB.
    double floor = std::ldexp(2048.0, 2 * (f_.sc.preamble_exponent - kExponent - 2));
    for (int g = 0; g < 256; ++g) {
      noise_[g] = group_count[g] ? group_sum[g] / group_count[g] : 0.0;
      if (group_count[g] > 0 && group_count[g] <= 2) noise_[g] = std::max(noise_[g], floor);
    }
  }

  Expected payload(int symbol, bool erased) {
    int index = symbol + 1;
    drift_ += eps_ * (4096 + f_.gi);
    Expected e;
    bool sound = f_.sc.sound;
    if (sound && symbol == 0) pn_.reset();
    double moment = 0;
    for (int k : f_.used) {
      Complex z = refined_ ? kUnit * ramped(index, k) / (h_[k] * turn(k)) : Complex(0, 0);
      e.z.push_back(z);
      e.snr.push_back(noise_[k / 8] > 0 ? std::norm(h_[k]) / noise_[k / 8] : 1e9);
      uint8_t map_code = f_.map.code[k];
      int out_code = sound ? 0 : f_.sc.robo ? 2 : map_code;
      e.code.push_back(out_code);
      int slice = sound ? 1 : f_.sc.robo ? 2 : (map_code >= 1 && map_code <= 8 ? map_code : 1);
      moment += k * phase_error(z, slice);
      if (sound) {
        double x = pn_.next() ? kUnit : -kUnit;
        e.sound.push_back(std::norm(z - Complex(x, 0)));
      }
    }
    if (!erased) {
      int b = band50_ ? 31 : 29;
      drift_ -= moment * 163.0 / std::pow(2.0, b - 13) / 1048576.0;
      eps_ -= moment * 163.0 / std::pow(2.0, b - 12) / 4294967296.0;
    }
    return e;
  }

 private:
  static double phase_error(Complex z, int code) {
    static const double gain[9] = {0, 512, 724, 1254, 1619, 3318, 6676, 13371, 26752};
    static const double energy[9] = {0, 1, 2, 6, 10, 42, 170, 682, 2730};
    static const int bits_i[9] = {0, 1, 1, 2, 2, 3, 4, 5, 6};
    static const int bits_q[9] = {0, 0, 1, 1, 2, 3, 4, 5, 6};
    double ui = z.real() * gain[code] / 4096, uq = z.imag() * gain[code] / 4096;
    auto level = [](double u, int bits) {
      if (bits == 0) return 0.0;
      double limit = (1 << bits) - 1;
      return std::max(-limit, std::min(limit, 2 * std::floor(u / 512) + 1));
    };
    double ni = level(ui, bits_i[code]), nq = level(uq, bits_q[code]);
    return (uq * ni - ui * nq) * std::round(65536.0 / energy[code]) / 65536.0;
  }

  const Frame &f_;
  bool band50_ = false;
  std::array<Complex, 154> hp_{};
  std::array<Complex, 2048> h_{};
  std::array<double, 256> noise_{};
  double preamble_power_ = 0;
  double delay_ = 0;       // samples, from the preamble's phase slope
  double true_delay_ = 0;  // the same from the noiseless channel
  double drift_ = 0;
  double eps_ = 0;
  bool refined_ = false;  // the frame's own refinement has run
  nks::PnGenerator pn_;
};

// -----------------------------------------------------------------------------
// HARNESS
// -----------------------------------------------------------------------------
class Harness {
 public:
  Harness(int argc, char **argv)
      : tb_(argc, argv, 3000000), mode_(mode_name(argc, argv)) {
    auto &d = tb_.dut();
    d.out_ready = 0;
    d.fft_valid = 0;
    d.bank_take = 0;
    d.frame_valid = 0;
    d.reenc_valid = 0;
    d.tm_rsp_valid = 0;
    d.nm_rsp_valid = 0;
    d.sco_valid = 0;
    d.sco_q = 0;
  }

  static std::string mode_name(int argc, char **argv) {
    for (int i = 1; i < argc; ++i) {
      std::string arg = argv[i];
      if (arg.rfind("+mode=", 0) == 0) return arg.substr(6);
    }
    return "30m";
  }

  void run() {
    tb_.reset();
    model_.reset();
    tick();
    Scenario sc;
    std::vector<Scenario> frames;
    if (mode_ == "30m") {
      frames = {sc, sc};
      frames[1].robo = true;
    } else if (mode_ == "50m") {
      sc.band50 = true;
      frames = {sc, sc};
    } else if (mode_ == "single") {
      sc.single = true;
      frames = {sc};
    } else if (mode_ == "notch") {
      sc.notches = 60;
      frames = {sc};
      frames.push_back(sc);
      frames[1].band50 = true;
      frames[1].fc_band50 = true;
    } else if (mode_ == "syncp") {
      // Runs of masked SYNCP carriers inside the band and at both its ends
      sc.wide_notches = 4;
      frames = {sc, sc};
      frames[1].edge_notches = true;
      frames[1].band50 = true;
    } else if (mode_ == "frames") {
      // Three frames back to back, each with its own channel and frame start,
      // and FC items that end in a short beat
      sc.odd_used = true;
      frames = {sc, sc, sc};
      frames[1].band50 = true;
    } else if (mode_ == "erased") {
      sc.erased = 1;
      sc.payload_symbols = 4;
      frames = {sc};
    } else if (mode_ == "slips") {
      sc.ppm = 80;
      sc.ppm_error = 4;
      sc.payload_symbols = 10;
      frames = {sc};
    } else if (mode_ == "fcerased") {
      // The middle frame's FC symbol is erased but its FC passes, so its
      // payload is equalized with the first frame's stores. The same band and
      // mask keep every carrier refined.
      sc.notches = 0;
      frames = {sc, sc, sc};
      frames[1].fc_erased = true;
      frames[1].payload_symbols = 2;
      frames[1].preamble_exponent = kExponent - 1;
    } else if (mode_ == "periods2" || mode_ == "periods1") {
      // Preamble averaged over two periods, or one with no clock-offset
      // estimate, at 40 ppm in both bands
      sc.periods = mode_ == "periods2" ? 2 : 1;
      sc.ppm = 40;
      sc.ppm_error = 4;
      sc.payload_symbols = 8;
      frames = {sc, sc};
      frames[1].band50 = true;
    } else if (mode_ == "sound") {
      sc.sound = true;
      sc.payload_symbols = 3;
      frames = {sc};
    } else if (mode_ == "reset") {
      Scenario cut = sc;
      cut.reset_at = 1;
      frames = {cut, sc};
    } else if (mode_ == "fcfail") {
      Scenario failed = sc;
      failed.fc_fail = true;
      frames = {failed, sc};
    } else if (mode_ == "exponent") {
      // Bins that carry their scale in the block exponent, finer in the
      // preamble of one frame and in the symbols of the other, so that every
      // bin stays within the accuracy bound's level
      sc.preamble_exponent = kExponent - 1;
      frames = {sc};
      frames.push_back(sc);
      frames[1].preamble_exponent = kExponent;
      frames[1].symbol_exponent = kExponent - 1;
    } else if (mode_ == "rate") {
      sc.band50 = true;
      sc.notches = 0;
      sc.ready = 1.0;
      sc.payload_symbols = 3;
      frames = {sc};
    } else {
      tb_.fail("unknown mode " + mode_);
    }
    double snr_db = static_cast<double>(tb_.plusarg("snr", 45));
    for (size_t i = 0; i < frames.size(); ++i) {
      frames[i].ready = mode_ == "rate" ? 1.0 : frames[i].ready;
      frames[i].snr_db = snr_db;
      run_frame(build_frame(tb_, static_cast<int>(10 + i), frames[i]));
    }
    for (int i = 0; i < 50; ++i) tick();
    tb_.check(tb_.dut().idle, "not idle at the end");
    tb_.check(model_beats_.empty() && model_sound_.empty(), "the model has symbols the unit never sent");
    tb_.pass("mode=" + mode_ + " symbols=" + std::to_string(symbols_checked_) +
             " carriers=" + std::to_string(carriers_checked_) + " exact_coefficients=" +
             std::to_string(coefficients_checked_) + " exact_noise=" + std::to_string(noise_checked_) +
             " exact_sound=" + std::to_string(sound_checked_) + " worst=" + fmt(worst_error_) +
             " worst_weight_db=" + fmt(worst_weight_db_) +  " worst_evm_db=" + fmt(worst_evm_db_) +
             " worst_own_db=" + fmt(worst_own_db_) + " delay_rounding=" + fmt3(worst_delay_rounding_) + " delay_residual=" + fmt3(worst_delay_residual_) +
             (rate_cycles_ ? " cycles_per_symbol=" + std::to_string(rate_cycles_) : ""));
  }

 private:
  static std::string fmt(double v) {
    char text[32];
    std::snprintf(text, sizeof text, "%.2f", v);
    return text;
  }

  static std::string fmt3(double v) {
    char text[32];
    std::snprintf(text, sizeof text, "%.3f", v);
    return text;
  }

  // One clock with the read ports answered one cycle after their request.
  void tick() {
    auto &d = tb_.dut();
    bool tm_req = d.tm_req_valid, nm_req = d.nm_req_valid;
    int tm_group = d.tm_req_group, nm_group = d.nm_req_group;
    if (d.coef_write) coefficient_write(d.coef_k, d.coef_word);
    if (d.noise_write) noise_write(d.noise_group, d.noise_word);
    tb_.tick();
    d.tm_rsp_valid = tm_req;
    d.nm_rsp_valid = nm_req;
    if (tm_req) {
      uint32_t codes = 0;
      for (int j = 0; j < 8; ++j) codes |= static_cast<uint32_t>(frame_->map.code[(8 * tm_group + j) & 2047] & 15) << (4 * j);
      d.tm_rsp_codes = codes;
    }
    if (nm_req) {
      uint8_t mask = 0;
      for (int j = 0; j < 8; ++j) {
        int k = 8 * nm_group + j;
        if (k >= 2048 || !nks::carrier_used(frame_->mask, k)) mask |= static_cast<uint8_t>(1 << j);
      }
      d.nm_rsp_mask = mask;
    }
    d.eval();
  }

  // Cycle with the output consumer and any pending FFT sample.
  void step() {
    auto &d = tb_.dut();
    d.out_ready = tb_.chance(ready_) ? 1 : 0;
    d.eval();
    bool take = d.out_valid && d.out_ready;
    Beat beat;
    if (take) {
      beat = {sign14(d.out_point_i), sign14(d.out_point_q), d.out_weight, d.out_code, static_cast<bool>(d.out_last),
              d.out_frame_id, d.out_kind, d.out_sym_idx, static_cast<bool>(d.out_erased)};
    }
    bool sound = d.sound_valid;
    int sound_k = d.sound_carrier, sound_e = d.sound_error, sound_last = d.sound_last;
    tick();
    if (take) output(beat);
    if (sound) sound_beat(sound_k, sound_e, sound_last);
  }

  struct Beat {
    int i, q, weight, code;
    bool last;
    int frame_id, kind, sym_idx;
    bool erased;
  };

  // Feed one FFT block, claiming a bank first unless it is the preamble.
  void feed(const std::vector<nks::Cint> &bins, int kind, int sym_idx, bool last_symbol, bool erased,
            int offset, int gi) {
    auto &d = tb_.dut();
    if (kind != kKindPreamble) {
      int wait = 0;
      while (!d.bank_ready) {
        step();
        if (++wait > 200000) tb_.fail("no bank for a block");
      }
      d.bank_take = 1;
      step();
      d.bank_take = 0;
      // The FFT's latency between the claim and the first output
      for (int i = 0; i < 20; ++i) step();
    }
    d.fft_inverse = 0;
    d.fft_exponent = kind == kKindPreamble ? frame_->sc.preamble_exponent : frame_->sc.symbol_exponent;
    d.fft_frame_id = frame_->id;
    d.fft_kind = kind;
    d.fft_sym_idx = sym_idx;
    d.fft_map_slot = 3;
    d.fft_robo = frame_->sc.robo ? 2 : 0;
    // The sync unit knows the band only from the FC, so the FC symbol is in the 30 MHz band.
    d.fft_band = kind == kKindFc ? frame_->sc.fc_band50 : frame_->sc.band50;
    d.fft_gi = gi;
    d.fft_sym_last = last_symbol;
    d.fft_erased = erased;
    d.fft_sample_offset = offset;
    for (int j = 0; j < 4096; ++j) {
      int bin = bitrev12(j);
      // The FFT pauses with its input, so its output has gaps.
      if (tb_.chance(0.02)) {
        d.fft_valid = 0;
        step();
      }
      d.fft_valid = 1;
      d.fft_bin = bin;
      d.fft_last = j == 4095;
      d.fft_re = bin < 2048 ? bins[bin].re : 0;
      d.fft_im = bin < 2048 ? bins[bin].im : 0;
      step();
    }
    d.fft_valid = 0;
    d.fft_last = 0;

    chest::SymToken token;
    token.frame_id = frame_->id;
    token.kind = kind == kKindPreamble ? chest::SymKind::preamble
                 : kind == kKindFc      ? chest::SymKind::fc
                 : kind == kKindSound   ? chest::SymKind::sound
                                        : chest::SymKind::payload;
    token.sym_idx = sym_idx;
    token.map_slot = 3;
    token.robo = frame_->sc.robo ? nks::Robo::standard : nks::Robo::off;
    token.band = d.fft_band ? nks::Band::mhz50 : nks::Band::mhz30;
    token.gi = gi;
    token.last = last_symbol;
    token.erased = erased;
    token.sample_offset = offset;
    int exponent = kind == kKindPreamble ? frame_->sc.preamble_exponent : frame_->sc.symbol_exponent;
    model_.fft_block({token, exponent, bins});
    collect_model();
  }

  // Moves the model's finished symbols to the queues the two output streams are checked against.
  void collect_model() {
    while (!model_.outputs.empty()) {
      if (!model_.outputs.front().sound.empty()) model_sound_.push_back(model_.outputs.front());
      model_beats_.push_back(std::move(model_.outputs.front()));
      model_.outputs.pop_front();
    }
  }

  // The refinement's store writes, exactly as the model computes them
  void coefficient_write(int k, const uint64_t word) {
    tb_.check(!stores_frozen_, "coefficient of carrier " + std::to_string(k) + " written from an erased FC symbol");
    tb_.check(k < nks::kCarriers && nks::carrier_used(refine_mask_, k), "coefficient written for unused carrier " + std::to_string(k));
    const chest::Coefficient &c = model_.coefficient(k);
    int re = static_cast<int16_t>((word >> 27) & 0xffff);
    int im = static_cast<int16_t>((word >> 11) & 0xffff);
    int p = static_cast<int>((word >> 5) & 63);
    int mantissa = static_cast<int>((word >> 1) & 15);
    bool zero = word & 1;
    bool same = zero == c.power.zero() && (c.zero ? zero : re == c.cr && im == c.ci && p == c.p && 16 + mantissa == c.power.f);
    if (!same) {
      tb_.fail("coefficient of carrier " + std::to_string(k) + " is (" + std::to_string(re) + ", " + std::to_string(im) +
               ", p " + std::to_string(p) + ", S " + std::to_string(16 + mantissa) + ") against the model's (" +
               std::to_string(c.cr) + ", " + std::to_string(c.ci) + ", p " + std::to_string(c.p) + ", S " +
               std::to_string(c.power.f) + ")");
    }
    refined_[k] = true;
    ++coefficients_checked_;
  }

  void noise_write(int group, uint32_t word) {
    tb_.check(!stores_frozen_, "noise of group " + std::to_string(group) + " written from an erased FC symbol");
    chest::Float5 n = model_.group_noise(group);
    bool zero = (word >> 12) & 1;
    int mantissa = 16 + static_cast<int>((word >> 8) & 15);
    int exponent = static_cast<int8_t>(word & 0xff);
    bool same = n.zero() ? zero : !zero && mantissa == n.f && exponent == n.x;
    if (!same) {
      tb_.fail("noise of group " + std::to_string(group) + " is (" + std::to_string(mantissa) + ", " +
               std::to_string(exponent) + (zero ? ", zero" : "") + ") against the model's (" + std::to_string(n.f) +
               ", " + std::to_string(n.x) + ")");
    }
    ++noise_checked_;
  }

  void run_frame(const Frame &frame) {
    frame_ = &frame;
    stores_frozen_ = false;
    ready_ = frame.sc.ready;
    reference_ = std::make_unique<Reference>(frame);
    pending_.clear();
    symbol_beats_ = 0;
    sound_count_ = 0;
    sound_symbol_ = 0;
    auto &d = tb_.dut();
    model_.set_mask(frame.mask);
    model_.set_map(3, frame.map);
    model_.sco(frame.sco_q);
    d.sco_q = frame.sco_q;
    d.sco_valid = 1;
    step();
    d.sco_valid = 0;
    int n = frame.sc.payload_symbols;
    int next_payload = 0;

    feed(frame.blocks[0], kKindPreamble, 0, false, false, 0, frame.fc_gi);
    expect(kKindFc, 0, frame.sc.fc_erased);
    feed(frame.blocks[1], kKindFc, 0, n == 0, frame.sc.fc_erased, frame.offsets[0], frame.fc_gi);

    // Payload symbol 0 goes in while the FC waits for its reference.
    if (n > 0 && !frame.sc.fc_fail) feed_payload(frame, next_payload++);
    wait_symbol_done(kKindFc, 0);
    check_delay();

    // FC decode latency, then the frame information and the reference
    for (int i = 0; i < 1500; ++i) step();
    d.frame_id = frame.id;
    d.frame_band = frame.sc.band50;
    d.frame_fc_fail = frame.sc.fc_fail;
    d.frame_valid = 1;
    step();
    d.frame_valid = 0;
    model_.frame_info(frame.id, frame.sc.band50 ? nks::Band::mhz50 : nks::Band::mhz30, frame.sc.fc_fail);
    collect_model();
    if (frame.sc.fc_fail) {
      for (int i = 0; i < 200; ++i) step();
      tb_.check(d.bank_ready, "FC bank not released after a failed FC");
      return;
    }
    // An erased FC symbol must leave both stores as the last refinement wrote them.
    stores_frozen_ = frame.sc.fc_erased;
    if (!frame.sc.fc_erased) reference_->refine();
    send_reference(frame);

    for (int s = 0; s < n; ++s) {
      while (next_payload < n && next_payload <= s + 1) feed_payload(frame, next_payload++);
      if (frame.sc.reset_at == s) {
        cut_by_reset();
        return;
      }
      wait_symbol_done(frame.sc.sound ? kKindSound : kKindPayload, s);
    }
  }

  // The model's delay, which the unit matches through every equalized point,
  // rounds to eighths of a sample. The residual against the noiseless
  // channel's slope also holds the noise of the estimate.
  void check_delay() {
    double delay = static_cast<double>(model_.preamble_delay()) / 1048576.0;
    double rounding = std::fabs(delay - reference_->delay());
    double residual = std::fabs(delay - reference_->true_delay());
    worst_delay_rounding_ = std::max(worst_delay_rounding_, rounding);
    worst_delay_residual_ = std::max(worst_delay_residual_, residual);
    if (rounding > 0.0625 + 0.005) {
      tb_.fail("preamble delay " + fmt(delay) + " against " + fmt(reference_->delay()) + " in double precision");
    }
    if (residual > 0.25) {
      tb_.fail("preamble delay " + fmt(delay) + " against " + fmt(reference_->true_delay()) + " from the noiseless channel");
    }
  }

  void feed_payload(const Frame &frame, int s) {
    bool erased = frame.sc.erased == s;
    int kind = frame.sc.sound ? kKindSound : kKindPayload;
    expect(kind, s, erased);
    feed(frame.blocks[s + 2], kind, s, s == frame.sc.payload_symbols - 1, erased, frame.offsets[s + 1], frame.gi);
  }

  void send_reference(const Frame &frame) {
    auto &d = tb_.dut();
    if (!frame.sc.fc_erased) {
      refine_mask_ = frame.mask;
      refined_.assign(nks::kCarriers, false);
    }
    model_.reencode(frame.id, frame.fc_item);
    collect_model();
    std::vector<nks::BitsBeat> beats = nks::to_beats(frame.fc_item);
    for (size_t b = 0; b < beats.size();) {
      if (!d.reenc_valid) d.reenc_valid = tb_.chance(0.8);
      // The bits above the beat's count are not defined, and they are set here
      // as the bit path's FC encoder leaves them from its register.
      d.reenc_data = (beats[b].data | ~((1 << beats[b].count) - 1)) & 15;
      d.reenc_count = beats[b].count;
      d.reenc_last = beats[b].last;
      d.reenc_frame_id = frame.id;
      bool taken = d.reenc_valid && d.reenc_ready;
      step();
      if (taken) {
        ++b;
        d.reenc_valid = 0;
      }
    }
    d.reenc_valid = 0;
  }

  void cut_by_reset() {
    auto &d = tb_.dut();
    int wait = 0;
    while (symbol_beats_ < 300) {
      step();
      if (++wait > 100000) tb_.fail("no output before the reset");
    }
    d.rst_n = 0;
    d.fft_valid = 0;
    d.bank_take = 0;
    for (int i = 0; i < 5; ++i) {
      tb_.tick();
      tb_.check(!d.out_valid && !d.sound_valid && !d.reenc_ready && !d.bank_ready, "port active in reset");
    }
    d.rst_n = 1;
    d.eval();
    tb_.check(!d.bank_ready && !d.out_valid, "port active in the first cycle after reset");
    tick();
    tb_.check(d.bank_ready, "no bank after reset");
    pending_.clear();
    symbol_beats_ = 0;
    sound_count_ = 0;
    model_.reset();
    model_.outputs.clear();
    model_beats_.clear();
    model_sound_.clear();
    model_sound_beat_ = 0;
  }

  void wait_symbol_done(int kind, int sym_idx) {
    int wait = 0;
    while (true) {
      bool found = false;
      for (auto &p : pending_) found |= p.kind == kind && p.sym_idx == sym_idx;
      if (!found) return;
      step();
      if (++wait > 400000) tb_.fail("symbol " + std::to_string(sym_idx) + " never completed");
    }
  }

  // Expected values are computed in symbol order when the symbol's first beat
  // or sound error arrives, after the refinement they depend on.
  struct Pending {
    int kind, sym_idx;
    bool erased;
    bool resolved;
    Expected expected;
  };

  void expect(int kind, int sym_idx, bool erased) { pending_.push_back({kind, sym_idx, erased, false, {}}); }

  Pending &resolve(size_t position) {
    for (size_t i = 0; i <= position; ++i) {
      Pending &p = pending_[i];
      if (p.resolved) continue;
      p.expected = p.kind == kKindFc ? reference_->fc_symbol() : reference_->payload(p.sym_idx, p.erased);
      p.resolved = true;
    }
    return pending_[position];
  }

  void output(const Beat &beat) {
    tb_.check(!pending_.empty(), "output beat with no symbol expected");
    Pending &p = resolve(0);
    size_t index = symbol_beats_;
    std::string where = "symbol kind " + std::to_string(p.kind) + " index " + std::to_string(p.sym_idx) +
                        " carrier " + std::to_string(frame_->used[std::min(index, frame_->used.size() - 1)]);
    tb_.check(index < p.expected.z.size(), "too many beats, " + where);
    tb_.check(beat.frame_id == frame_->id && beat.kind == p.kind && beat.sym_idx == p.sym_idx &&
                  beat.erased == p.erased,
              "token differs, " + where);
    tb_.check(beat.last == (index + 1 == p.expected.z.size()), "last flag wrong, " + where);
    tb_.check(beat.code == p.expected.code[index], "code differs, " + where);
    if (index == 0) first_beat_cycle_ = tb_.cycle();
    compare_model(beat, index, where);
    ++carriers_checked_;
    ++symbol_beats_;

    // Without its own refinement a frame's payload has no accuracy bound, so
    // it is checked against the model alone.
    if (p.kind != kKindFc && frame_->sc.fc_erased) {
      if (beat.last) {
        pending_.pop_front();
        symbol_beats_ = 0;
        ++symbols_checked_;
      }
      return;
    }

    Complex z = p.expected.z[index];
    double bound_i = 2 + std::abs(z) / 400, bound_q = bound_i;
    double zi = std::max(-8192.0, std::min(8191.0, z.real())), zq = std::max(-8192.0, std::min(8191.0, z.imag()));
    double err = std::max(std::abs(beat.i - zi) / bound_i, std::abs(beat.q - zq) / bound_q);
    worst_error_ = std::max(worst_error_, err);
    if (err > 1.0) {
      tb_.fail("point (" + std::to_string(beat.i) + ", " + std::to_string(beat.q) + ") expected (" + fmt(z.real()) +
               ", " + fmt(z.imag()) + "), " + where);
    }

    double snr = p.expected.snr[index];
    if (snr < 0) {
      tb_.check(beat.weight == 0, "weight not 0, " + where);
    } else {
      double clamped = std::max(17.0 / 128, std::min(31.0 * 32768 / 128, snr));
      tb_.check(beat.weight != 0, "weight 0, " + where);
      double got = (16 + (beat.weight & 15)) * std::pow(2.0, beat.weight >> 4) / 128;
      double db = std::abs(10 * std::log10(got / clamped));
      worst_weight_db_ = std::max(worst_weight_db_, db);
      if (db > 1.0) tb_.fail("weight " + std::to_string(beat.weight) + " for SNR " + fmt(snr) + ", " + where);
    }

    if (p.kind != kKindFc) {
      int k = frame_->used[index];
      const nks::Cint &x = frame_->points[p.sym_idx + 1][k];
      Complex sent = Complex(x.re / 8192.0, x.im / 8192.0) * std::polar(1.0, -nks::reference_phase(k) * kPi / 4);
      evm_error_ += std::norm(Complex(beat.i / kUnit, beat.q / kUnit) - sent);
      evm_power_ += std::norm(Complex(x.re / 8192.0, x.im / 8192.0));
      // The estimator's own error: the point against the same bin divided by
      // the true channel and timing
      int s = p.sym_idx + 1;
      const nks::Cint &y = frame_->blocks[s + 1][k];
      double late = frame_->offsets[s] - frame_->drift[s];
      Complex path = kGain * frame_->channel[k] * std::polar(1.0, -2 * kPi * k * (496.0 + frame_->start_error - late) / 4096) *
                     std::polar(1.0, nks::reference_phase(k) * kPi / 4);
      Complex ideal = std::ldexp(1.0, frame_->sc.symbol_exponent - kExponent) * Complex(y.re, y.im) / path;
      own_error_ += std::norm(Complex(beat.i / kUnit, beat.q / kUnit) - ideal);
    }
    if (beat.last) {
      if (p.kind != kKindFc) {
        double evm = 10 * std::log10(evm_error_ / evm_power_);
        worst_evm_db_ = std::max(worst_evm_db_, evm);
        if (evm > -25.0) tb_.fail("EVM " + fmt(evm) + " dB against the sent points, " + where);
        worst_own_db_ = std::max(worst_own_db_, 10 * std::log10(own_error_ / evm_power_));
        evm_error_ = evm_power_ = own_error_ = 0;
      }
      if (mode_ == "rate" && p.kind == kKindPayload) {
        rate_cycles_ = std::max<uint64_t>(rate_cycles_, tb_.cycle() - first_beat_cycle_ + 1);
        tb_.check(tb_.cycle() - first_beat_cycle_ + 1 <= frame_->used.size() + 8, "output slower than a carrier a cycle");
      }
      pending_.pop_front();
      symbol_beats_ = 0;
      ++symbols_checked_;
    }
  }

  // Bit-true check of one out_* beat against the model
  void compare_model(const Beat &beat, size_t index, const std::string &where) {
    tb_.check(!model_beats_.empty(), "beat with no symbol from the model, " + where);
    const chest::SymbolOut &symbol = model_beats_.front();
    tb_.check(index < symbol.beats.size(), "more beats than the model, " + where);
    const chest::Beat &m = symbol.beats[index];
    tb_.check(symbol.token.frame_id == beat.frame_id && symbol.token.sym_idx == beat.sym_idx &&
                  symbol.token.erased == beat.erased,
              "token differs from the model's, " + where);
    tb_.check(m.carrier == frame_->used[index], "model carrier differs, " + where);
    if (beat.kind != kKindFc) tb_.check(refined_[m.carrier], "carrier not refined in this frame, " + where);
    if (beat.i != m.point_i || beat.q != m.point_q || beat.weight != static_cast<int>(m.weight) ||
        beat.code != m.code || beat.last != m.last) {
      tb_.fail("beat (" + std::to_string(beat.i) + ", " + std::to_string(beat.q) + ") weight " +
               std::to_string(beat.weight) + " code " + std::to_string(beat.code) + " against the model's (" +
               std::to_string(m.point_i) + ", " + std::to_string(m.point_q) + ") weight " + std::to_string(m.weight) +
               " code " + std::to_string(m.code) + ", " + where);
    }
    if (beat.last) model_beats_.pop_front();
  }

  void sound_beat(int k, int error, bool last) {
    tb_.check(!model_sound_.empty(), "sound beat with no sound symbol from the model");
    const std::vector<chest::SoundBeat> &model_sound = model_sound_.front().sound;
    tb_.check(model_sound_beat_ < model_sound.size(), "more sound beats than the model");
    const chest::SoundBeat &m = model_sound[model_sound_beat_];
    if (k != m.carrier || error != m.error || last != m.last) {
      tb_.fail("sound beat at carrier " + std::to_string(k) + " error " + std::to_string(error) +
               " against the model's carrier " + std::to_string(m.carrier) + " error " + std::to_string(m.error));
    }
    ++sound_checked_;
    if (++model_sound_beat_ == model_sound.size()) {
      model_sound_.pop_front();
      model_sound_beat_ = 0;
    }
    size_t position = 0;
    while (position < pending_.size() && pending_[position].sym_idx != sound_symbol_) ++position;
    tb_.check(position < pending_.size() && pending_[position].kind == kKindSound, "sound beat with no sound symbol");
    const std::vector<double> &expected = resolve(position).expected.sound;
    tb_.check(sound_count_ < expected.size(), "too many sound beats");
    tb_.check(k == frame_->used[sound_count_], "sound carrier out of order");
    // The error energy follows from the point, so its bound is the point's.
    double radius = std::sqrt(expected[sound_count_]);
    double slack = std::sqrt(2.0) * (2 + kUnit / 400) + 1;
    double low = 0, high = 4;
    if (error == 255) {
      low = 31 * 32768.0;
      high = 1e12;
    } else if (error != 0) {
      low = (16 + (error & 15)) * std::pow(2.0, error >> 4);
      high = low + std::pow(2.0, error >> 4);
    }
    tb_.check(std::sqrt(high) >= radius - slack && std::sqrt(low) <= radius + slack,
              "sound error " + std::to_string(error) + " for energy " + fmt(radius * radius) + " at carrier " +
                  std::to_string(k));
    ++sound_count_;
    tb_.check(last == (sound_count_ == expected.size()), "sound last flag wrong");
    if (last) {
      ++sound_symbol_;
      sound_count_ = 0;
    }
  }

  Bench tb_;
  std::string mode_;
  chest::ChannelEstimator model_;
  std::deque<chest::SymbolOut> model_beats_;  // symbols whose out_* beats are due
  std::deque<chest::SymbolOut> model_sound_;  // sound symbols whose sound_* beats are due
  size_t model_sound_beat_ = 0;
  nks::CarrierMask refine_mask_;
  std::vector<bool> refined_ = std::vector<bool>(nks::kCarriers, false);
  bool stores_frozen_ = false;  // coefficient and noise writes are errors
  uint64_t coefficients_checked_ = 0;
  uint64_t noise_checked_ = 0;
  uint64_t sound_checked_ = 0;
  const Frame *frame_ = nullptr;
  std::unique_ptr<Reference> reference_;
  std::deque<Pending> pending_;
  int sound_symbol_ = 0;
  size_t symbol_beats_ = 0;
  size_t sound_count_ = 0;
  double ready_ = 0.7;
  uint64_t symbols_checked_ = 0;
  uint64_t carriers_checked_ = 0;
  uint64_t first_beat_cycle_ = 0;
  uint64_t rate_cycles_ = 0;
  double worst_error_ = 0;
  double worst_weight_db_ = 0;
  double worst_evm_db_ = -100;
  double worst_delay_rounding_ = 0;
  double worst_delay_residual_ = 0;
  double evm_error_ = 0;
  double own_error_ = 0;
  double worst_own_db_ = -100;
  double evm_power_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  Harness harness(argc, argv);
  harness.run();
  return 0;
}
