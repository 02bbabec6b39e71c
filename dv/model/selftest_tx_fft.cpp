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

// Direct double-precision DFT, sign -1 for the FFT and +1 for the IFFT.
std::vector<Complex> dft(const std::vector<Cint> &x, int sign) {
  std::vector<Complex> root(kFftSize);
  for (int n = 0; n < kFftSize; ++n) root[n] = std::polar(1.0, sign * 2.0 * M_PI * n / kFftSize);
  std::vector<Complex> out(kFftSize);
  for (int k = 0; k < kFftSize; ++k) {
    Complex sum = 0;
    for (int n = 0; n < kFftSize; ++n) sum += Complex(x[n].re, x[n].im) * root[(int64_t(n) * k) % kFftSize];
    out[k] = sum;
  }
  return out;
}

void check_arithmetic(Checker &checker) {
  checker.check(convergent_round(5, 1) == 2 && convergent_round(7, 1) == 4 && convergent_round(-5, 1) == -2 &&
                    convergent_round(-7, 1) == -4 && convergent_round(6, 2) == 2 && convergent_round(10, 2) == 2 &&
                    convergent_round(11, 2) == 3 && convergent_round(-9, 2) == -2 && convergent_round(9, 0) == 9,
                "convergent rounding examples");
  checker.check(saturate16(40000) == 32767 && saturate16(-40000) == -32768 && saturate16(-32768) == -32768,
                "16-bit saturation");

  // Twiddle values listed in the FFT chapter.
  const int t[] = {0, 1, 100, 512, 513, 1000, 1024, 1500, 2048, 3071};
  const int c[] = {16384, 16384, 16192, 11585, 11567, 603, 0, -10928, -16384, -25};
  const int d[] = {0, -25, -2503, -11585, -11603, -16373, -16384, -12207, 0, 16384};
  for (int k = 0; k < 10; ++k) {
    const Cint w = twiddle(t[k]);
    checker.check(w.re == c[k] && w.im == d[k], "twiddle T[" + std::to_string(t[k]) + "]");
  }

  std::vector<Cint> natural(kFftSize);
  for (int k = 0; k < kFftSize; ++k) natural[k] = {k, -k};
  const std::vector<Cint> order = output_order(natural);
  checker.check(order[1].re == 2048 && order[2].re == 1024 && order[4095].re == 4095 && order[0].re == 0,
                "output order is bit-reversed");
}

struct Error {
  double rms = 0;
  double largest = 0;
  bool saturated = false;
};

Error measure(const FftBlock &in, bool inverse) {
  const FftBlock out = inverse ? ifft(in) : fft(in);
  const std::vector<Complex> exact = dft(in.x, inverse ? 1 : -1);
  const double scale = 1.0 / double(1 << (inverse ? kIfftShiftSum : kFftShiftSum));
  Error error;
  double sum = 0;
  for (int k = 0; k < kFftSize; ++k) {
    const double e = std::abs(Complex(out.x[k].re, out.x[k].im) - exact[k] * scale);
    sum += e * e;
    error.largest = std::max(error.largest, e);
    error.saturated |= out.sat[k] != 0;
  }
  error.rms = std::sqrt(sum / kFftSize);
  return error;
}

double gaussian(Random &random) {
  const double u1 = std::max(random.uniform(), 1e-12);
  const double u2 = random.uniform();
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
}

void check_accuracy(Checker &checker, Random &random) {
  // Receive: ADC codes times 16, imaginary zero, at several AGC levels.
  const double sigmas[] = {8192.0, 2048.0, 512.0, 20000.0};
  for (double sigma : sigmas) {
    FftBlock in;
    in.x.resize(kFftSize);
    in.exponent = -4;
    for (auto &sample : in.x) {
      const double code = std::max(-2048.0, std::min(2047.0, std::round(gaussian(random) * sigma / 16.0)));
      sample = {int32_t(code) * 16, 0};
    }
    const Error error = measure(in, false);
    checker.check(fft(in).exponent == 5, "FFT output exponent is E_in + 9");
    if (error.saturated) continue;
    checker.check(error.rms <= 2.0 && error.largest <= 12.0,
                  "FFT error within 2 LSB RMS and 12 LSB, sigma " + std::to_string(int(sigma)) + ": rms " +
                      std::to_string(error.rms) + " max " + std::to_string(error.largest));
  }

  // A complex block at full scale exercises the imaginary rail as well.
  {
    FftBlock in;
    in.x.resize(kFftSize);
    for (auto &sample : in.x) sample = {int32_t(random.below(65536)) - 32768, int32_t(random.below(65536)) - 32768};
    const Error error = measure(in, false);
    if (!error.saturated) {
      checker.check(error.rms <= 2.0 && error.largest <= 12.0, "FFT error on a full-scale complex block");
    }
  }

  // Transmit: unity-power QPSK on the used carriers at 8,192 per rail.
  for (int carriers : {1974, 1155, 1}) {
    FftBlock in;
    in.x.resize(kFftSize);
    for (int k = 74; k < 74 + carriers; ++k) {
      in.x[k] = {random.bit() ? 5793 : -5793, random.bit() ? 5793 : -5793};
    }
    const Error error = measure(in, true);
    checker.check(!error.saturated, "IFFT of unity-power points does not saturate");
    checker.check(error.rms <= 3.0 && error.largest <= 12.0,
                  "IFFT error within 3 LSB RMS and 12 LSB, " + std::to_string(carriers) + " carriers: rms " +
                      std::to_string(error.rms) + " max " + std::to_string(error.largest));
  }
}

