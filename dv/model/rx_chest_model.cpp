#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <string>

#include "nks_model_chest.h"
#include "tx_internal.h"

namespace nks::chest {

namespace {

constexpr int kChannelBits = 18;
constexpr int kCoefficientBits = 16;
constexpr int kFirstSyncp = 10;
constexpr int kLastSyncp = 153;
// Noise floor of groups with one or two used carriers, 2,048 in units of H squared
constexpr int kFloorCount = 2;
constexpr Float5 kNoiseFloor{16, 7};
constexpr int kCordicSteps = 18;
constexpr int kSlopeSumBits = 46;
// FC share of the refined channel, 2^-1
constexpr int kFcShift = 1;
// FC weight limit, 6 dB above a carrier at the mean preamble power
constexpr uint32_t kFcWeightCap = 0x6c;

// round(2^24 / L), L = 2 to 144 SYNCP steps across a masked run
int64_t gap_reciprocal(int length) { return std::lround(16777216.0 / length); }

// Multiplies by (-j)^q.
Cint quarter_turn(Cint v, int q) {
  switch (q & 3) {
    case 0: return v;
    case 1: return {v.im, -v.re};
    case 2: return {-v.re, -v.im};
    default: return {-v.im, v.re};
  }
}

Cint saturate_channel(int64_t re, int64_t im) {
  return {int32_t(saturate(re, kChannelBits)), int32_t(saturate(im, kChannelBits))};
}

// Rotates by the table angle with `shift` fraction bits dropped.
Cint rotate(Cint v, int angle, int shift) {
  const Cint t = ramp_entry(angle);
  const int64_t re = int64_t(v.re) * t.re - int64_t(v.im) * t.im;
  const int64_t im = int64_t(v.re) * t.im + int64_t(v.im) * t.re;
  return {int32_t(rh(re, shift)), int32_t(rh(im, shift))};
}

int rail_bits_i(int code) {
  static const int bits[9] = {1, 1, 1, 2, 2, 3, 4, 5, 6};
  return bits[code];
}

int rail_bits_q(int code) {
  static const int bits[9] = {0, 0, 1, 1, 2, 3, 4, 5, 6};
  return bits[code];
}

int32_t slice(int64_t u, int bits) {
  if (bits == 0) return 0;
  const int64_t limit = (int64_t(1) << bits) - 1;
  int64_t level = 2 * (u >> 9) + 1;
  if (level > limit) level = limit;
  if (level < -limit) level = -limit;
  return int32_t(level);
}

}  // namespace

// HELPERS

bool SymToken::operator==(const SymToken &other) const {
  return frame_id == other.frame_id && kind == other.kind && sym_idx == other.sym_idx &&
         map_slot == other.map_slot && robo == other.robo && band == other.band &&
         gi == other.gi && last == other.last && erased == other.erased &&
         sample_offset == other.sample_offset;
}

FftOut collect_block(const SymToken &token, int exponent, const std::vector<Cint> &samples,
                     const std::vector<int> &out_bin) {
  if (samples.size() != out_bin.size()) model_fail("collect_block", "one bin per sample");
  FftOut block{token, exponent, std::vector<Cint>(kFftSize)};
  for (size_t j = 0; j < samples.size(); ++j) {
    if (out_bin[j] < 0 || out_bin[j] >= kFftSize) model_fail("collect_block", "bin out of range");
    block.bins[out_bin[j]] = samples[j];
  }
  return block;
}

int64_t rh(int64_t value, int shift) {
  if (shift == 0) return value;
  return (value + (int64_t(1) << (shift - 1))) >> shift;
}

Float5 float5(uint64_t value) {
  if (value == 0) return {};
  int p = 63;
  while (!((value >> p) & 1)) --p;
  const uint64_t f = p >= 4 ? value >> (p - 4) : value << (4 - p);
  return {int(f), p - 4};
}

Cint ramp_entry(int angle) {
  static std::vector<int32_t> quarter;
  if (quarter.empty()) {
    quarter.resize(1025);
    for (int i = 0; i <= 1024; ++i) {
      quarter[i] = int32_t(std::lround(16384.0 * std::sin(2.0 * M_PI * i / 4096.0)));
    }
  }
  auto sine = [](int a) {
    a &= 4095;
    const int quadrant = a >> 10;
    const int offset = a & 1023;
    switch (quadrant) {
      case 0: return quarter[offset];
      case 1: return quarter[1024 - offset];
      case 2: return -quarter[offset];
      default: return -quarter[1024 - offset];
    }
  };
  return {sine(angle + 1024), sine(angle)};
}

uint32_t snr_weight(Float5 numerator, Float5 denominator, int t0) {
  static const int inverse[16] = {512, 482, 455, 431, 410, 390, 372, 356,
                                  341, 328, 315, 303, 293, 282, 273, 264};
  if (numerator.zero()) return 0x00;
  if (denominator.zero()) return 0xff;
  const int v = numerator.f * inverse[denominator.f - 16];
  const int pv = v >= 8192 ? 13 : 12;
  const int m = (v >> (pv - 4)) - 16;
  const int e = numerator.x - denominator.x + pv - 10 + t0;
  if (e < 0) return 0x01;
  if (e > 15) return 0xff;
  return uint32_t(16 * e + m);
}

Coefficient reciprocal(Cint g) {
  Coefficient c;
  const uint64_t power = uint64_t(int64_t(g.re) * g.re) + uint64_t(int64_t(g.im) * g.im);
  if (power == 0) return c;
  int p = 63;
  while (!((power >> p) & 1)) --p;
  const int64_t xm = int64_t(p >= 16 ? power >> (p - 16) : power << (16 - p));
  const int index = int((xm >> 10) & 63);
  const int64_t r0 = std::lround(8388608.0 / (129 + 2 * index));
  const int64_t t = rh(xm * r0, 16);
  const int64_t u = 131072 - t;
  const int64_t r1 = rh(r0 * u, 16);
  const int g_shift = p / 2;
  c.p = p;
  c.h = p - g_shift;
  c.cr = int32_t(saturate(rh(int64_t(g.re) * r1, g_shift + 2), kCoefficientBits));
  c.ci = int32_t(saturate(rh(-int64_t(g.im) * r1, g_shift + 2), kCoefficientBits));
  c.power = float5(power);
  c.zero = false;
  return c;
}

Cint reference_turn(Cint h, int phi) {
  const Cint t = quarter_turn(h, (4 - phi / 2) & 3);
  if (!(phi & 1)) return saturate_channel(t.re, t.im);
  return saturate_channel(rh((int64_t(t.re) - t.im) * 23170, 15),
                          rh((int64_t(t.re) + t.im) * 23170, 15));
}

Cint preamble_channel(Cint bin, int m, int gi) {
  const int turn = ((m * (504 - gi)) % 512 + 512) % 512;
  const Cint y = rotate(bin, 8 * turn, 14);
  const int phi = reference_phase(8 * m);
  const Cint a = quarter_turn(y, phi / 2);
  if (!(phi & 1)) return saturate_channel(rh(int64_t(a.re) * 11585, 13), rh(int64_t(a.im) * 11585, 13));
  return saturate_channel(int64_t(a.re) + a.im, int64_t(a.im) - a.re);
}

int cordic_angle(int64_t re, int64_t im) {
  static const int atan_table[kCordicSteps] = {131072, 77376, 40884, 20753, 10417, 5213,
                                               2607,   1304,  652,   326,   163,   81,
                                               41,     20,    10,    5,     3,     1};
  if (re == 0 && im == 0) return 0;
  int64_t x = re;
  int64_t y = im;
  int64_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = 524288;
  }
  for (int i = 0; i < kCordicSteps; ++i) {
    const int64_t dx = y >> i;
    const int64_t dy = x >> i;
    if (y >= 0) {
      x += dx;
      y -= dy;
      z += atan_table[i];
    } else {
      x -= dx;
      y += dy;
      z -= atan_table[i];
    }
  }
  return int(wrap(z, 20));
}

