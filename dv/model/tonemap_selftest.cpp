#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "nks_model_tonemap.h"

using namespace nks::tonemap;

namespace {

std::string g_failure;

void expect(bool condition, const std::string &what) {
  if (!condition && g_failure.empty()) g_failure = what;
}

int seed_from(int argc, char **argv) {
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) return std::atoi(argv[i] + 6);
  }
  return 1;
}

// One symbol on the given carriers with one error value each.
void symbol(Estimator &model, int frame, int sym_idx, int region, const std::vector<int> &carriers,
            const std::vector<int> &errors, bool erased = false, bool busy = false, int mask = 0) {
  for (size_t i = 0; i < carriers.size(); ++i) {
    model.beat(carriers[i], errors[i], i + 1 == carriers.size(), frame, sym_idx, true, erased, true,
               region, busy, mask);
  }
}

// LOG TABLE
void check_log() {
  for (int error = 0; error < 256; ++error) {
    int x = error >> 4;
    int j = error & 15;
    double exact = std::log2((16.0 + j) * std::ldexp(1.0, x)) - 4.0;
    double table = log_noise(error) / 16.0;
    expect(std::fabs(exact - table) <= 1.0 / 32.0 + 1e-9, "log of error " + std::to_string(error));
  }
}

// Power sum and log mean of one carrier's l values, written from the
// chapter's rule with the step computed here rather than taken from a table
int expected_mean(const std::vector<int> &logs, int average_log2) {
  int sum = 0;
  int power = 0;
  for (size_t s = 0; s < logs.size(); ++s) {
    sum += logs[s];
    if (s == 0) {
      power = logs[s];
      continue;
    }
    const int distance = std::abs(power - logs[s]);
    const int step = int(std::lround(16.0 * std::log2(1.0 + std::exp2(-distance / 16.0))));
    power = std::max(power, logs[s]) + step;
  }
  const int half = average_log2 >= 1 ? 1 << (average_log2 - 1) : 0;
  const int mean = std::min(255, (sum + half) >> average_log2);
  const int loud = std::clamp(power - 16 * average_log2, 0, 255);
  return std::max(mean, loud);
}

// AVERAGE, CAP AND CAPTURE
void check_average(std::mt19937 &rng) {
  Estimator model;
  Config config;
  config.average_log2 = 3;
  model.set_config(config);
  std::vector<int> carriers = {74, 75, 76, 1000, 2047};
  std::vector<std::vector<int>> errors;
  for (int s = 0; s < 11; ++s) {
    std::vector<int> row;
    for (size_t i = 0; i < carriers.size(); ++i) row.push_back(int(rng() % 256));
    errors.push_back(row);
    symbol(model, 5, s, 2, carriers, row);
  }
  expect(model.region(2).count == 8 && model.region(2).full, "count stops at 2^K");
  for (size_t i = 0; i < carriers.size(); ++i) {
    std::vector<int> logs;
    for (int s = 0; s < 8; ++s) logs.push_back(log_noise(errors[s][i]));
    Carrier carrier = evaluate_carrier(config, model.sum(2, carriers[i]), model.power(2, carriers[i]), true);
    expect(carrier.snr == 288 - expected_mean(logs, 3), "mean of eight symbols on carrier " + std::to_string(carriers[i]));
  }

  // Equal errors keep the log mean. One symbol of eight 30 dB louder puts
  // the power mean 21 dB above the quiet symbols, where the log mean alone
  // rises by 3.75 dB.
  Estimator fifth;
  fifth.set_config(config);
  for (int s = 0; s < 8; ++s) symbol(fifth, 8, s, 0, {300, 301}, {64, s == 5 ? 64 + 160 : 64});
  Carrier quiet = evaluate_carrier(config, fifth.sum(0, 300), fifth.power(0, 300), true);
  Carrier loud = evaluate_carrier(config, fifth.sum(0, 301), fifth.power(0, 301), true);
  expect(quiet.snr == 288 - 64, "equal errors read their log mean");
  expect(loud.snr == 288 - expected_mean({64, 64, 64, 64, 64, 160 + 64, 64, 64}, 3) && loud.snr <= 288 - 64 - 90,
         "one loud symbol sets the power mean, SNR " + std::to_string(loud.snr));
  expect(!model.seen(2, 77), "carrier without beats is not seen");

  // The region is captured at sym_idx 0 and kept for the frame.
  Estimator second;
  second.set_config(config);
  second.beat(100, 16, true, 9, 0, true, false, true, 4, false, 0);
  second.beat(100, 16, true, 9, 1, true, false, true, 6, false, 0);
  second.beat(100, 16, true, 10, 1, true, false, true, 6, false, 0);
  expect(second.region(4).count == 2 && second.region(6).count == 1, "region capture per frame");

  // Erased, locked and invalid-region symbols are skipped.
  Estimator third;
  third.set_config(config);
  symbol(third, 1, 0, 1, {200}, {40}, true);
  symbol(third, 1, 1, 1, {200}, {40}, false, true, 0x02);
  third.beat(200, 40, true, 2, 0, true, false, false, 1, false, 0);
  symbol(third, 3, 0, 1, {200}, {40}, false, true, 0x04);
  expect(third.region(1).count == 1 && third.sum(1, 200) == log_noise(40), "skipped symbols");

  // The first symbol sets the band of the average, and the other band is refused until a clear.
  Estimator fourth;
  fourth.set_config(config);
  fourth.beat(1500, 32, true, 4, 0, true, false, true, 3, false, 0, 1);
  fourth.beat(1500, 32, true, 5, 0, true, false, true, 3, false, 0, 0);
  fourth.beat(1500, 32, true, 6, 0, true, false, true, 3, false, 0, 1);
  expect(fourth.region(3).count == 2 && fourth.region(3).band == 1 && fourth.region(3).band_refused &&
             fourth.sum(3, 1500) == 2 * log_noise(32),
         "symbol of the other band refused");
  fourth.clear(0x08);
  fourth.beat(1500, 32, true, 7, 0, true, false, true, 3, false, 0, 0);
  expect(fourth.region(3).count == 1 && fourth.region(3).band == 0 && !fourth.region(3).band_refused,
         "clear frees the band");
}

