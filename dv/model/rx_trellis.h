#pragma once

#include <array>

namespace nks::rx {

constexpr int kStates = 8;

// The constituent code's trellis, indexed by state and input ab (2a + b).
struct Trellis {
  std::array<std::array<int, 4>, kStates> next;
  std::array<std::array<int, 4>, kStates> parity;
  std::array<std::array<int, 4>, kStates> previous;  // predecessor of a state on input ab
};

inline Trellis make_trellis() {
  Trellis t{};
  for (int s = 0; s < kStates; ++s) {
    int s1 = (s >> 2) & 1;
    int s2 = (s >> 1) & 1;
    int s3 = s & 1;
    for (int ab = 0; ab < 4; ++ab) {
      int a = ab >> 1;
      int b = ab & 1;
      int f = a ^ b ^ s1 ^ s3;
      int y = f ^ s2 ^ s3;
      int next = 4 * f + 2 * (s1 ^ b) + (s2 ^ b);
      t.next[s][ab] = next;
      t.parity[s][ab] = y;
      t.previous[next][ab] = s;
    }
  }
  return t;
}

inline const Trellis &trellis_table() {
  static const Trellis table = make_trellis();
  return table;
}

}  // namespace nks::rx