PreparedPreamble prepare_preamble(const std::array<Cint, 154> &hp, const std::array<bool, 154> &valid) {
  PreparedPreamble out;

  // Phase step between neighbouring unmasked SYNCP carriers
  int64_t sum_re = 0;
  int64_t sum_im = 0;
  for (int m = kFirstSyncp; m < kLastSyncp; ++m) {
    if (!valid[m] || !valid[m + 1]) continue;
    const Cint a = hp[m + 1];
    const Cint b = hp[m];
    sum_re += int64_t(a.re) * b.re + int64_t(a.im) * b.im;
    sum_im += int64_t(a.im) * b.re - int64_t(a.re) * b.im;
  }
  if (!fits(sum_re, kSlopeSumBits) || !fits(sum_im, kSlopeSumBits)) model_fail("chest", "slope sum width");
  // Eighths of a sample, so that every SYNCP carrier turns by a whole table angle
  const int64_t eighths = -rh(cordic_angle(sum_re, sum_im), 8);
  out.delay = eighths * (1 << 17);

  // Slope removed on the unmasked carriers
  std::array<Cint, 154> flat{};
  for (int m = kFirstSyncp; m <= kLastSyncp; ++m) {
    if (!valid[m]) continue;
    const int angle = int((int64_t(m) * eighths) & 4095);
    const Cint r = rotate(hp[m], angle, 14);
    flat[m] = saturate_channel(r.re, r.im);
  }

  // Masked carriers filled from their unmasked neighbours
  for (int m = kFirstSyncp; m <= kLastSyncp; ++m) {
    if (valid[m]) {
      out.estimate[m] = flat[m];
      continue;
    }
    int below = m - 1;
    while (below >= kFirstSyncp && !valid[below]) --below;
    int above = m + 1;
    while (above <= kLastSyncp && !valid[above]) ++above;
    const bool has_below = below >= kFirstSyncp;
    const bool has_above = above <= kLastSyncp;
    if (has_below && has_above) {
      const int64_t step = rh(int64_t(m - below) * gap_reciprocal(above - below), 8);
      const Cint a = flat[below];
      const Cint b = flat[above];
      out.estimate[m] = saturate_channel(a.re + rh(int64_t(b.re - a.re) * step, 16),
                                         a.im + rh(int64_t(b.im - a.im) * step, 16));
    } else if (has_below) {
      out.estimate[m] = flat[below];
    } else if (has_above) {
      out.estimate[m] = flat[above];
    }
  }
  return out;
}

