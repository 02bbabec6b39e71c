#include <cmath>

#include "nks_model.h"
#include "tx_internal.h"

namespace nks {

// TABLES

std::vector<int32_t> window_table() {
  std::vector<int32_t> table(kRolloff);
  for (int t = 0; t < kRolloff; ++t) {
    table[t] = int32_t(std::lround(32768.0 * (0.5 - 0.5 * std::cos(M_PI * (t + 0.5) / kRolloff))));
  }
  return table;
}

// The builder's quarter-wave table: the SYNCP carrier amplitude 256 * sqrt(8)
// times cos(2 pi r / 512), with kCosFraction fractional bits.
static std::vector<int64_t> cos_quarter() {
  std::vector<int64_t> table(kShortSymbol / 4);
  for (int r = 0; r < kShortSymbol / 4; ++r) {
    table[r] = std::llround(256.0 * std::sqrt(8.0) * std::ldexp(1.0, kCosFraction) *
                            std::cos(2.0 * M_PI * r / kShortSymbol));
  }
  return table;
}

static int64_t cos_term(const std::vector<int64_t> &table, int phase) {
  const int quarter = kShortSymbol / 4;
  const int quadrant = (phase % kShortSymbol) / quarter;
  const int offset = phase % quarter;
  int64_t value = table[offset];
  if (quadrant % 2) value = offset == 0 ? 0 : table[quarter - offset];
  return quadrant == 1 || quadrant == 2 ? -value : value;
}

bool syncp_carrier_kept(const CarrierMask &mask, int m) { return !mask.notched.at(8 * m); }

std::vector<int32_t> syncp_period(const CarrierMask &mask) {
  static const std::vector<int64_t> table = cos_quarter();
  std::vector<int32_t> period(kShortSymbol);
  for (int n = 0; n < kShortSymbol; ++n) {
    int64_t sum = 0;
    for (int m = kFirstSyncpM; m <= kLastSyncpM; ++m) {
      if (!syncp_carrier_kept(mask, m)) continue;
      sum += cos_term(table, (m * n + 64 * reference_phase(8 * m)) % kShortSymbol);
    }
    const int64_t value = (sum + (int64_t(1) << (kCosFraction - 1))) >> kCosFraction;
    period[n] = saturate16(value);
  }
  return period;
}

std::vector<int32_t> syncp_table() { return syncp_period(CarrierMask{}); }

// IFFT OUTPUT

std::vector<int32_t> body_levels(const FftBlock &ifft_out) {
  std::vector<int32_t> u(kFftSize);
  const int e = ifft_out.exponent;
  for (int n = 0; n < kFftSize; ++n) {
    const int64_t y = ifft_out.x.at(n).re;
    const int64_t value = e >= -8 ? y * (int64_t(1) << (e + 8)) : (y + (int64_t(1) << (-e - 9))) >> (-e - 8);
    u[n] = saturate16(value);
  }
  return u;
}

// SEGMENTS

namespace {

struct Segment {
  int start;
  std::vector<int32_t> level;  // u of every extended sample
};

int32_t window_at(const std::vector<int32_t> &window, int j, int length) {
  if (j < kRolloff) return window[j];
  if (j >= length - kRolloff) return window[length - 1 - j];
  return 32768;
}

std::vector<int32_t> sum_segments(const std::vector<Segment> &segments, int length) {
  const std::vector<int32_t> window = window_table();
  std::vector<int64_t> sum(length, 0);
  std::vector<uint8_t> active(length, 0);
  for (const Segment &segment : segments) {
    const int extended = int(segment.level.size());
    for (int j = 0; j < extended; ++j) {
      const int n = segment.start + j;
      if (n < 0 || n >= length) model_fail("shape", "segment outside the PPDU");
      sum[n] += int64_t(segment.level[j]) * window_at(window, j, extended);
      if (++active[n] > 2) model_fail("shape", "more than two segments at one sample");
    }
  }
  std::vector<int32_t> dac(length);
  for (int n = 0; n < length; ++n) {
    const int64_t value = (sum[n] + (int64_t(1) << 18)) >> 19;
    dac[n] = int32_t(value > 2047 ? 2047 : value < -2048 ? -2048 : value);
  }
  return dac;
}

Segment syncp_segment(const std::vector<int32_t> &r, int start, int length) {
  Segment segment{start, std::vector<int32_t>(length)};
  for (int j = 0; j < length; ++j) segment.level[j] = r[(j + 256) % kShortSymbol];
  return segment;
}

}  // namespace

int fft_window_offset(int gi) { return gi >= 744 ? gi - kRampTail : (gi + kRampTail) / 2; }

int fft_window_turn(int gi) { return gi + kRampTail - fft_window_offset(gi); }

long ppdu_samples(int fc_gi, int payload_symbols, int gi) {
  return long(kPreambleLength) + kFftSize + fc_gi + long(payload_symbols) * (kFftSize + gi) + kRampTail;
}

long air_time_cycles(int fc_gi, int payload_symbols, int gi, bool response, long rifs_cycles) {
  long cycles = kCyclesPerSample * ppdu_samples(fc_gi, payload_symbols, gi);
  if (response) cycles += rifs_cycles + kCyclesPerSample * ppdu_samples(fc_gi, 0, 0);
  return cycles;
}

std::vector<int32_t> shape_ppdu(const std::vector<ShapedSymbol> &symbols) {
  return shape_ppdu(symbols, syncp_table());
}

std::vector<int32_t> shape_ppdu(const std::vector<ShapedSymbol> &symbols, const std::vector<int32_t> &r,
                                int late_symbol) {
  if (symbols.empty()) model_fail("shape_ppdu", "a PPDU has an FC symbol");
  if (r.size() != size_t(kShortSymbol)) model_fail("shape_ppdu", "a period is 512 samples");
  std::vector<Segment> segments;

  // Preamble
  segments.push_back(syncp_segment(r, 0, 4088));
  Segment syncm{3840, std::vector<int32_t>(1528)};
  for (int j = 0; j < 1528; ++j) syncm.level[j] = -r[j % kShortSymbol];
  segments.push_back(syncm);

  // FC and payload symbols, up to a late one
  if (late_symbol == 0) return sum_segments(segments, 3840 + 1528);
  int start = kPreambleLength;
  for (size_t s = 0; s < symbols.size(); ++s) {
    const ShapedSymbol &symbol = symbols[s];
    if (late_symbol >= 0 && int(s) == late_symbol) break;
    if (symbol.gi < 556 || symbol.gi > kMaxGi) model_fail("shape_ppdu", "GI out of range");
    if (symbol.body.size() != size_t(kFftSize)) model_fail("shape_ppdu", "a body is 4,096 samples");
    const int extended = kFftSize + symbol.gi + kRampTail;
    Segment segment{start, std::vector<int32_t>(extended)};
    for (int j = 0; j < extended; ++j) {
      const int n = ((j - symbol.gi - kRampTail) % kFftSize + kFftSize) % kFftSize;
      segment.level[j] = symbol.body[n];
    }
    segments.push_back(segment);
    start += kFftSize + symbol.gi;
  }
  return sum_segments(segments, start + kRampTail);
}

std::vector<int32_t> shape_prs() { return shape_prs(syncp_table()); }

std::vector<int32_t> shape_prs(const std::vector<int32_t> &r) {
  if (r.size() != size_t(kShortSymbol)) model_fail("shape_prs", "a period is 512 samples");
  return sum_segments({syncp_segment(r, 0, kPrsLength)}, kPrsLength);
}

// WHOLE TRANSMITTER

TxResult transmit(const TxFrame &frame) {
  TxResult result;
  FcFields fc = frame.fc;
  fc.band = frame.mask.band;
  const int used = int(used_carriers(frame.mask).size());
  const Loading fc_loading = qpsk_loading(frame.mask);
  Loading loading;

  if (fc.type == FrameType::sound) {
    fc.pb_size = PbSize::none;
    fc.rate = CodeRate::half;
    fc.robo = Robo::off;
    fc.pb_count = 0;
    fc.gi = frame.map.gi;
    loading = sound_loading(frame.mask);
  } else if (fc.type == FrameType::sack || frame.pbs.empty()) {
    fc.pb_size = PbSize::none;
    fc.rate = CodeRate::half;
    fc.robo = Robo::off;
    fc.pb_count = 0;
    fc.symbols = 0;
    fc.gi = 0;
  } else if (frame.robo != Robo::off) {
    fc.pb_size = robo_pb_size(frame.robo);
    fc.rate = CodeRate::half;
    fc.robo = frame.robo;
    fc.pb_count = int(frame.pbs.size());
    fc.gi = frame.robo_gi;
    loading = qpsk_loading(frame.mask);
    fc.symbols = symbol_count(fc.pb_count, pb_coded_bits(fc.pb_size, fc.rate, fc.robo), loading.total);
    result.payload_item = payload_item(frame.pbs, fc.pb_size, fc.rate, fc.robo, used);
  } else {
    fc.pb_size = frame.pb_size;
    fc.rate = frame.map.rate;
    fc.robo = Robo::off;
    fc.pb_count = int(frame.pbs.size());
    fc.gi = frame.map.gi;
    loading = payload_loading(frame.map, frame.mask);
    fc.symbols = symbol_count(fc.pb_count, pb_coded_bits(fc.pb_size, fc.rate, fc.robo), loading.total);
    result.payload_item = payload_item(frame.pbs, fc.pb_size, fc.rate, fc.robo, used);
  }

  result.fc = fc;
  result.fc_block = fc_block(fc);
  result.fc_item = fc_item(result.fc_block, used);
  result.bins = map_frame(result.fc_item, result.payload_item, fc_loading, loading, fc.symbols,
                          frame.underrun);

  for (size_t s = 0; s < result.bins.size(); ++s) {
    FftBlock in;
    in.x = result.bins[s];
    in.exponent = kMapperExponent;
    result.bodies.push_back(ifft(in));
    result.symbols.push_back({body_levels(result.bodies.back()), s == 0 ? frame.robo_gi : fc.gi});
  }
  result.dac = shape_ppdu(result.symbols, syncp_period(frame.preamble_mask));
  return result;
}

TxFrame frame_from_descriptor(const std::array<uint32_t, 3> &descriptor,
                              const std::vector<std::vector<uint32_t>> &bodies, int station,
                              const ToneMap &map, const CarrierMask &mask, int robo_gi) {
  const uint32_t word = descriptor[0];
  TxFrame frame;
  frame.fc.frame_id = int(word & 0xff);
  frame.fc.type = FrameType((word >> 8) & 3);
  frame.pb_size = PbSize((word >> 10) & 3);
  frame.robo = Robo((word >> 12) & 3);
  frame.fc.tone_map = int((word >> 14) & 0xf);
  const int count = int((word >> 18) & 0x3f);
  frame.fc.response = (word >> 26) & 1;
  frame.fc.destination = int(descriptor[1] & 0xff);
  frame.fc.host = descriptor[2];
  frame.fc.source = station & 0xff;
  frame.map = map;
  frame.mask = mask;
  frame.robo_gi = robo_gi;

  if (frame.fc.type == FrameType::sound) {
    frame.fc.symbols = count;
    return frame;
  }
  const PbSize size = frame.robo != Robo::off ? robo_pb_size(frame.robo) : frame.pb_size;
  const int octets = geometry(size, CodeRate::half).host_octets;
  if (int(bodies.size()) != count) model_fail("frame_from_descriptor", "PB count and bodies differ");
  for (const auto &body : bodies) frame.pbs.push_back(bits_from_words(body, octets));
  return frame;
}

}  // namespace nks
