#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <string>
#include <vector>

#include "channel_model.h"
#include "tx_selftest.h"

using namespace nks::top;
using nks::selftest::Checker;

namespace {

using Complex = std::complex<double>;
constexpr double kFs = 100.0e6;

std::vector<double> run(Channel &channel, const std::vector<double> &input) {
  std::vector<double> out;
  out.reserve(input.size());
  for (double x : input) out.push_back(channel.step(x));
  return out;
}

double rms(const std::vector<double> &x, size_t first, size_t count) {
  double sum = 0;
  for (size_t n = first; n < first + count; ++n) sum += x[n] * x[n];
  return std::sqrt(sum / double(count));
}

// Hann-windowed DFT at an arbitrary frequency.
Complex dft_at(const std::vector<double> &x, size_t first, size_t count, double frequency) {
  Complex sum = 0;
  for (size_t n = 0; n < count; ++n) {
    const double window = 0.5 - 0.5 * std::cos(2.0 * M_PI * n / count);
    sum += x[first + n] * window * std::polar(1.0, -2.0 * M_PI * frequency * double(n) / kFs);
  }
  return sum / (0.5 * double(count) / 2.0);  // a cosine of amplitude A gives A
}

// Radix-2 decimation-in-time FFT, forward, size a power of two.
void fft_in_place(std::vector<Complex> &x) {
  const size_t n = x.size();
  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(x[i], x[j]);
  }
  for (size_t length = 2; length <= n; length <<= 1) {
    const Complex step = std::polar(1.0, -2.0 * M_PI / double(length));
    for (size_t first = 0; first < n; first += length) {
      Complex w = 1;
      for (size_t k = 0; k < length / 2; ++k) {
        const Complex u = x[first + k];
        const Complex v = x[first + k + length / 2] * w;
        x[first + k] = u + v;
        x[first + k + length / 2] = u - v;
        w *= step;
      }
    }
  }
}

void check_noise(Checker &checker, uint64_t seed) {
  for (double level : {0.01, 0.1}) {
    ChannelConfig config;
    config.noise_rms = level;
    config.seed = seed;
    Channel channel(config);
    const std::vector<double> out = run(channel, std::vector<double>(200000, 0.0));
    const double measured = rms(out, 0, out.size());
    checker.check(std::fabs(measured / level - 1.0) < 0.02,
                  "white noise RMS within 2% of " + std::to_string(level) + ", got " + std::to_string(measured));
  }

  // Coloured noise: the filter 1 + 0.9 z^-1 puts 3.61 times the white level
  // at DC and 0.01 times at 50 MHz. Compare bands 0-5 MHz and 40-45 MHz with
  // the filter's own response.
  ChannelConfig config;
  config.noise_rms = 0.05;
  config.noise_filter = {1.0, 0.9};
  config.seed = seed + 1;
  Channel channel(config);
  const std::vector<double> out = run(channel, std::vector<double>(1 << 18, 0.0));
  checker.check(std::fabs(rms(out, 0, out.size()) / 0.05 - 1.0) < 0.03, "coloured noise RMS within 3%");

  auto band_power = [&](double low, double high) {
    const size_t block = 4096;
    double sum = 0;
    int bins = 0;
    for (size_t first = 0; first + block <= out.size(); first += block) {
      for (int k = int(low / kFs * block); k < int(high / kFs * block); k += 8) {
        sum += std::norm(dft_at(out, first, block, k * kFs / block));
        ++bins;
      }
    }
    return sum / bins;
  };
  auto response = [](double f) { return std::norm(Complex(1.0) + 0.9 * std::polar(1.0, -2.0 * M_PI * f / kFs)); };
  const double measured_ratio = band_power(0.5e6, 5e6) / band_power(40e6, 45e6);
  const double expected_ratio = (response(0.5e6) + response(5e6)) / (response(40e6) + response(45e6));
  checker.check(std::fabs(std::log(measured_ratio / expected_ratio)) < std::log(1.3),
                "noise colour follows the filter, ratio " + std::to_string(measured_ratio) + " against " +
                    std::to_string(expected_ratio));
}

