#include <cmath>

#include "nks_model.h"
#include "tx_internal.h"

namespace nks {

// NUMBER FORMAT

int32_t convergent_round(int64_t value, int shift) {
  if (shift == 0) return int32_t(value);
  const int64_t floor_part = value >> shift;
  const int64_t remainder = value - (floor_part << shift);
  const int64_t half = int64_t(1) << (shift - 1);
  const bool up = remainder > half || (remainder == half && (floor_part & 1));
  return int32_t(floor_part + (up ? 1 : 0));
}

int32_t saturate16(int64_t value) {
  return int32_t(value > 32767 ? 32767 : value < -32768 ? -32768 : value);
}

Cint twiddle(int t) {
  const double angle = 2.0 * M_PI * double(t) / 4096.0;
  return {int32_t(std::lround(16384.0 * std::cos(angle))), int32_t(std::lround(-16384.0 * std::sin(angle)))};
}

uint32_t bit_reverse(uint32_t value, int bits) {
  uint32_t out = 0;
  for (int k = 0; k < bits; ++k) out |= ((value >> k) & 1) << (bits - 1 - k);
  return out;
}

std::vector<Cint> output_order(const std::vector<Cint> &natural) {
  std::vector<Cint> out(natural.size());
  for (size_t j = 0; j < natural.size(); ++j) out[j] = natural[bit_reverse(uint32_t(j), 12)];
  return out;
}

// TRANSFORM

namespace {

struct Element {
  int64_t re;
  int64_t im;
  bool flag;
};

// Rounds both rails by `shift`, saturates, and folds a saturation into the flag.
Element settle(int64_t re, int64_t im, int shift, bool flag) {
  const int64_t rounded_re = convergent_round(re, shift);
  const int64_t rounded_im = convergent_round(im, shift);
  const int32_t out_re = saturate16(rounded_re);
  const int32_t out_im = saturate16(rounded_im);
  return {out_re, out_im, flag || out_re != rounded_re || out_im != rounded_im};
}

FftBlock transform(const FftBlock &in, bool inverse) {
  if (in.x.size() != size_t(kFftSize)) model_fail("fft", "a block is 4,096 samples");
  std::vector<Element> a(kFftSize);
  for (int n = 0; n < kFftSize; ++n) {
    const Cint &sample = in.x[n];
    a[n] = inverse ? Element{sample.im, sample.re, false} : Element{sample.re, sample.im, false};
  }

  for (int s = 1; s <= 12; ++s) {
    const int span = 1 << (12 - s);
    const bool second_type = s % 2 == 0;
    // The FFT shifts in stages 1 to 7 and then in every BF2I stage, the IFFT
    // in every BF2I stage.
    const int shift = (s % 2) || (!inverse && s <= 7) ? 1 : 0;

    // Butterflies
    for (int i = 0; i < kFftSize; ++i) {
      if (i % (2 * span) >= span) continue;
      const Element x = a[i];
      Element y = a[i + span];
      if (second_type && i % (4 * span) >= 2 * span) y = {y.im, -y.re, y.flag};
      const bool flag = x.flag || y.flag;
      a[i] = settle(x.re + y.re, x.im + y.im, shift, flag);
      a[i + span] = settle(x.re - y.re, x.im - y.im, shift, flag);
    }

    // Twiddles after stages 2, 4, 6, 8 and 10
    if (!second_type || s == 12) continue;
    const int p = (s - 2) / 2;
    const int group = kFftSize >> (2 * p);
    static const int kExponent[4] = {0, 2, 1, 3};
    for (int i = 0; i < kFftSize; ++i) {
      const int m = i % group;
      const int q = m / (group / 4);
      const int r = m % (group / 4);
      const int t = r * kExponent[q] * (1 << (2 * p));
      const Cint w = twiddle(t);
      const int64_t pr = a[i].re * w.re - a[i].im * w.im;
      const int64_t pi = a[i].re * w.im + a[i].im * w.re;
      a[i] = settle(pr, pi, 14, a[i].flag);
    }
  }

  FftBlock out;
  out.x.resize(kFftSize);
  out.sat.resize(kFftSize);
  out.exponent = in.exponent + (inverse ? kIfftShiftSum : kFftShiftSum);
  for (int j = 0; j < kFftSize; ++j) {
    const int k = int(bit_reverse(uint32_t(j), 12));
    const Element &e = a[j];
    out.x[k] = inverse ? Cint{int32_t(e.im), int32_t(e.re)} : Cint{int32_t(e.re), int32_t(e.im)};
    out.sat[k] = e.flag ? 1 : 0;
  }
  return out;
}

}  // namespace

FftBlock fft(const FftBlock &in) { return transform(in, false); }

FftBlock ifft(const FftBlock &in) { return transform(in, true); }

}  // namespace nks
