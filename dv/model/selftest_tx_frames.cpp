#include <cmath>
#include <complex>
#include <vector>

#include "nks_model.h"
#include "tx_selftest.h"

using namespace nks;
using nks::selftest::Checker;
using nks::selftest::Random;

namespace {

using Complex = std::complex<double>;

// Spectrum of the 4,096 DAC samples from `first`.
std::vector<Complex> spectrum(const std::vector<int32_t> &samples, int first) {
  std::vector<Complex> x(kFftSize);
  for (int k = 0; k < kFftSize; ++k) x[k] = double(samples[first + k]);
  nks::selftest::fft_double(x);
  return x;
}

// Nearest odd level of a rail with `bits` bits, back to Gray bits MSB first.
uint32_t slice_rail(double value, int bits) {
  const int levels = 1 << bits;
  int level = 2 * int(std::floor((value + levels - 1) / 2.0 + 0.5)) - (levels - 1);
  level = std::max(-(levels - 1), std::min(levels - 1, level));
  const int binary = (level + levels - 1) / 2;
  const int gray = binary ^ (binary >> 1);
  uint32_t out = 0;  // g[0] (the MSB) first, in bit 0
  for (int j = 0; j < bits; ++j) out |= uint32_t((gray >> (bits - 1 - j)) & 1) << j;
  return out;
}

// An independent slicer: undo the reference phase, scale to levels, cut the
// carrier's bits between the rails as the modulation chapter splits them.
uint32_t slice(Complex point, int width, int carrier) {
  const double power = width == 1 ? 1 : width == 2 ? 2 : width == 3 ? 6 : std::pow(2.0, width) * 2.0 / 3.0 - 2.0 / 3.0;
  const Complex z = point * std::polar(1.0, -reference_phase(carrier) * M_PI / 4.0) * std::sqrt(power) / 8192.0;
  switch (width) {
    case 1: return slice_rail(z.real(), 1);
    case 2: return slice_rail(z.real(), 1) | slice_rail(z.imag(), 1) << 1;
    case 3: return slice_rail(z.real(), 2) | slice_rail(z.imag(), 1) << 2;
    default: return slice_rail(z.real(), width / 2) | slice_rail(z.imag(), width / 2) << (width / 2);
  }
}

// Reads back every carrier bit of the symbols of a PPDU.
Bits read_symbols(const TxResult &tx, const Loading &loading, int first_symbol, int count, int fc_gi, int gi) {
  Bits bits;
  int start = kPreambleLength + (first_symbol > 0 ? 4096 + fc_gi : 0);
  for (int s = 0; s < count; ++s) {
    const int this_gi = first_symbol + s == 0 ? fc_gi : gi;
    const std::vector<Complex> bins = spectrum(tx.dac, start + fft_window_offset(this_gi));
    const int turn = fft_window_turn(this_gi);
    for (size_t i = 0; i < loading.carrier.size(); ++i) {
      const int k = loading.carrier[i];
      const int width = loading.bits[i];
      if (width == 0) continue;
      const Complex point = bins[k] * std::polar(1.0, 2.0 * M_PI * k * turn / 4096.0) / 4.0;
      const uint32_t value = slice(point, width, k);
      for (int b = 0; b < width; ++b) bits.push_back((value >> b) & 1);
    }
    start += 4096 + this_gi;
  }
  return bits;
}

// Undoes the interleaver and checks the information bits: the checksum and
// the descrambled body.
bool block_intact(const Bits &coded, size_t first, PbSize size, CodeRate rate, const Bits &host) {
  const BlockGeometry g = geometry(size, rate);
  if (first + g.coded_bits > coded.size()) return false;
  const std::vector<uint32_t> map = channel_interleaver_map(size, rate);
  Bits info(g.info_bits);
  for (int t = 0; t < g.coded_bits; ++t) {
    if (map[t] < uint32_t(g.info_bits)) info[map[t]] = coded[first + t];
  }
  const Bits clear = size == PbSize::fc ? info : scramble(info);
  const Bits body(clear.begin(), clear.begin() + 8 * g.host_octets);
  return body == host && (size == PbSize::fc ? crc24_append(body) : crc32_append(body)) == clear;
}

struct Case {
  PbSize size;
  CodeRate rate;
  Robo robo;
  Band band;
  int gi;
  int pbs;
  int code;  // tone-map code on every carrier, or -1 for a random map
};

void run_case(Checker &checker, Random &random, const Case &c) {
  TxFrame frame;
  frame.fc.type = FrameType::data;
  frame.fc.frame_id = int(random.below(256));
  frame.fc.destination = 3;
  frame.fc.host = uint32_t(random.next());
  frame.pb_size = c.size;
  frame.robo = c.robo;
  frame.robo_gi = 756;
  frame.mask.band = c.band;
  for (int k = 500; k < 530; ++k) frame.mask.notched[k] = 1;
  frame.map.rate = c.rate;
  frame.map.gi = c.gi;
  for (int k = 0; k < kCarriers; ++k) {
    frame.map.code[k] = uint8_t(c.code >= 0 ? c.code : random.below(10));
  }
  const PbSize size = c.robo != Robo::off ? robo_pb_size(c.robo) : c.size;
  const int octets = geometry(size, CodeRate::half).host_octets;
  for (int p = 0; p < c.pbs; ++p) {
    Bits pb(8 * octets);
    for (auto &bit : pb) bit = uint8_t(random.bit());
    frame.pbs.push_back(pb);
  }
  const TxResult tx = transmit(frame);
  const int gi = c.robo != Robo::off ? 756 : c.gi;
  const std::string label = "PB " + std::to_string(int(c.size)) + " rate " + std::to_string(int(c.rate)) +
                            " ROBO " + std::to_string(int(c.robo)) + " band " + std::to_string(int(c.band)) +
                            " GI " + std::to_string(c.gi);

  // FC symbol: the I rail of used carriers 0 to 255 is the interleaved FC block.
  const Loading fc_loading = qpsk_loading(frame.mask);
  const Bits fc_bits = read_symbols(tx, fc_loading, 0, 1, 756, gi);
  Bits fc_coded(256);
  for (int i = 0; i < 256; ++i) fc_coded[i] = fc_bits[2 * i];
  checker.check(block_intact(fc_coded, 0, PbSize::fc, CodeRate::half, fc_field_bits(tx.fc)),
                "FC block read back, " + label);
  const FcFields fc = parse_fc_fields(tx.fc_block);
  checker.check(fc.pb_count == c.pbs && fc.gi == gi && fc.band == c.band && fc.robo == c.robo,
                "FC fields, " + label);

  // Payload: every PB read back exact, first ROBO copy included.
  const Loading loading = c.robo != Robo::off ? qpsk_loading(frame.mask) : payload_loading(frame.map, frame.mask);
  const Bits payload = read_symbols(tx, loading, 1, fc.symbols, 756, gi);
  const CodeRate rate = c.robo != Robo::off ? CodeRate::half : c.rate;
  const int block = pb_coded_bits(size, rate, c.robo);
  bool every = payload.size() >= size_t(c.pbs) * block;
  for (int p = 0; every && p < c.pbs; ++p) every &= block_intact(payload, size_t(p) * block, size, rate, frame.pbs[p]);
  checker.check(every, "every PB read back exact, " + label);
  checker.check(tx.dac.size() == size_t(kPreambleLength + 4096 + 756 + fc.symbols * (4096 + gi) + kRampTail),
                "PPDU length, " + label);
}

}  // namespace

