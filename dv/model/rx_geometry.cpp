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

int robo_start_bit(int copy, int copies, int coded_bits, int used_carriers) {
  int64_t carriers = int64_t(copy) * used_carriers / copies;
  int64_t offset = 2 * carriers;
  int64_t period = 2 * int64_t(used_carriers);
  int64_t e = ((int64_t(copy) * coded_bits - offset) % period + period) % period;
  int64_t start = e - e % 4;
  if (start >= coded_bits) start -= coded_bits;
  return int(start);
}

}  // namespace nks::rx
