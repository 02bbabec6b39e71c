#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <limits>

#include "float_model.h"
#include "rx_geometry.h"

namespace nks::flt {

namespace {

const int kRailI[9] = {0, 1, 1, 2, 2, 3, 4, 5, 6};
const int kRailQ[9] = {0, 0, 1, 1, 2, 3, 4, 5, 6};
const double kPower[9] = {0, 1, 2, 6, 10, 42, 170, 682, 2730};

// Gray bits, most significant first, to the odd level 2V - (M - 1).
int gray_level(unsigned gray, int count) {
  int binary = 0;
  int value = 0;
  for (int j = 0; j < count; ++j) {
    binary ^= (gray >> j) & 1;
    value = (value << 1) | binary;
  }
  return 2 * value - ((1 << count) - 1);
}

// Exact max-log LLRs of one rail by search over its levels.
void rail_llrs(double y, int bits, double divisor, std::vector<double> &out) {
  int levels = 1 << bits;
  for (int k = 0; k < bits; ++k) {
    double best[2] = {std::numeric_limits<double>::infinity(), std::numeric_limits<double>::infinity()};
    for (int v = 0; v < levels; ++v) {
      double d = y - gray_level(unsigned(v), bits);
      best[(v >> k) & 1] = std::min(best[(v >> k) & 1], d * d);
    }
    out.push_back((best[1] - best[0]) / divisor);
  }
}

}  // namespace

std::vector<double> demap_carrier(std::complex<double> point, int code, double noise) {
  std::vector<double> out;
  if (code < 1 || code > 8) return out;
  double scale = std::sqrt(kPower[code]);
  // Distances on the level grid are E times larger.
  double noise_grid = noise * kPower[code];
  rail_llrs(point.real() * scale, kRailI[code], noise_grid, out);
  if (kRailQ[code]) rail_llrs(point.imag() * scale, kRailQ[code], noise_grid, out);
  return out;
}

// DEINTERLEAVER

namespace {

void place(BlockLlrs &block, const rx::Geometry &g, CodeRate rate, bool parity, int row, int column,
           double value) {
  int n = g.symbols;
  if (!parity) {
    int symbol = column * n / 4 + (row >> 1);
    ((row & 1) ? block.lb : block.la)[symbol] += value;
    return;
  }
  int p = row;
  if (rate == CodeRate::r16_21) p = 16 * (row / 5) + 3 * (row % 5);
  if (rate == CodeRate::r8_9) p = 16 * (row / 2) + 9 * (row % 2);
  int position = column * n / 2 + p;
  ((position & 1) ? block.l2 : block.l1)[position >> 1] += value;
}

BlockLlrs empty_block(int symbols) {
  BlockLlrs b;
  b.symbols = symbols;
  b.la.assign(symbols, 0.0);
  b.lb.assign(symbols, 0.0);
  b.l1.assign(symbols, 0.0);
  b.l2.assign(symbols, 0.0);
  return b;
}

// Adds one copy of a coded block, read from output row `first_row` on.
void add_copy(BlockLlrs &block, const rx::Geometry &g, CodeRate rate, const double *stream, int first_row) {
  int total = int(g.output_rows.size());
  for (int n = 0; n < total; ++n) {
    int t = (first_row + n) % total;
    for (int j = 0; j < 4; ++j) {
      place(block, g, rate, g.output_rows[t].parity, g.output_rows[t].row, (t + j) % 4, stream[4 * n + j]);
    }
  }
}

}  // namespace

std::vector<BlockLlrs> deinterleave(const std::vector<double> &stream, PbSize size, CodeRate rate,
                                    Robo robo, int pb_count, int used_carriers) {
  if (robo != Robo::off) {
    size = robo == Robo::mini ? PbSize::small : PbSize::large;
    rate = CodeRate::half;
  }
  const rx::Geometry &g = rx::block_geometry(size, rate);
  int copies = rx::robo_copy_count(robo);
  std::vector<BlockLlrs> blocks;
  size_t position = 0;
  for (int pb = 0; pb < pb_count; ++pb) {
    if (position + size_t(copies) * g.coded_bits > stream.size()) break;
    BlockLlrs block = empty_block(g.symbols);
    for (int k = 0; k < copies; ++k) {
      int first_row = k == 0 ? 0 : rx::robo_start_bit(k, copies, g.coded_bits, used_carriers) / 4;
      add_copy(block, g, rate, stream.data() + position, first_row);
      position += g.coded_bits;
    }
    blocks.push_back(block);
  }
  return blocks;
}

BlockLlrs fc_block_llrs(const std::vector<double> &llrs) {
  std::vector<double> combined(256, 0.0);
  for (size_t i = 0; 2 * i + 1 < llrs.size(); ++i) {
    combined[i % 256] += llrs[2 * i];
    combined[(i + 128) % 256] += llrs[2 * i + 1];
  }
  const rx::Geometry &g = rx::block_geometry(PbSize::fc, CodeRate::half);
  BlockLlrs block = empty_block(g.symbols);
  add_copy(block, g, CodeRate::half, combined.data(), 0);
  return block;
}

}  // namespace nks::flt