// UNIT MODEL

ChannelEstimator::ChannelEstimator(const ChestConfig &config) : config_(config) {
  if (config_.snr_width != 8) model_fail("chest", "the weight format is defined for 8 bits");
  reset();
}

void ChannelEstimator::reset() {
  sco_slope_ = 0;
  for (Preamble &pre : preambles_) pre = Preamble{};
  preamble_next_ = 0;
  queue_.clear();
  frames_.clear();
  drift_ = 0;
  slope_ = 0;
}

void ChannelEstimator::set_mask(const CarrierMask &mask) { mask_ = mask; }

void ChannelEstimator::set_map(int slot, const ToneMap &map) { maps_[slot] = map; }

void ChannelEstimator::sco(int q) {
  if (!fits(q, 16)) model_fail("chest", "sco_q is 16 bits");
  sco_slope_ = int64_t(q) * 256;
}

bool ChannelEstimator::used(int carrier, Band band) const {
  CarrierMask mask = mask_;
  mask.band = band;
  return carrier_used(mask, carrier);
}

void ChannelEstimator::fft_block(const FftOut &block) {
  if (block.bins.size() < size_t(kCarriers)) model_fail("chest", "a block holds 2,048 bins");
  switch (block.token.kind) {
    case SymKind::prs:
      return;
    case SymKind::preamble: {
      Preamble &pre = preambles_[preamble_next_];
      preamble_next_ ^= 1;
      pre.frame_id = block.token.frame_id;
      pre.exponent = block.exponent;
      pre.slope = sco_slope_;
      uint64_t sum = 0;
      for (int m = kFirstSyncp; m <= kLastSyncp; ++m) {
        const Cint hp = preamble_channel(block.bins[8 * m], m, block.token.gi);
        pre.hp[m] = hp;
        sum += uint64_t(int64_t(hp.re) * hp.re) + uint64_t(int64_t(hp.im) * hp.im);
      }
      pre.power = float5(sum);
      return;
    }
    default:
      queue_.push_back({block, false, preambles_[preamble_next_ ^ 1].exponent});
      advance();
  }
}