void check_saturation(Checker &checker) {
  // DC gives bin 0 eight times its level, so a DC block of 6,000 overflows
  // the last stage at bin 0 only.
  FftBlock in;
  in.x.assign(kFftSize, Cint{6000, 0});
  const FftBlock out = fft(in);
  checker.check(out.sat[0] == 1 && out.x[0].re == 32767, "DC of 6,000 saturates bin 0 and sets its flag");
  int flagged = 0;
  for (int k = 1; k < kFftSize; ++k) flagged += out.sat[k];
  checker.check(flagged == 0, "no other bin is flagged");

  // The -j of a BF2II stage negates -32,768 to +32,768 exactly: a block whose
  // only sample is -32,768 j at n = 1 gives magnitude 32768 / 2^9 = 64 everywhere.
  FftBlock single;
  single.x.assign(kFftSize, Cint{});
  single.x[1] = {0, -32768};
  const FftBlock impulse = fft(single);
  bool flat = true;
  for (int k = 0; k < kFftSize; ++k) {
    const double magnitude = std::hypot(double(impulse.x[k].re), double(impulse.x[k].im));
    flat &= std::fabs(magnitude - 64.0) <= 2.0 && impulse.sat[k] == 0;
  }
  checker.check(flat, "an impulse gives a flat spectrum without saturation");
}

// Levels stated in the FFT chapter for its producers.
void check_levels(Checker &checker, Random &random) {
  for (int carriers : {1974, 1155}) {
    FftBlock in;
    in.x.resize(kFftSize);
    in.exponent = -13;
    for (int k = 74; k < 74 + carriers; ++k) in.x[k] = {random.bit() ? 5793 : -5793, random.bit() ? 5793 : -5793};
    const FftBlock out = ifft(in);
    double power = 0;
    double rail = 0;
    for (const Cint &x : out.x) {
      power += double(x.re) * x.re + double(x.im) * x.im;
      rail += double(x.re) * x.re;
    }
    const double rms = std::sqrt(power / kFftSize);
    const double expected = 8192.0 * std::sqrt(double(carriers)) / 64.0;
    checker.check(std::fabs(rms / expected - 1.0) < 0.01 && out.exponent == -7,
                  "IFFT RMS 8192 sqrt(n) / 64 at exponent -7, n=" + std::to_string(carriers));
    checker.check(std::fabs(std::sqrt(rail / kFftSize) / (expected / std::sqrt(2.0)) - 1.0) < 0.03,
                  "IFFT rail RMS, n=" + std::to_string(carriers));
  }

  // A real input of RMS 8,192 spread evenly over 1,974 carriers gives loaded
  // bins of about 1,043.
  std::vector<double> signal(kFftSize, 0.0);
  std::vector<double> phase(kCarriers);
  for (int k = 74; k < 74 + 1974; ++k) phase[k] = random.uniform() * 2.0 * M_PI;
  for (int n = 0; n < kFftSize; ++n) {
    for (int k = 74; k < 74 + 1974; ++k) signal[n] += std::cos(2.0 * M_PI * k * n / kFftSize + phase[k]);
  }
  double power = 0;
  for (double v : signal) power += v * v;
  const double scale = 8192.0 / std::sqrt(power / kFftSize);
  FftBlock in;
  in.x.resize(kFftSize);
  in.exponent = -4;
  for (int n = 0; n < kFftSize; ++n) in.x[n] = {int32_t(std::lround(signal[n] * scale / 16.0)) * 16, 0};
  const FftBlock out = fft(in);
  double bins = 0;
  for (int k = 74; k < 74 + 1974; ++k) bins += double(out.x[k].re) * out.x[k].re + double(out.x[k].im) * out.x[k].im;
  const double bin_rms = std::sqrt(bins / 1974);
  checker.check(std::fabs(bin_rms - 1043.0) < 20.0 && out.exponent == 5,
                "loaded bins about 1,043 at exponent 5, got " + std::to_string(bin_rms));
}

}  // namespace

int main(int argc, char **argv) {
  Checker checker("selftest_tx_fft");
  Random random(nks::selftest::seed_from_args(argc, argv));
  check_arithmetic(checker);
  check_accuracy(checker, random);
  check_saturation(checker);
  check_levels(checker, random);
  return checker.finish();
}
