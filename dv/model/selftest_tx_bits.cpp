#include <algorithm>
#include <set>
#include <vector>

#include "nks_model.h"
#include "tx_selftest.h"

using namespace nks;
using nks::selftest::Checker;
using nks::selftest::Random;

namespace {

// INDEPENDENT CHECKSUMS

// Byte-wise reflected CRCs, the usual software form. The specification's
// MSB-first register fed LSB-first bits is the bit reversal of this register,
// so the appended octets must equal this value little-endian.
uint32_t reflected_crc(const std::vector<uint8_t> &octets, int width, uint32_t reflected_polynomial) {
  const uint32_t mask = width == 32 ? 0xffffffffu : (1u << width) - 1;
  uint32_t table[256];
  for (uint32_t n = 0; n < 256; ++n) {
    uint32_t value = n;
    for (int k = 0; k < 8; ++k) value = (value & 1) ? (value >> 1) ^ reflected_polynomial : value >> 1;
    table[n] = value;
  }
  uint32_t reg = mask;
  for (uint8_t octet : octets) reg = (reg >> 8) ^ table[(reg ^ octet) & 0xff];
  return reg ^ mask;
}

std::vector<uint8_t> random_octets(Random &random, int count) {
  std::vector<uint8_t> octets(count);
  for (auto &octet : octets) octet = uint8_t(random.next());
  return octets;
}

Bits random_bits(Random &random, int count) {
  Bits bits(count);
  for (auto &bit : bits) bit = uint8_t(random.bit());
  return bits;
}

void check_checksums(Checker &checker, Random &random) {
  const std::vector<uint8_t> digits = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  checker.check(reflected_crc(digits, 32, 0xedb88320u) == 0xcbf43926u, "CRC-32 oracle check value");

  const std::vector<uint8_t> with_crc = octets_from_bits(crc32_append(bits_from_octets(digits)));
  const std::vector<uint8_t> expected_tail = {0x26, 0x39, 0xf4, 0xcb};
  checker.check(std::equal(expected_tail.begin(), expected_tail.end(), with_crc.end() - 4),
                "CRC-32 of \"123456789\" appended as the standard check value");

  for (int trial = 0; trial < 40; ++trial) {
    const int octets = trial % 3 == 0 ? 13 : trial % 3 == 1 ? 132 : 516;
    const std::vector<uint8_t> body = random_octets(random, octets);
    const std::vector<uint8_t> coded32 = octets_from_bits(crc32_append(bits_from_octets(body)));
    const uint32_t expected32 = reflected_crc(body, 32, 0xedb88320u);
    uint32_t got32 = 0;
    for (int k = 0; k < 4; ++k) got32 |= uint32_t(coded32[octets + k]) << (8 * k);
    checker.check(got32 == expected32, "CRC-32 against the byte-wise oracle");

    // x^24 + x^23 + x^6 + x^5 + x + 1 reflected is 0xc60001.
    const std::vector<uint8_t> coded24 = octets_from_bits(crc24_append(bits_from_octets(body)));
    const uint32_t expected24 = reflected_crc(body, 24, 0xc60001u);
    uint32_t got24 = 0;
    for (int k = 0; k < 3; ++k) got24 |= uint32_t(coded24[octets + k]) << (8 * k);
    checker.check(got24 == expected24, "CRC-24 against the byte-wise oracle");
    checker.check(coded24.size() == size_t(octets + 3) && coded32.size() == size_t(octets + 4),
                  "checksum lengths");
  }

  // A single flipped bit always changes the checksum.
  Bits body = bits_from_octets(random_octets(random, 13));
  const uint32_t clean = crc24(body);
  for (size_t k = 0; k < body.size(); ++k) {
    body[k] ^= 1;
    checker.check(crc24(body) != clean, "CRC-24 detects a single bit error");
    body[k] ^= 1;
  }
}

// SCRAMBLER

void check_scrambler(Checker &checker, Random &random) {
  const int length = 5000;
  const Bits zeros(length, 0);
  const Bits sequence = scramble(zeros);

  // f[n] = f[n-10] ^ f[n-3], with f[-1..-10] all ones from the register's
  // initial state. The first ten feedback bits are 0001110001.
  auto at = [&](int n) { return n < 0 ? 1 : int(sequence[n]); };
  bool recurrence = true;
  for (int n = 0; n < length; ++n) recurrence &= sequence[n] == (at(n - 10) ^ at(n - 3));
  checker.check(recurrence, "scrambler sequence follows x^10 + x^3 + 1");

  auto has_period = [&](int period) {
    for (int n = 0; n + period < length; ++n) {
      if (sequence[n] != sequence[n + period]) return false;
    }
    return true;
  };
  checker.check(has_period(1023), "scrambler period 1023");
  checker.check(!has_period(341) && !has_period(93) && !has_period(33),
                "scrambler period is not a proper divisor of 1023");

  const Bits data = random_bits(random, 4160);
  const Bits scrambled = scramble(data);
  bool linear = true;
  for (size_t k = 0; k < data.size(); ++k) linear &= scrambled[k] == (data[k] ^ sequence[k]);
  checker.check(linear, "scrambling is an XOR with the fixed sequence");
  checker.check(scramble(scrambled) == data, "scrambling twice restores the block");
}

// TURBO ENCODER

const int kSymbolCounts[] = {64, 544, 2080};

void check_interleaver(Checker &checker) {
  for (int n : kSymbolCounts) {
    const std::vector<uint32_t> pi = turbo_interleaver(n);
    std::vector<uint32_t> sorted = pi;
    std::sort(sorted.begin(), sorted.end());
    bool permutation = true;
    for (int j = 0; j < n; ++j) permutation &= sorted[j] == uint32_t(j);
    checker.check(permutation, "turbo interleaver is a permutation, N=" + std::to_string(n));

    const int window = n / 8;
    bool contention_free = true;
    for (int j = 0; j < window; ++j) {
      std::set<uint32_t> banks;
      std::set<uint32_t> addresses;
      for (int w = 0; w < 8; ++w) {
        banks.insert(pi[j + w * window] / window);
        addresses.insert(pi[j + w * window] % window);
      }
      contention_free &= banks.size() == 8 && addresses.size() == 1;
    }
    checker.check(contention_free, "eight windows hit eight banks at one address, N=" + std::to_string(n));
  }
}

// Zero-input state transition, a different route to the code's period.
void check_constituent(Checker &checker) {
  for (int start = 1; start < 8; ++start) {
    int state = start;
    int period = 0;
    do {
      rsc_step(state, 0, 0);
      ++period;
    } while (state != start && period < 20);
    checker.check(period == 7, "zero-input state cycle has period 7 from state " + std::to_string(start));
  }

  // Recursive: a single input symbol never returns the encoder to state 0.
  for (int a = 0; a < 2; ++a) {
    for (int b = 0; b < 2; ++b) {
      if (!a && !b) continue;
      int state = 0;
      rsc_step(state, a, b);
      bool left_zero = true;
      for (int k = 0; k < 30; ++k) {
        rsc_step(state, 0, 0);
        left_zero &= state != 0;
      }
      checker.check(left_zero, "constituent code is recursive");
    }
  }
}

// Runs one constituent pass with the same read rule as the specification and
// returns its end state. Only used to search for the tail-biting start.
int pass_end(const Bits &block, bool interleaved, int start) {
  const int n = int(block.size() / 2);
  int state = start;
  for (int j = 0; j < n; ++j) {
    const int symbol = interleaved ? int(turbo_interleave(n, j)) : j;
    int a = block[2 * symbol];
    int b = block[2 * symbol + 1];
    if (interleaved && (j & 1)) std::swap(a, b);
    rsc_step(state, a, b);
  }
  return state;
}

void check_encoder(Checker &checker, Random &random) {
  for (int n : kSymbolCounts) {
    for (int trial = 0; trial < 12; ++trial) {
      Bits block = trial == 0 ? Bits(2 * n, 0) : trial == 1 ? Bits(2 * n, 1) : random_bits(random, 2 * n);
      const TurboCode code = turbo_encode(block);
      checker.check(code.end1 == code.circulation1 && code.end2 == code.circulation2,
                    "end state equals start state, N=" + std::to_string(n));
      checker.check(code.parity1.size() == size_t(n) && code.parity2.size() == size_t(n),
                    "one parity bit per symbol per encoder");

      // Brute force over the eight start states finds exactly one circle.
      for (int encoder = 0; encoder < 2; ++encoder) {
        int circles = 0;
        int found = -1;
        for (int start = 0; start < 8; ++start) {
          if (pass_end(block, encoder == 1, start) == start) {
            ++circles;
            found = start;
          }
        }
        const int chosen = encoder == 0 ? code.circulation1 : code.circulation2;
        checker.check(circles == 1 && found == chosen,
                      "circulation state equals the brute-force circle, N=" + std::to_string(n));
      }
    }

    // The tail-biting code is linear.
    const Bits a = random_bits(random, 2 * n);
    const Bits b = random_bits(random, 2 * n);
    Bits sum(2 * n);
    for (int k = 0; k < 2 * n; ++k) sum[k] = a[k] ^ b[k];
    const TurboCode ca = turbo_encode(a);
    const TurboCode cb = turbo_encode(b);
    const TurboCode cs = turbo_encode(sum);
    bool linear = true;
    for (int j = 0; j < n; ++j) {
      linear &= cs.parity1[j] == (ca.parity1[j] ^ cb.parity1[j]);
      linear &= cs.parity2[j] == (ca.parity2[j] ^ cb.parity2[j]);
    }
    checker.check(linear, "encoder is linear, N=" + std::to_string(n));
  }
}

// GEOMETRY AND PUNCTURING

struct TableRow {
  PbSize size;
  CodeRate rate;
  int n, k, p, l, ri, rp, step, offset;
};

// The coded-block table of the coding chapter, typed in.
const TableRow kTable[] = {
    {PbSize::fc, CodeRate::half, 64, 128, 128, 256, 32, 32, 4, 16},
    {PbSize::small, CodeRate::half, 544, 1088, 1088, 2176, 272, 272, 16, 136},
    {PbSize::small, CodeRate::r16_21, 544, 1088, 340, 1428, 272, 85, 8, 40},
    {PbSize::small, CodeRate::r8_9, 544, 1088, 136, 1224, 272, 34, 11, 16},
    {PbSize::large, CodeRate::half, 2080, 4160, 4160, 8320, 1040, 1040, 16, 520},
    {PbSize::large, CodeRate::r16_21, 2080, 4160, 1300, 5460, 1040, 325, 16, 170},
    {PbSize::large, CodeRate::r8_9, 2080, 4160, 520, 4680, 1040, 130, 11, 60},
};

std::string label(const TableRow &row) {
  return "N=" + std::to_string(row.n) + " rate " + std::to_string(int(row.rate));
}

void check_geometry(Checker &checker, Random &random) {
  for (const TableRow &row : kTable) {
    const BlockGeometry g = geometry(row.size, row.rate);
    checker.check(g.symbols == row.n && g.info_bits == row.k && g.parity_bits == row.p &&
                      g.coded_bits == row.l && g.info_rows == row.ri && g.parity_rows == row.rp &&
                      g.step == row.step && g.offset == row.offset,
                  "geometry matches the coding table, " + label(row));

    // Every quarter of the parity sequence holds P/4 kept bits.
    for (int quarter = 0; quarter < 4; ++quarter) {
      int kept = 0;
      for (int position = quarter * row.n / 2; position < (quarter + 1) * row.n / 2; ++position) {
        kept += parity_kept(row.rate, position) ? 1 : 0;
      }
      checker.check(kept == row.p / 4, "parity quarter holds P/4 kept bits, " + label(row));
    }

    const TurboCode code = turbo_encode(random_bits(random, row.k));
    checker.check(int(puncture(code, row.rate).size()) == row.p, "puncture keeps P bits, " + label(row));
  }

  // Kept positions of the two punctured rates, as listed.
  const std::set<int> kept16 = {0, 3, 6, 9, 12};
  const std::set<int> kept8 = {0, 9};
  for (int phase = 0; phase < 16; ++phase) {
    checker.check(parity_kept(CodeRate::r16_21, phase) == (kept16.count(phase) == 1), "16/21 pattern");
    checker.check(parity_kept(CodeRate::r8_9, phase) == (kept8.count(phase) == 1), "8/9 pattern");
    checker.check(parity_kept(CodeRate::half, phase), "1/2 keeps everything");
  }
}

// CHANNEL INTERLEAVER

// Window pair (quarter of the block) of a coded bit, from its source index.
int source_quarter(const TableRow &row, uint32_t source) {
  if (source < uint32_t(row.k)) return int((source / 2) / (row.n / 4));
  int kept = int(source) - row.k;
  for (int position = 0; position < 2 * row.n; ++position) {
    if (!parity_kept(row.rate, position)) continue;
    if (kept-- == 0) return (position / 2) / (row.n / 4);
  }
  return -1;
}

void check_channel_interleaver(Checker &checker) {
  for (const TableRow &row : kTable) {
    const std::vector<uint32_t> map = channel_interleaver_map(row.size, row.rate);
    std::vector<uint32_t> sorted = map;
    std::sort(sorted.begin(), sorted.end());
    bool permutation = sorted.size() == size_t(row.l);
    for (size_t k = 0; permutation && k < sorted.size(); ++k) permutation &= sorted[k] == k;
    checker.check(permutation, "channel interleaver is a permutation, " + label(row));

    const BlockGeometry g = geometry(row.size, row.rate);
    const std::vector<InterleavedRow> rows = interlaced_rows(g);
    int info_rows = 0;
    int parity_rows = 0;
    for (const auto &r : rows) (r.parity ? parity_rows : info_rows)++;
    checker.check(info_rows == row.ri && parity_rows == row.rp, "interlacing row counts, " + label(row));
    if (row.rate == CodeRate::half) {
      bool alternates = true;
      for (size_t t = 0; t < rows.size(); ++t) alternates &= rows[t].parity == (t % 2 == 1);
      checker.check(alternates, "rate 1/2 alternates from an information row, " + label(row));
    }

    // The four bits of an output row come from four different window pairs.
    bool spread = true;
    for (size_t t = 0; t < rows.size(); ++t) {
      std::set<int> quarters;
      for (int m = 0; m < 4; ++m) quarters.insert(source_quarter(row, map[4 * t + m]));
      spread &= quarters.size() == 4;
    }
    checker.check(spread, "each output row spans four window pairs, " + label(row));

    // Sub-bank switching: bit m of row t comes from column (t + m) mod 4.
    bool rotated = true;
    for (size_t t = 0; t < rows.size(); ++t) {
      for (int m = 0; m < 4; ++m) {
        const uint32_t source = map[4 * t + m];
        const int column = source < uint32_t(row.k) ? int(source) / row.ri : int(source - row.k) / row.rp;
        rotated &= column == int((t + m) % 4);
      }
    }
    checker.check(rotated, "sub-bank switching order, " + label(row));
  }

  // Row order with step 4 over 10 rows, worked by hand.
  const std::vector<int> expected = {0, 4, 8, 1, 5, 9, 2, 6, 3, 7};
  checker.check(row_order(10, 4, 0) == expected, "row order example");
  const std::vector<int> shifted = {3, 7, 1, 4, 8, 2, 5, 9, 6, 0};
  checker.check(row_order(10, 4, 3) == shifted, "row order with offset example");
}

// COPIERS

void check_fc_copier(Checker &checker, Random &random) {
  const Bits coded = random_bits(random, 256);
  Bits marker(256);
  for (int used = 1; used <= 1974; ++used) {
    const Bits item = fc_copy(coded, used);
    if (used == 128 || used == 917 || used == 1974) {
      bool rails = item.size() == size_t(2 * used);
      for (int i = 0; rails && i < used; ++i) {
        rails &= item[2 * i] == coded[i % 256] && item[2 * i + 1] == coded[(i + 128) % 256];
      }
      checker.check(rails, "FC copier rails, U=" + std::to_string(used));
    }

    // Which coded bits reach the air: I rail carries i mod 256, Q (i+128) mod 256.
    std::vector<bool> on_air(256, false);
    for (int i = 0; i < used; ++i) {
      on_air[i % 256] = true;
      on_air[(i + 128) % 256] = true;
    }
    const bool all = std::all_of(on_air.begin(), on_air.end(), [](bool b) { return b; });
    checker.check(all == (used >= 128), "every FC bit on air exactly when U >= 128, U=" + std::to_string(used));
  }
}

void check_robo(Checker &checker, Random &random) {
  int divide_fails = 0;
  for (int x = 0; x < 16384; ++x) divide_fails += (x * 13108) / 65536 != x / 5 ? 1 : 0;
  checker.check(divide_fails == 0, "floor(x * 13108 / 65536) is floor(x / 5) below 16,384");

  const Robo modes[] = {Robo::mini, Robo::standard, Robo::high_speed};
  for (Robo mode : modes) {
    const int copies = robo_copies(mode);
    const int length = geometry(robo_pb_size(mode), CodeRate::half).coded_bits;
    bool starts_ok = true;
    for (int used = 128; used <= 1974; used += 7) {
      starts_ok &= robo_start(0, copies, length, used) == 0;
      for (int k = 1; k < copies; ++k) {
        const int s = robo_start(k, copies, length, used);
        starts_ok &= s >= 0 && s < length && s % 4 == 0;
      }
    }
    checker.check(starts_ok, "ROBO start bits whole rows inside the block, copies=" + std::to_string(copies));

    const Bits coded = random_bits(random, length);
    const int used = 917;
    const Bits item = robo_copy(coded, mode, used);
    bool rotations = item.size() == size_t(copies) * length;
    for (int k = 0; rotations && k < copies; ++k) {
      const int s = robo_start(k, copies, length, used);
      for (int x = 0; x < length; ++x) rotations &= item[size_t(k) * length + x] == coded[(s + x) % length];
    }
    checker.check(rotations, "each ROBO copy is the whole block rotated");
  }
}

// FRAME CONTROL AND ITEMS

void check_frame_control(Checker &checker, Random &random) {
  for (int trial = 0; trial < 50; ++trial) {
    FcFields fields;
    fields.type = FrameType(random.below(4));
    fields.pb_size = PbSize(random.below(3));
    fields.rate = CodeRate(random.below(3));
    fields.robo = Robo(random.below(4));
    fields.tone_map = int(random.below(16));
    fields.pb_count = int(random.below(33));
    fields.symbols = int(random.below(4096));
    fields.gi = int(random.below(4713));
    fields.response = random.bit();
    fields.band = Band(random.below(2));
    fields.frame_id = int(random.below(256));
    fields.source = int(random.below(256));
    fields.destination = int(random.below(256));
    fields.host = uint32_t(random.next());
    const Bits block = fc_block(fields);
    const FcFields back = parse_fc_fields(block);
    checker.check(block.size() == 128, "FC block is 128 bits");
    checker.check(back.type == fields.type && back.pb_size == fields.pb_size && back.rate == fields.rate &&
                      back.robo == fields.robo && back.tone_map == fields.tone_map &&
                      back.pb_count == fields.pb_count && back.symbols == fields.symbols &&
                      back.gi == fields.gi && back.response == fields.response && back.band == fields.band &&
                      back.frame_id == fields.frame_id && back.source == fields.source &&
                      back.destination == fields.destination && back.host == fields.host,
                  "FC fields round trip");

    // Octet view: frame ID is octet 6, source 7, destination 8, host 9 to 12.
    const std::vector<uint8_t> octets = octets_from_bits(block);
    checker.check(octets[6] == fields.frame_id && octets[7] == fields.source && octets[8] == fields.destination &&
                      (octets[9] | octets[10] << 8 | octets[11] << 16 | uint32_t(octets[12]) << 24) == fields.host,
                  "FC octet placement");
    checker.check((octets[0] & 3) == int(fields.type) && ((octets[1] >> 4) | (octets[2] & 3) << 4) == fields.pb_count,
                  "FC low field placement");
  }
}

void check_items(Checker &checker, Random &random) {
  for (const TableRow &row : kTable) {
    if (row.size == PbSize::fc) continue;
    const Bits host = random_bits(random, 8 * (row.k / 8 - 4));
    checker.check(int(encode_block(host, row.size, row.rate).size()) == row.l, "coded PB length, " + label(row));
  }

  const Bits fc = fc_block(FcFields{});
  checker.check(fc_item(fc, 917).size() == 2 * 917, "FC item length");

  std::vector<Bits> pbs = {random_bits(random, 132 * 8), random_bits(random, 132 * 8)};
  const Bits item = payload_item(pbs, PbSize::small, CodeRate::half, Robo::mini, 917);
  checker.check(item.size() == size_t(2 * 5 * 2176), "MINI-ROBO payload item length");

  checker.check(symbol_count(3, 1224, 1224) == 3 && symbol_count(3, 1224, 1225) == 3 &&
                    symbol_count(3, 1224, 3672) == 1 && symbol_count(3, 1224, 3671) == 2 &&
                    symbol_count(1, 8320, 2) == 4160,
                "symbol count is the ceiling");

  const std::vector<BitsBeat> beats = to_beats(fc_item(fc, 129));
  checker.check(beats.size() == 65 && beats.back().count == 2 && beats.back().last && !beats[63].last,
                "odd U leaves a two-bit last beat");
}

}  // namespace

int main(int argc, char **argv) {
  Checker checker("selftest_tx_bits");
  Random random(nks::selftest::seed_from_args(argc, argv));
  check_checksums(checker, random);
  check_scrambler(checker, random);
  check_interleaver(checker);
  check_constituent(checker);
  check_encoder(checker, random);
  check_geometry(checker, random);
  check_channel_interleaver(checker);
  check_fc_copier(checker, random);
  check_robo(checker, random);
  check_frame_control(checker, random);
  check_items(checker, random);
  return checker.finish();
}