void ChannelEstimator::frame_info(int frame_id, Band band, bool fc_fail) {
  FrameNote &note = frames_[frame_id & 0xff];
  note.seen = true;
  note.band = band;
  note.fc_fail = fc_fail;
  advance();
}

void ChannelEstimator::reencode(int frame_id, const Bits &item) {
  FrameNote &note = frames_[frame_id & 0xff];
  note.has_item = true;
  note.item = item;
  advance();
}

const ChannelEstimator::Preamble *ChannelEstimator::find_preamble(int frame_id) const {
  for (const Preamble &pre : preambles_) {
    if (pre.frame_id == frame_id) return &pre;
  }
  return nullptr;
}

Cint ChannelEstimator::interpolated(int carrier, Band band, bool &has) const {
  const std::array<Cint, 154> &hp = prepared_.estimate;
  has = true;
  if (carrier < 8 * kFirstSyncp) return hp[kFirstSyncp];
  if (carrier <= 8 * kLastSyncp) {
    const int m = carrier >> 3;
    const int r = carrier & 7;
    if (r == 0) return hp[m];
    const Cint a = hp[m];
    const Cint b = hp[m + 1];
    return {int32_t(rh(int64_t(8 - r) * a.re + int64_t(r) * b.re, 3)),
            int32_t(rh(int64_t(8 - r) * a.im + int64_t(r) * b.im, 3))};
  }
  if (band == Band::mhz30 && carrier <= kLastCarrier30) return hp[kLastSyncp];
  has = false;
  return {};
}

std::vector<Cint> ChannelEstimator::ramp(const FftOut &block) const {
  const uint32_t tau = uint32_t(drift_ - int64_t(block.token.sample_offset) * (1 << 20) +
                                int64_t(kRolloff) * (1 << 20));
  std::vector<Cint> rotated(kCarriers);
  for (int k = 0; k < kCarriers; ++k) {
    const uint32_t phase = uint32_t(k) * tau;
    const int angle = int(((uint64_t(phase) + (1u << 19)) >> 20) & 4095);
    rotated[k] = rotate(block.bins[k], angle, 12);
  }
  return rotated;
}

namespace {

Cint equalize(Cint y, const Coefficient &c, int block_exponent, int channel_exponent, int width) {
  if (c.zero) return {};
  const int64_t wr = int64_t(y.re) * c.cr - int64_t(y.im) * c.ci;
  const int64_t wi = int64_t(y.re) * c.ci + int64_t(y.im) * c.cr;
  const int s = c.h + 3 - (block_exponent - channel_exponent);
  if (s >= 1) return {int32_t(saturate(rh(wr, s), width)), int32_t(saturate(rh(wi, s), width))};
  if (-s > 24) model_fail("chest", "equalizer shift out of range");
  return {int32_t(saturate(wr * (int64_t(1) << -s), width)),
          int32_t(saturate(wi * (int64_t(1) << -s), width))};
}

}  // namespace

SymbolOut ChannelEstimator::equalize_fc(const FftOut &block, const std::vector<Cint> &rotated) {
  const Preamble *pre = find_preamble(block.token.frame_id);
  if (!pre) model_fail("chest", "FC symbol without a preamble estimate of its frame");
  SymbolOut out{block.token, {}, {}};
  for (int k = 0; k < kCarriers; ++k) {
    if (!used(k, block.token.band)) continue;
    Beat beat;
    beat.carrier = k;
    beat.code = 2;
    bool has = false;
    const Cint hi = interpolated(k, block.token.band, has);
    if (has) {
      const Coefficient c = reciprocal(reference_turn(hi, reference_phase(k)));
      const Cint z = equalize(rotated[k], c, block.exponent, pre->exponent, config_.eq_width);
      beat.point_i = z.re;
      beat.point_q = z.im;
      beat.weight = std::min(snr_weight(c.power, pre->power, 9), kFcWeightCap);
    }
    out.beats.push_back(beat);
  }
  if (!out.beats.empty()) out.beats.back().last = true;
  return out;
}

