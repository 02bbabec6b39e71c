#include <algorithm>
#include <array>
#include <atomic>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <thread>
#include <vector>

#include "afe_model.h"
#include "chain_steps.h"
#include "channel_model.h"
#include "nks_model.h"
#include "nks_model_sync.h"
#include "tx_selftest.h"

using namespace nks;
using nks::chain::arg;
using nks::selftest::Random;

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kGrid = 100e6 / 512;  // SYNCP carrier spacing
constexpr int kTimingTolerance = 16;  // samples of F
constexpr int kEstimators = 9;
const char *const kNames[kEstimators] = {"g (chapter)", "ref ternary", "ref ternary, taper", "SYNCP sign",
                                         "SYNCP slope", "ref ternary, tone regressed", "carrier phases, median",
                                         "carrier phases, trimmed", "carrier phases, no window, trimmed"};

// ESTIMATORS

// Weights of one period sample i, taken from the reference at index (i + shift) mod 512.
struct Weights {
  std::vector<double> ternary;  // (ref[k+1] - ref[k-1]) / 2, so -1, 0 or 1
  std::vector<double> tapered;
  std::vector<double> sign;     // sign of the SYNCP's central difference
  std::vector<double> slope;    // the SYNCP's central difference
  double scale[kEstimators] = {};  // Den correction, the central difference against the exact slope
};

// Exact derivative of a 512-periodic sequence by its DFT.
std::vector<double> exact_slope(const std::vector<int32_t> &r) {
  std::vector<std::complex<double>> bins(512);
  for (int k = 0; k < 512; ++k) {
    for (int n = 0; n < 512; ++n) bins[size_t(k)] += double(r[size_t(n)]) * std::polar(1.0, -2 * kPi * k * n / 512);
  }
  std::vector<double> slope(512);
  for (int n = 0; n < 512; ++n) {
    std::complex<double> sum = 0;
    for (int k = 1; k < 256; ++k) {
      sum += 2.0 * bins[size_t(k)] * std::complex<double>(0, 2 * kPi * k / 512) * std::polar(1.0, 2 * kPi * k * n / 512);
    }
    slope[size_t(n)] = sum.real() / 512;
  }
  return slope;
}

Weights make_weights(int shift) {
  const std::vector<int32_t> r = syncp_table();
  const std::vector<double> exact = exact_slope(r);
  Weights w;
  w.ternary.resize(512);
  w.tapered.resize(512);
  w.sign.resize(512);
  w.slope.resize(512);
  std::vector<double> g(512);
  for (int i = 0; i < 512; ++i) {
    const int k = (i + shift) & 511;
    const int up = r[size_t((k + 1) & 511)] < 0 ? -1 : 1;
    const int down = r[size_t((k - 1) & 511)] < 0 ? -1 : 1;
    const double central = double(r[size_t((k + 1) & 511)] - r[size_t((k - 1) & 511)]);
    w.ternary[size_t(i)] = (up - down) / 2;
    w.tapered[size_t(i)] = w.ternary[size_t(i)] * (0.5 - 0.5 * std::cos(2 * kPi * i / 512));
    w.sign[size_t(i)] = central > 0 ? 1 : central < 0 ? -1 : 0;
    w.slope[size_t(i)] = central;
    g[size_t(i)] = central;
  }
  // scale = sum g w / (2 sum x' w) over the transmitted period
  const std::vector<double> *weights[5] = {&g, &w.ternary, &w.tapered, &w.sign, &w.slope};
  for (int e = 0; e < 5; ++e) {
    double num = 0;
    double den = 0;
    for (int i = 1; i <= 510; ++i) {
      const int k = (i + shift) & 511;
      num += g[size_t(i)] * (*weights[e])[size_t(i)];
      den += 2 * exact[size_t(k)] * (*weights[e])[size_t(i)];
    }
    w.scale[e] = num / den;
  }
  return w;
}

