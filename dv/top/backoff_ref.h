// Back-off draw and contention windows of the access chapter, for the
// two-station tests.
#pragma once

#include <cstdint>

namespace nks::top {

// The access chapter's Galois LFSR and draw, one per station.
class BackoffDraw {
 public:
  void seed(uint32_t value) { state_ = value == 0 ? 0xACE1u : (value & 0xffff); }

  int draw(int window) {
    uint32_t mask = 0;
    while (mask < uint32_t(window)) mask = (mask << 1) | 1;
    for (;;) {
      const uint32_t out = state_ & 1;
      state_ >>= 1;
      if (out) state_ ^= 0xB400;
      const int value = int(state_ & 0xff & mask);
      if (value <= window) return value;
    }
  }

 private:
  uint32_t state_ = 0xACE1;
};

// Contention windows and deferral limits of the interface chapter's back-off
// defaults
inline int default_window(int priority, int level) {
  static const int low[4] = {7, 15, 31, 63};
  static const int high[4] = {7, 15, 15, 31};
  return priority < 2 ? low[level] : high[level];
}

inline int default_deferral_limit(int level) {
  static const int limit[4] = {0, 1, 3, 15};
  return limit[level];
}

// Fields of BACKOFF_STATE[p]
struct BackoffState {
  int bpc = 0;
  int deferral = 0;
  int count = 0;
  bool held = false;
};

inline BackoffState backoff_state(uint32_t word) {
  return {int(word & 3), int((word >> 4) & 15), int((word >> 8) & 0xff), ((word >> 16) & 1) != 0};
}

}  // namespace nks::top
