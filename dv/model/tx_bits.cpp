#include <algorithm>

#include "nks_model.h"
#include "tx_internal.h"

namespace nks {

// CHECKSUMS

static uint32_t crc_serial(const Bits &bits, int width, uint32_t polynomial) {
  const uint32_t mask = width == 32 ? 0xffffffffu : (1u << width) - 1;
  uint32_t reg = mask;
  for (uint8_t bit : bits) {
    const uint32_t feedback = ((reg >> (width - 1)) ^ bit) & 1;
    reg = (reg << 1) & mask;
    if (feedback) reg ^= polynomial & mask;
  }
  return ~reg & mask;
}

uint32_t crc24(const Bits &bits) { return crc_serial(bits, 24, 0x800063); }

uint32_t crc32(const Bits &bits) { return crc_serial(bits, 32, 0x04c11db7); }

static Bits append_msb_first(const Bits &bits, uint32_t value, int width) {
  Bits out = bits;
  for (int m = 0; m < width; ++m) out.push_back((value >> (width - 1 - m)) & 1);
  return out;
}

Bits crc24_append(const Bits &bits) { return append_msb_first(bits, crc24(bits), 24); }

Bits crc32_append(const Bits &bits) { return append_msb_first(bits, crc32(bits), 32); }

// SCRAMBLER

Bits scramble(const Bits &bits) {
  uint32_t reg = 0x3ff;  // bit k-1 holds r[k]
  Bits out;
  out.reserve(bits.size());
  for (uint8_t bit : bits) {
    const int feedback = ((reg >> 9) ^ (reg >> 2)) & 1;
    out.push_back((bit ^ feedback) & 1);
    reg = ((reg << 1) | feedback) & 0x3ff;
  }
  return out;
}

// TURBO ENCODER

struct InterleaverParameters {
  int symbols;
  uint32_t p0;
  uint32_t q[4];
};

static const InterleaverParameters kInterleavers[] = {
    {64, 23, {0, 20, 44, 12}},
    {544, 45, {0, 252, 136, 412}},
    {2080, 53, {0, 1044, 480, 1564}},
};

static const InterleaverParameters &interleaver_parameters(int symbols) {
  for (const auto &parameters : kInterleavers) {
    if (parameters.symbols == symbols) return parameters;
  }
  model_fail("turbo_interleave", "no interleaver for " + std::to_string(symbols) + " symbols");
}

uint32_t turbo_interleave(int symbols, uint32_t step) {
  const auto &parameters = interleaver_parameters(symbols);
  return uint32_t((uint64_t(parameters.p0) * step + parameters.q[step % 4]) % symbols);
}

std::vector<uint32_t> turbo_interleaver(int symbols) {
  std::vector<uint32_t> pi(symbols);
  for (int j = 0; j < symbols; ++j) pi[j] = turbo_interleave(symbols, j);
  return pi;
}

static const uint8_t kCirculation[7][8] = {
    {0, 0, 0, 0, 0, 0, 0, 0},  // N mod 7 = 0 has no solution and never occurs
    {0, 6, 4, 2, 7, 1, 3, 5},
    {0, 3, 7, 4, 5, 6, 2, 1},
    {0, 5, 3, 6, 2, 7, 1, 4},
    {0, 4, 1, 5, 6, 2, 7, 3},
    {0, 2, 5, 7, 1, 3, 4, 6},
    {0, 7, 6, 1, 3, 4, 5, 2},
};

int circulation_state(int symbols, int zero_end_state) {
  if (symbols % 7 == 0) model_fail("circulation_state", "N mod 7 is 0");
  return kCirculation[symbols % 7][zero_end_state & 7];
}

int rsc_step(int &state, int a, int b) {
  const int s1 = (state >> 2) & 1;
  const int s2 = (state >> 1) & 1;
  const int s3 = state & 1;
  const int f = a ^ b ^ s1 ^ s3;
  const int y = f ^ s2 ^ s3;
  state = (f << 2) | ((s1 ^ b) << 1) | (s2 ^ b);
  return y;
}

// One constituent pass from `start`. Encoder 2 reads pi(j) with A and B
// swapped on odd steps.
static int rsc_pass(const Bits &block, const std::vector<uint32_t> *pi, int start, Bits *parity) {
  const int symbols = int(block.size() / 2);
  int state = start;
  for (int j = 0; j < symbols; ++j) {
    const uint32_t symbol = pi ? (*pi)[j] : uint32_t(j);
    int a = block[2 * symbol];
    int b = block[2 * symbol + 1];
    if (pi && (j & 1)) std::swap(a, b);
    const int y = rsc_step(state, a, b);
    if (parity) parity->push_back(uint8_t(y));
  }
  return state;
}

TurboCode turbo_encode(const Bits &block) {
  const int symbols = int(block.size() / 2);
  if (block.size() % 2) model_fail("turbo_encode", "odd block length");
  const std::vector<uint32_t> pi = turbo_interleaver(symbols);

  TurboCode code;
  code.info = block;
  code.zero_end1 = rsc_pass(block, nullptr, 0, nullptr);
  code.zero_end2 = rsc_pass(block, &pi, 0, nullptr);
  code.circulation1 = circulation_state(symbols, code.zero_end1);
  code.circulation2 = circulation_state(symbols, code.zero_end2);
  code.end1 = rsc_pass(block, nullptr, code.circulation1, &code.parity1);
  code.end2 = rsc_pass(block, &pi, code.circulation2, &code.parity2);
  return code;
}

// PUNCTURING

bool parity_kept(CodeRate rate, int position) {
  const int phase = position % 16;
  switch (rate) {
    case CodeRate::half: return true;
    case CodeRate::r16_21: return phase % 3 == 0 && phase <= 12;
    case CodeRate::r8_9: return phase == 0 || phase == 9;
  }
  model_fail("parity_kept", "bad rate");
}

Bits puncture(const TurboCode &code, CodeRate rate) {
  Bits kept;
  const int symbols = int(code.parity1.size());
  for (int position = 0; position < 2 * symbols; ++position) {
    if (!parity_kept(rate, position)) continue;
    kept.push_back(position & 1 ? code.parity2[position / 2] : code.parity1[position / 2]);
  }
  return kept;
}

// CHANNEL INTERLEAVER

std::vector<int> row_order(int rows, int step, int offset) {
  std::vector<int> order;
  order.reserve(rows);
  for (int start = 0; int(order.size()) < rows; ++start) {
    for (int row = start; row < rows && int(order.size()) < rows; row += step) {
      order.push_back((row + offset) % rows);
    }
  }
  return order;
}

std::vector<InterleavedRow> interlaced_rows(const BlockGeometry &g) {
  const std::vector<int> info = row_order(g.info_rows, g.step, 0);
  const std::vector<int> parity = row_order(g.parity_rows, g.step, g.offset);
  const int total = g.info_rows + g.parity_rows;
  std::vector<InterleavedRow> rows;
  size_t next_info = 0;
  size_t next_parity = 0;
  int acc = 0;
  for (int t = 0; t < total; ++t) {
    acc += g.parity_rows;
    if (acc >= total) {
      acc -= total;
      rows.push_back({true, parity.at(next_parity++)});
    } else {
      rows.push_back({false, info.at(next_info++)});
    }
  }
  return rows;
}

std::vector<uint32_t> channel_interleaver_map(PbSize size, CodeRate rate) {
  const BlockGeometry g = geometry(size, rate);
  const std::vector<InterleavedRow> rows = interlaced_rows(g);
  std::vector<uint32_t> map;
  map.reserve(g.coded_bits);
  for (size_t t = 0; t < rows.size(); ++t) {
    for (int m = 0; m < 4; ++m) {
      const int column = int((t + m) % 4);
      if (rows[t].parity) {
        map.push_back(uint32_t(g.info_bits + column * g.parity_rows + rows[t].row));
      } else {
        map.push_back(uint32_t(column * g.info_rows + rows[t].row));
      }
    }
  }
  return map;
}

Bits channel_interleave(const Bits &info, const Bits &parity, PbSize size, CodeRate rate) {
  const BlockGeometry g = geometry(size, rate);
  if (int(info.size()) != g.info_bits || int(parity.size()) != g.parity_bits) {
    model_fail("channel_interleave", "block length does not match its size and rate");
  }
  const std::vector<uint32_t> map = channel_interleaver_map(size, rate);
  Bits out;
  out.reserve(map.size());
  for (uint32_t source : map) {
    out.push_back(source < uint32_t(g.info_bits) ? info[source] : parity[source - g.info_bits]);
  }
  return out;
}

Bits encode_block(const Bits &host_bits, PbSize size, CodeRate rate) {
  const BlockGeometry g = geometry(size, rate);
  if (int(host_bits.size()) != 8 * g.host_octets) {
    model_fail("encode_block", "expected " + std::to_string(8 * g.host_octets) + " host bits");
  }
  const Bits block = size == PbSize::fc ? crc24_append(host_bits) : scramble(crc32_append(host_bits));
  const TurboCode code = turbo_encode(block);
  return channel_interleave(code.info, puncture(code, rate), size, rate);
}

// ROBO AND FC COPIERS

// Start bits of the C copies: the best of 64 rotation steps, judged by the
// closest pair of copies over every wrap stage (coding chapter, "ROBO copier").
static std::vector<int> robo_starts(int copies, int coded_bits, int used_carriers) {
  const int64_t u = used_carriers;
  const int64_t half = coded_bits / 2;  // carriers of one copy
  const int64_t residue = half % u;
  std::vector<int64_t> sigma(copies), best_sigma(copies, 0);
  int64_t best = -1;
  for (int64_t m = 0; m < 64; ++m) {
    const int64_t spacing = (m * u) >> 6;
    const int64_t step = ((residue - spacing) % u + u) % u;
    bool valid = true;
    for (int k = 0; k < copies; ++k) {
      const int64_t r = (k * step) % u;
      sigma[k] = r - r % 2;
      valid &= sigma[k] < half;
    }
    if (!valid) continue;
    int64_t closest = u;
    for (int c = 0; c < copies; ++c) {
      std::vector<int64_t> place(copies);
      for (int k = 0; k < copies; ++k) {
        const int64_t wrapped = sigma[k] > sigma[c] ? residue : 0;
        place[k] = ((k * residue - sigma[k] + wrapped) % u + u) % u;
      }
      for (int a = 1; a < copies; ++a) {
        for (int b = 0; b < a; ++b) {
          const int64_t d = ((place[a] - place[b]) % u + u) % u;
          closest = std::min(closest, std::min(d, u - d));
        }
      }
    }
    if (closest > best) {
      best = closest;
      best_sigma = sigma;
    }
  }
  if (best < 0) model_fail("robo_starts", "no rotation step fits " + std::to_string(used_carriers) + " carriers");
  std::vector<int> starts(copies);
  for (int k = 0; k < copies; ++k) starts[k] = int(2 * best_sigma[k]);
  return starts;
}

int robo_start(int copy, int copies, int coded_bits, int used_carriers) {
  if (copy < 0 || copy >= copies) model_fail("robo_start", "copy out of range");
  return robo_starts(copies, coded_bits, used_carriers)[size_t(copy)];
}

Bits robo_copy(const Bits &interleaved, Robo robo, int used_carriers) {
  const int copies = robo_copies(robo);
  if (robo == Robo::off) model_fail("robo_copy", "ROBO is off");
  const int length = int(interleaved.size());
  Bits out;
  out.reserve(size_t(copies) * length);
  const std::vector<int> starts = robo_starts(copies, length, used_carriers);
  for (int k = 0; k < copies; ++k) {
    for (int x = 0; x < length; ++x) out.push_back(interleaved[(starts[size_t(k)] + x) % length]);
  }
  return out;
}

Bits fc_copy(const Bits &interleaved, int used_carriers) {
  if (interleaved.size() != 256) model_fail("fc_copy", "the FC block is 256 coded bits");
  Bits out;
  out.reserve(2 * size_t(used_carriers));
  for (int i = 0; i < used_carriers; ++i) {
    out.push_back(interleaved[i % 256]);
    out.push_back(interleaved[(i + 128) % 256]);
  }
  return out;
}

// FRAME CONTROL

Bits fc_field_bits(const FcFields &fields) {
  Bits bits(104, 0);
  set_bits_field(bits, 0, 2, uint64_t(fields.type));
  set_bits_field(bits, 2, 2, fields.pb_size == PbSize::fc ? 0 : uint64_t(fields.pb_size));
  set_bits_field(bits, 4, 2, uint64_t(fields.rate));
  set_bits_field(bits, 6, 2, uint64_t(fields.robo));
  set_bits_field(bits, 8, 4, uint64_t(fields.tone_map));
  set_bits_field(bits, 12, 6, uint64_t(fields.pb_count));
  set_bits_field(bits, 18, 12, uint64_t(fields.symbols));
  set_bits_field(bits, 30, 13, uint64_t(fields.gi));
  set_bits_field(bits, 43, 1, fields.response ? 1 : 0);
  set_bits_field(bits, 44, 1, uint64_t(fields.band));
  set_bits_field(bits, 48, 8, uint64_t(fields.frame_id));
  set_bits_field(bits, 56, 8, uint64_t(fields.source));
  set_bits_field(bits, 64, 8, uint64_t(fields.destination));
  set_bits_field(bits, 72, 32, fields.host);
  return bits;
}

Bits fc_block(const FcFields &fields) { return crc24_append(fc_field_bits(fields)); }

FcFields parse_fc_fields(const Bits &block) {
  FcFields fields;
  fields.type = FrameType(bits_field(block, 0, 2));
  fields.pb_size = PbSize(bits_field(block, 2, 2));
  fields.rate = CodeRate(bits_field(block, 4, 2));
  fields.robo = Robo(bits_field(block, 6, 2));
  fields.tone_map = int(bits_field(block, 8, 4));
  fields.pb_count = int(bits_field(block, 12, 6));
  fields.symbols = int(bits_field(block, 18, 12));
  fields.gi = int(bits_field(block, 30, 13));
  fields.response = bits_field(block, 43, 1) != 0;
  fields.band = Band(bits_field(block, 44, 1));
  fields.frame_id = int(bits_field(block, 48, 8));
  fields.source = int(bits_field(block, 56, 8));
  fields.destination = int(bits_field(block, 64, 8));
  fields.host = uint32_t(bits_field(block, 72, 32));
  return fields;
}

Bits fc_item(const Bits &block, int used_carriers) {
  if (block.size() != 128) model_fail("fc_item", "the FC block is 128 bits");
  const TurboCode code = turbo_encode(block);
  const Bits interleaved =
      channel_interleave(code.info, puncture(code, CodeRate::half), PbSize::fc, CodeRate::half);
  return fc_copy(interleaved, used_carriers);
}

int pb_coded_bits(PbSize size, CodeRate rate, Robo robo) {
  if (robo != Robo::off) {
    return robo_copies(robo) * geometry(robo_pb_size(robo), CodeRate::half).coded_bits;
  }
  return geometry(size, rate).coded_bits;
}

Bits payload_item(const std::vector<Bits> &pbs, PbSize size, CodeRate rate, Robo robo,
                  int used_carriers) {
  if (robo != Robo::off) {
    size = robo_pb_size(robo);
    rate = CodeRate::half;
  }
  Bits item;
  for (const Bits &pb : pbs) {
    const Bits interleaved = encode_block(pb, size, rate);
    const Bits copies = robo == Robo::off ? interleaved : robo_copy(interleaved, robo, used_carriers);
    item.insert(item.end(), copies.begin(), copies.end());
  }
  return item;
}

int symbol_count(int pb_count, int pb_coded_bits, int bits_per_symbol) {
  if (bits_per_symbol <= 0) model_fail("symbol_count", "a symbol carries no bits");
  const int64_t needed = int64_t(pb_count) * pb_coded_bits;
  return int((needed + bits_per_symbol - 1) / bits_per_symbol);
}

std::vector<BitsBeat> to_beats(const Bits &item) {
  std::vector<BitsBeat> beats;
  for (size_t first = 0; first < item.size(); first += 4) {
    BitsBeat beat;
    for (size_t k = first; k < item.size() && k < first + 4; ++k) {
      beat.data |= uint8_t((item[k] & 1) << (k - first));
      ++beat.count;
    }
    beat.last = first + 4 >= item.size();
    beats.push_back(beat);
  }
  return beats;
}

}  // namespace nks