// q in units of 2^-24 from the periods starting at s0: the chapter's form
// with the weight g replaced by each estimator's weight.
void estimate(const std::vector<int32_t> &x, long s0, int periods, const Weights &w, double (&q)[kEstimators]) {
  double num[kEstimators] = {};
  double den[kEstimators] = {};
  auto at = [&](int i, int p) { return double(x[size_t(s0 + 512 * p + i)]); };
  for (int p = 1; p < periods; ++p) {
    for (int i = 1; i <= 510; ++i) {
      const double g = at(i + 1, p - 1) - at(i - 1, p - 1);
      const double d = at(i, p) - at(i, p - 1);
      const double weight[5] = {g, w.ternary[size_t(i)], w.tapered[size_t(i)], w.sign[size_t(i)],
                                          w.slope[size_t(i)]};
      for (int e = 0; e < 5; ++e) {
        num[e] += d * weight[e];
        den[e] += g * weight[e];
      }
    }
  }
  for (int e = 0; e < 5; ++e) {
    q[e] = den[e] == 0 ? 0 : -65536.0 * num[e] / (den[e] / w.scale[e]);
  }

  // The middle pair of four periods, less its regression on the tone's
  // period-to-period term (the second difference over periods holds no SYNCP)
  q[5] = q[1];
  if (periods == 4) {
    double a = 0, b = 0, c = 0, d2 = 0, den5 = 0;
    for (int i = 1; i <= 510; ++i) {
      const double d = at(i, 2) - at(i, 1);
      const double e = at(i, 3) - 3 * at(i, 2) + 3 * at(i, 1) - at(i, 0);
      const double weight = w.ternary[size_t(i)];
      a += d * weight;
      b += e * weight;
      c += d * e;
      d2 += e * e;
      den5 += (at(i + 1, 1) - at(i - 1, 1)) * weight;
    }
    const double num5 = d2 > 0 ? a - c / d2 * b : a;
    q[5] = den5 == 0 ? 0 : -65536.0 * num5 / (den5 / w.scale[1]);
  }

  // Per-carrier phase turn between periods of each period's DFT, Hann-windowed
  // or not, then the median of the offsets that the carriers give and a least-
  // squares fit over the carriers that agree with it
  for (bool hann : {true, false}) {
    std::vector<std::complex<double>> turn(154);
    std::vector<std::complex<double>> previous(154);
    for (int p = 0; p < periods; ++p) {
      for (int m = 10; m <= 153; ++m) {
        std::complex<double> bin = 0;
        for (int i = 0; i < 512; ++i) {
          const double window = hann ? 0.5 - 0.5 * std::cos(2 * kPi * (i + 0.5) / 512) : 1.0;
          bin += at(i, p) * window * std::polar(1.0, -2 * kPi * m * i / 512);
        }
        if (p > 0) turn[size_t(m)] += bin * std::conj(previous[size_t(m)]);
        previous[size_t(m)] = bin;
      }
    }
    std::vector<std::pair<double, double>> shifts;
    double total = 0;
    for (int m = 10; m <= 153; ++m) {
      const double shift = -std::arg(turn[size_t(m)]) * 512 / (2 * kPi * m);
      shifts.push_back({shift, double(m) * m});
      total += double(m) * m;
    }
    std::vector<std::pair<double, double>> sorted = shifts;
    std::sort(sorted.begin(), sorted.end());
    double below = 0;
    double median = 0;
    for (const auto &s : sorted) {
      below += s.second;
      if (below >= total / 2) {
        median = s.first;
        break;
      }
    }
    // phase residuals against the median, and their median absolute value
    std::vector<double> residual;
    for (int m = 10; m <= 153; ++m) {
      residual.push_back(std::fabs(2 * kPi * m * (shifts[size_t(m - 10)].first - median) / 512));
    }
    std::vector<double> spread = residual;
    std::nth_element(spread.begin(), spread.begin() + 72, spread.end());
    const double limit = std::max(3 * 1.4826 * spread[72], 0.01);
    double sum = 0;
    double weight = 0;
    for (int m = 10; m <= 153; ++m) {
      if (residual[size_t(m - 10)] > limit) continue;
      sum += double(m) * m * shifts[size_t(m - 10)].first;
      weight += double(m) * m;
    }
    if (hann) q[6] = 32768.0 * median;
    q[hann ? 7 : 8] = 32768.0 * (weight > 0 ? sum / weight : median);
  }
}

// ONE PREAMBLE

struct Case {
  std::string tones;     // label
  std::string group;     // label of the summary
  std::vector<double> frequencies;
  double tone_db = -100;  // each tone against the SYNCP's total power
  double snr_db = 100;
  bool taps = false;
  double ppm = 0;
};

struct Result {
  bool found = false;
  int periods = 0;
  int model_q = 0;
  double q[2][kEstimators] = {};  // M = 2 and 4
  long start = 0;
  double timing_error = 0;  // F against 32 samples before the PPDU's first
  std::vector<int32_t> x;
};

std::vector<int> g_dac;
double g_syncp_power = 0;  // mean square of the SYNCP at the DAC