void check_interferer(Checker &checker) {
  ChannelConfig config;
  config.interferers = {{12.3456e6, 0.2, 0.3}, {27.1e6, 0.05, 1.0}};
  Channel channel(config);
  const size_t count = 1 << 16;
  const std::vector<double> out = run(channel, std::vector<double>(count, 0.0));

  // Peak bin of a Hann-windowed FFT, 1.5 kHz bins.
  std::vector<Complex> spectrum(count);
  for (size_t n = 0; n < count; ++n) spectrum[n] = out[n] * (0.5 - 0.5 * std::cos(2.0 * M_PI * n / count));
  fft_in_place(spectrum);
  size_t peak = 1;
  for (size_t k = 1; k < count / 2; ++k) {
    if (std::abs(spectrum[k]) > std::abs(spectrum[peak])) peak = k;
  }
  const double best_frequency = double(peak) * kFs / count;
  checker.check(std::fabs(best_frequency - 12.3456e6) <= kFs / count,
                "strongest tone at 12.3456 MHz, found " + std::to_string(best_frequency));
  checker.check(std::fabs(std::abs(dft_at(out, 0, count, 12.3456e6)) - 0.2) < 0.002, "tone amplitude 0.2");
  checker.check(std::fabs(std::abs(dft_at(out, 0, count, 27.1e6)) - 0.05) < 0.001, "second tone amplitude 0.05");
  checker.check(std::abs(dft_at(out, 0, count, 20e6)) < 1e-3, "nothing between the tones");
}

void check_multipath(Checker &checker) {
  ChannelConfig config;
  config.taps = {{0, 1.0}, {7, -0.5}, {130, 0.25}};
  config.latency = 40;
  Channel channel(config);
  std::vector<double> input(400, 0.0);
  input[10] = 1.0;
  const std::vector<double> out = run(channel, input);
  bool ok = true;
  for (size_t n = 0; n < out.size(); ++n) {
    const long t = long(n) - 40 - 10;
    const double expected = t == 0 ? 1.0 : t == 7 ? -0.5 : t == 130 ? 0.25 : 0.0;
    ok &= std::fabs(out[n] - expected) < 1e-12;
  }
  checker.check(ok, "impulse response is the taps after the latency");
}

void check_clock_offset(Checker &checker) {
  for (double ppm : {40.0, -25.0, 0.0}) {
    ChannelConfig config;
    config.clock_offset_ppm = ppm;
    config.latency = 400;
    Channel channel(config);
    const double f0 = 5.0e6;
    const size_t count = 2000000;
    std::vector<double> input(count);
    for (size_t n = 0; n < count; ++n) input[n] = std::cos(2.0 * M_PI * f0 * double(n) / kFs);
    const std::vector<double> out = run(channel, input);

    // Phase of the tone in two blocks far apart; the slope gives the offset.
    const size_t block = 20000;
    const size_t a = 100000;
    const size_t b = count - block - 1000;
    const double phase_a = std::arg(dft_at(out, a, block, f0));
    const double phase_b = std::arg(dft_at(out, b, block, f0));
    double turn = phase_b - phase_a;
    turn = std::remainder(turn, 2.0 * M_PI);
    // Expected turn 2 pi f0 ppm 1e-6 (b - a) / fs, at most 4 pi here, so
    // unwrap against the nominal.
    const double nominal = 2.0 * M_PI * f0 * ppm * 1e-6 * double(b - a) / kFs;
    turn += 2.0 * M_PI * std::round((nominal - turn) / (2.0 * M_PI));
    const double measured = turn * kFs / (2.0 * M_PI * f0 * double(b - a)) * 1e6;
    checker.check(std::fabs(measured - ppm) < 0.2,
                  "clock offset from the phase slope, set " + std::to_string(ppm) + " measured " + std::to_string(measured));

    // Interpolation fidelity against the exact resampled tone.
    double worst = 0;
    for (size_t n = 1000; n < 20000; ++n) {
      const double time = double(n) * (1.0 + ppm * 1e-6) - 400.0;
      worst = std::max(worst, std::fabs(out[n] - std::cos(2.0 * M_PI * f0 * time / kFs)));
    }
    checker.check(worst < 1e-3, "resampled tone within 1e-3 of exact, got " + std::to_string(worst));
  }

  // Fidelity at 40 MHz, the top of the range the resampler is claimed for.
  ChannelConfig config;
  config.clock_offset_ppm = 100.0;
  Channel channel(config);
  double worst = 0;
  for (size_t n = 0; n < 30000; ++n) {
    const double out = channel.step(std::cos(2.0 * M_PI * 40e6 * double(n) / kFs));
    if (n < 2000) continue;
    const double time = double(n) * (1.0 + 100e-6) - 256.0;
    worst = std::max(worst, std::fabs(out - std::cos(2.0 * M_PI * 40e6 * time / kFs)));
  }
  checker.check(worst < 2e-3, "resampling fidelity at 40 MHz, worst " + std::to_string(worst));
}

