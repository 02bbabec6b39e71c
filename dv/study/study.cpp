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

#include "float_model.h"
#include "nks_model.h"
#include "tx_selftest.h"

using namespace nks;
using nks::selftest::Random;

namespace {

constexpr int kIterations = 4;
constexpr int kUsedCarriers = 917;
constexpr double kTargetPer = 1e-2;
constexpr double kTargetGap = 0.5;

struct Mode {
  const char *name;
  int code;  // tone-map code of every carrier
  CodeRate rate;
  Robo robo;
  double low;   // SNR sweep in dB (Es/N0 per carrier)
  double high;
  double quick;  // SNR of the double model in the quick run
};

const Mode kModes[] = {
    {"MINI-ROBO (QPSK 1/2, 5 copies)", 2, CodeRate::half, Robo::mini, -6.0, -2.0, -5.5},
    {"ROBO (QPSK 1/2, 4 copies)", 2, CodeRate::half, Robo::standard, -5.25, -2.5, -4.5},
    {"HS-ROBO (QPSK 1/2, 2 copies)", 2, CodeRate::half, Robo::high_speed, -2.0, 0.5, -1.5},
    {"64-QAM 16/21", 5, CodeRate::r16_21, Robo::off, 15.75, 18.5, 16.25},
    {"4096-QAM 8/9", 8, CodeRate::r8_9, Robo::off, 34.75, 38.0, 35.5},
};

constexpr int kModeCount = int(sizeof kModes / sizeof kModes[0]);

struct Options {
  bool quick = false;
  int threads = 4;
  int max_pbs = 4000;
  int target_errors = 100;
  int quick_pbs = 300;
  uint64_t seed = 1;
  rx::RxConfig config;
};

// CHANNEL

double gaussian(Random &random) {
  double u1 = std::max(random.uniform(), 1e-300);
  double u2 = random.uniform();
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
}

// The SNR weight nearest to `snr` in the demapper's format, clamped.
uint32_t snr_weight(double snr, int width) {
  int exponent_max = (1 << (width - 4)) - 1;
  double scaled = snr * 128.0 / 16.0;
  int exponent = std::clamp(int(std::floor(std::log2(scaled))), 0, exponent_max);
  int mantissa = int(std::lround(snr * 128.0 / std::ldexp(1.0, exponent))) - 16;
  if (mantissa > 15 && exponent < exponent_max) {
    ++exponent;
    mantissa = int(std::lround(snr * 128.0 / std::ldexp(1.0, exponent))) - 16;
  }
  mantissa = std::clamp(mantissa, 0, 15);
  return uint32_t(exponent << 4 | mantissa);
}

struct Outcome {
  bool fixed_error;
  bool double_error;
};

// One PB through the transmit model, the AWGN channel and both receivers.
Outcome run_pb(const Mode &mode, double snr_db, uint64_t seed, const Options &options) {
  Random random(seed);
  PbSize size = mode.robo == Robo::off ? PbSize::large : robo_pb_size(mode.robo);
  int host_bits = size == PbSize::large ? 4128 : 1056;
  Bits host(host_bits);
  for (auto &bit : host) bit = uint8_t(random.bit());
  Bits coded = encode_block(host, size, mode.rate);
  if (mode.robo != Robo::off) coded = robo_copy(coded, mode.robo, kUsedCarriers);

  int width = code_bits(uint8_t(mode.code));
  double noise = std::pow(10.0, -snr_db / 10.0);
  double sigma = std::sqrt(noise / 2.0);
  double unity = 1.0 / std::sqrt(double(level_power(width)));
  double eq_scale = std::ldexp(1.0, options.config.eq_width - 3);
  int32_t eq_max = (1 << (options.config.eq_width - 1)) - 1;
  uint32_t weight = snr_weight(1.0 / noise, options.config.snr_width);

  std::vector<rx::Carrier> carriers;
  std::vector<double> soft;
  for (size_t k = 0; k < coded.size(); k += width) {
    uint32_t bits = 0;
    for (int b = 0; b < width; ++b) bits |= uint32_t(coded[k + b]) << b;
    Levels levels = rail_levels(bits, width);
    std::complex<double> y(levels.i * unity + sigma * gaussian(random),
                           levels.q * unity + sigma * gaussian(random));
    std::vector<double> llrs = flt::demap_carrier(y, mode.code, noise);
    soft.insert(soft.end(), llrs.begin(), llrs.end());
    rx::Carrier c;
    c.i = std::clamp(int32_t(std::lround(y.real() * eq_scale)), -eq_max, eq_max);
    c.q = std::clamp(int32_t(std::lround(y.imag() * eq_scale)), -eq_max, eq_max);
    c.weight = weight;
    c.code = uint8_t(mode.code);
    carriers.push_back(c);
  }

  auto body_of = [host_bits](const Bits &decisions) {
    Bits body = rx::descramble(decisions);
    body.resize(host_bits);
    return body;
  };

  // Bit-true chain
  std::vector<int32_t> stream = rx::demap_symbol(carriers, mode.robo != Robo::off, false, options.config);
  rx::FrameFormat format{size, mode.rate, mode.robo, 1, kUsedCarriers};
  rx::InputBuffer buffer(rx::block_size(format), rx::block_rate(format), options.config);
  for (const rx::RowBeat &row : rx::payload_rows(stream, format, options.config)) buffer.write(row);
  rx::DecodeResult fixed = rx::turbo_decode_crc(buffer.llrs(), kIterations, false, options.config);

  // Double chain
  std::vector<flt::BlockLlrs> blocks =
      flt::deinterleave(soft, size, mode.rate, mode.robo, 1, kUsedCarriers);
  flt::DecodeResult exact = flt::turbo_decode(
      blocks.at(0), kIterations, [](const Bits &d) { return rx::stream_passes(d, false); });

  return {body_of(fixed.bits) != host, body_of(exact.bits) != host};
}

// SWEEP

struct Point {
  double snr;
  int pbs = 0;
  int fixed_errors = 0;
  int double_errors = 0;
  double per(bool fixed) const { return double(fixed ? fixed_errors : double_errors) / pbs; }
};

// Runs PBs in batches on several threads until both chains have enough
// errors or the PB limit is reached. A PB seed depends on the mode, the SNR
// and the PB index, never on the thread.
void run_point(const Mode &mode, int mode_index, Point &point, int min_pbs, int max_pbs,
               int target_errors, const Options &options) {
  const int batch = 100;
  while (point.pbs < max_pbs &&
         (point.pbs < min_pbs || std::min(point.fixed_errors, point.double_errors) < target_errors)) {
    int count = std::min(batch, max_pbs - point.pbs);
    std::vector<Outcome> outcomes(count);
    std::atomic<int> next{0};
    auto worker = [&]() {
      for (int k; (k = next++) < count;) {
        uint64_t index = uint64_t(point.pbs + k);
        uint64_t seed = options.seed * 1000003ull + uint64_t(mode_index) * 7919ull +
                        uint64_t(std::lround(point.snr * 100.0) + 10000) * 104729ull + index * 15485863ull;
        outcomes[k] = run_pb(mode, point.snr, seed, options);
      }
    };
    std::vector<std::thread> pool;
    for (int t = 0; t < options.threads; ++t) pool.emplace_back(worker);
    for (auto &thread : pool) thread.join();
    for (const Outcome &o : outcomes) {
      point.fixed_errors += o.fixed_error;
      point.double_errors += o.double_error;
    }
    point.pbs += count;
  }
}

// SNR at the target PER by log-linear interpolation between the points that
// bracket it. NaN when the sweep does not bracket it.
double crossing(const std::vector<Point> &points, bool fixed) {
  for (size_t k = 1; k < points.size(); ++k) {
    double a = points[k - 1].per(fixed);
    double b = points[k].per(fixed);
    if (a >= kTargetPer && b < kTargetPer) {
      if (b == 0.0) b = 0.5 / points[k].pbs;
      double fraction = (std::log10(a) - std::log10(kTargetPer)) / (std::log10(a) - std::log10(b));
      return points[k - 1].snr + fraction * (points[k].snr - points[k - 1].snr);
    }
  }
  return NAN;
}

int full_study(const Options &options) {
  bool ok = true;
  std::vector<std::string> lines;
  for (int m = 0; m < kModeCount; ++m) {
    const Mode &mode = kModes[m];
    std::vector<Point> points;
    std::printf("%s, PB error rate against Es/N0\n", mode.name);
    std::printf("%8s %6s %12s %12s\n", "SNR dB", "PBs", "fixed PER", "double PER");
    for (double snr = mode.low; snr <= mode.high + 1e-9; snr += 0.25) {
      Point point;
      point.snr = snr;
      run_point(mode, m, point, 200, options.max_pbs, options.target_errors, options);
      std::printf("%8.2f %6d %12.5f %12.5f\n", snr, point.pbs, point.per(true), point.per(false));
      std::fflush(stdout);
      points.push_back(point);
      if (point.fixed_errors == 0 && point.double_errors == 0) break;
    }
    std::printf("\n");
    double fixed = crossing(points, true);
    double exact = crossing(points, false);
    double gap = fixed - exact;
    bool pass = !std::isnan(gap) && gap <= kTargetGap;
    ok = ok && pass;
    char line[160];
    std::snprintf(line, sizeof line, "%-31s %10.2f %10.2f %9.2f  %s", mode.name, fixed, exact, gap,
                  pass ? "within 0.5 dB" : "MISSED");
    lines.push_back(line);
  }
  std::printf("\nSNR at PB error rate 1e-2, %d iterations, early stop on the checksum\n", kIterations);
  std::printf("%-31s %10s %10s %9s\n", "mode", "fixed dB", "double dB", "gap dB");
  for (const std::string &line : lines) std::printf("%s\n", line.c_str());
  return ok ? 0 : 1;
}

int quick_study(const Options &options) {
  bool ok = true;
  for (int m = 0; m < kModeCount; ++m) {
    const Mode &mode = kModes[m];
    Point reference;
    reference.snr = mode.quick;
    run_point(mode, m, reference, options.quick_pbs, options.quick_pbs, 0, options);
    Point shifted;
    shifted.snr = mode.quick + kTargetGap;
    run_point(mode, m, shifted, options.quick_pbs, options.quick_pbs, 0, options);
    // The double chain must see errors, or the comparison says nothing.
    bool pass = reference.double_errors > 0 && shifted.fixed_errors <= reference.double_errors;
    ok = ok && pass;
    std::printf("%-31s double PER %.4f at %.2f dB, fixed PER %.4f at %.2f dB (%d PBs each)  %s\n",
                mode.name, reference.per(false), reference.snr, shifted.per(true), shifted.snr,
                reference.pbs, pass ? "PASS" : "FAIL");
  }
  return ok ? 0 : 1;
}

}  // namespace

