// Every mode setting through the transmit model and back through the receive models.
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "mode_plan.h"
#include "nks_model.h"
#include "tx_selftest.h"

using namespace nks;
using namespace nks::modes;
using nks::selftest::Checker;

namespace {

constexpr int kFrameId = 0x5a;
constexpr int kIterationLimit = 8;
constexpr int kFcIterationLimit = 4;
constexpr uint32_t kFrequencyWeight = 0xf0;  // 37.8 dB, every noiseless 4096-QAM bit away from 0

enum class Path { frequency, time };

struct Options {
  bool full = false;
  bool pairs = false;
  Path path = Path::time;
  int first = 0;
  int count = -1;
  // Runs of top_modes and top_modes_top that make test runs, and that the
  // Makefile lists
  int modes_runs = 0;
  int modes_listed = 0;
  int top_runs = 0;
  int top_listed = 0;
  int sample_listed = 0;  // runs of top_modes_sample that the Makefile lists
};

int int_arg(const char *arg, const char *prefix, int fallback) {
  const size_t length = std::strlen(prefix);
  return std::strncmp(arg, prefix, length) == 0 ? std::atoi(arg + length) : fallback;
}

Options options_from_args(int argc, char **argv) {
  Options options;
  for (int k = 1; k < argc; ++k) {
    if (std::strcmp(argv[k], "--full") == 0) options.full = true;
    if (std::strcmp(argv[k], "--frequency") == 0) options.path = Path::frequency;
    if (std::strcmp(argv[k], "--pairs") == 0) options.pairs = true;
    options.first = int_arg(argv[k], "--first=", options.first);
    options.count = int_arg(argv[k], "--count=", options.count);
    options.modes_runs = int_arg(argv[k], "--modes-runs=", options.modes_runs);
    options.modes_listed = int_arg(argv[k], "--modes-listed=", options.modes_listed);
    options.top_runs = int_arg(argv[k], "--top-runs=", options.top_runs);
    options.top_listed = int_arg(argv[k], "--top-listed=", options.top_listed);
    options.sample_listed = int_arg(argv[k], "--sample-listed=", options.sample_listed);
  }
  return options;
}

// The weight nearest a linear SNR, clamped to the 8-bit range.
uint32_t weight_for(double snr) {
  for (int e = 15; e >= 0; --e) {
    const double m = snr * 128.0 / std::ldexp(1.0, e) - 16.0;
    if (m >= 0) return uint32_t(e << 4) | uint32_t(std::min(15L, std::lround(m)));
  }
  return 0x01;
}

// Equalized point at the demapper's scale (2,048 for 1.0) from a value at the
// mapper's scale (8,192 for 1.0), with the carrier's reference phase removed.
rx::Carrier equalized(std::complex<double> value, int carrier, uint8_t code) {
  const double angle = -M_PI / 4 * reference_phase(carrier);
  const std::complex<double> point = value * std::polar(0.25, angle);
  const auto rail = [](double v) { return int32_t(std::max(-8191.0, std::min(8191.0, std::round(v)))); };
  rx::Carrier c;
  c.i = rail(point.real());
  c.q = rail(point.imag());
  c.code = code;
  return c;
}

// RECEIVE PATHS

// Frequency domain: the mapper's IFFT inputs straight to the demapper.
std::vector<rx::RxSymbol> frequency_symbols(const TxResult &tx, const std::vector<int> &used, const ToneMap &map,
                                            bool qpsk_payload) {
  std::vector<rx::RxSymbol> symbols(tx.bins.size());
  for (size_t s = 0; s < tx.bins.size(); ++s) {
    for (int k : used) {
      const Cint bin = tx.bins[s][size_t(k)];
      const uint8_t code = s == 0 || qpsk_payload ? 2 : map.code[size_t(k)];
      rx::Carrier c = equalized({double(bin.re), double(bin.im)}, k, code);
      c.weight = kFrequencyWeight;
      symbols[s].carriers.push_back(c);
    }
  }
  return symbols;
}

// Time domain: each symbol's FFT window cut from the DAC samples where the
// symbol chapter places it, the model's FFT, and one real gain for the
// frame fitted on the FC symbol, whose points the receiver knows once its FC
// has decoded. The weight is the SNR measured over the whole frame.
std::vector<rx::RxSymbol> time_symbols(const TxResult &tx, const std::vector<int> &used, const ToneMap &map,
                                       bool qpsk_payload, double &snr_db) {
  const size_t count = tx.symbols.size();
  std::vector<std::vector<std::complex<double>>> values(count);
  long start = kPreambleLength;
  for (size_t s = 0; s < count; ++s) {
    const int gi = tx.symbols[s].gi;
    const long window = start + fft_window_offset(gi);
    // DAC codes at the top of the FFT's 16-bit input, where the gain control
    // would put them. At their own 12 bits the FFT's rounding leaves 24 dB.
    FftBlock in;
    in.x.resize(kFftSize);
    in.sat.assign(kFftSize, 0);
    in.exponent = -4;
    for (int n = 0; n < kFftSize; ++n) in.x[size_t(n)].re = tx.dac.at(size_t(window + n)) * 16;
    const FftBlock out = fft(in);
    const int turn = fft_window_turn(gi);
    for (int k : used) {
      const Cint bin = out.x[size_t(k)];
      const std::complex<double> value = std::ldexp(1.0, out.exponent) * std::complex<double>(bin.re, bin.im);
      values[s].push_back(value * std::polar(1.0, 2 * M_PI * double(k) * turn / kFftSize));
    }
    start += kFftSize + gi;
  }

  // Gain on the FC symbol
  double cross = 0;
  double power = 0;
  for (size_t j = 0; j < used.size(); ++j) {
    const Cint sent = tx.bins[0][size_t(used[j])];
    const std::complex<double> x(sent.re, sent.im);
    cross += (values[0][j] * std::conj(x)).real();
    power += std::norm(x);
  }
  const double gain = cross / power;

  double signal = 0;
  double error = 0;
  for (size_t s = 0; s < count; ++s) {
    for (size_t j = 0; j < used.size(); ++j) {
      const Cint sent = tx.bins[s][size_t(used[j])];
      const std::complex<double> x(sent.re, sent.im);
      values[s][j] /= gain;
      signal += std::norm(x);
      error += std::norm(values[s][j] - x);
    }
  }
  const double snr = error > 0 ? signal / error : 1e9;
  snr_db = 10 * std::log10(snr);

  std::vector<rx::RxSymbol> symbols(count);
  for (size_t s = 0; s < count; ++s) {
    for (size_t j = 0; j < used.size(); ++j) {
      const int k = used[j];
      const uint8_t code = s == 0 || qpsk_payload ? 2 : map.code[size_t(k)];
      rx::Carrier c = equalized(values[s][j], k, code);
      c.weight = weight_for(snr);
      symbols[s].carriers.push_back(c);
    }
  }
  return symbols;
}

// ONE FRAME

void check_setting(Checker &check, Random &random, const FrameSetting &setting, Path path) {
  const CarrierMask mask = run_mask(random, setting.band, setting.notches);
  const ToneMap map = frame_map(random, setting, mask);
  const std::vector<int> used = used_carriers(mask);

  TxFrame frame;
  frame.fc.type = FrameType::data;
  frame.fc.tone_map = 1;
  frame.fc.frame_id = kFrameId;
  frame.fc.source = 0x11;
  frame.fc.destination = 0x22;
  frame.fc.host = uint32_t(random.next());
  frame.pb_size = setting.pb_size();
  frame.robo = setting.robo;
  frame.map = map;
  frame.mask = mask;
  frame.robo_gi = setting.robo != Robo::off ? setting.gi : 756;
  frame.preamble_mask = CarrierMask{};
  const int host_bits = 8 * geometry(frame.pb_size, CodeRate::half).host_octets;
  for (int p = 0; p < setting.pbs; ++p) {
    Bits bits(size_t(host_bits), 0);
    for (auto &bit : bits) bit = uint8_t(random.bit());
    frame.pbs.push_back(bits);
  }
  const TxResult tx = transmit(frame);

  const bool qpsk_payload = setting.robo != Robo::off;
  const Loading loading = qpsk_payload ? qpsk_loading(mask) : payload_loading(map, mask);
  double snr_db = 0;
  std::vector<rx::RxSymbol> symbols =
      path == Path::frequency ? frequency_symbols(tx, used, map, qpsk_payload)
                              : time_symbols(tx, used, map, qpsk_payload, snr_db);
  const rx::RxSymbol fc_symbol = symbols.front();
  symbols.erase(symbols.begin());

  rx::RxConfig config;
  rx::BackEnd back(config);
  const rx::MapInfo info{1, loading.total, int(used.size())};
  const rx::RxFrame rx_frame =
      rx::receive_frame(back, 3, fc_symbol, symbols, info, kIterationLimit, kFcIterationLimit, config);

  const std::string what = setting_text(setting) + ", " + (setting.band == Band::mhz50 ? "50 MHz, " : "30 MHz, ") +
                           notch_name(setting.notches) + ", " + std::to_string(used.size()) + " used carriers, " +
                           std::to_string(tx.fc.symbols) + " symbols" +
                           (path == Path::time ? ", SNR " + std::to_string(int(std::lround(snr_db))) + " dB" : "");
  bool exact = rx_frame.fc_decode.passed && !rx_frame.fc.info.refused &&
               int(rx_frame.records.size()) == setting.pbs && int(rx_frame.decodes.size()) == setting.pbs;
  check.check(exact, what + ": FC or record count");
  int failed = 0;
  for (int p = 0; exact && p < setting.pbs; ++p) {
    const rx::DecodeResult &decode = rx_frame.decodes[size_t(p)];
    const uint32_t status = rx::status_word(kFrameId, p, rx::PbResult::pass, decode.iterations, decode.mean_llr);
    const bool pb_exact = rx_frame.records[size_t(p)].status == status && decode.iterations <= kIterationLimit &&
                          rx_frame.records[size_t(p)].body == rx::body_words(scramble(crc32_append(frame.pbs[size_t(p)])));
    failed += pb_exact ? 0 : 1;
  }
  if (exact) check.check(failed == 0, what + ": " + std::to_string(failed) + " PBs not exact");
}

// PAIR COVERAGE

// Every pair of the plan's settings must be in a frame of the mode runs that
// make test runs, and the Makefile must list every run of the plan.
void check_pairs(Checker &check, const Options &options) {
  const Plan plan = pairwise_plan(kPlanSeed);
  const std::vector<int> modes = plan_runs(plan, false);
  const std::vector<int> top = plan_runs(plan, true);
  check.check(options.modes_listed == int(modes.size()),
              "the Makefile lists " + std::to_string(options.modes_listed) + " runs of top_modes, the plan has " +
                  std::to_string(modes.size()));
  check.check(options.top_listed == int(top.size()),
              "the Makefile lists " + std::to_string(options.top_listed) + " runs of top_modes_top, the plan has " +
                  std::to_string(top.size()));

  std::set<Pair> needed;
  for (const FrameSetting &s : all_settings(false)) {
    for (const Pair &pair : setting_pairs(s)) needed.insert(pair);
  }
  std::map<Pair, int> seen;
  int frames = 0;
  long samples = 0;
  const auto cover = [&](const std::vector<int> &runs, int count) {
    for (int k = 0; k < std::min(count, int(runs.size())); ++k) {
      for (const FrameSetting &s : plan.runs[size_t(runs[size_t(k)])].frames) {
        for (const Pair &pair : setting_pairs(s)) ++seen[pair];
        ++frames;
        samples += planned_samples(s);
      }
    }
  };
  cover(modes, options.modes_runs);
  cover(top, options.top_runs);
  std::fprintf(stderr, "  make test runs %d of %zu top_modes runs and %d of %zu top_modes_top runs: %d frames, "
               "%ld planned samples\n", options.modes_runs, modes.size(), options.top_runs, top.size(), frames, samples);

  // Frames a pair is in, fewest and most, for each pair of factors
  for (int a = 0; a < kFactors; ++a) {
    for (int b = a + 1; b < kFactors; ++b) {
      int pairs = 0;
      int covered = 0;
      int fewest = 1 << 30;
      int most = 0;
      for (const Pair &pair : needed) {
        if (pair.first.first != a || pair.second.first != b) continue;
        const int count = seen.count(pair) ? seen.at(pair) : 0;
        ++pairs;
        covered += count > 0 ? 1 : 0;
        fewest = std::min(fewest, count);
        most = std::max(most, count);
      }
      std::fprintf(stderr, "  %-5s x %-5s %3d of %3d pairs, each in %d to %d frames\n", kFactorNames[a],
                   kFactorNames[b], covered, pairs, fewest, most);
    }
  }
  int missing = 0;
  for (const Pair &pair : needed) {
    if (!check.check(seen.count(pair) > 0, "no frame of make test has " + pair_text(pair))) ++missing;
  }
  check.check(!needed.empty(), "the plan's settings give no pairs");
  std::fprintf(stderr, "  %zu pairs, %d missing. Pairs of the map with one loaded carrier are in top_modes_full "
               "and top_modes_single only.\n", needed.size(), missing);
}

// THE SAMPLE

// top_modes_sample must hold distinct runs of the whole product, none of the
// map with one loaded carrier, and every other level of every factor, and
// the Makefile must list each of them.
void check_sample(Checker &check, const Options &options) {
  const Plan plan = full_plan();
  const std::vector<int> runs = sample_runs(kSampleSeed, kSampleRuns);
  check.check(options.sample_listed == int(runs.size()),
              "the Makefile lists " + std::to_string(options.sample_listed) + " runs of top_modes_sample, the sample has " +
                  std::to_string(runs.size()));
  check.check(std::set<int>(runs.begin(), runs.end()).size() == runs.size(), "the sample repeats a run");

  std::map<std::pair<int, int>, int> seen;
  long samples = 0;
  for (int r : runs) {
    if (!check.check(r >= 0 && r < int(plan.runs.size()), "sample run " + std::to_string(r) + " is not in the product")) {
      continue;
    }
    const FrameSetting &s = plan.runs[size_t(r)].frames.front();
    check.check(s.robo != Robo::off || s.map != kSingleMap,
                "sample run " + std::to_string(r + 1) + " has the map with one loaded carrier");
    const std::vector<int> level = s.levels();
    for (int f = 0; f < kFactors; ++f) {
      if (level[size_t(f)] >= 0) ++seen[{f, level[size_t(f)]}];
    }
    samples += planned_samples(s);
  }
  for (int f = 0; f < kFactors; ++f) {
    std::string counts;
    for (int level = 0; level < kLevels[f]; ++level) {
      const int count = seen.count({f, level}) ? seen.at({f, level}) : 0;
      counts += " " + std::to_string(count);
      if (f == kMap && level == kSingleMap) continue;
      check.check(count > 0, "no run of the sample has " + level_text(f, level));
    }
    std::fprintf(stderr, "  sample runs at each level of %-5s:%s\n", kFactorNames[f], counts.c_str());
  }
  std::fprintf(stderr, "  %zu sample runs, %ld planned samples on air\n", runs.size(), samples);
}

}  // namespace

