#pragma once

#include <vector>

#include "nks_model.h"

namespace nks::rx {

struct TableRow {
  bool parity;
  int row;
};

// Coded block figures and the interleaver's output row order.
struct Geometry {
  int symbols;      // N
  int info_bits;    // K
  int parity_bits;  // P
  int coded_bits;   // L
  int info_rows;    // Ri
  int parity_rows;  // Rp
  int step;
  int offset;
  std::vector<TableRow> output_rows;  // T entries
};

const Geometry &block_geometry(PbSize size, CodeRate rate);
int robo_copy_count(Robo robo);
int robo_start_bit(int copy, int copies, int coded_bits, int used_carriers);

}  // namespace nks::rx
