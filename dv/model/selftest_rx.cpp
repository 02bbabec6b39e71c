#include <algorithm>
#include <cmath>
#include <string>
#include <vector>

#include "float_model.h"
#include "nks_model.h"
#include "rx_geometry.h"
#include "rx_trellis.h"
#include "tx_selftest.h"

using namespace nks;
using nks::selftest::Checker;
using nks::selftest::Random;

namespace {

struct Format {
  PbSize size;
  CodeRate rate;
  const char *name;
};

const Format kFormats[] = {
    {PbSize::fc, CodeRate::half, "FC"},
    {PbSize::small, CodeRate::half, "136 1/2"},
    {PbSize::small, CodeRate::r16_21, "136 16/21"},
    {PbSize::small, CodeRate::r8_9, "136 8/9"},
    {PbSize::large, CodeRate::half, "520 1/2"},
    {PbSize::large, CodeRate::r16_21, "520 16/21"},
    {PbSize::large, CodeRate::r8_9, "520 8/9"},
};

Bits random_bits(Random &random, int count) {
  Bits bits(count);
  for (auto &bit : bits) bit = uint8_t(random.bit());
  return bits;
}

std::vector<int32_t> hard_llrs(const Bits &bits, int magnitude) {
  std::vector<int32_t> llrs(bits.size());
  for (size_t k = 0; k < bits.size(); ++k) llrs[k] = bits[k] ? -magnitude : magnitude;
  return llrs;
}

rx::BlockLlrs buffer_rows(const std::vector<rx::RowBeat> &rows, PbSize size, CodeRate rate,
                          const rx::RxConfig &config) {
  rx::InputBuffer buffer(size, rate, config);
  for (const rx::RowBeat &row : rows) buffer.write(row);
  return buffer.llrs();
}

// Kept parity index k to its parity-sequence position, from the puncturing rule.
std::vector<int> kept_positions(int symbols, CodeRate rate) {
  std::vector<int> positions;
  for (int p = 0; p < 2 * symbols; ++p) {
    if (parity_kept(rate, p)) positions.push_back(p);
  }
  return positions;
}

// TRELLIS

void check_trellis(Checker &check) {
  const rx::Trellis &t = rx::trellis_table();
  for (int s = 0; s < rx::kStates; ++s) {
    for (int ab = 0; ab < 4; ++ab) {
      int state = s;
      int parity = rsc_step(state, ab >> 1, ab & 1);
      check.check(t.next[s][ab] == state && t.parity[s][ab] == parity,
                  "trellis step of state " + std::to_string(s) + " input " + std::to_string(ab));
      check.check(t.next[t.previous[s][ab]][ab] == s, "unique predecessor of state " + std::to_string(s));
    }
  }
}

// DEINTERLEAVER

// Stream values are coded-bit indices plus one, so every stored LLR names its
// source bit. The transmit model's interleaver map gives the expected place.
void check_deinterleaver(Checker &check) {
  rx::RxConfig wide;
  wide.llr_acc_width = 16;
  for (const Format &f : kFormats) {
    const rx::Geometry &g = rx::block_geometry(f.size, f.rate);
    std::vector<int32_t> stream(g.coded_bits);
    for (int t = 0; t < g.coded_bits; ++t) stream[t] = t + 1;

    std::vector<rx::RowBeat> rows;
    if (f.size == PbSize::fc) {
      std::vector<int32_t> fc_llrs;
      for (int i = 0; i < 128; ++i) {
        fc_llrs.push_back(stream[i]);
        fc_llrs.push_back(stream[i + 128]);
      }
      rows = rx::fc_rows(fc_llrs, wide);
    } else {
      rx::FrameFormat format{f.size, f.rate, Robo::off, 1, 917};
      rows = rx::payload_rows(stream, format, wide);
    }
    check.check(int(rows.size()) == g.info_rows + g.parity_rows, std::string(f.name) + " row count");
    check.check(rows.back().last && !rows.back().fail, std::string(f.name) + " last row flags");
    rx::BlockLlrs llrs = buffer_rows(rows, f.size, f.rate, wide);

    std::vector<uint32_t> map = channel_interleaver_map(f.size, f.rate);
    std::vector<int> kept = kept_positions(g.symbols, f.rate);
    std::vector<int32_t> expect_a(g.symbols, 0), expect_b(g.symbols, 0);
    std::vector<int32_t> expect_1(g.symbols, 0), expect_2(g.symbols, 0);
    for (int t = 0; t < g.coded_bits; ++t) {
      int source = int(map[t]);
      if (source < g.info_bits) {
        ((source & 1) ? expect_b : expect_a)[source / 2] = t + 1;
      } else {
        int position = kept[source - g.info_bits];
        ((position & 1) ? expect_2 : expect_1)[position / 2] = t + 1;
      }
    }
    int wrong = 0;
    for (int i = 0; i < g.symbols; ++i) {
      wrong += llrs.la[i] != expect_a[i];
      wrong += llrs.lb[i] != expect_b[i];
      wrong += llrs.l1[i] != expect_1[i];
      wrong += llrs.l2[i] != expect_2[i];
    }
    check.check(wrong == 0, std::string(f.name) + " deinterleaver inverts the channel interleaver, " +
                                std::to_string(wrong) + " misplaced");
  }
}

// ROBO copies accumulate onto the right rows, checked with the transmit
// model's copier on random blocks and against its start bits.
void check_robo(Checker &check, Random &random) {
  const Robo modes[] = {Robo::mini, Robo::standard, Robo::high_speed};
  const int carriers[] = {128, 917, 1088, 1155, 1974};
  for (Robo robo : modes) {
    for (int used : carriers) {
      PbSize size = robo == Robo::mini ? PbSize::small : PbSize::large;
      const rx::Geometry &g = rx::block_geometry(size, CodeRate::half);
      int copies = rx::robo_copy_count(robo);
      for (int k = 0; k < copies; ++k) {
        check.check(rx::robo_start_bit(k, copies, g.coded_bits, used) ==
                        robo_start(k, copies, g.coded_bits, used),
                    "ROBO start bit matches the copier");
      }
      Bits interleaved = random_bits(random, g.coded_bits);
      Bits stream_bits = robo_copy(interleaved, robo, used);
      std::vector<int32_t> stream = hard_llrs(stream_bits, 3);
      stream.insert(stream.end(), 40, 5);  // PN fill after the frame's PB
      rx::FrameFormat format{PbSize::none, CodeRate::r8_9, robo, 1, used};
      std::vector<rx::RowBeat> rows = rx::payload_rows(stream, format);
      check.check(int(rows.size()) == copies * (g.info_rows + g.parity_rows), "ROBO row count");
      int first_copy_writes = 0;
      for (const rx::RowBeat &row : rows) first_copy_writes += !row.accumulate;
      check.check(first_copy_writes == g.info_rows + g.parity_rows, "ROBO copy 0 writes every row once");
      rx::BlockLlrs llrs = buffer_rows(rows, size, CodeRate::half, rx::RxConfig{});

      std::vector<uint32_t> map = channel_interleaver_map(size, CodeRate::half);
      int wrong = 0;
      for (int t = 0; t < g.coded_bits; ++t) {
        int source = int(map[t]);
        int32_t expect = interleaved[t] ? -3 * copies : 3 * copies;
        int32_t got;
        if (source < g.info_bits) {
          got = ((source & 1) ? llrs.lb : llrs.la)[source / 2];
        } else {
          int position = source - g.info_bits;
          got = ((position & 1) ? llrs.l2 : llrs.l1)[position / 2];
        }
        wrong += got != expect;
      }
      check.check(wrong == 0, "ROBO copies combine on " + std::to_string(used) + " carriers, mode " +
                                  std::to_string(int(robo)));
    }
  }
}

void check_short_frame(Checker &check) {
  const rx::Geometry &g = rx::block_geometry(PbSize::small, CodeRate::r16_21);
  std::vector<int32_t> stream(g.coded_bits + 4 * 10 + 3, 1);
  rx::FrameFormat format{PbSize::small, CodeRate::r16_21, Robo::off, 3, 917};
  std::vector<rx::RowBeat> rows = rx::payload_rows(stream, format);
  int total = g.info_rows + g.parity_rows;
  bool ok = int(rows.size()) == total + 10 + 2;
  ok = ok && rows[total - 1].last && !rows[total - 1].fail && rows[total - 1].pb_idx == 0;
  ok = ok && !rows[total + 9].last && rows[total + 9].pb_idx == 1;
  ok = ok && rows[total + 10].last && rows[total + 10].fail && rows[total + 10].pb_idx == 1;
  ok = ok && rows[total + 11].last && rows[total + 11].fail && rows[total + 11].pb_idx == 2 &&
       rows[total + 11].pb_last;
  check.check(ok, "incomplete PBs end with one fail beat each");
}

// DEMAPPER

// Equalized point of a constellation at unity power, from the modulation
// rules, on the demapper's input scale.
rx::Carrier ideal_point(int code, uint32_t bits, int eq_width) {
  static const int kRailI[9] = {0, 1, 1, 2, 2, 3, 4, 5, 6};
  static const int kRailQ[9] = {0, 0, 1, 1, 2, 3, 4, 5, 6};
  static const double kPower[9] = {0, 1, 2, 6, 10, 42, 170, 682, 2730};
  auto level = [](uint32_t gray, int count) {
    int binary = 0, value = 0;
    for (int j = 0; j < count; ++j) {
      binary ^= (gray >> j) & 1;
      value = (value << 1) | binary;
    }
    return 2 * value - ((1 << count) - 1);
  };
  int li = level(bits, kRailI[code]);
  int lq = kRailQ[code] ? level(bits >> kRailI[code], kRailQ[code]) : 0;
  double scale = std::ldexp(1.0, eq_width - 3) / std::sqrt(kPower[code]);
  rx::Carrier c;
  c.i = int32_t(std::lround(li * scale));
  c.q = int32_t(std::lround(lq * scale));
  c.code = uint8_t(code);
  return c;
}

void check_demapper(Checker &check, Random &random) {
  rx::RxConfig config;
  static const int kBits[9] = {0, 1, 2, 3, 4, 6, 8, 10, 12};
  for (int code = 1; code <= 8; ++code) {
    int n = kBits[code];
    int wrong = 0;
    int far = 0;
    for (uint32_t value = 0; value < (1u << n); ++value) {
      rx::Carrier c = ideal_point(code, value, config.eq_width);
      c.weight = 0x60 + 16 * (n / 2);  // high enough that no LLR rounds to 0
      std::vector<int32_t> llrs = rx::demap_carrier(c, uint8_t(code), config);
      if (int(llrs.size()) != n) {
        ++wrong;
        continue;
      }
      for (int k = 0; k < n; ++k) wrong += llrs[k] == 0 || ((llrs[k] < 0) != bool((value >> k) & 1));
    }
    check.check(wrong == 0, "LLR signs match noiseless " + std::to_string(n) + "-bit points");

    // The same with the transmit model's mapper on a carrier of reference
    // phase 0, scaled from its 8,192 to the demapper's 2^(eq_width-3).
    int mapper_wrong = 0;
    for (uint32_t value = 0; value < (1u << n); ++value) {
      Cint point = carrier_point(rail_levels(value, n), n, 80);
      rx::Carrier c;
      c.i = int32_t(std::lround(std::ldexp(double(point.re), config.eq_width - 16)));
      c.q = int32_t(std::lround(std::ldexp(double(point.im), config.eq_width - 16)));
      c.weight = 0x60 + 16 * (n / 2);
      std::vector<int32_t> llrs = rx::demap_carrier(c, uint8_t(code), config);
      for (int k = 0; k < n; ++k) mapper_wrong += llrs[k] == 0 || ((llrs[k] < 0) != bool((value >> k) & 1));
    }
    check.check(reference_phase(80) == 0 && mapper_wrong == 0,
                "LLR signs match the mapper's " + std::to_string(n) + "-bit points");

    // Against the real-valued piecewise-linear LLR, and in sign against the
    // exact max-log LLR of the double model, on random points.
    static const int kRailI[9] = {0, 1, 1, 2, 2, 3, 4, 5, 6};
    static const double kPower[9] = {0, 1, 2, 6, 10, 42, 170, 682, 2730};
    for (int trial = 0; trial < 2000; ++trial) {
      rx::Carrier c;
      int range = 1 << (config.eq_width - 2);
      c.i = int32_t(random.below(2 * range)) - range;
      c.q = int32_t(random.below(2 * range)) - range;
      c.weight = 0x10 + random.below(0x60);
      std::vector<int32_t> llrs = rx::demap_carrier(c, uint8_t(code), config);
      double scale = std::ldexp(1.0, config.eq_width - 3);
      double snr = (16.0 + (c.weight & 15)) * std::ldexp(1.0, int(c.weight >> 4)) / 128.0;
      std::vector<double> exact = flt::demap_carrier({c.i / scale, c.q / scale}, code, 1.0 / snr);
      std::vector<double> linear;
      for (int rail = 0; rail < 2; ++rail) {
        int bits = rail == 0 ? kRailI[code] : n - kRailI[code];
        double d = -(rail == 0 ? c.i : c.q) / scale * std::sqrt(kPower[code]);
        for (int k = 0; k < bits; ++k) {
          if (k > 0) d = std::fabs(d) - std::ldexp(1.0, bits - k);
          linear.push_back(8.0 * d * snr / kPower[code]);
        }
      }
      for (int k = 0; k < n; ++k) {
        double target = std::clamp(linear[k], -31.0, 31.0);
        far += std::fabs(llrs[k] - target) > 1.0 + 0.01 * std::fabs(target);
        far += std::fabs(2.0 * exact[k]) > 1.0 && llrs[k] != 0 && (llrs[k] > 0) != (exact[k] > 0);
      }
    }
    check.check(far == 0, "fixed-point LLRs follow the max-log LLRs for " + std::to_string(n) +
                              " bits, " + std::to_string(far) + " off");
  }

  // Erasures, zero weight and unloaded carriers.
  std::vector<rx::Carrier> symbol;
  for (int k = 0; k < 40; ++k) {
    rx::Carrier c = ideal_point(1 + k % 8, random.next(), config.eq_width);
    c.code = uint8_t(k % 10 == 9 ? 0 : k % 10 == 8 ? 12 : c.code);
    c.weight = 0x50;
    symbol.push_back(c);
  }
  std::vector<int32_t> normal = rx::demap_symbol(symbol, false, false, config);
  std::vector<int32_t> erased = rx::demap_symbol(symbol, false, true, config);
  int expected_count = 0;
  for (const rx::Carrier &c : symbol) expected_count += c.code <= 8 ? kBits[c.code] : 0;
  check.check(int(normal.size()) == expected_count, "unloaded and reserved carriers give no LLRs");
  check.check(erased.size() == normal.size() &&
                  std::all_of(erased.begin(), erased.end(), [](int32_t v) { return v == 0; }),
              "an erased symbol gives zero LLRs in place");
  std::vector<int32_t> qpsk = rx::demap_symbol(symbol, true, false, config);
  check.check(qpsk.size() == 2 * symbol.size(), "QPSK symbols load two bits on every carrier");
  rx::Carrier silent = ideal_point(8, 0xabc, config.eq_width);
  silent.weight = 0;
  std::vector<int32_t> none = rx::demap_carrier(silent, 8, config);
  check.check(none.size() == 12 && std::all_of(none.begin(), none.end(), [](int32_t v) { return v == 0; }),
              "weight 0 gives zero LLRs");
}

// DECODER

void check_noiseless_decode(Checker &check, Random &random) {
  for (const Format &f : kFormats) {
    int host_bits = f.size == PbSize::fc ? 104 : f.size == PbSize::small ? 1056 : 4128;
    for (int trial = 0; trial < 3; ++trial) {
      Bits host = random_bits(random, host_bits);
      Bits coded = encode_block(host, f.size, f.rate);
      std::vector<rx::RowBeat> rows;
      if (f.size == PbSize::fc) {
        int used = 128 + int(random.below(1847));
        rows = rx::fc_rows(hard_llrs(fc_copy(coded, used), 31));
      } else {
        rx::FrameFormat format{f.size, f.rate, Robo::off, 1, 917};
        rows = rx::payload_rows(hard_llrs(coded, 31), format);
      }
      rx::BlockLlrs llrs = buffer_rows(rows, f.size, f.rate, rx::RxConfig{});
      bool fc = f.size == PbSize::fc;
      rx::DecodeResult result = rx::turbo_decode_crc(llrs, 8, fc);
      Bits body = fc ? Bits(result.bits.begin(), result.bits.begin() + 104)
                     : rx::descramble(result.bits);
      body.resize(host_bits);
      check.check(result.passed && result.iterations == 1 && body == host,
                  std::string(f.name) + " noiseless block decodes in one iteration");
    }
  }
}

// The double chain decodes noiseless blocks too, and at a high SNR both
// decoders return the transmitted block.
void check_double_chain(Checker &check, Random &random) {
  for (const Format &f : kFormats) {
    if (f.size == PbSize::fc) continue;
    Bits host = random_bits(random, f.size == PbSize::small ? 1056 : 4128);
    Bits coded = encode_block(host, f.size, f.rate);
    std::vector<double> soft(coded.size());
    for (size_t k = 0; k < coded.size(); ++k) soft[k] = coded[k] ? -2.0 : 2.0;
    std::vector<flt::BlockLlrs> blocks = flt::deinterleave(soft, f.size, f.rate, Robo::off, 1, 917);
    flt::DecodeResult result =
        flt::turbo_decode(blocks.at(0), 4, [](const Bits &d) { return rx::stream_passes(d, false); });
    Bits body = rx::descramble(result.bits);
    body.resize(host.size());
    check.check(blocks.size() == 1 && result.passed && result.iterations == 1 && body == host,
                std::string(f.name) + " noiseless block decodes in the double chain");
  }
  Bits fc_host = random_bits(random, 104);
  Bits fc_coded = encode_block(fc_host, PbSize::fc, CodeRate::half);
  Bits fc_air = fc_copy(fc_coded, 300);
  std::vector<double> fc_soft(fc_air.size());
  for (size_t k = 0; k < fc_air.size(); ++k) fc_soft[k] = fc_air[k] ? -1.0 : 1.0;
  flt::DecodeResult fc = flt::turbo_decode(flt::fc_block_llrs(fc_soft), 4,
                                           [](const Bits &d) { return rx::stream_passes(d, true); });
  check.check(fc.passed && Bits(fc.bits.begin(), fc.bits.begin() + 104) == fc_host,
              "noiseless FC decodes in the double chain");
}

// Whole payload items of the transmit model, several PBs a frame, in every
// format and ROBO mode, come back exact.
void check_noiseless_frames(Checker &check, Random &random) {
  struct Case {
    PbSize size;
    CodeRate rate;
    Robo robo;
  };
  const Case cases[] = {
      {PbSize::small, CodeRate::half, Robo::off},   {PbSize::small, CodeRate::r16_21, Robo::off},
      {PbSize::small, CodeRate::r8_9, Robo::off},   {PbSize::large, CodeRate::half, Robo::off},
      {PbSize::large, CodeRate::r16_21, Robo::off}, {PbSize::large, CodeRate::r8_9, Robo::off},
      {PbSize::small, CodeRate::half, Robo::mini},  {PbSize::large, CodeRate::half, Robo::standard},
      {PbSize::large, CodeRate::half, Robo::high_speed},
  };
  for (const Case &c : cases) {
    int used = 128 + int(random.below(1847));
    int count = 1 + int(random.below(3));
    int host_bits = c.size == PbSize::small ? 1056 : 4128;
    std::vector<Bits> pbs;
    for (int k = 0; k < count; ++k) pbs.push_back(random_bits(random, host_bits));
    Bits item = payload_item(pbs, c.size, c.rate, c.robo, used);
    std::vector<int32_t> stream = hard_llrs(item, 31);  // ROBO copies saturate the buffer
    stream.insert(stream.end(), 2 * used, 31);  // a symbol of PN fill
    rx::FrameFormat format{c.size, c.rate, c.robo, count, used};
    std::vector<rx::RowBeat> rows = rx::payload_rows(stream, format);
    bool exact = true;
    size_t next = 0;
    for (int k = 0; k < count; ++k) {
      rx::InputBuffer buffer(rx::block_size(format), rx::block_rate(format));
      while (next < rows.size()) {
        const rx::RowBeat &row = rows[next++];
        exact = exact && row.pb_idx == k && !row.fail && row.pb_last == (k + 1 == count);
        buffer.write(row);
        if (row.last) break;
      }
      rx::DecodeResult result = rx::turbo_decode_crc(buffer.llrs(), 4, false);
      Bits body = rx::descramble(result.bits);
      body.resize(host_bits);
      exact = exact && result.passed && result.iterations == 1 && body == pbs[k];
    }
    exact = exact && next == rows.size();
    check.check(exact, "noiseless frame of " + std::to_string(count) + " PBs, size " +
                           std::to_string(int(c.size)) + " rate " + std::to_string(int(c.rate)) +
                           " ROBO " + std::to_string(int(c.robo)) + " on " + std::to_string(used) +
                           " carriers");
  }
}

void check_iteration_control(Checker &check, Random &random) {
  Bits host = random_bits(random, 1056);
  Bits coded = encode_block(host, PbSize::small, CodeRate::r8_9);
  std::vector<int32_t> stream = hard_llrs(coded, 4);
  for (auto &llr : stream) llr = random.below(3) == 0 ? -llr : llr;
  rx::FrameFormat format{PbSize::small, CodeRate::r8_9, Robo::off, 1, 917};
  rx::BlockLlrs llrs = buffer_rows(rx::payload_rows(stream, format), PbSize::small, CodeRate::r8_9,
                                   rx::RxConfig{});
  auto never = [](const Bits &) { return false; };
  const int limits[][2] = {{0, 1}, {1, 1}, {5, 5}, {16, 16}, {31, 16}};
  for (const auto &limit : limits) {
    rx::DecodeResult r = rx::turbo_decode(llrs, limit[0], never);
    check.check(r.iterations == limit[1] && int(r.streams.size()) == limit[1] && !r.passed &&
                    r.bits == r.streams.back(),
                "iteration limit " + std::to_string(limit[0]) + " runs " + std::to_string(limit[1]));
  }
  // The decoder corrects a weak, error-laden rate 1/2 block.
  Bits host_half = random_bits(random, 1056);
  Bits coded_half = encode_block(host_half, PbSize::small, CodeRate::half);
  std::vector<int32_t> noisy = hard_llrs(coded_half, 4);
  int flipped = 0;
  for (auto &llr : noisy) {
    if (random.below(100) < 4) {
      llr = -llr;
      ++flipped;
    }
  }
  rx::FrameFormat half_format{PbSize::small, CodeRate::half, Robo::off, 1, 917};
  rx::BlockLlrs half_llrs = buffer_rows(rx::payload_rows(noisy, half_format), PbSize::small,
                                        CodeRate::half, rx::RxConfig{});
  rx::DecodeResult corrected = rx::turbo_decode_crc(half_llrs, 8, false);
  Bits corrected_body = rx::descramble(corrected.bits);
  corrected_body.resize(1056);
  check.check(flipped > 40 && corrected.passed && corrected_body == host_half,
              "a rate 1/2 block with " + std::to_string(flipped) + " flipped LLRs decodes in " +
                  std::to_string(corrected.iterations) + " iterations");

  rx::DecodeTrace trace;
  rx::DecodeResult traced = rx::turbo_decode(llrs, 3, never, rx::RxConfig{}, &trace);
  bool bounded = trace.extrinsic.size() == 5;
  for (const auto &half : trace.extrinsic) {
    for (const auto &x : half) {
      for (int32_t v : x) bounded = bounded && v >= -63 && v <= 63;
    }
  }
  check.check(traced.iterations == 3 && bounded, "five half-iterations of extrinsics within +/-63");

  int calls = 0;
  rx::DecodeResult third = rx::turbo_decode(llrs, 16, [&calls](const Bits &) { return ++calls == 3; });
  check.check(third.iterations == 3 && third.passed && calls == 3, "a passing verdict ends the block");

  // The first two iterations do not depend on the limit.
  rx::DecodeResult longer = rx::turbo_decode(llrs, 6, never);
  rx::DecodeResult shorter = rx::turbo_decode(llrs, 2, never);
  check.check(longer.streams[0] == shorter.streams[0] && longer.streams[1] == shorter.streams[1],
              "streams do not depend on the limit");

  // Mean LLR magnitude against the rounded mean.
  for (int symbols : {64, 544, 2080}) {
    rx::BlockLlrs block;
    block.symbols = symbols;
    block.la.resize(symbols);
    block.lb.resize(symbols);
    int64_t sum = 0;
    for (int i = 0; i < symbols; ++i) {
      block.la[i] = int32_t(random.below(255)) - 127;
      block.lb[i] = int32_t(random.below(255)) - 127;
      sum += std::abs(block.la[i]) + std::abs(block.lb[i]);
    }
    double mean = double(sum) / (2.0 * symbols);
    check.check(std::fabs(rx::mean_llr(block) - mean) <= 1.0, "mean LLR magnitude within one unit");
  }
}

// BACK END

void check_back_end(Checker &check, Random &random) {
  Bits host = random_bits(random, 1056);
  Bits block = scramble(crc32_append(host));
  check.check(rx::stream_passes(block, false), "checksum of a transmitted PB passes");
  Bits broken = block;
  broken[random.below(1088)] ^= 1;
  check.check(!rx::stream_passes(broken, false), "a flipped bit fails the checksum");
  std::vector<uint32_t> words = rx::body_words(block);
  std::vector<uint8_t> octets = octets_from_bits(host);
  bool same = words.size() == 33;
  for (int k = 0; k < 132 && same; ++k) same = ((words[k / 4] >> (8 * (k % 4))) & 0xff) == octets[k];
  check.check(same, "body words are the host octets");

  FcFields fields;
  fields.type = FrameType::data;
  fields.pb_size = PbSize::large;
  fields.rate = CodeRate::r16_21;
  fields.tone_map = 5;
  fields.pb_count = 7;
  fields.symbols = 12;
  fields.gi = 556;
  fields.response = true;
  fields.frame_id = 0x5a;
  Bits fc = fc_block(fields);
  rx::RxConfig config;
  config.status_fifo_depth = 10;
  config.body_buffer_pbs = 2;
  rx::BackEnd back(config);
  rx::BackEnd::FcOutcome first = back.fc_done(3, fc, {9, 4000, 917}, 8);
  const rx::FrameInfo &info = first.info;
  check.check(!info.fc_fail && !info.refused && info.pb_size == PbSize::large &&
                  info.rate == CodeRate::r16_21 && info.pb_count == 7 && info.sym_count == 12 &&
                  info.gi == 556 && info.resp_req && info.tone_map == 5 && info.map_slot == 9 &&
                  info.bits_per_sym == 4000 && info.frame_id == 3,
              "FC fields parse into the frame token");
  check.check(first.record.size() == 5 && first.record[0] == (1u | 1u << 4 | 1u << 5),
              "FC record of an admitted frame");
  rx::BackEnd::FcOutcome second = back.fc_done(4, fc, {9, 4000, 917}, 8);
  check.check(second.info.refused && second.missed && second.record[0] == (1u | 1u << 4 | 1u << 6),
              "a frame without status room is missed");
  Bits bad_fc = fc;
  bad_fc[7] ^= 1;
  rx::BackEnd::FcOutcome failed = back.fc_done(5, bad_fc, {9, 4000, 917}, 8);
  check.check(failed.info.fc_fail && failed.record.size() == 1 && failed.record[0] == 1,
              "a failed FC gives a one-word record");

  // Two body slots and a host that takes nothing: the third PB is dropped.
  for (int pb = 0; pb < 3; ++pb) {
    back.pb_stream(3, pb, broken);
    back.pb_stream(3, pb, block);
  }
  rx::BackEnd::Record r0 = back.pb_done(3, 0, false, 2, 17);
  rx::BackEnd::Record r1 = back.pb_done(3, 1, false, 2, 17);
  rx::BackEnd::Record r2 = back.pb_done(3, 2, false, 2, 17);
  check.check(r0.status == rx::status_word(0x5a, 0, rx::PbResult::pass, 2, 17) && r0.body == words,
              "a stored passing PB has its body and a pass record");
  check.check(r2.status == rx::status_word(0x5a, 2, rx::PbResult::dropped, 0, 17) && r2.body.empty(),
              "a PB with no body slot is dropped");
  back.host_took();
  back.pb_stream(3, 3, broken);
  rx::BackEnd::Record r3 = back.pb_done(3, 3, false, 8, 4);
  check.check(r3.status == rx::status_word(0x5a, 3, rx::PbResult::fail, 8, 4) && r3.body.size() == 33,
              "a freed slot takes the next PB");
  rx::BackEnd::Record r4 = back.pb_done(3, 4, true, 3, 9);
  check.check(r4.status == rx::status_word(0x5a, 4, rx::PbResult::short_pb, 0, 0), "a short PB record");
  check.check(rx::status_word(0xab, 0x1f, rx::PbResult::short_pb, 16, 255) ==
                  (0xabu | 0x1fu << 8 | 3u << 13 | 16u << 15 | 255u << 20),
              "status beat layout");
  (void)r1;

  // Records leave as the host takes them, which makes room for new frames.
  rx::BackEnd fifo(config);
  FcFields small = fields;
  small.pb_count = 6;
  Bits six = fc_block(small);
  check.check(!fifo.fc_done(1, six, {0, 4000, 917}, 4).info.refused, "first frame of 6 admitted");
  check.check(fifo.fc_done(2, six, {0, 4000, 917}, 4).info.refused, "second frame of 6 missed");
  for (int pb = 0; pb < 6; ++pb) fifo.pb_done(1, pb, true, 0, 0);
  check.check(fifo.occupancy() == 6 && fifo.reserved() == 0, "six records wait for the host");
  check.check(fifo.fc_done(3, six, {0, 4000, 917}, 4).info.refused, "no room while records wait");
  for (int pb = 0; pb < 2; ++pb) fifo.host_took();
  check.check(!fifo.fc_done(4, six, {0, 4000, 917}, 4).info.refused, "room again once the host reads");

  // Undecodable fields are refused without counting as missed.
  FcFields odd = fields;
  odd.pb_size = PbSize::none;
  rx::BackEnd::FcOutcome bad = fifo.fc_done(5, fc_block(odd), {0, 4000, 917}, 4);
  check.check(bad.info.refused && bad.info.fields_bad && !bad.missed && bad.record[0] == (1u | 1u << 4),
              "a data frame without a PB size is refused, not missed");

  // A sound frame is admitted and carries no bits per symbol.
  FcFields sound;
  sound.type = FrameType::sound;
  sound.symbols = 4;
  rx::BackEnd::FcOutcome heard = fifo.fc_done(6, fc_block(sound), {2, 4000, 917}, 4);
  check.check(!heard.info.refused && heard.info.bits_per_sym == 0 && heard.record[0] == (1u | 1u << 4 | 1u << 5),
              "a sound frame is admitted");

  // A ROBO frame takes its mode's size and rate 1/2, and twice the used carriers.
  FcFields robo = fields;
  robo.robo = Robo::mini;
  robo.pb_size = PbSize::small;
  robo.rate = CodeRate::half;
  robo.pb_count = 1;
  rx::BackEnd::FcOutcome mini = fifo.fc_done(7, fc_block(robo), {2, 4000, 917}, 4);
  check.check(mini.info.robo == Robo::mini && mini.info.pb_size == PbSize::small &&
                  mini.info.rate == CodeRate::half && mini.info.bits_per_sym == 1834,
              "a MINI-ROBO frame token");
}

// WHOLE CHAIN

rx::Carrier carrier_of(const Bits &item, size_t &position, int code, int eq_width) {
  static const int kBits[9] = {0, 1, 2, 3, 4, 6, 8, 10, 12};
  int n = code <= 8 ? kBits[code] : 0;
  uint32_t bits = 0;
  for (int b = 0; b < n; ++b, ++position) {
    if (position < item.size()) bits |= uint32_t(item[position]) << b;
  }
  rx::Carrier c;
  if (n > 0) c = ideal_point(code, bits, eq_width);
  c.code = uint8_t(code);
  c.weight = 0xf0;  // every noiseless 4096-QAM bit well away from 0
  return c;
}

// Frames built from the transmit model's FC and payload items on a random
// map and mask come back through the whole receive model exact, and a frame
// cut short reports its missing PBs as short.
void check_chain(Checker &check, Random &random) {
  for (int trial = 0; trial < 6; ++trial) {
    CarrierMask mask;
    mask.band = trial % 2 ? Band::mhz50 : Band::mhz30;
    for (int k = 0; k < kCarriers; ++k) mask.notched[k] = random.below(5) == 0;
    ToneMap map;
    for (int k = 0; k < kCarriers; ++k) map.code[k] = uint8_t(random.below(11) == 0 ? 9 + random.below(7) : random.below(9));
    std::vector<int> used = used_carriers(mask);
    int count = int(used.size());

    FcFields fields;
    fields.robo = trial < 3 ? Robo::off : Robo(1 + trial % 3);
    fields.pb_size = fields.robo == Robo::off ? PbSize(1 + random.below(2)) : robo_pb_size(fields.robo);
    fields.rate = fields.robo == Robo::off ? CodeRate(random.below(3)) : CodeRate::half;
    fields.pb_count = 1 + int(random.below(3));
    fields.tone_map = 4;
    fields.frame_id = 0x21;
    Loading loading = fields.robo == Robo::off ? payload_loading(map, mask) : qpsk_loading(mask);
    int coded = pb_coded_bits(fields.pb_size, fields.rate, fields.robo);
    fields.symbols = symbol_count(fields.pb_count, coded, loading.total);
    std::vector<Bits> pbs;
    for (int k = 0; k < fields.pb_count; ++k) {
      pbs.push_back(random_bits(random, fields.pb_size == PbSize::small ? 1056 : 4128));
    }
    Bits fc_bits = fc_item(fc_block(fields), count);
    Bits item = payload_item(pbs, fields.pb_size, fields.rate, fields.robo, count);

    rx::RxSymbol fc_symbol;
    size_t position = 0;
    for (int k = 0; k < count; ++k) fc_symbol.carriers.push_back(carrier_of(fc_bits, position, 2, 14));
    std::vector<rx::RxSymbol> symbols(fields.symbols);
    position = 0;
    for (auto &symbol : symbols) {
      for (int k = 0; k < count; ++k) {
        int code = fields.robo == Robo::off ? map.code[used[k]] : 2;
        symbol.carriers.push_back(carrier_of(item, position, code, 14));
      }
    }

    rx::RxConfig config;
    rx::BackEnd back(config);
    rx::MapInfo info{3, loading.total, count};
    rx::RxFrame frame = rx::receive_frame(back, 7, fc_symbol, symbols, info, 8, 4, config);
    bool exact = !frame.fc.info.refused && frame.fc_decode.passed &&
                 int(frame.records.size()) == fields.pb_count;
    for (int k = 0; exact && k < fields.pb_count; ++k) {
      exact = frame.records[k].status == rx::status_word(0x21, k, rx::PbResult::pass, 1, frame.decodes[k].mean_llr) &&
              frame.records[k].body == rx::body_words(scramble(crc32_append(pbs[k])));
    }
    check.check(exact, "frame of " + std::to_string(fields.pb_count) + " PBs, ROBO " +
                           std::to_string(int(fields.robo)) + ", on " + std::to_string(count) +
                           " carriers through the whole receive model");

    // The same frame without its last symbol loses its last PB or more.
    symbols.pop_back();
    rx::BackEnd cut_back(config);
    rx::RxFrame cut = rx::receive_frame(cut_back, 8, fc_symbol, symbols, info, 8, 4, config);
    int last = fields.pb_count - 1;
    check.check(int(cut.records.size()) == fields.pb_count &&
                    cut.records[last].status == rx::status_word(0x21, last, rx::PbResult::short_pb, 0, 0),
                "a frame missing its last symbol reports a short PB");
  }
}

}  // namespace

int main(int argc, char **argv) {
  Random random(nks::selftest::seed_from_args(argc, argv));
  Checker check("selftest_rx");
  check_trellis(check);
  check_deinterleaver(check);
  check_robo(check, random);
  check_short_frame(check);
  check_demapper(check, random);
  check_noiseless_decode(check, random);
  check_noiseless_frames(check, random);
  check_double_chain(check, random);
  check_iteration_control(check, random);
  check_back_end(check, random);
  check_chain(check, random);
  return check.finish();
}
