#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <utility>

#include "rx_geometry.h"

namespace nks::rx {

namespace {

std::vector<int> row_sequence(int rows, int step) {
  std::vector<int> sequence;
  for (int start = 0; start < step && int(sequence.size()) < rows; ++start) {
    for (int row = start; row < rows; row += step) sequence.push_back(row);
  }
  return sequence;
}

Geometry build(PbSize size, CodeRate rate) {
  Geometry g{};
  int step_table[3] = {0, 0, 0};
  int offset_table[3] = {0, 0, 0};
  switch (size) {
    case PbSize::fc:
      g.symbols = 64;
      step_table[0] = 4;
      offset_table[0] = 16;
      break;
    case PbSize::small:
      g.symbols = 544;
      step_table[0] = 16, step_table[1] = 8, step_table[2] = 11;
      offset_table[0] = 136, offset_table[1] = 40, offset_table[2] = 16;
      break;
    case PbSize::large:
      g.symbols = 2080;
      step_table[0] = 16, step_table[1] = 16, step_table[2] = 11;
      offset_table[0] = 520, offset_table[1] = 170, offset_table[2] = 60;
      break;
    default:
      std::fprintf(stderr, "nks model: no block geometry for PB size %d\n", int(size));
      std::abort();
  }
  if (size == PbSize::fc) rate = CodeRate::half;
  int r = int(rate);
  g.info_bits = 2 * g.symbols;
  g.parity_bits = rate == CodeRate::half ? 2 * g.symbols
                  : rate == CodeRate::r16_21 ? 10 * g.symbols / 16
                                             : 2 * g.symbols / 8;
  g.coded_bits = g.info_bits + g.parity_bits;
  g.info_rows = g.info_bits / 4;
  g.parity_rows = g.parity_bits / 4;
  g.step = step_table[r];
  g.offset = offset_table[r];

  std::vector<int> info = row_sequence(g.info_rows, g.step);
  std::vector<int> parity = row_sequence(g.parity_rows, g.step);
  int total = g.info_rows + g.parity_rows;
  int acc = 0;
  size_t next_info = 0;
  size_t next_parity = 0;
  for (int t = 0; t < total; ++t) {
    acc += g.parity_rows;
    if (acc >= total) {
      acc -= total;
      g.output_rows.push_back({true, (g.offset + parity.at(next_parity++)) % g.parity_rows});
    } else {
      g.output_rows.push_back({false, info.at(next_info++)});
    }
  }
  return g;
}

}  // namespace

const Geometry &block_geometry(PbSize size, CodeRate rate) {
  static std::map<std::pair<int, int>, Geometry> cache;
  auto key = std::make_pair(int(size), size == PbSize::fc ? 0 : int(rate));
  auto found = cache.find(key);
  if (found == cache.end()) found = cache.emplace(key, build(size, rate)).first;
  return found->second;
}

int robo_copy_count(Robo robo) {
  switch (robo) {
    case Robo::mini: return 5;
    case Robo::standard: return 4;
    case Robo::high_speed: return 2;
    default: return 1;
  }
}

// Copy k starts sigma_k carriers into the block. Rotation step m gives
// sigma_k = k * t mod U (made even) with t = (l - floor(m U / 64)) mod U, and the
// step whose closest pair of copies is widest over every wrap stage wins.
int robo_start_bit(int copy, int copies, int coded_bits, int used_carriers) {
  const int u = used_carriers;
  const int carriers = coded_bits / 2;
  const int l = carriers % u;
  int best_gap = -1;
  std::vector<int> chosen(static_cast<size_t>(copies), 0);
  for (int m = 0; m < 64; ++m) {
    const int t = (l - (m * u) / 64 + u) % u;
    std::vector<int> sigma(static_cast<size_t>(copies));
    int r = 0;
    bool fits = true;
    for (int k = 0; k < copies; ++k) {
      sigma[size_t(k)] = r & ~1;
      fits = fits && sigma[size_t(k)] < carriers;
      r = (r + t) % u;
    }
    if (!fits) continue;
    int gap = u;
    for (int stage = 0; stage < copies; ++stage) {
      std::vector<int> carrier(static_cast<size_t>(copies));
      int base = 0;
      for (int k = 0; k < copies; ++k) {
        int place = base - sigma[size_t(k)] + (sigma[size_t(k)] > sigma[size_t(stage)] ? l : 0);
        carrier[size_t(k)] = ((place % u) + u) % u;
        base = (base + l) % u;
      }
      for (int a = 0; a < copies; ++a) {
        for (int b = a + 1; b < copies; ++b) {
          int d = std::abs(carrier[size_t(a)] - carrier[size_t(b)]);
          gap = std::min(gap, std::min(d, u - d));
        }
      }
    }
    if (gap > best_gap) {
      best_gap = gap;
      chosen = sigma;
    }
  }
  if (best_gap < 0) {
    std::fprintf(stderr, "robo_start_bit: no rotation step fits %d carriers\n", u);
    std::abort();
  }
  return 2 * chosen[size_t(copy)];
}

}  // namespace nks::rx
