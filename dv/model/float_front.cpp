#include <cmath>

#include "float_model.h"
#include "tx_internal.h"

namespace nks::flt {

namespace {

constexpr int kFirstSyncp = 10;
constexpr int kLastSyncp = 153;

Complex phase_eighths(double eighths) { return std::polar(1.0, M_PI * eighths / 4.0); }

}  // namespace

// TRANSFORM

std::vector<Complex> fft(const std::vector<double> &samples) {
  if (samples.size() != size_t(kFftSize)) model_fail("flt::fft", "4,096 samples");
  std::vector<Complex> x(kFftSize);
  for (int n = 0; n < kFftSize; ++n) x[bit_reverse(uint32_t(n), 12)] = samples[n];
  for (int length = 2; length <= kFftSize; length *= 2) {
    const Complex step = std::polar(1.0, -2.0 * M_PI / length);
    for (int base = 0; base < kFftSize; base += length) {
      Complex w = 1.0;
      for (int j = 0; j < length / 2; ++j) {
        const Complex a = x[base + j];
        const Complex b = x[base + j + length / 2] * w;
        x[base + j] = a + b;
        x[base + j + length / 2] = a - b;
        w *= step;
      }
    }
  }
  return x;
}

std::vector<Complex> turn(const std::vector<Complex> &bins, double tau) {
  std::vector<Complex> out(bins.size());
  for (size_t k = 0; k < bins.size(); ++k) out[k] = bins[k] * std::polar(1.0, 2.0 * M_PI * double(k) * tau / kFftSize);
  return out;
}

// CHANNEL ESTIMATE

void ChannelEstimate::preamble(const std::vector<Complex> &bins, int gi, double delay) {
  for (int m = kFirstSyncp; m <= kLastSyncp; ++m) {
    const int turn_index = ((m * (504 - gi)) % 512 + 512) % 512;
    const Complex y = bins[8 * m] * std::polar(1.0, 2.0 * M_PI * turn_index / 512.0);
    const Complex slope = std::polar(1.0, 2.0 * M_PI * 8.0 * m * delay / kFftSize);
    preamble_[m] = y * slope * phase_eighths(-reference_phase(8 * m)) / std::sqrt(8.0);
  }
}

Complex ChannelEstimate::interpolated(int carrier, Band band, bool &has) const {
  has = true;
  if (carrier < 8 * kFirstSyncp) return preamble_[kFirstSyncp];
  if (carrier <= 8 * kLastSyncp) {
    const int m = carrier >> 3;
    const int r = carrier & 7;
    if (r == 0) return preamble_[m];
    return (double(8 - r) * preamble_[m] + double(r) * preamble_[m + 1]) / 8.0;
  }
  if (band == Band::mhz30 && carrier <= kLastCarrier30) return preamble_[kLastSyncp];
  has = false;
  return {};
}

void ChannelEstimate::refine(const std::vector<Complex> &turned, const std::vector<int> &carriers,
                             const Bits &item, Band band) {
  if (item.size() != 2 * carriers.size()) model_fail("flt::refine", "two item bits per used carrier");
  std::vector<double> sums(256, 0.0);
  std::vector<int> counts(256, 0);
  Complex previous{};
  for (size_t i = 0; i < carriers.size(); ++i) {
    const int k = carriers[i];
    const int bit_i = item[2 * i];
    const int bit_q = item[2 * i + 1];
    const int point_phase = bit_i ? (bit_q ? 1 : 7) : (bit_q ? 3 : 5);
    const Complex fc = turned[k] * phase_eighths(-(reference_phase(k) + point_phase));

    bool has = false;
    const Complex interpolation = interpolated(k, band, has);
    Complex h;
    Complex error;
    if (has) {
      error = fc - interpolation;
      h = interpolation + 0.5 * error;
    } else {
      h = fc;
      error = fc - previous;
    }
    previous = fc;

    channel_[k] = h * phase_eighths(reference_phase(k));
    sums[k >> 3] += std::norm(error);
    ++counts[k >> 3];
  }
  for (int group = 0; group < 256; ++group) noise_[group] = counts[group] ? sums[group] / counts[group] : 0.0;
}

Equalized ChannelEstimate::equalize(const Complex &turned, int carrier) const {
  const Complex g = channel_.at(carrier);
  const double power = std::norm(g);
  if (power == 0.0) return {};
  return {turned / g, noise_[carrier >> 3] / power};
}

}  // namespace nks::flt