Result run(const Case &c, uint64_t seed, int shift) {
  static const Weights weights = make_weights(shift);
  Random random(seed);
  top::ChannelConfig channel_config;
  if (c.taps) channel_config.taps = {{0, 1.0}, {9, 0.3}, {23, -0.12}};
  channel_config.clock_offset_ppm = c.ppm;
  channel_config.seed = seed;
  channel_config.noise_rms = std::sqrt(g_syncp_power * std::pow(10.0, -c.snr_db / 10));
  for (double f : c.frequencies) {
    const double amplitude = std::sqrt(2 * g_syncp_power * std::pow(10.0, c.tone_db / 10));
    channel_config.interferers.push_back({f, amplitude, 2 * kPi * double(random.below(1 << 20)) / (1 << 20)});
  }
  top::Channel channel(channel_config);
  top::Afe afe;
  sync::Synchronizer synchronizer;
  const long lead = 3000 + long(random.below(2000));
  std::vector<int32_t> x;
  Result result;
  for (long n = 0; n < lead + 12000; ++n) {
    const long k = n - lead;
    const int code = k >= 0 && k < long(g_dac.size()) ? g_dac[size_t(k)] : 0;
    const int sample = afe.adc(channel.step(afe.dac(code, true)), synchronizer.gain(), true);
    x.push_back(sample);
    synchronizer.sample(sample);
    if (!synchronizer.frames.empty()) break;
  }
  if (synchronizer.frames.empty()) return result;
  const sync::FrameTiming &frame = synchronizer.frames.front();
  result.found = true;
  result.periods = frame.periods;
  result.model_q = frame.sco_q;
  result.start = frame.start;
  const double first = double(lead + channel_config.latency) / (1.0 + c.ppm * 1e-6);
  result.timing_error = double(frame.start) - (first - 32);
  if (c.frequencies.empty() && c.ppm == 0 && c.snr_db > 99) result.x = x;
  // Every estimator over the last two and the last four periods, all at the final gain
  for (int m : {2, 4}) {
    if (frame.periods < m) continue;
    estimate(x, frame.start + 3584 - 512 * m, m, weights, result.q[m == 4]);
  }
  return result;
}

struct Stats {
  long n = 0;
  double sum = 0;
  double sum2 = 0;
  double worst = 0;
  void add(double error) {
    ++n;
    sum += error;
    sum2 += error * error;
    if (std::fabs(error) > std::fabs(worst)) worst = error;
  }
  double mean() const { return n ? sum / double(n) : 0; }
  double spread() const { return n > 1 ? std::sqrt(std::max(0.0, sum2 / double(n) - mean() * mean())) : 0; }
};

}  // namespace