int main(int argc, char **argv) {
  Options options;
  for (int k = 1; k < argc; ++k) {
    if (std::strcmp(argv[k], "--quick") == 0) options.quick = true;
    else if (std::strncmp(argv[k], "--threads=", 10) == 0) options.threads = std::atoi(argv[k] + 10);
    else if (std::strncmp(argv[k], "--max-pbs=", 10) == 0) options.max_pbs = std::atoi(argv[k] + 10);
    else if (std::strncmp(argv[k], "--quick-pbs=", 12) == 0) options.quick_pbs = std::atoi(argv[k] + 12);
    else if (std::strncmp(argv[k], "--eq-width=", 11) == 0) options.config.eq_width = std::atoi(argv[k] + 11);
    else if (std::strncmp(argv[k], "--llr-width=", 12) == 0) options.config.llr_width = std::atoi(argv[k] + 12);
    else if (std::strncmp(argv[k], "--acc-width=", 12) == 0) options.config.llr_acc_width = std::atoi(argv[k] + 12);
    else if (std::strncmp(argv[k], "--ext-width=", 12) == 0) options.config.ext_width = std::atoi(argv[k] + 12);
    else if (std::strncmp(argv[k], "--metric-width=", 15) == 0) options.config.metric_width = std::atoi(argv[k] + 15);
    else if (std::strncmp(argv[k], "+seed=", 6) == 0) options.seed = std::strtoull(argv[k] + 6, nullptr, 0);
    else {
      std::fprintf(stderr,
                   "usage: %s [--quick] [--threads=N] [--max-pbs=N] [--quick-pbs=N] [+seed=N]\n"
                   "       [--eq-width=N] [--llr-width=N] [--acc-width=N] [--ext-width=N] [--metric-width=N]\n",
                   argv[0]);
      return 2;
    }
  }
  options.threads = std::clamp(options.threads, 1, 4);
  std::printf("Fixed-point receive model against the double-precision model\n");
  std::printf("Run as:");
  for (int k = 0; k < argc; ++k) std::printf(" %s", argv[k]);
  std::printf("\n");
  std::printf("Constellation-level AWGN with an ideal known channel: points plus noise go straight\n");
  std::printf("into the demapper, so no FFT, synchronization or channel estimation is modelled.\n");
  std::printf("520-octet PBs (136 in MINI-ROBO), %d used carriers for the ROBO copy shifts, %d iterations.\n",
              kUsedCarriers, kIterations);
  const rx::RxConfig &c = options.config;
  std::printf("Widths: equalized %d, LLR %d, combined LLR %d, extrinsic %d, state metric %d.\n\n",
              c.eq_width, c.llr_width, c.llr_acc_width, c.ext_width, c.metric_width);
  int status = options.quick ? quick_study(options) : full_study(options);
  std::printf("%s %s (%d modes)\n", status == 0 ? "PASS" : "FAIL", options.quick ? "study_quick" : "study",
              kModeCount);
  return status;
}