// Resampling accuracy near half the sample rate, where the images of a real
// signal come close: single tones on carriers of 4,096 at +150 and -150 ppm
// against the exact band-limited signal.
double resampling_error_db(int carrier, double ppm, int reach, int latency) {
  ChannelConfig config;
  config.clock_offset_ppm = ppm;
  config.resampler_reach = reach;
  config.latency = latency;
  Channel channel(config);
  const double frequency = double(carrier) / 4096.0;
  const long first = long(latency) + reach + 100;
  const long count = first + 30000;
  double worst = 0;
  for (long n = 0; n < count; ++n) {
    const double out = channel.step(std::cos(2.0 * M_PI * frequency * double(n) + 0.7));
    if (n < first) continue;
    const double time = double(n) * (1.0 + ppm * 1e-6) - double(latency);
    worst = std::max(worst, std::fabs(out - std::cos(2.0 * M_PI * frequency * time + 0.7)));
  }
  return 20.0 * std::log10(std::max(worst, 1e-12));
}

void check_resampling_top(Checker &checker) {
  for (double ppm : {150.0, -150.0}) {
    for (int carrier : {1228, 1536, 1900, 1983}) {
      const double error = resampling_error_db(carrier, ppm, 128, 256);
      std::printf("  carrier %d at %+.0f ppm: worst error %.1f dB\n", carrier, ppm, error);
      checker.check(error < -60.0, "carrier " + std::to_string(carrier) + " at " + std::to_string(int(ppm)) +
                                       " ppm resampled within " + std::to_string(error) + " dB, limit -60 dB");
    }
    const double edge = resampling_error_db(2015, ppm, 128, 256);
    std::printf("  carrier 2015 at %+.0f ppm: worst error %.1f dB\n", ppm, edge);
    checker.check(edge < -40.0, "carrier 2015 at " + std::to_string(int(ppm)) + " ppm within " +
                                    std::to_string(edge) + " dB, limit -40 dB");
  }
  const double top = resampling_error_db(2047, 150.0, 6144, 6300);
  std::printf("  carrier 2047 at +150 ppm, reach 6,144: worst error %.1f dB\n", top);
  checker.check(top < -60.0, "carrier 2047 with a reach of 6,144 within " + std::to_string(top) + " dB, limit -60 dB");
}

void check_impulses(Checker &checker, uint64_t seed) {
  ChannelConfig config;
  config.impulses.enabled = true;
  config.impulses.mains_period = 20000.5;
  config.impulses.window_start = 0.9;
  config.impulses.window_end = 0.1;  // wraps across the crossing
  config.impulses.bursts_per_cycle = 2;
  config.impulses.burst_length = 300;
  config.impulses.amplitude = 0.8;
  config.mains_phase = 0.3;
  config.seed = seed;
  Channel channel(config);

  const long count = 400000;
  long outside = 0;
  long active = 0;
  long high = 0;
  long bursts = 0;
  bool previous = false;
  for (long n = 0; n < count; ++n) {
    const double phase = channel.mains_phase();
    high += channel.mains_high() ? 1 : 0;
    const double sample = channel.step(0.0);
    const bool in_window = phase >= 0.9 || phase < 0.1;
    if (sample != 0.0 || channel.in_burst()) {
      ++active;
      if (!in_window) ++outside;
    }
    if (channel.in_burst() && !previous) ++bursts;
    previous = channel.in_burst();
  }
  const double cycles = count / 20000.5;
  checker.check(outside == 0, "impulse samples only inside the mains window, " + std::to_string(outside) + " outside");
  checker.check(bursts >= long(cycles) && bursts <= long(2 * cycles) + 2,
                "one to two bursts seen per mains cycle, got " + std::to_string(bursts));
  checker.check(active >= 300 * long(cycles) / 2, "bursts have their length");
  checker.check(std::fabs(double(high) / count - 0.5) < 0.01, "zero-cross detector high for half the period");
}

void check_determinism(Checker &checker) {
  ChannelConfig config;
  config.noise_rms = 0.1;
  config.impulses.enabled = true;
  config.impulses.mains_period = 5000;
  config.clock_offset_ppm = 12;
  Channel a(config);
  Channel b(config);
  config.seed = 2;
  Channel c(config);
  bool same = true;
  bool differs = false;
  for (int n = 0; n < 20000; ++n) {
    const double x = std::sin(n * 0.01);
    const double va = a.step(x);
    same &= va == b.step(x);
    differs |= va != c.step(x);
  }
  checker.check(same, "one seed gives one output");
  checker.check(differs, "another seed gives another output");
}

}  // namespace

int main(int argc, char **argv) {
  Checker checker("test_channel");
  const uint64_t seed = nks::selftest::seed_from_args(argc, argv);
  check_noise(checker, seed);
  check_interferer(checker);
  check_multipath(checker);
  check_clock_offset(checker);
  check_resampling_top(checker);
  check_impulses(checker, seed);
  check_determinism(checker);
  return checker.finish();
}
