#include "nks_model_tonemap.h"

#include <algorithm>
#include <cstdlib>

namespace nks::tonemap {

namespace {

constexpr std::array<int, 16> kLog = {0, 1, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 15};
constexpr int kSnrTop = 288;  // log2 of the signal energy 2^22, less 4, in sixteenths
constexpr std::array<int, kRates> kThroughput = {63, 96, 112};
// Distances |p - l| below which the power sum gains 1, 2, ... 16 sixteenths
constexpr std::array<int, 16> kLogAddStep = {89, 63, 51, 42, 36, 31, 26, 23, 19, 16, 13, 11, 8, 6, 4, 2};

}  // namespace

// ARITHMETIC

int log_noise(int error) { return 16 * ((error >> 4) & 15) + kLog[error & 15]; }

int log_add(int power, int log) {
  int distance = std::abs(power - log);
  int gain = 0;
  for (int step : kLogAddStep) gain += distance < step ? 1 : 0;
  return std::max(power, log) + gain;
}

int code_bits(int code) {
  static constexpr std::array<int, 9> bits = {0, 1, 2, 3, 4, 6, 8, 10, 12};
  return (code >= 0 && code <= 8) ? bits[code] : 0;
}

Carrier evaluate_carrier(const Config &config, int sum, int power, bool seen) {
  Carrier carrier;
  if (!seen) return carrier;
  int k = config.average_log2;
  int half = k >= 1 ? 1 << (k - 1) : 0;
  int mean = std::min(255, (sum + half) >> k);
  // The power mean, where it is the larger, so a few loud symbols count by their energy
  int loud = std::min(255, std::max(0, power - 16 * k));
  mean = std::max(mean, loud);
  carrier.seen = true;
  carrier.snr = kSnrTop - mean;
  int excess = carrier.snr - config.margin;
  for (int q = 0; q < kRates; ++q) {
    int offset = q == 0 ? 0 : config.rate_offset[q - 1];
    int code = 0;
    for (int i = 1; i <= kCodes; ++i) {
      if (excess >= config.threshold[i - 1] + offset) code = i;
    }
    carrier.code[q] = code;
  }
  return carrier;
}

bool RegionResult::operator==(const RegionResult &other) const {
  return count == other.count && full == other.full && evaluated == other.evaluated &&
         rate == other.rate && bits == other.bits && snr_sum == other.snr_sum &&
         carriers == other.carriers && band == other.band && band_refused == other.band_refused;
}

bool ReadLane::operator==(const ReadLane &other) const {
  return seen == other.seen && code == other.code && snr == other.snr;
}

bool ReadResponse::operator==(const ReadResponse &other) const {
  return lane == other.lane && rate == other.rate;
}

// UNIT MODEL

Estimator::Estimator() { reset(); }

void Estimator::reset() {
  for (auto &row : sum_) row.fill(0);
  for (auto &row : power_) row.fill(0);
  for (auto &row : seen_) row.fill(false);
  result_.fill(RegionResult{});
  count_.fill(0);
  band_.fill(0);
  band_refused_.fill(false);
  open_ = false;
  accumulate_ = false;
  symbol_region_ = 0;
  capture_valid_ = false;
  capture_frame_ = 0;
  capture_region_ = 0;
}

void Estimator::beat(int carrier, int error, bool last, int frame_id, int sym_idx, bool sound,
                     bool erased, bool region_valid, int region, bool busy, int busy_mask, int band) {
  if (!open_) {
    if (sym_idx == 0 || frame_id != capture_frame_ || !capture_valid_) {
      capture_valid_ = region_valid;
      capture_region_ = region;
      capture_frame_ = frame_id;
    }
    int r = capture_region_;
    bool locked = busy && ((busy_mask >> r) & 1);
    bool eligible = config_.enable && sound && !erased && capture_valid_ &&
                    count_[r] < (1 << config_.average_log2) && !locked;
    // An average holds symbols of one band, set by its first symbol
    bool band_ok = count_[r] == 0 || band_[r] == band;
    accumulate_ = eligible && band_ok;
    if (eligible && !band_ok) band_refused_[r] = true;
    symbol_region_ = r;
    if (accumulate_) {
      ++count_[r];
      band_[r] = band;
    }
    open_ = true;
  }
  if (accumulate_) {
    const int log = log_noise(error);
    int &power = power_[symbol_region_][carrier];
    power = seen_[symbol_region_][carrier] ? log_add(power, log) : log;
    sum_[symbol_region_][carrier] += log;
    seen_[symbol_region_][carrier] = true;
  }
  if (last) open_ = false;
}

void Estimator::clear(int mask) {
  for (int r = 0; r < kRegions; ++r) {
    if (!((mask >> r) & 1)) continue;
    sum_[r].fill(0);
    power_[r].fill(0);
    seen_[r].fill(false);
    count_[r] = 0;
    band_[r] = 0;
    band_refused_[r] = false;
    result_[r] = RegionResult{};
  }
}

void Estimator::evaluate(int mask) {
  for (int r = 0; r < kRegions; ++r) {
    if (!((mask >> r) & 1)) continue;
    std::array<int, kRates> bits{};
    int snr_sum = 0;
    int carriers = 0;
    for (int k = 0; k < kCarriers; ++k) {
      Carrier carrier = evaluate_carrier(config_, sum_[r][k], power_[r][k], seen_[r][k]);
      if (!carrier.seen) continue;
      for (int q = 0; q < kRates; ++q) bits[q] += code_bits(carrier.code[q]);
      snr_sum += carrier.snr;
      ++carriers;
    }
    int rate = 0;
    int64_t best = -1;
    for (int q = 0; q < kRates; ++q) {
      if (!((config_.rate_enable >> q) & 1)) continue;
      int64_t throughput = int64_t(kThroughput[q]) * bits[q];
      if (throughput > best) {
        best = throughput;
        rate = q;
      }
    }
    RegionResult &result = result_[r];
    result.evaluated = true;
    result.rate = rate;
    result.bits = bits[rate];
    result.snr_sum = snr_sum;
    result.carriers = carriers;
  }
}

ReadResponse Estimator::read(int region, int group) const {
  ReadResponse response;
  response.rate = result_[region].rate;
  for (int lane = 0; lane < 4; ++lane) {
    int k = 4 * group + lane;
    Carrier carrier = evaluate_carrier(config_, sum_[region][k], power_[region][k], seen_[region][k]);
    response.lane[lane].seen = carrier.seen;
    response.lane[lane].code = carrier.seen ? carrier.code[response.rate] : 0;
    response.lane[lane].snr = carrier.seen ? carrier.snr : 0;
  }
  return response;
}

RegionResult Estimator::region(int r) const {
  RegionResult result = result_[r];
  result.count = count_[r];
  result.full = count_[r] == (1 << config_.average_log2);
  result.band = band_[r];
  result.band_refused = band_refused_[r];
  return result;
}

}  // namespace nks::tonemap