// BIT LOADING AND RATE
void check_loading(std::mt19937 &rng) {
  for (int trial = 0; trial < 200; ++trial) {
    Config config;
    config.average_log2 = int(rng() % 8);
    config.margin = int(rng() % 64);
    int level = 20 + int(rng() % 40);
    for (int i = 0; i < kCodes; ++i) {
      level += 5 + int(rng() % 30);
      config.threshold[i] = std::min(level, 511);
    }
    config.rate_offset = {int(rng() % 40), int(rng() % 80)};
    config.rate_enable = 1 + int(rng() % 7);
    Estimator model;
    model.set_config(config);
    int symbols = 1 << config.average_log2;
    std::vector<int> carriers;
    for (int k = 74; k < 1229; ++k) {
      if (rng() % 5) carriers.push_back(k);
    }
    std::vector<std::vector<int>> noise(kCarriers);
    for (int s = 0; s < symbols; ++s) {
      std::vector<int> errors;
      for (int k : carriers) {
        int base = 16 + (k * 7) % 200;
        int error = std::min(255, std::max(0, base + int(rng() % 9) - 4));
        errors.push_back(error);
        noise[k].push_back(log_noise(error));
      }
      symbol(model, 1, s, 0, carriers, errors);
    }
    model.evaluate(1);

    // Thresholds here increase, so a code is the number of thresholds met.
    std::array<double, kRates> bits{};
    double snr_sum = 0.0;
    for (int k : carriers) {
      double snr = 288.0 - expected_mean(noise[k], config.average_log2);
      snr_sum += snr;
      for (int q = 0; q < kRates; ++q) {
        double offset = q == 0 ? 0.0 : config.rate_offset[q - 1];
        int met = 0;
        for (int i = 0; i < kCodes; ++i) met += snr - config.margin >= config.threshold[i] + offset;
        bits[q] += code_bits(met);
      }
    }
    const double rates[kRates] = {1.0 / 2.0, 16.0 / 21.0, 8.0 / 9.0};
    int best = 0;
    double best_rate = -1.0;
    for (int q = 0; q < kRates; ++q) {
      if (!((config.rate_enable >> q) & 1)) continue;
      if (rates[q] * bits[q] > best_rate + 1e-9) {
        best_rate = rates[q] * bits[q];
        best = q;
      }
    }
    RegionResult result = model.region(0);
    expect(result.evaluated && result.rate == best, "rate choice, trial " + std::to_string(trial));
    expect(result.bits == int(bits[best]), "bits of the chosen rate, trial " + std::to_string(trial));
    expect(result.snr_sum == int(snr_sum) && result.carriers == int(carriers.size()),
           "SNR sum and carriers, trial " + std::to_string(trial));
    ReadResponse response = model.read(0, 100);
    expect(response.rate == best, "read rate");
  }
}

// CLEAR
void check_clear() {
  Estimator model;
  symbol(model, 1, 0, 3, {80, 81}, {10, 20});
  symbol(model, 2, 0, 5, {80}, {10});
  model.evaluate(0x28);
  model.clear(0x08);
  expect(model.region(3).count == 0 && !model.region(3).evaluated && !model.seen(3, 80), "clear");
  expect(model.region(5).count == 1 && model.region(5).evaluated && model.seen(5, 80), "clear mask");
}

}  // namespace

int main(int argc, char **argv) {
  int seed = seed_from(argc, argv);
  std::mt19937 rng(seed);
  check_log();
  check_average(rng);
  check_loading(rng);
  check_clear();
  if (!g_failure.empty()) {
    std::printf("FAIL selftest_tonemap: %s (seed %d)\n", g_failure.c_str(), seed);
    return 1;
  }
  std::printf("PASS selftest_tonemap seed=%d\n", seed);
  return 0;
}