SymbolOut ChannelEstimator::equalize_payload(const FftOut &block, const std::vector<Cint> &rotated,
                                             int preamble_exponent) {
  const SymToken &token = block.token;
  const bool sound = token.kind == SymKind::sound;
  if (sound && token.sym_idx == 0) pn_.reset();
  const ToneMap *map = nullptr;
  if (!sound && token.robo == Robo::off) {
    auto it = maps_.find(token.map_slot);
    if (it == maps_.end()) model_fail("chest", "no tone map in slot " + std::to_string(token.map_slot));
    map = &it->second;
  }
  SymbolOut out{token, {}, {}};
  for (int k = 0; k < kCarriers; ++k) {
    if (!used(k, token.band)) continue;
    const Coefficient &c = coefficients_[k];
    const Cint z = equalize(rotated[k], c, block.exponent, preamble_exponent, config_.eq_width);
    Beat beat;
    beat.carrier = k;
    beat.point_i = z.re;
    beat.point_q = z.im;
    beat.weight = snr_weight(c.power, noise_[k >> 3], 0);
    beat.code = sound ? 0 : map ? uint8_t(map->code[k] & 0xf) : 2;
    out.beats.push_back(beat);
    if (sound) {
      const int64_t xr = pn_.next() ? 2048 : -2048;
      const uint64_t error = uint64_t((z.re - xr) * (z.re - xr)) + uint64_t(int64_t(z.im) * z.im);
      SoundBeat sb;
      sb.carrier = k;
      if (error < 16) {
        sb.error = 0x00;
      } else {
        const Float5 e = float5(error);
        sb.error = e.x > 15 ? 0xff : uint8_t(16 * e.x + e.f - 16);
      }
      out.sound.push_back(sb);
    }
  }
  if (!out.beats.empty()) out.beats.back().last = true;
  if (!out.sound.empty()) out.sound.back().last = true;
  return out;
}

void ChannelEstimator::refine(const FftOut &block, const std::vector<Cint> &rotated, Band band,
                              const Bits &item) {
  const Preamble *pre = find_preamble(block.token.frame_id);
  if (!pre) model_fail("chest", "refinement without a preamble estimate of its frame");
  std::vector<int> carriers;
  for (int k = 0; k < kCarriers; ++k) {
    if (used(k, band)) carriers.push_back(k);
  }
  if (item.size() != 2 * carriers.size()) {
    model_fail("chest", "re-encode item of " + std::to_string(item.size()) + " bits for " +
                            std::to_string(carriers.size()) + " used carriers");
  }
  const int exponent_step = block.exponent - pre->exponent;
  std::array<uint64_t, 256> sums{};
  std::array<int, 256> counts{};
  Cint previous_hf{};
  for (size_t i = 0; i < carriers.size(); ++i) {
    const int k = carriers[i];
    const int bit_i = item[2 * i];
    const int bit_q = item[2 * i + 1];
    const int a_x = bit_i ? (bit_q ? 1 : 7) : (bit_q ? 3 : 5);
    const int n = (reference_phase(k) + a_x) & 7;
    const Cint g = quarter_turn(rotated[k], n / 2);
    Cint hf = (n & 1) ? saturate_channel(rh((int64_t(g.re) + g.im) * 23170, 15),
                                         rh((int64_t(g.im) - g.re) * 23170, 15))
                      : saturate_channel(g.re, g.im);
    if (exponent_step < 0) {
      hf = {int32_t(rh(hf.re, -exponent_step)), int32_t(rh(hf.im, -exponent_step))};
    } else if (exponent_step > 0) {
      if (exponent_step > 20) model_fail("chest", "FC exponent far above the preamble's");
      hf = saturate_channel(int64_t(hf.re) << exponent_step, int64_t(hf.im) << exponent_step);
    }

    bool has = false;
    const Cint hi = interpolated(k, band, has);
    Cint h;
    Cint e;
    if (has) {
      e = {hf.re - hi.re, hf.im - hi.im};
      h = {int32_t(hi.re + rh(e.re, kFcShift)), int32_t(hi.im + rh(e.im, kFcShift))};
    } else {
      h = hf;
      e = {hf.re - previous_hf.re, hf.im - previous_hf.im};
    }
    previous_hf = hf;

    coefficients_[k] = reciprocal(reference_turn(h, reference_phase(k)));
    sums[k >> 3] += uint64_t(int64_t(e.re) * e.re) + uint64_t(int64_t(e.im) * e.im);
    ++counts[k >> 3];
  }

  static const int nc[9] = {0, 4096, 2048, 1365, 1024, 819, 683, 585, 512};
  for (int group = 0; group < 256; ++group) {
    if (counts[group] == 0) continue;
    if (sums[group] >> 41) model_fail("chest", "group noise sum above 41 bits");
    const Float5 sum = float5(sums[group]);
    if (sum.zero()) {
      noise_[group] = counts[group] <= kFloorCount ? kNoiseFloor : Float5{};
      continue;
    }
    const Float5 scaled = float5(uint64_t(sum.f) * nc[counts[group]]);
    noise_[group] = {scaled.f, sum.x + scaled.x - 12};
    if (counts[group] <= kFloorCount && noise_[group].x < kNoiseFloor.x) noise_[group] = kNoiseFloor;
  }
}