int main(int argc, char **argv) {
  Checker checker("selftest_tx_frames");
  Random random(nks::selftest::seed_from_args(argc, argv));
  const std::vector<Case> cases = {
      {PbSize::small, CodeRate::half, Robo::off, Band::mhz30, 556, 3, 2},
      {PbSize::small, CodeRate::r16_21, Robo::off, Band::mhz30, 756, 2, 5},
      {PbSize::small, CodeRate::r8_9, Robo::off, Band::mhz50, 1000, 4, 8},
      {PbSize::large, CodeRate::half, Robo::off, Band::mhz50, 4712, 2, 4},
      {PbSize::large, CodeRate::r16_21, Robo::off, Band::mhz30, 744, 3, -1},
      {PbSize::large, CodeRate::r8_9, Robo::off, Band::mhz50, 2000, 2, 8},
      {PbSize::small, CodeRate::half, Robo::mini, Band::mhz30, 556, 2, 0},
      {PbSize::small, CodeRate::half, Robo::mini, Band::mhz50, 556, 1, 0},
      {PbSize::large, CodeRate::half, Robo::standard, Band::mhz30, 556, 1, 0},
      {PbSize::large, CodeRate::half, Robo::high_speed, Band::mhz50, 556, 2, 0},
      {PbSize::small, CodeRate::r16_21, Robo::off, Band::mhz30, 800, 1, 3},
      {PbSize::small, CodeRate::half, Robo::off, Band::mhz30, 900, 1, 1},
  };
  for (const Case &c : cases) run_case(checker, random, c);
  return checker.finish();
}
