#include <cmath>

#include "nks_model.h"
#include "tx_internal.h"

namespace nks {

// PN FILL

void PnGenerator::reset() { state_ = 0x3ff; }

int PnGenerator::next() {
  const int bit = state_ & 1;
  const int feedback = ((state_ >> 9) ^ (state_ >> 2)) & 1;
  state_ = uint16_t(((state_ << 1) | feedback) & 0x3ff);
  return bit;
}

// CONSTELLATIONS

// Gray bits, most significant first, to the odd level 2V - (M - 1).
static int gray_level(const int *g, int count) {
  int binary = 0;
  int value = 0;
  for (int j = 0; j < count; ++j) {
    binary ^= g[j];
    value = (value << 1) | binary;
  }
  return 2 * value - ((1 << count) - 1);
}

Levels rail_levels(uint32_t bits, int width) {
  int c[12];
  for (int k = 0; k < width; ++k) c[k] = (bits >> k) & 1;
  Levels levels;
  switch (width) {
    case 1:
      levels.i = gray_level(c, 1);
      break;
    case 2:
      levels.i = gray_level(c, 1);
      levels.q = gray_level(c + 1, 1);
      break;
    case 3:
      levels.i = gray_level(c, 2);
      levels.q = gray_level(c + 2, 1);
      break;
    case 4:
    case 6:
    case 8:
    case 10:
    case 12:
      levels.i = gray_level(c, width / 2);
      levels.q = gray_level(c + width / 2, width / 2);
      break;
    default:
      model_fail("rail_levels", "no constellation of " + std::to_string(width) + " bits");
  }
  return levels;
}

int level_power(int width) {
  switch (width) {
    case 1: return 1;
    case 2: return 2;
    case 3: return 6;
    case 4: return 10;
    case 6: return 42;
    case 8: return 170;
    case 10: return 682;
    case 12: return 2730;
  }
  model_fail("level_power", "no constellation of " + std::to_string(width) + " bits");
}

uint32_t scale_a(int width) { return uint32_t(std::lround(2097152.0 / std::sqrt(double(level_power(width))))); }

uint32_t scale_b(int width) {
  return uint32_t(std::lround(2097152.0 / std::sqrt(2.0 * double(level_power(width)))));
}

int reference_phase(int carrier) {
  const int64_t offset = carrier - 80;
  return int(((offset * offset + 1152) / 2304) % 8);
}

Cint carrier_point(Levels levels, int width, int carrier) {
  const int phi = reference_phase(carrier);
  int64_t u;
  int64_t v;
  if (phi % 2 == 0) {
    u = int64_t(levels.i) * scale_a(width);
    v = int64_t(levels.q) * scale_a(width);
  } else {
    u = int64_t(levels.i - levels.q) * scale_b(width);
    v = int64_t(levels.i + levels.q) * scale_b(width);
  }
  const int32_t i0 = int32_t((u + 128) >> 8);
  const int32_t q0 = int32_t((v + 128) >> 8);
  switch (phi / 2) {
    case 0: return {i0, q0};
    case 1: return {-q0, i0};
    case 2: return {-i0, -q0};
    default: return {q0, -i0};
  }
}

// SYMBOLS

std::vector<Cint> map_symbol(const Bits &item, size_t &position, const Loading &loading,
                             PnGenerator &pn, int pn_from) {
  std::vector<Cint> bins(kFftSize);
  for (size_t index = 0; index < loading.carrier.size(); ++index) {
    const int carrier = loading.carrier[index];
    const int width = loading.bits[index];
    const bool underrun = pn_from >= 0 && int(index) >= pn_from;
    if (width == 0 || underrun || position >= item.size()) {
      bins[carrier] = carrier_point(rail_levels(uint32_t(pn.next()), 1), 1, carrier);
      continue;
    }
    uint32_t bits = 0;
    for (int k = 0; k < width; ++k) {
      if (position < item.size()) bits |= uint32_t(item[position] & 1) << k;
      ++position;
    }
    if (position > item.size()) position = item.size();
    bins[carrier] = carrier_point(rail_levels(bits, width), width, carrier);
  }
  return bins;
}

std::vector<std::vector<Cint>> map_frame(const Bits &fc_item, const Bits &payload_item,
                                         const Loading &fc_loading,
                                         const Loading &payload_loading, int payload_symbols,
                                         Underrun underrun) {
  std::vector<std::vector<Cint>> symbols;
  PnGenerator pn;

  // FC symbol
  size_t position = 0;
  const int fc_pn_from = underrun.symbol == 0 ? underrun.carrier : -1;
  symbols.push_back(map_symbol(fc_item, position, fc_loading, pn, fc_pn_from));

  // Payload symbols, PN restarted at the first
  pn.reset();
  position = 0;
  for (int s = 0; s < payload_symbols; ++s) {
    int pn_from = -1;
    if (underrun.symbol >= 0 && s + 1 == underrun.symbol) pn_from = underrun.carrier;
    if (underrun.symbol >= 0 && s + 1 > underrun.symbol) pn_from = 0;
    symbols.push_back(map_symbol(payload_item, position, payload_loading, pn, pn_from));
  }
  return symbols;
}

}  // namespace nks