int main(int argc, char **argv) {
  const Options options = options_from_args(argc, argv);
  Random random(nks::selftest::seed_from_args(argc, argv));
  Checker check(options.pairs ? "selftest_modes_pairs" : options.full ? "selftest_modes_full" : "selftest_modes");
  if (options.pairs) {
    check_pairs(check, options);
    check_sample(check, options);
    return check.finish();
  }

  // The short form runs the frames of the pairwise plan, the full form every
  // combination with two PBs a frame (one where a frame would pass 400 symbols)
  std::vector<FrameSetting> settings;
  if (options.full) {
    settings = all_settings(true);
    for (FrameSetting &s : settings) {
      s.pbs = 2;
      if (planned_symbols(s) > 400) s.pbs = 1;
    }
  } else {
    for (const PlanRun &run : pairwise_plan(kPlanSeed).runs) {
      for (const FrameSetting &s : run.frames) settings.push_back(s);
    }
  }
  const int last = options.count < 0 ? int(settings.size()) : std::min(int(settings.size()), options.first + options.count);
  for (int k = options.first; k < last; ++k) check_setting(check, random, settings[size_t(k)], options.path);
  std::fprintf(stderr, "  %d frames, %s path\n", last - options.first,
               options.path == Path::time ? "time-domain" : "frequency-domain");
  return check.finish();
}