void ChannelEstimator::track(const SymbolOut &out, const FftOut &block) {
  static const int gain[9] = {0, 512, 724, 1254, 1619, 3318, 6676, 13371, 26752};
  static const int kn[9] = {0, 65536, 32768, 10923, 6554, 1560, 386, 96, 24};
  const SymToken &token = block.token;
  int64_t sum = 0;
  for (const Beat &beat : out.beats) {
    int code;
    if (token.robo != Robo::off) {
      code = 2;
    } else if (token.kind == SymKind::sound || beat.code == 0 || beat.code > 8) {
      code = 1;
    } else {
      code = beat.code;
    }
    const int64_t u_i = (int64_t(beat.point_i) * gain[code] + 2048) >> 12;
    const int64_t u_q = (int64_t(beat.point_q) * gain[code] + 2048) >> 12;
    const int64_t n_i = slice(u_i, rail_bits_i(code));
    const int64_t n_q = slice(u_q, rail_bits_q(code));
    const int64_t psi = saturate(rh((u_q * n_i - u_i * n_q) * kn[code], 16), 16);
    sum += int64_t(beat.carrier) * psi;
  }
  if (!fits(sum, 40)) model_fail("chest", "tracking sum above 40 bits");
  const int b = token.band == Band::mhz50 ? 31 : 29;
  drift_ = wrap(drift_ - rh(sum * 163, b - 13), 32);
  slope_ = saturate(slope_ - rh(sum * 163, b - 12), 24);
}

void ChannelEstimator::advance() {
  while (!queue_.empty()) {
    Pending &head = queue_.front();
    const FftOut &block = head.block;
    if (block.token.kind == SymKind::fc) {
      if (!head.equalized) {
        const Preamble *pre = find_preamble(block.token.frame_id);
        if (!pre) model_fail("chest", "FC symbol without a preamble estimate of its frame");
        std::array<bool, 154> valid{};
        for (int m = kFirstSyncp; m <= kLastSyncp; ++m) valid[m] = used(8 * m, block.token.band);
        prepared_ = prepare_preamble(pre->hp, valid);
        slope_ = pre->slope;
        drift_ = wrap(rh(slope_ * (4360 + block.token.gi), 12) + prepared_.delay, 32);
        fc_rotated_ = ramp(block);
        outputs.push_back(equalize_fc(block, fc_rotated_));
        head.equalized = true;
      }
      auto it = frames_.find(block.token.frame_id);
      if (it == frames_.end() || !it->second.seen) return;
      if (!it->second.fc_fail) {
        if (!it->second.has_item) return;
        // An erased FC symbol takes its item but leaves both stores as they are.
        if (!block.token.erased) refine(block, fc_rotated_, it->second.band, it->second.item);
      }
      frames_.erase(it);
      queue_.pop_front();
      continue;
    }
    if (block.token.kind != SymKind::payload && block.token.kind != SymKind::sound) {
      model_fail("chest", "unexpected block kind in a bank");
    }
    drift_ = wrap(drift_ + rh(slope_ * (4096 + block.token.gi), 12), 32);
    const std::vector<Cint> rotated = ramp(block);
    SymbolOut out = equalize_payload(block, rotated, head.preamble_exponent);
    if (!block.token.erased) track(out, block);
    outputs.push_back(std::move(out));
    queue_.pop_front();
  }
}

}  // namespace nks::chest
