#pragma once

#include <array>
#include <cstdint>

namespace nks::tonemap {

constexpr int kRegions = 8;
constexpr int kCarriers = 2048;
constexpr int kRates = 3;
constexpr int kCodes = 8;

// CONFIGURATION

struct Config {
  bool enable = true;
  int average_log2 = 0;  // K, 0 to 7
  int margin = 0;        // 8 bits
  std::array<int, kCodes> threshold{};     // 9 bits, SNR for codes 1 to 8
  std::array<int, 2> rate_offset{};        // 8 bits, 16/21 and 8/9
  int rate_enable = 7;                     // bit q for rate q
};

// ARITHMETIC

// l = 16 x + LOG[j] of an error float.
int log_noise(int error);

// 16 log2(2^(p/16) + 2^(l/16)), rounded step by step as the estimator adds.
int log_add(int power, int log);

// Bits a symbol of a tone-map code (0 for zero-bit and reserved codes).
int code_bits(int code);

struct Carrier {
  bool seen = false;
  int snr = 0;                        // s, only meaningful when seen
  std::array<int, kRates> code{};     // code at each rate
};

// Mean SNR and codes of one accumulator: its sum of l, its power sum p and
// its seen bit.
Carrier evaluate_carrier(const Config &config, int sum, int power, bool seen);

// RESULTS

struct RegionResult {
  int count = 0;
  bool full = false;
  bool evaluated = false;
  int rate = 0;
  int bits = 0;
  int snr_sum = 0;
  int carriers = 0;
  int band = 0;               // of the symbols averaged
  bool band_refused = false;  // a symbol of the other band was refused
  bool operator==(const RegionResult &other) const;
};

struct ReadLane {
  bool seen = false;
  int code = 0;
  int snr = 0;
  bool operator==(const ReadLane &other) const;
};

struct ReadResponse {
  std::array<ReadLane, 4> lane{};
  int rate = 0;
  bool operator==(const ReadResponse &other) const;
  bool operator!=(const ReadResponse &other) const { return !(*this == other); }
};

// UNIT MODEL

// Transaction model of nks_tonemap. Beats are given in arrival order, each
// with the region inputs and the command state of its cycle. A command is
// applied when it completes, which is when busy falls.
class Estimator {
 public:
  Estimator();

  // rst_n: counts and results cleared, every region cleared by the reset sweep.
  void reset();

  void set_config(const Config &config) { config_ = config; }
  const Config &config() const { return config_; }

  // One sound beat. busy and busy_mask give the running command at this
  // beat's cycle (busy high from the cycle after acceptance). band is the
  // symbol token's band.
  void beat(int carrier, int error, bool last, int frame_id, int sym_idx, bool sound, bool erased,
            bool region_valid, int region, bool busy, int busy_mask, int band = 0);

  // A command completes.
  void clear(int mask);
  void evaluate(int mask);

  ReadResponse read(int region, int group) const;
  RegionResult region(int r) const;

  // Region that the latest beat added to, -1 when it was not accumulated.
  int accumulating() const { return accumulate_ ? symbol_region_ : -1; }

  // Direct access for the self-test.
  int sum(int region, int carrier) const { return sum_[region][carrier]; }
  int power(int region, int carrier) const { return power_[region][carrier]; }
  bool seen(int region, int carrier) const { return seen_[region][carrier]; }

 private:
  Config config_;
  std::array<std::array<int, kCarriers>, kRegions> sum_{};
  std::array<std::array<int, kCarriers>, kRegions> power_{};
  std::array<std::array<bool, kCarriers>, kRegions> seen_{};
  std::array<RegionResult, kRegions> result_{};
  std::array<int, kRegions> count_{};
  std::array<int, kRegions> band_{};
  std::array<bool, kRegions> band_refused_{};

  bool open_ = false;       // a symbol has begun and not seen its last beat
  bool accumulate_ = false;
  int symbol_region_ = 0;
  bool capture_valid_ = false;  // region capture of the current frame
  int capture_frame_ = 0;
  int capture_region_ = 0;
};

}  // namespace nks::tonemap
