#pragma once

#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <utility>
#include <vector>

namespace nks::selftest {

// Counts failed checks and prints the first few of them.
class Checker {
 public:
  explicit Checker(const char *name) : name_(name) {}

  bool check(bool condition, const std::string &what) {
    ++checks_;
    if (!condition) {
      if (failures_ < 20) std::fprintf(stderr, "  check failed: %s\n", what.c_str());
      if (failures_ == 0) first_ = what;
      ++failures_;
    }
    return condition;
  }

  int finish() const {
    if (failures_ == 0 && checks_ > 0) {
      std::printf("PASS %s (%ld checks)\n", name_, checks_);
      return 0;
    }
    if (checks_ == 0) {
      std::printf("FAIL %s: no checks ran\n", name_);
    } else {
      std::printf("FAIL %s: %ld of %ld checks failed, first: %s\n", name_, failures_, checks_,
                  first_.c_str());
    }
    return 1;
  }

 private:
  const char *name_;
  long checks_ = 0;
  long failures_ = 0;
  std::string first_;
};

// The seed comes from a +seed=N argument, 1 when absent.
inline uint64_t seed_from_args(int argc, char **argv) {
  for (int k = 1; k < argc; ++k) {
    if (std::strncmp(argv[k], "+seed=", 6) == 0) return std::strtoull(argv[k] + 6, nullptr, 0);
  }
  return 1;
}

// xorshift64*, so results do not depend on the standard library.
class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed * 0x9e3779b97f4a7c15ull + 0x632be59bd9b4e019ull) {
    if (state_ == 0) state_ = 1;
  }

  uint64_t next() {
    state_ ^= state_ >> 12;
    state_ ^= state_ << 25;
    state_ ^= state_ >> 27;
    return state_ * 0x2545f4914f6cdd1dull;
  }

  int bit() { return int(next() >> 63); }
  uint32_t below(uint32_t limit) { return uint32_t((next() >> 32) % limit); }

  // Uniform in [0, 1).
  double uniform() { return double(next() >> 11) * (1.0 / 9007199254740992.0); }

 private:
  uint64_t state_;
};

// Radix-2 decimation-in-time FFT in double precision, forward, in place.
// The size must be a power of two.
inline void fft_double(std::vector<std::complex<double>> &x) {
  const size_t n = x.size();
  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(x[i], x[j]);
  }
  for (size_t length = 2; length <= n; length <<= 1) {
    for (size_t first = 0; first < n; first += length) {
      for (size_t k = 0; k < length / 2; ++k) {
        const std::complex<double> w = std::polar(1.0, -2.0 * M_PI * double(k) / double(length));
        const std::complex<double> u = x[first + k];
        const std::complex<double> v = x[first + k + length / 2] * w;
        x[first + k] = u + v;
        x[first + k + length / 2] = u - v;
      }
    }
  }
}

}  // namespace nks::selftest
