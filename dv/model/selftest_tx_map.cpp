#include <cmath>
#include <complex>
#include <set>
#include <vector>

#include "nks_model.h"
#include "tx_selftest.h"

using namespace nks;
using nks::selftest::Checker;
using nks::selftest::Random;

namespace {

const int kWidths[] = {1, 2, 3, 4, 6, 8, 10, 12};

// Level powers and scale constants of the modulation chapter, typed in.
struct ScaleRow {
  int width, power;
  uint32_t a, b;
};

const ScaleRow kScales[] = {
    {1, 1, 2097152, 1482910},  {2, 2, 1482910, 1048576},  {3, 6, 856159, 605396},
    {4, 10, 663178, 468937},   {6, 42, 323598, 228818},   {8, 170, 160844, 113734},
    {10, 682, 80304, 56784},   {12, 2730, 40137, 28381},
};

int hamming(uint32_t a, uint32_t b) { return __builtin_popcount(a ^ b); }

void check_constants(Checker &checker) {
  for (const ScaleRow &row : kScales) {
    checker.check(level_power(row.width) == row.power, "level power, width " + std::to_string(row.width));
    checker.check(scale_a(row.width) == row.a && scale_b(row.width) == row.b,
                  "scale constants, width " + std::to_string(row.width));

    // The stated powers are the mean of the levels over every pattern.
    double sum = 0;
    for (uint32_t bits = 0; bits < (1u << row.width); ++bits) {
      const Levels l = rail_levels(bits, row.width);
      sum += double(l.i) * l.i + double(l.q) * l.q;
    }
    checker.check(std::fabs(sum / (1u << row.width) - row.power) < 1e-9,
                  "mean level power equals P, width " + std::to_string(row.width));
  }
}

void check_levels(Checker &checker) {
  // Two Gray bits MSB first: 00, 01, 11, 10 give -3, -1, +1, +3.
  const int expected[4] = {-3, 3, -1, 1};  // index is c0 + 2*c1
  for (uint32_t bits = 0; bits < 4; ++bits) {
    checker.check(rail_levels(bits, 4).i == expected[bits], "16-QAM I rail Gray levels");
  }
  checker.check(rail_levels(0, 1).i == -1 && rail_levels(1, 1).i == 1 && rail_levels(1, 1).q == 0,
                "BPSK levels");
  checker.check(rail_levels(1, 2).i == 1 && rail_levels(1, 2).q == -1 && rail_levels(2, 2).q == 1,
                "QPSK takes c0 on I and c1 on Q");

  std::set<int> eight_i;
  std::set<int> eight_q;
  for (uint32_t bits = 0; bits < 8; ++bits) {
    eight_i.insert(rail_levels(bits, 3).i);
    eight_q.insert(rail_levels(bits, 3).q);
  }
  checker.check(eight_i == std::set<int>{-3, -1, 1, 3} && eight_q == std::set<int>{-1, 1}, "8-QAM is 4 x 2");

  // Every point distinct, and nearest neighbours on a rail differ in one bit.
  for (int width : kWidths) {
    const uint32_t count = 1u << width;
    std::set<std::pair<int, int>> points;
    bool gray = true;
    for (uint32_t a = 0; a < count; ++a) {
      const Levels la = rail_levels(a, width);
      points.insert({la.i, la.q});
      for (uint32_t b = 0; b < count; ++b) {
        const Levels lb = rail_levels(b, width);
        const bool neighbour = (la.q == lb.q && std::abs(la.i - lb.i) == 2) ||
                               (la.i == lb.i && std::abs(la.q - lb.q) == 2);
        if (neighbour) gray &= hamming(a, b) == 1;
      }
    }
    checker.check(points.size() == count, "constellation points distinct, width " + std::to_string(width));
    checker.check(gray, "Gray labelling, width " + std::to_string(width));
  }
}

void check_points(Checker &checker) {
  int largest = 0;
  for (int width : kWidths) {
    const uint32_t count = 1u << width;
    const double scale = 8192.0 / std::sqrt(double(level_power(width)));
    double worst = 0;
    for (int carrier = 0; carrier < 16 * 8; carrier += 1) {
      // Carriers 74.. cover every phase. Mean power over the points, per carrier.
      const int k = 74 + carrier * 7;
      double power = 0;
      for (uint32_t bits = 0; bits < count; ++bits) {
        const Levels l = rail_levels(bits, width);
        const Cint p = carrier_point(l, width, k);
        power += double(p.re) * p.re + double(p.im) * p.im;
        largest = std::max(largest, std::max(std::abs(p.re), std::abs(p.im)));
        const std::complex<double> ideal =
            std::complex<double>(l.i, l.q) * scale * std::polar(1.0, reference_phase(k) * M_PI / 4.0);
        worst = std::max(worst, std::abs(std::complex<double>(p.re, p.im) - ideal));
      }
      checker.check(std::fabs(power / count / 67108864.0 - 1.0) < 2e-4,
                    "unity average power within 2e-4, width " + std::to_string(width));
    }
    checker.check(worst <= 1.0, "point within 1 LSB of the exact rotated point, width " + std::to_string(width));
  }
  checker.check(largest == 13969, "largest rail value 13,969, got " + std::to_string(largest));

  // QPSK examples of the chapter.
  int even = -1;
  int odd = -1;
  for (int k = 74; k < 2048 && (even < 0 || odd < 0); ++k) {
    if (reference_phase(k) == 0) even = k;
    if (reference_phase(k) == 1) odd = k;
  }
  const Cint qe = carrier_point(rail_levels(3, 2), 2, even);
  const Cint qo = carrier_point(rail_levels(3, 2), 2, odd);
  checker.check(qe.re == 5793 && qe.im == 5793, "QPSK at even phase");
  checker.check(qo.re == 0 && qo.im == 8192, "QPSK at odd phase");
}

void check_reference_phase(Checker &checker) {
  for (int k = 0; k < 2048; ++k) {
    const int phi = reference_phase(k);
    checker.check(phi >= 0 && phi < 8, "phase in range");
  }
  // On the preamble carriers 8m the phase is the chirp pi (m-10)^2 / 144
  // rounded to the nearest multiple of pi/4.
  for (int m = 10; m <= 153; ++m) {
    const double chirp = (m - 10) * (m - 10) / 36.0;
    const int nearest = int(std::floor(chirp + 0.5)) % 8;
    checker.check(reference_phase(8 * m) == nearest, "preamble phase is the rounded chirp, m=" + std::to_string(m));
  }
}

void check_pn(Checker &checker) {
  PnGenerator pn;
  const Bits feedback = scramble(Bits(3000, 0));
  // r[1] starts at 1, then holds the feedback bits in turn.
  bool same = pn.next() == 1;
  for (int n = 0; n + 1 < 2500; ++n) same &= pn.next() == feedback[n];
  checker.check(same, "PN fill is the scrambler sequence after an initial one");

  PnGenerator a;
  std::vector<int> seq;
  for (int n = 0; n < 2100; ++n) seq.push_back(a.next());
  bool period = true;
  for (int n = 0; n + 1023 < 2100; ++n) period &= seq[n] == seq[n + 1023];
  checker.check(period, "PN period 1023");
}

CarrierMask test_mask(Band band) {
  CarrierMask mask;
  mask.band = band;
  for (int k = 300; k < 340; ++k) mask.notched[k] = 1;
  for (int k = 1500; k < 1510; ++k) mask.notched[k] = 1;
  mask.notched[74] = 1;
  return mask;
}

Cint pn_point(int bit, int carrier) { return carrier_point(rail_levels(uint32_t(bit), 1), 1, carrier); }

void check_symbol(Checker &checker, Random &random) {
  for (Band band : {Band::mhz30, Band::mhz50}) {
    const CarrierMask mask = test_mask(band);
    ToneMap map;
    for (int k = 0; k < kCarriers; ++k) map.code[k] = uint8_t(random.below(16));
    const Loading loading = payload_loading(map, mask);

    Bits item(loading.total * 2 + 5);
    for (auto &bit : item) bit = uint8_t(random.bit());
    size_t position = 0;
    PnGenerator pn;
    const std::vector<Cint> bins = map_symbol(item, position, loading, pn);
    checker.check(position == size_t(loading.total), "a symbol reads exactly its bits");

    // Walk the carriers independently and compare.
    PnGenerator ref;
    size_t read = 0;
    bool match = bins.size() == 4096;
    for (int k = 0; match && k < 4096; ++k) {
      const int last = band == Band::mhz50 ? 2047 : 1228;
      const bool used = k >= 74 && k <= last && !mask.notched[k];
      if (!used) {
        match &= bins[k] == Cint{};
        continue;
      }
      const int code = map.code[k];
      const int width = code > 8 ? 0 : code == 0 ? 0 : code <= 4 ? code : 2 * code - 4;
      if (width == 0) {
        match &= bins[k] == pn_point(ref.next(), k);
        continue;
      }
      uint32_t bits = 0;
      for (int j = 0; j < width; ++j) bits |= uint32_t(item[read++]) << j;
      match &= bins[k] == carrier_point(rail_levels(bits, width), width, k);
    }
    checker.check(match, "symbol bins follow the carrier walk");

    // Pad: the item ends inside a carrier of the second symbol.
    size_t cut_position = 0;
    int cut_index = -1;
    for (size_t i = 0, bits = 0; i < loading.bits.size(); ++i) {
      if (loading.bits[i] >= 4 && bits > 200) {
        cut_index = int(i);
        cut_position = bits;
        break;
      }
      bits += loading.bits[i];
    }
    Bits short_item(loading.total + cut_position + 2, 1);
    PnGenerator pn2;
    size_t p2 = 0;
    map_symbol(short_item, p2, loading, pn2);
    const uint16_t pn_state = pn2.state();
    const std::vector<Cint> padded = map_symbol(short_item, p2, loading, pn2);
    const int cut_carrier = loading.carrier[cut_index];
    const int width = loading.bits[cut_index];
    checker.check(padded[cut_carrier] == carrier_point(rail_levels(3, width), width, cut_carrier),
                  "a cut carrier takes zeros for its missing bits");

    PnGenerator ref2;
    while (ref2.state() != pn_state) ref2.next();
    bool pad = true;
    for (size_t i = 0; i < loading.carrier.size(); ++i) {
      const int k = loading.carrier[i];
      if (int(i) < cut_index) {
        if (loading.bits[i] == 0) pad &= padded[k] == pn_point(ref2.next(), k);
      } else if (int(i) > cut_index) {
        pad &= padded[k] == pn_point(ref2.next(), k);
      }
    }
    checker.check(pad, "carriers after the end of the item are PN fill, generator running on");
  }
}

void check_totals(Checker &checker) {
  CarrierMask mask;
  mask.band = Band::mhz50;
  for (int k = 1000; k < 1100; ++k) mask.notched[k] = 1;
  ToneMap map;
  for (int k = 0; k < kCarriers; ++k) map.code[k] = uint8_t(k % 16);
  long bits = 0;
  int loaded = 0;
  for (int k = 74; k <= 2047; ++k) {
    if (k >= 1000 && k < 1100) continue;
    const int code = k % 16;
    static const int kBits[16] = {0, 1, 2, 3, 4, 6, 8, 10, 12, 0, 0, 0, 0, 0, 0, 0};
    bits += kBits[code];
    loaded += code >= 1 && code <= 8;
  }
  const MapTotals totals = map_totals(map, mask);
  checker.check(totals.bits_per_symbol == bits && totals.loaded_carriers == loaded && totals.reserved,
                "map totals over the used carriers");
  checker.check(totals.bits_per_symbol == payload_loading(map, mask).total, "totals agree with the loading");

  // All 1,974 carriers at 4096-QAM fit the 15-bit field.
  ToneMap top;
  top.code.fill(8);
  CarrierMask wide;
  wide.band = Band::mhz50;
  const MapTotals full = map_totals(top, wide);
  checker.check(full.bits_per_symbol == 23688 && full.loaded_carriers == 1974 && !full.reserved, "top mode totals");
}

void check_frame(Checker &checker, Random &random) {
  const CarrierMask mask = test_mask(Band::mhz30);
  const Loading fc_loading = qpsk_loading(mask);
  const int used = int(fc_loading.carrier.size());
  Bits fc_bits(2 * used);
  for (auto &bit : fc_bits) bit = uint8_t(random.bit());

  // Sound frame: every payload carrier PN, restarted at the first payload symbol.
  const auto sound = map_frame(fc_bits, Bits{}, fc_loading, sound_loading(mask), 3);
  checker.check(sound.size() == 4, "FC symbol plus three payload symbols");
  PnGenerator ref;
  bool pn_ok = true;
  for (int s = 1; s <= 3; ++s) {
    for (int k : fc_loading.carrier) pn_ok &= sound[s][k] == pn_point(ref.next(), k);
  }
  checker.check(pn_ok, "sound symbols are PN from all ones, running across symbols");

  // FC symbol: QPSK, even item bits on I and odd on Q.
  bool fc_ok = true;
  for (int i = 0; i < used; ++i) {
    const int k = fc_loading.carrier[i];
    const uint32_t bits = uint32_t(fc_bits[2 * i]) | uint32_t(fc_bits[2 * i + 1]) << 1;
    fc_ok &= sound[0][k] == carrier_point(rail_levels(bits, 2), 2, k);
  }
  checker.check(fc_ok, "FC symbol carries the FC item");

  // Underrun in payload symbol 1 at used carrier 100: later carriers and
  // later symbols are PN, earlier carriers keep their data.
  Bits payload(used * 2 * 3);
  for (auto &bit : payload) bit = uint8_t(random.bit());
  const auto clean = map_frame(fc_bits, payload, fc_loading, fc_loading, 3);
  const auto late = map_frame(fc_bits, payload, fc_loading, fc_loading, 3, Underrun{2, 100});
  bool kept = true;
  for (int i = 0; i < 100; ++i) kept &= late[2][fc_loading.carrier[i]] == clean[2][fc_loading.carrier[i]];
  kept &= late[1] == clean[1];
  checker.check(kept, "carriers before the underrun keep their data");
  PnGenerator ref3;
  bool pn_after = true;
  for (int i = 100; i < used; ++i) pn_after &= late[2][fc_loading.carrier[i]] == pn_point(ref3.next(), fc_loading.carrier[i]);
  for (int k : fc_loading.carrier) pn_after &= late[3][k] == pn_point(ref3.next(), k);
  checker.check(pn_after, "underrun carriers and later symbols are PN");
}

}  // namespace

int main(int argc, char **argv) {
  Checker checker("selftest_tx_map");
  Random random(nks::selftest::seed_from_args(argc, argv));
  check_constants(checker);
  check_levels(checker);
  check_points(checker);
  check_reference_phase(checker);
  check_pn(checker);
  check_symbol(checker, random);
  check_totals(checker);
  check_frame(checker, random);
  return checker.finish();
}
