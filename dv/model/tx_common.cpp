#include <cstdio>
#include <cstdlib>

#include "nks_model.h"
#include "tx_internal.h"

namespace nks {

[[noreturn]] void model_fail(const char *where, const std::string &what) {
  std::fprintf(stderr, "nks model: %s: %s\n", where, what.c_str());
  std::abort();
}

// BIT VECTORS

Bits bits_from_octets(const std::vector<uint8_t> &octets) {
  Bits bits;
  bits.reserve(octets.size() * 8);
  for (uint8_t octet : octets) {
    for (int k = 0; k < 8; ++k) bits.push_back((octet >> k) & 1);
  }
  return bits;
}

std::vector<uint8_t> octets_from_bits(const Bits &bits) {
  std::vector<uint8_t> octets((bits.size() + 7) / 8, 0);
  for (size_t k = 0; k < bits.size(); ++k) octets[k / 8] |= (bits[k] & 1) << (k % 8);
  return octets;
}

Bits bits_from_words(const std::vector<uint32_t> &words, int octets) {
  std::vector<uint8_t> bytes;
  for (int k = 0; k < octets; ++k) {
    size_t word = k / 4;
    bytes.push_back(word < words.size() ? (words[word] >> (8 * (k % 4))) & 0xff : 0);
  }
  return bits_from_octets(bytes);
}

uint64_t bits_field(const Bits &bits, int first, int width) {
  uint64_t value = 0;
  for (int k = 0; k < width; ++k) value |= uint64_t(bits.at(first + k) & 1) << k;
  return value;
}

void set_bits_field(Bits &bits, int first, int width, uint64_t value) {
  for (int k = 0; k < width; ++k) bits.at(first + k) = (value >> k) & 1;
}

// MODES

bool is_reserved(uint8_t code) { return code > 8; }

int code_bits(uint8_t code) {
  static const int kBits[9] = {0, 1, 2, 3, 4, 6, 8, 10, 12};
  return is_reserved(code) ? 0 : kBits[code];
}

int robo_copies(Robo robo) {
  switch (robo) {
    case Robo::mini: return 5;
    case Robo::standard: return 4;
    case Robo::high_speed: return 2;
    default: return 1;
  }
}

PbSize robo_pb_size(Robo robo) {
  return robo == Robo::mini ? PbSize::small : PbSize::large;
}

// Step sizes and parity row offsets of the reference chapter's channel
// interleaver table. The other figures follow from the puncturing pattern.
BlockGeometry geometry(PbSize size, CodeRate rate) {
  BlockGeometry g{};
  int step = 0;
  int offset = 0;
  switch (size) {
    case PbSize::fc:
      g.octets = 16;
      if (rate != CodeRate::half) model_fail("geometry", "the FC block is rate 1/2 only");
      step = 4;
      offset = 16;
      break;
    case PbSize::small:
      g.octets = 136;
      step = rate == CodeRate::half ? 16 : rate == CodeRate::r16_21 ? 8 : 11;
      offset = rate == CodeRate::half ? 136 : rate == CodeRate::r16_21 ? 40 : 16;
      break;
    case PbSize::large:
      g.octets = 520;
      step = rate == CodeRate::half ? 16 : rate == CodeRate::r16_21 ? 16 : 11;
      offset = rate == CodeRate::half ? 520 : rate == CodeRate::r16_21 ? 170 : 60;
      break;
    default:
      model_fail("geometry", "no block for PB size none");
  }
  g.host_octets = g.octets - (size == PbSize::fc ? 3 : 4);
  g.symbols = g.octets * 4;
  g.info_bits = 2 * g.symbols;
  g.parity_bits = 0;
  for (int position = 0; position < 2 * g.symbols; ++position) {
    g.parity_bits += parity_kept(rate, position) ? 1 : 0;
  }
  g.coded_bits = g.info_bits + g.parity_bits;
  g.info_rows = g.info_bits / 4;
  g.parity_rows = g.parity_bits / 4;
  g.step = step;
  g.offset = offset;
  return g;
}

// FIXED POINT

int64_t saturate(int64_t value, int bits) {
  const int64_t high = (int64_t(1) << (bits - 1)) - 1;
  const int64_t low = -(int64_t(1) << (bits - 1));
  return value > high ? high : value < low ? low : value;
}

int64_t wrap(int64_t value, int bits) {
  const uint64_t mask = (uint64_t(1) << bits) - 1;
  uint64_t raw = uint64_t(value) & mask;
  if (raw >> (bits - 1)) raw |= ~mask;
  return int64_t(raw);
}

bool fits(int64_t value, int bits) { return saturate(value, bits) == value; }

int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value << -shift;
  return (value + (int64_t(1) << (shift - 1))) >> shift;
}

// TONE MAPS AND CARRIERS

bool carrier_used(const CarrierMask &mask, int carrier) {
  const int last = mask.band == Band::mhz50 ? kLastCarrier50 : kLastCarrier30;
  return carrier >= kFirstCarrier && carrier <= last && !mask.notched[carrier];
}

std::vector<int> used_carriers(const CarrierMask &mask) {
  std::vector<int> carriers;
  for (int carrier = 0; carrier < kCarriers; ++carrier) {
    if (carrier_used(mask, carrier)) carriers.push_back(carrier);
  }
  return carriers;
}

static Loading uniform_loading(const CarrierMask &mask, int bits) {
  Loading loading;
  loading.carrier = used_carriers(mask);
  loading.bits.assign(loading.carrier.size(), uint8_t(bits));
  loading.total = int(loading.carrier.size()) * bits;
  return loading;
}

Loading qpsk_loading(const CarrierMask &mask) { return uniform_loading(mask, 2); }

Loading sound_loading(const CarrierMask &mask) { return uniform_loading(mask, 0); }

MapTotals map_totals(const ToneMap &map, const CarrierMask &mask) {
  MapTotals totals;
  for (int carrier : used_carriers(mask)) {
    const uint8_t code = map.code[carrier] & 0xf;
    totals.bits_per_symbol += code_bits(code);
    totals.loaded_carriers += code >= 1 && code <= 8 ? 1 : 0;
    totals.reserved |= is_reserved(code);
  }
  return totals;
}

Loading payload_loading(const ToneMap &map, const CarrierMask &mask) {
  Loading loading;
  loading.carrier = used_carriers(mask);
  for (int carrier : loading.carrier) {
    const int bits = code_bits(map.code[carrier] & 0xf);
    loading.bits.push_back(uint8_t(bits));
    loading.total += bits;
  }
  return loading;
}

}  // namespace nks