// Error of the clock-offset estimate against the true offset for the
// chapter's rule and the candidates above, over one or two steady tones,
// white noise, the three-tap channel and offsets of 0, +-40 and +-150 ppm
// (receive chapter, "Sample-clock offset"). +seeds sets the preambles a case,
// +threads the worker threads, +brief=1 runs the noiseless ideal channel at
// 0 ppm only, +detail=1 adds one line a case. +find_shift=1 prints the
// reference index that best matches period sample 0 on a clean preamble (224,
// +shift). Preambles that the model did not find, or timed more than 16
// samples off, are counted by case and left out of the figures. Exits 1 if a
// summary figure had no preamble to measure.
int main(int argc, char **argv) {
  const long seeds = arg(argc, argv, "seeds", 6);
  const int threads = int(arg(argc, argv, "threads", 2));
  const int shift = int(arg(argc, argv, "shift", 224));
  const bool brief = arg(argc, argv, "brief", 0) != 0;
  const bool detail = arg(argc, argv, "detail", 0) != 0;

  // One frame's preamble and FC symbol
  {
    ToneMap map;
    map.rate = CodeRate::half;
    map.gi = 556;
    map.code.fill(uint8_t(ToneCode::qpsk));
    TxFrame frame;
    frame.fc.type = FrameType::data;
    frame.pb_size = PbSize::small;
    frame.map = map;
    frame.pbs.push_back(Bits(size_t(geometry(PbSize::small, CodeRate::half).host_octets) * 8));
    const TxResult tx = transmit(frame);
    g_dac.assign(tx.dac.begin(), tx.dac.end());
    double power = 0;
    for (int n = 512; n < 3584; ++n) power += double(tx.dac[size_t(n)]) * tx.dac[size_t(n)];
    g_syncp_power = power / 3072.0 / (2048.0 * 2048.0);
  }

  if (arg(argc, argv, "find_shift", 0)) {
    // The reference index whose slope matches period sample 0 best, on a clean preamble
    const Result result = run(Case{}, 1, shift);
    const std::vector<int32_t> r = syncp_table();
    const long s0 = result.start + 1536;
    int best = 0;
    double best_value = 0;
    for (int s = 0; s < 512; ++s) {
      double sum = 0;
      for (int i = 1; i <= 510; ++i) {
        const double g = double(result.x[size_t(s0 + i + 1)] - result.x[size_t(s0 + i - 1)]);
        sum += g * double(r[size_t((i + s + 1) & 511)] - r[size_t((i + s - 1) & 511)]);
      }
      if (sum > best_value) {
        best_value = sum;
        best = s;
      }
    }
    std::printf("best shift %d\n", best);
    return 0;
  }

  std::vector<Case> cases;
  const double base[] = {5.078125e6, 13.28125e6, 21.2890625e6, 27.34375e6};
  const double offsets[] = {0.0, 0.25, 0.5};
  const char *offset_names[] = {"on grid", "1/4 bin", "1/2 bin"};
  const double snrs[] = {100, 20, 10};
  const double ppms[] = {0, 40, -40, 150, -150};
  for (bool taps : {false, true}) {
    for (double snr : snrs) {
      for (double ppm : ppms) {
        Case c;
        c.taps = taps;
        c.snr_db = snr;
        c.ppm = ppm;
        c.tones = "none";
        c.group = "none";
        cases.push_back(c);
        for (double level : {0.0, -10.0, -20.0}) {
          for (int o = 0; o < 3; ++o) {
            for (double f : base) {
              Case t = c;
              t.tone_db = level;
              t.frequencies = {f + offsets[o] * kGrid};
              t.tones = std::string(offset_names[o]) + " " + std::to_string(int(level)) + " dB";
              t.group = std::string(o == 0 ? "on grid " : "off grid ") + std::to_string(int(level)) + " dB";
              cases.push_back(t);
            }
          }
          Case t = c;
          t.tone_db = level;
          t.frequencies = {21.234567e6};
          t.tones = "21.234567 MHz " + std::to_string(int(level)) + " dB";
          t.group = "off grid " + std::to_string(int(level)) + " dB";
          cases.push_back(t);
          t.frequencies = {9.87e6, 21.234567e6};
          t.tones = "two tones " + std::to_string(int(level)) + " dB";
          t.group = "two tones " + std::to_string(int(level)) + " dB";
          cases.push_back(t);
        }
        if (brief) break;
      }
      if (brief) break;
    }
  }

  std::vector<std::vector<Result>> results(cases.size(), std::vector<Result>(size_t(seeds)));
  std::atomic<size_t> next{0};
  std::vector<std::thread> pool;
  for (int t = 0; t < threads; ++t) {
    pool.emplace_back([&] {
      for (size_t k = next++; k < cases.size() * size_t(seeds); k = next++) {
        const size_t c = k / size_t(seeds);
        const size_t s = k % size_t(seeds);
        results[c][s] = run(cases[c], 1000 * c + s + 1, shift);
      }
    });
  }
  for (std::thread &t : pool) t.join();

  // Errors against the true offset. The channel's positive offset is a longer
  // receiver sample period, so fewer samples a period and a negative q.
  const double per_ppm = std::ldexp(1.0, 24) * 1e-6;
  long missed = 0;
  long short_frames = 0;
  std::map<std::string, long> missed_in;  // by tones, noise and offset
  const char *snr_names[3] = {"none", "20 dB", "10 dB"};
  std::vector<std::string> groups;
  for (const Case &c : cases) {
    if (std::find(groups.begin(), groups.end(), c.tones) == groups.end()) groups.push_back(c.tones);
  }
  if (detail) {
    std::printf("%-22s %-5s %4s %5s %2s | estimators 0 to %d: mean, spread and worst error\n", "tones", "chan", "snr",
                "ppm", "M", kEstimators - 1);
  }
  // worst |error| by group, SNR, M and estimator, the chapter's limited q last
  std::vector<std::vector<std::array<double, kEstimators + 1>>> worst(
      groups.size(), std::vector<std::array<double, kEstimators + 1>>(6));
  for (auto &by_snr : worst) {
    for (auto &row : by_snr) row.fill(-1);
  }
  std::vector<std::string> summary_groups;
  for (const Case &c : cases) {
    if (std::find(summary_groups.begin(), summary_groups.end(), c.group) == summary_groups.end()) {
      summary_groups.push_back(c.group);
    }
  }
  std::vector<std::vector<std::array<double, kEstimators + 1>>> summary(
      summary_groups.size(), std::vector<std::array<double, kEstimators + 1>>(6));
  for (auto &by_snr : summary) {
    for (auto &row : by_snr) row.fill(-1);
  }
  for (size_t c = 0; c < cases.size(); ++c) {
    const size_t group = size_t(std::find(groups.begin(), groups.end(), cases[c].tones) - groups.begin());
    const size_t snr = cases[c].snr_db > 99 ? 0 : cases[c].snr_db > 15 ? 1 : 2;
    const double truth = -cases[c].ppm * per_ppm;
    for (int m : {2, 4}) {
      Stats stats[kEstimators + 1];
      for (const Result &r : results[c]) {
        // A frame timed on anything but the preamble is lost, whatever its estimate
        if (!r.found || std::fabs(r.timing_error) > kTimingTolerance) {
          if (m == 2) {
            ++missed;
            char key[96];
            std::snprintf(key, sizeof key, "%-18s %-6s %+4.0f ppm", cases[c].group.c_str(), snr_names[snr],
                          cases[c].ppm);
            ++missed_in[key];
          }
          continue;
        }
        if (r.periods < m) {
          if (m == 4) ++short_frames;
          continue;
        }
        for (int e = 0; e < kEstimators; ++e) stats[e].add(r.q[m == 4][e] - truth);
        if (m == 4 && r.periods == 4) stats[kEstimators].add(r.model_q - truth);
      }
      std::array<double, kEstimators + 1> &row = worst[group][snr * 2 + (m == 4)];
      const size_t summary_group =
          size_t(std::find(summary_groups.begin(), summary_groups.end(), cases[c].group) - summary_groups.begin());
      std::array<double, kEstimators + 1> &summary_row = summary[summary_group][snr * 2 + (m == 4)];
      for (int e = 0; e <= kEstimators; ++e) {
        if (!stats[e].n) continue;
        row[size_t(e)] = std::max(row[size_t(e)], std::fabs(stats[e].worst));
        summary_row[size_t(e)] = std::max(summary_row[size_t(e)], std::fabs(stats[e].worst));
      }
      if (!detail) continue;
      std::printf("%-22s %-5s %4.0f %+5.0f %2d |", cases[c].tones.c_str(), cases[c].taps ? "taps" : "ideal",
                  cases[c].snr_db, cases[c].ppm, m);
      for (int e = 0; e < kEstimators; ++e) {
        std::printf(" %6.0f %5.0f %6.0f |", stats[e].mean(), stats[e].spread(), stats[e].worst);
      }
      std::printf("\n");
    }
  }

  std::printf("Largest |q - truth| in units of 2^-24 (168 is 10 ppm), over both channels, offsets of 0, +-40\n"
              "and +-150 ppm and %ld preambles a case. Estimators:\n", seeds);
  for (int e = 0; e < kEstimators; ++e) std::printf("  %d  %s\n", e, kNames[e]);
  std::printf("  L  the chapter's q with its 200 ppm limit, as the synchronizer gives it (M = 4 only)\n\n");
  auto table = [&](const char *title, const std::vector<std::string> &labels,
                   const std::vector<std::vector<std::array<double, kEstimators + 1>>> &values) {
    for (int m : {4, 2}) {
      std::printf("%s, M = %d\n%-22s %-6s", title, m, "tones", "noise");
      for (int e = 0; e < kEstimators; ++e) std::printf(" %7d", e);
      if (m == 4) std::printf(" %7s", "L");
      std::printf("\n");
      for (size_t g = 0; g < labels.size(); ++g) {
        for (int snr = 0; snr < 3; ++snr) {
          const std::array<double, kEstimators + 1> &row = values[g][size_t(snr * 2 + (m == 4))];
          std::printf("%-22s %-6s", labels[g].c_str(), snr_names[snr]);
          for (int e = 0; e <= kEstimators; ++e) {
            if (e == kEstimators && m != 4) break;
            if (row[size_t(e)] < 0) {
              std::printf(" %7s", "-");
            } else {
              std::printf(" %7.0f", row[size_t(e)]);
            }
          }
          std::printf("\n");
        }
      }
      std::printf("\n");
    }
  };
  table("Summary", summary_groups, summary);
  if (detail) table("By tone", groups, worst);
  std::printf("%ld of %zu preambles not found or timed more than %d samples off, %ld found with M below 4\n", missed,
              cases.size() * size_t(seeds), kTimingTolerance, short_frames);
  for (const auto &entry : missed_in) std::printf("  %s: %ld\n", entry.first.c_str(), entry.second);

  // A figure of the summary that no preamble gave is a failure of the study
  bool empty = false;
  for (const auto &by_snr : summary) {
    for (size_t k = 0; k < by_snr.size(); ++k) {
      for (int e = 0; e < kEstimators; ++e) empty |= (!brief || k < 2) && by_snr[k][size_t(e)] < 0;
    }
  }
  if (empty) std::printf("some cases gave no preamble to measure\n");
  return empty ? 1 : 0;
}
