#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "nks_model_rx.h"
#include "rx_geometry.h"

namespace nks::rx {

namespace {

// CONSTELLATION CONSTANTS

struct Constellation {
  int bits;
  int rail_i;
  int rail_q;
  int64_t grid_gain;  // G, round(sqrt(E) * 2^9)
  int64_t mantissa;   // Km
  int shift;          // Ks
};

const Constellation kConstellations[9] = {
    {0, 0, 0, 0, 0, 0},        {1, 1, 0, 512, 128, 4},     {2, 1, 1, 724, 128, 5},
    {3, 2, 1, 1254, 171, 7},   {4, 2, 2, 1619, 205, 8},    {6, 3, 3, 3318, 195, 10},
    {8, 4, 4, 6676, 193, 12},  {10, 5, 5, 13371, 192, 14}, {12, 6, 6, 26752, 192, 16},
};

const Constellation &constellation(uint8_t code) { return kConstellations[code > 8 ? 0 : code]; }

int64_t round_shift_right(int64_t value, int shift) {
  return shift > 0 ? (value + (int64_t(1) << (shift - 1))) >> shift : value;
}

int32_t saturate_symmetric(int64_t value, int width) {
  int64_t limit = (int64_t(1) << (width - 1)) - 1;
  return int32_t(std::clamp(value, -limit, limit));
}

// Bit metrics of one rail on the grid with 8 fraction bits.
void rail_metrics(int64_t u, int bits, std::vector<int64_t> &metrics) {
  int64_t d = -u;
  for (int k = 0; k < bits; ++k) {
    if (k > 0) d = std::abs(d) - (int64_t(1) << (bits - k + 8));
    metrics.push_back(d);
  }
}

}  // namespace

// DEMAPPER

std::vector<int32_t> demap_carrier(const Carrier &carrier, uint8_t code, const RxConfig &config) {
  const Constellation &k = constellation(code);
  std::vector<int32_t> llrs;
  if (k.bits == 0) return llrs;
  if (carrier.weight == 0) return std::vector<int32_t>(k.bits, 0);

  int grid_shift = config.eq_width - 2;
  std::vector<int64_t> metrics;
  rail_metrics(round_shift_right(int64_t(carrier.i) * k.grid_gain, grid_shift), k.rail_i, metrics);
  rail_metrics(round_shift_right(int64_t(carrier.q) * k.grid_gain, grid_shift), k.rail_q, metrics);

  int64_t mantissa = carrier.weight & 15;
  int64_t exponent = carrier.weight >> 4;
  int64_t factor = (16 + mantissa) * k.mantissa;
  int shift = int(15 + k.shift - exponent);
  for (int64_t d : metrics) {
    llrs.push_back(saturate_symmetric(round_shift_right(d * factor, shift), config.llr_width));
  }
  return llrs;
}

std::vector<int32_t> demap_symbol(const std::vector<Carrier> &carriers, bool qpsk, bool erased,
                                  const RxConfig &config) {
  std::vector<int32_t> llrs;
  for (const Carrier &carrier : carriers) {
    uint8_t code = qpsk ? 2 : carrier.code;
    if (erased) {
      llrs.insert(llrs.end(), constellation(code).bits, 0);
      continue;
    }
    std::vector<int32_t> one = demap_carrier(carrier, code, config);
    llrs.insert(llrs.end(), one.begin(), one.end());
  }
  return llrs;
}

// ROWS

namespace {

// Row beats of one coded block read from `stream` at `position`, starting at
// output row `first_row` and walking T rows cyclically.
bool block_rows(const std::vector<int32_t> &stream, size_t &position, const Geometry &geometry,
                int first_row, bool accumulate, RowBeat token, std::vector<RowBeat> &rows) {
  const std::vector<TableRow> &order = geometry.output_rows;
  int total = int(order.size());
  for (int n = 0; n < total; ++n) {
    if (position + 4 > stream.size()) return false;
    int t = (first_row + n) % total;
    RowBeat beat = token;
    beat.parity = order[t].parity;
    beat.row = order[t].row;
    beat.accumulate = accumulate;
    for (int c = 0; c < 4; ++c) beat.llr[c] = stream[position + ((c - t) % 4 + 4) % 4];
    position += 4;
    rows.push_back(beat);
  }
  return true;
}

}  // namespace

std::vector<RowBeat> fc_rows(const std::vector<int32_t> &llrs, const RxConfig &config) {
  size_t used = llrs.size() / 2;
  if (used < 128) {
    std::fprintf(stderr, "nks model: fc_rows: %zu used carriers\n", used);
    std::abort();
  }
  std::vector<int32_t> accumulator(256, 0);
  for (size_t i = 0; i < used; ++i) {
    int first = int(i % 256);
    int second = int((i + 128) % 256);
    if (i < 128) {
      accumulator[first] = llrs[2 * i];
      accumulator[second] = llrs[2 * i + 1];
    } else {
      accumulator[first] = saturate_symmetric(int64_t(accumulator[first]) + llrs[2 * i], config.llr_acc_width);
      accumulator[second] =
          saturate_symmetric(int64_t(accumulator[second]) + llrs[2 * i + 1], config.llr_acc_width);
    }
  }

  RowBeat token;
  token.is_fc = true;
  token.pb_last = true;
  std::vector<RowBeat> rows;
  size_t position = 0;
  block_rows(accumulator, position, block_geometry(PbSize::fc, CodeRate::half), 0, false, token, rows);
  rows.back().last = true;
  return rows;
}

PbSize block_size(const FrameFormat &format) {
  if (format.robo == Robo::off) return format.pb_size;
  return format.robo == Robo::mini ? PbSize::small : PbSize::large;
}

CodeRate block_rate(const FrameFormat &format) {
  return format.robo == Robo::off ? format.rate : CodeRate::half;
}

std::vector<RowBeat> payload_rows(const std::vector<int32_t> &stream, const FrameFormat &format,
                                  const RxConfig &) {
  const Geometry &geometry = block_geometry(block_size(format), block_rate(format));
  int copies = robo_copy_count(format.robo);
  std::vector<int> start_row(copies, 0);
  for (int k = 1; k < copies; ++k) {
    start_row[k] = robo_start_bit(k, copies, geometry.coded_bits, format.used_carriers) / 4;
  }

  std::vector<RowBeat> rows;
  size_t position = 0;
  bool complete = true;
  for (int pb = 0; pb < format.pb_count; ++pb) {
    RowBeat token;
    token.pb_idx = pb;
    token.pb_last = pb + 1 == format.pb_count;
    for (int k = 0; k < copies && complete; ++k) {
      complete = block_rows(stream, position, geometry, start_row[k], k > 0, token, rows);
    }
    if (complete) {
      rows.back().last = true;
      continue;
    }
    RowBeat failed = token;
    failed.fail = true;
    failed.last = true;
    rows.push_back(failed);
  }
  return rows;
}

// DECODER INPUT BUFFER

InputBuffer::InputBuffer(PbSize size, CodeRate rate, const RxConfig &config)
    : rate_(rate), limit_((1 << (config.llr_acc_width - 1)) - 1) {
  const Geometry &g = block_geometry(size, rate);
  symbols_ = g.symbols;
  info_rows_ = g.info_rows;
  parity_rows_ = g.parity_rows;
  info_.assign(4 * info_rows_, 0);
  parity_.assign(4 * parity_rows_, 0);
}

void InputBuffer::write(const RowBeat &beat) {
  if (beat.fail) return;
  std::vector<int32_t> &table = beat.parity ? parity_ : info_;
  int rows = beat.parity ? parity_rows_ : info_rows_;
  if (beat.row < 0 || beat.row >= rows) {
    std::fprintf(stderr, "nks model: InputBuffer: row %d of %d\n", beat.row, rows);
    std::abort();
  }
  for (int c = 0; c < 4; ++c) {
    int32_t &stored = table[4 * beat.row + c];
    int64_t value = beat.accumulate ? int64_t(stored) + beat.llr[c] : int64_t(beat.llr[c]);
    stored = int32_t(std::clamp<int64_t>(value, -limit_, limit_));
  }
}

BlockLlrs InputBuffer::llrs() const {
  int n = symbols_;
  BlockLlrs out;
  out.symbols = n;
  out.la.assign(n, 0);
  out.lb.assign(n, 0);
  out.l1.assign(n, 0);
  out.l2.assign(n, 0);
  for (int r = 0; r < info_rows_; ++r) {
    for (int c = 0; c < 4; ++c) {
      int symbol = c * n / 4 + (r >> 1);
      ((r & 1) ? out.lb : out.la)[symbol] = info_[4 * r + c];
    }
  }
  for (int r = 0; r < parity_rows_; ++r) {
    int p = r;
    if (rate_ == CodeRate::r16_21) p = 16 * (r / 5) + 3 * (r % 5);
    if (rate_ == CodeRate::r8_9) p = 16 * (r / 2) + 9 * (r % 2);
    for (int c = 0; c < 4; ++c) {
      int position = c * n / 2 + p;
      ((position & 1) ? out.l2 : out.l1)[position >> 1] = parity_[4 * r + c];
    }
  }
  return out;
}

}  // namespace nks::rx
