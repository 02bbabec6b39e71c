#include <cmath>
#include <complex>
#include <vector>

#include "nks_model.h"
#include "tx_selftest.h"

using namespace nks;
using nks::selftest::Checker;
using nks::selftest::Random;

namespace {

using Complex = std::complex<double>;

int32_t dac_of(int64_t u) {
  const int64_t d = (u * 32768 + (int64_t(1) << 18)) >> 19;
  return int32_t(std::max<int64_t>(-2048, std::min<int64_t>(2047, d)));
}

// Bin k of a 4,096-sample window of DAC codes starting at `start`.
Complex dft_bin(const std::vector<int32_t> &samples, int start, int k) {
  Complex sum = 0;
  for (int n = 0; n < kFftSize; ++n) sum += double(samples[start + n]) * std::polar(1.0, -2.0 * M_PI * k * n / kFftSize);
  return sum;
}

double correlation(const std::vector<int32_t> &d, int a, int b, int length) {
  double ab = 0, aa = 0, bb = 0;
  for (int n = 0; n < length; ++n) {
    ab += double(d[a + n]) * d[b + n];
    aa += double(d[a + n]) * d[a + n];
    bb += double(d[b + n]) * d[b + n];
  }
  return ab / std::sqrt(aa * bb);
}

void check_tables(Checker &checker) {
  const std::vector<int32_t> w = window_table();
  bool rising = w.size() == 496 && w[495] == 32768;
  bool complementary = true;
  for (int t = 0; t < 496; ++t) {
    if (t > 0) rising &= w[t] >= w[t - 1];
    complementary &= std::abs(w[t] + w[495 - t] - 32768) <= 1;
  }
  checker.check(rising, "window rises to 32,768 at t = 495");
  checker.check(complementary, "rising and falling ramps add to one");

  const std::vector<int32_t> r = syncp_table();
  int peak = 0;
  double power = 0;
  for (int32_t value : r) {
    peak = std::max(peak, std::abs(value));
    power += double(value) * value;
  }
  const double rms = std::sqrt(power / 512);
  checker.check(peak == 12870, "SYNCP peak 12,870, got " + std::to_string(peak));
  checker.check(std::fabs(rms - 6144) < 2, "SYNCP RMS 6,144, got " + std::to_string(rms));
  checker.check(std::fabs(20 * std::log10(peak / rms) - 6.4) < 0.05, "SYNCP peak-to-average 6.4 dB");

  // The spectrum of R holds carriers 10 to 153 at the reference phases.
  bool spectrum = true;
  for (int m = 0; m < 256; ++m) {
    Complex sum = 0;
    for (int n = 0; n < 512; ++n) sum += double(r[n]) * std::polar(1.0, -2.0 * M_PI * m * n / 512);
    const double amplitude = std::abs(sum) / 256.0;  // cosine amplitude
    if (m >= 10 && m <= 153) {
      const double expected_phase = reference_phase(8 * m) * M_PI / 4.0;
      const double phase_error = std::abs(std::arg(sum * std::polar(1.0, -expected_phase)));
      spectrum &= std::fabs(amplitude - 256.0 * std::sqrt(8.0)) < 1.0 && phase_error < 1e-3;
    } else {
      spectrum &= amplitude < 1.0;
    }
  }
  checker.check(spectrum, "SYNCP carries carriers 8m, m = 10 to 153, at the reference phases");
}

// The builder's period against the double-precision sum it stands for: the
// unmasked period exactly, and for random masks within the table's rounding.
// Notched carriers are absent and kept ones keep their level and phase.
void check_masked_period(Checker &checker, Random &random) {
  const std::vector<int32_t> unmasked = syncp_period(CarrierMask{});
  bool exact = true;
  for (int n = 0; n < 512; ++n) {
    double sum = 0.0;
    for (int m = kFirstSyncpM; m <= kLastSyncpM; ++m)
      sum += std::cos(2.0 * M_PI * m * n / 512 + reference_phase(8 * m) * M_PI / 4.0);
    exact &= unmasked[n] == int32_t(std::lround(256.0 * std::sqrt(8.0) * sum));
  }
  checker.check(exact, "unmasked period equals the double-precision SYNCP");

  for (int trial = 0; trial < 20; ++trial) {
    CarrierMask mask;
    const int notches = 1 + int(random.below(5));
    for (int i = 0; i < notches; ++i) {
      const int first = 74 + int(random.below(1150));
      const int width = 1 + int(random.below(150));
      for (int k = first; k < std::min(first + width, kCarriers); ++k) mask.notched[k] = 1;
    }
    if (trial == 0) mask = CarrierMask{};
    const std::vector<int32_t> r = syncp_period(mask);
    double worst = 0.0;
    for (int n = 0; n < 512; ++n) {
      double sum = 0.0;
      for (int m = kFirstSyncpM; m <= kLastSyncpM; ++m)
        if (syncp_carrier_kept(mask, m)) sum += std::cos(2.0 * M_PI * m * n / 512 + reference_phase(8 * m) * M_PI / 4.0);
      worst = std::max(worst, std::fabs(r[n] - 256.0 * std::sqrt(8.0) * sum));
    }
    checker.check(worst <= 0.5 + 144.0 / 8192.0, "masked period within rounding of its sum, trial " + std::to_string(trial));

    bool spectrum = true;
    for (int m = 0; m < 256; ++m) {
      Complex sum = 0;
      for (int n = 0; n < 512; ++n) sum += double(r[n]) * std::polar(1.0, -2.0 * M_PI * m * n / 512);
      const double amplitude = std::abs(sum) / 256.0;
      if (m >= kFirstSyncpM && m <= kLastSyncpM && syncp_carrier_kept(mask, m)) {
        const double phase_error = std::abs(std::arg(sum * std::polar(1.0, -reference_phase(8 * m) * M_PI / 4.0)));
        spectrum &= std::fabs(amplitude - 256.0 * std::sqrt(8.0)) < 1.0 && phase_error < 1e-3;
      } else {
        spectrum &= amplitude < 1.0;
      }
    }
    checker.check(spectrum, "masked period holds the kept SYNCP carriers only, trial " + std::to_string(trial));
  }
}

std::vector<int32_t> random_body(Random &random, int amplitude) {
  std::vector<int32_t> body(kFftSize);
  for (auto &u : body) u = int32_t(random.below(2 * amplitude + 1)) - amplitude;
  return body;
}

void check_preamble(Checker &checker, Random &random) {
  const std::vector<int32_t> d = shape_ppdu({{random_body(random, 4000), 756}});
  const std::vector<int32_t> r = syncp_table();

  // Between the ramps a lone sample is round(u / 16).
  bool plain = true;
  for (int n = 496; n < 3592; ++n) plain &= d[n] == dac_of(r[(n + 256) % 512]);
  for (int n = 4336; n < 4872; ++n) plain &= d[n] == dac_of(-r[(n - 3840) % 512]);
  checker.check(plain, "untapered preamble samples are the rounded SYNCP and SYNCM");

  bool periodic = true;
  for (int n = 0; n + 512 < 3840; ++n) periodic &= n < 496 || n + 512 >= 3592 || d[n] == d[n + 512];
  checker.check(periodic, "SYNCP part has period 512");

  checker.check(correlation(d, 1024, 1536, 512) > 0.999, "lag-512 correlation is +1 inside SYNCP");
  checker.check(correlation(d, 2816, 4352, 512) < -0.999, "SYNCP against SYNCM correlates to -1");
  const std::vector<int32_t> w = window_table();
  bool ramp = true;
  for (int n = 0; n < 496; ++n) ramp &= d[n] == int32_t((int64_t(r[(n + 256) % 512]) * w[n] + (1 << 18)) >> 19);
  checker.check(ramp, "preamble starts on the rising ramp");
}

void check_symbols(Checker &checker, Random &random) {
  for (int gi : {556, 756, 1000, 4712}) {
    const int fc_gi = 756;
    const int count = 3;
    std::vector<ShapedSymbol> symbols;
    symbols.push_back({random_body(random, 4000), fc_gi});
    for (int s = 0; s < count; ++s) symbols.push_back({random_body(random, 4000), gi});
    const std::vector<int32_t> d = shape_ppdu(symbols);
    const long samples = 5120 + (4096 + fc_gi) + count * (4096 + gi) + 248;
    checker.check(air_time_cycles(fc_gi, count, gi, false, 36000) == 4 * samples &&
                      air_time_cycles(fc_gi, count, gi, true, 36000) == 4 * samples + 36000 + 4 * (5120 + 4096 + fc_gi + 248),
                  "air time in cycles, GI " + std::to_string(gi));
    checker.check(d.size() == size_t(5120 + (4096 + fc_gi) + count * (4096 + gi) + 248) &&
                      long(d.size()) == ppdu_samples(fc_gi, count, gi),
                  "PPDU length, GI " + std::to_string(gi));

    // Inside each extended symbol, away from ramps, sample j is body sample
    // (j - G - 248) mod 4096, so the prefix repeats the body's tail.
    int start = 5120;
    bool prefix = true;
    for (size_t s = 0; s < symbols.size(); ++s) {
      const int g = symbols[s].gi;
      const int extended = 4096 + g + 248;
      for (int j = 496; j < extended - 496; ++j) {
        const int n = ((j - g - 248) % 4096 + 4096) % 4096;
        prefix &= d[start + j] == dac_of(symbols[s].body[n]);
      }
      start += 4096 + g;
    }
    checker.check(prefix, "cyclic prefix and body placement, GI " + std::to_string(gi));
  }
}

// A whole frame through the model, read back by an ideal receiver: FFT
// windows placed as the symbol chapter states, the known 496-sample turn
// removed, and each carrier sliced to the nearest constellation point.
void check_loopback(Checker &checker, Random &random) {
  for (int code : {2, 8}) {
    TxFrame frame;
    frame.fc.type = FrameType::data;
    frame.fc.frame_id = 0x5a;
    frame.pb_size = PbSize::small;
    frame.map.gi = 1000;
    frame.map.rate = CodeRate::r16_21;
    for (int k = 0; k < kCarriers; ++k) frame.map.code[k] = uint8_t(code);
    for (int k = 400; k < 420; ++k) frame.mask.notched[k] = 1;
    for (int p = 0; p < 2; ++p) {
      Bits pb(132 * 8);
      for (auto &bit : pb) bit = uint8_t(random.bit());
      frame.pbs.push_back(pb);
    }
    const TxResult tx = transmit(frame);
    const Loading loading = payload_loading(frame.map, frame.mask);
    const int symbols = tx.fc.symbols;
    checker.check(symbols == symbol_count(2, 1428, loading.total), "symbol count in the FC");
    checker.check(tx.dac.size() == size_t(5120 + 4096 + 756 + symbols * (4096 + 1000) + 248), "frame length");
    const Bits fields(tx.fc_block.begin(), tx.fc_block.begin() + 104);
    checker.check(parse_fc_fields(tx.fc_block).symbols == symbols && crc24_append(fields) == tx.fc_block,
                  "FC block carries the symbol count and its CRC-24");

    // Level over the untapered part of the payload symbols.
    double power = 0;
    int samples = 0;
    for (int s = 0, at = 5120 + 4096 + 756; s < symbols; ++s, at += 4096 + 1000) {
      for (int n = at + 496; n < at + 4096 + 1000 + 248 - 496; ++n, ++samples) power += double(tx.dac[n]) * tx.dac[n];
    }
    const double rms = std::sqrt(power / samples);

    // Slice every payload carrier and compare with the payload item.
    size_t position = 0;
    int errors = 0;
    int start = 5120 + 4096 + 756;
    for (int s = 0; s < symbols; ++s) {
      const int window = start + fft_window_offset(1000);
      for (size_t i = 0; i < loading.carrier.size(); ++i) {
        const int k = loading.carrier[i];
        const int width = loading.bits[i];
        // A point X comes out of the window DFT as 4 X turned by 496 samples.
        const Complex bin = dft_bin(tx.dac, window, k) * std::polar(1.0, 2.0 * M_PI * k * fft_window_turn(1000) / 4096.0) / 4.0;
        if (position + width > tx.payload_item.size()) break;
        uint32_t best_bits = 0;
        double best = 1e30;
        for (uint32_t bits = 0; bits < (1u << width); ++bits) {
          const Cint p = carrier_point(rail_levels(bits, width), width, k);
          const double distance = std::norm(bin - Complex(p.re, p.im));
          if (distance < best) {
            best = distance;
            best_bits = bits;
          }
        }
        for (int b = 0; b < width; ++b) errors += ((best_bits >> b) & 1) != tx.payload_item[position + b];
        position += width;
      }
      start += 4096 + 1000;
    }
    checker.check(position == tx.payload_item.size(), "every payload bit sliced");
    checker.check(errors == 0, "ideal receiver recovers every payload bit, code " + std::to_string(code) + ", " +
                                   std::to_string(errors) + " errors");
    if (code == 8) {
      checker.check(std::fabs(rms / (503.0 * std::sqrt(double(loading.carrier.size()) / 1974.0)) - 1.0) < 0.03,
                    "DAC RMS within 3% of 503 steps scaled to the used carriers, got " + std::to_string(rms));
    }
  }
}

void check_levels_path(Checker &checker, Random &random) {
  // body_levels is 2 Re(x) / 64 of the exact IFFT, within the IFFT's error.
  FftBlock in;
  in.x.resize(kFftSize);
  in.exponent = kMapperExponent;
  for (int k = 74; k <= 1228; ++k) in.x[k] = {random.bit() ? 5793 : -5793, random.bit() ? 5793 : -5793};
  const std::vector<int32_t> u = body_levels(ifft(in));
  double worst = 0;
  for (int n = 0; n < kFftSize; n += 7) {
    double exact = 0;
    for (int k = 74; k <= 1228; ++k) {
      exact += in.x[k].re * std::cos(2 * M_PI * k * n / 4096.0) - in.x[k].im * std::sin(2 * M_PI * k * n / 4096.0);
    }
    worst = std::max(worst, std::fabs(u[n] - 2.0 * exact / 64.0));
  }
  checker.check(worst <= 2 * 12.0 + 1, "u is 2 Re(x) / 64 within the IFFT bound, worst " + std::to_string(worst));

  const std::vector<int32_t> prs = shape_prs();
  checker.check(prs.size() == 2808, "PRS is 2,808 samples");
  bool periodic = true;
  for (int n = 496; n + 512 < 2808 - 496; ++n) periodic &= prs[n] == prs[n + 512];
  checker.check(periodic, "PRS has period 512 between its ramps");
}

// Descriptor words to FC fields, as the interface's tables place them.
void check_descriptor(Checker &checker, Random &random) {
  const uint32_t word0 = 0x3c | (0u << 8) | (1u << 10) | (1u << 12) | (5u << 14) | (2u << 18) | (1u << 26);
  const std::array<uint32_t, 3> descriptor = {word0, 0x0000a917u, 0xdeadbeefu};
  std::vector<std::vector<uint32_t>> bodies(2, std::vector<uint32_t>(33));
  for (auto &body : bodies) {
    for (auto &word : body) word = uint32_t(random.next());
  }
  CarrierMask mask;
  ToneMap map;
  const TxFrame frame = frame_from_descriptor(descriptor, bodies, 0x42, map, mask, 900);
  const TxResult tx = transmit(frame);
  const FcFields fc = parse_fc_fields(tx.fc_block);
  checker.check(fc.frame_id == 0x3c && fc.type == FrameType::data && fc.robo == Robo::mini &&
                    fc.pb_size == PbSize::small && fc.rate == CodeRate::half && fc.tone_map == 5 &&
                    fc.pb_count == 2 && fc.response && fc.destination == 0x17 && fc.source == 0x42 &&
                    fc.host == 0xdeadbeefu && fc.gi == 900 && fc.band == Band::mhz30,
                "descriptor fields reach the FC");
  checker.check(fc.symbols == symbol_count(2, 5 * 2176, 2 * 1155), "MINI-ROBO symbol count on 1,155 carriers");
  checker.check(frame.pbs[1].size() == 1056 && frame.pbs[1][8 * 131 + 7] == ((bodies[1][32] >> 31) & 1) &&
                    frame.pbs[0][0] == (bodies[0][0] & 1),
                "body words to PB bits, octet 0 in bits 7:0");

  // A short body is completed with zero octets and a long one is cut.
  std::vector<std::vector<uint32_t>> uneven = {std::vector<uint32_t>(20, 0xffffffffu),
                                               std::vector<uint32_t>(40, 0xffffffffu)};
  const TxFrame cut = frame_from_descriptor(descriptor, uneven, 0x42, map, mask, 900);
  bool zero_fill = cut.pbs[0].size() == 1056 && cut.pbs[1].size() == 1056;
  for (size_t k = 0; zero_fill && k < 1056; ++k) zero_fill &= cut.pbs[0][k] == (k < 640 ? 1 : 0) && cut.pbs[1][k] == 1;
  checker.check(zero_fill, "short bodies zero-filled, long bodies cut at 132 octets");
}

// A floating-point PPDU built separately from the mapper's bins: exact IFFT,
// exact window and SYNCP, no rounding. The bit-true DAC codes must stay within
// the IFFT's error bound (12 LSB of the output word, 1.5 DAC steps after the
// doubling and the division by 16) plus rounding. Samples at the DAC limits,
// or whose pre-window level passes 16 bits, are left out.
void check_float_reference(Checker &checker, Random &random) {
  for (int gi : {600, 4712}) {
    TxFrame frame;
    frame.pb_size = PbSize::large;
    frame.mask.band = Band::mhz50;
    frame.map.rate = CodeRate::r16_21;
    frame.map.gi = gi;
    for (int k = 0; k < kCarriers; ++k) frame.map.code[k] = uint8_t(random.below(9));
    for (int p = 0; p < 3; ++p) {
      Bits pb(516 * 8);
      for (auto &bit : pb) bit = uint8_t(random.bit());
      frame.pbs.push_back(pb);
    }
    const TxResult tx = transmit(frame);

    std::vector<double> sum(tx.dac.size(), 0.0);
    std::vector<uint8_t> limited(tx.dac.size(), 0);  // u saturates at 16 bits before the window
    auto window = [](int j, int length) {
      auto ramp = [](int t) { return 0.5 - 0.5 * std::cos(M_PI * (t + 0.5) / 496.0); };
      return j < 496 ? ramp(j) : j >= length - 496 ? ramp(length - 1 - j) : 1.0;
    };
    std::vector<double> syncp(512, 0.0);
    for (int n = 0; n < 512; ++n) {
      for (int m = 10; m <= 153; ++m) syncp[n] += std::cos(2 * M_PI * m * n / 512.0 + reference_phase(8 * m) * M_PI / 4);
      syncp[n] *= 256.0 * std::sqrt(8.0);
    }
    for (int j = 0; j < 4088; ++j) sum[j] += syncp[(j + 256) % 512] * window(j, 4088);
    for (int j = 0; j < 1528; ++j) sum[3840 + j] -= syncp[j % 512] * window(j, 1528);

    long start = 5120;
    for (size_t s = 0; s < tx.bins.size(); ++s) {
      const int g = s == 0 ? frame.robo_gi : gi;
      // Exact IFFT through the forward FFT of the conjugate
      std::vector<Complex> x(kFftSize);
      for (int k = 0; k < kFftSize; ++k) x[k] = std::conj(Complex(tx.bins[s][k].re, tx.bins[s][k].im));
      nks::selftest::fft_double(x);
      const int extended = 4096 + g + 248;
      for (int j = 0; j < extended; ++j) {
        const int n = ((j - g - 248) % 4096 + 4096) % 4096;
        const double u = 2.0 * x[n].real() / 64.0;
        sum[start + j] += u * window(j, extended);
        if (std::fabs(u) > 32767.0) limited[start + j] = 1;
      }
      start += 4096 + g;
    }

    double worst = 0;
    double power = 0;
    long counted = 0;
    for (size_t n = 0; n < tx.dac.size(); ++n) {
      const double reference = sum[n] / 16.0;
      if (std::fabs(reference) > 2046.0 || limited[n]) continue;
      const double error = tx.dac[n] - reference;
      worst = std::max(worst, std::fabs(error));
      power += error * error;
      ++counted;
    }
    const double rms = std::sqrt(power / counted);
    checker.check(counted + 100 > long(tx.dac.size()), "few samples left out, GI " + std::to_string(gi));
    checker.check(worst <= 2.0 && rms <= 0.5, "DAC codes against the floating-point PPDU, GI " + std::to_string(gi) +
                                                  ": worst " + std::to_string(worst) + " RMS " + std::to_string(rms));
  }
}

}  // namespace

int main(int argc, char **argv) {
  Checker checker("selftest_tx_shape");
  Random random(nks::selftest::seed_from_args(argc, argv));
  check_tables(checker);
  check_preamble(checker, random);
  check_masked_period(checker, random);
  check_symbols(checker, random);
  check_levels_path(checker, random);
  check_loopback(checker, random);
  check_descriptor(checker, random);
  check_float_reference(checker, random);
  return checker.finish();
}
