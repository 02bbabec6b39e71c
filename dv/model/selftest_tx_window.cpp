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

// Error power of the payload points seen through the receiver's FFT window,
// relative to the points sent, over a noiseless channel.
double self_interference_db(Random &random, int gi) {
  TxFrame frame;
  frame.pb_size = PbSize::large;
  frame.map.gi = gi;
  for (int k = 0; k < kCarriers; ++k) frame.map.code[k] = 2;
  for (int p = 0; p < 3; ++p) {
    Bits pb(516 * 8);
    for (auto &bit : pb) bit = uint8_t(random.bit());
    frame.pbs.push_back(pb);
  }
  const TxResult tx = transmit(frame);

  double error = 0;
  double signal = 0;
  long start = kPreambleLength + 4096 + frame.robo_gi;
  for (size_t s = 1; s < tx.bins.size(); ++s) {
    std::vector<Complex> x(kFftSize);
    for (int n = 0; n < kFftSize; ++n) x[n] = double(tx.dac[start + fft_window_offset(gi) + n]);
    nks::selftest::fft_double(x);
    for (int k = kFirstCarrier; k <= kLastCarrier30; ++k) {
      const Complex received = x[k] * std::polar(1.0, 2.0 * M_PI * k * fft_window_turn(gi) / 4096.0) / 4.0;
      const Complex sent(tx.bins[s][k].re, tx.bins[s][k].im);
      error += std::norm(received - sent);
      signal += std::norm(sent);
    }
    start += 4096 + gi;
  }
  return 10.0 * std::log10(error / signal);
}

}  // namespace

int main(int argc, char **argv) {
  Checker checker("selftest_tx_window");
  Random random(nks::selftest::seed_from_args(argc, argv));

  // Placement as the symbol chapter lists it
  checker.check(fft_window_offset(556) == 402 && fft_window_turn(556) == 402, "window at 402 for GI 556");
  checker.check(fft_window_offset(744) == 496 && fft_window_turn(744) == 496, "window at 496 for GI 744");
  checker.check(fft_window_offset(4712) == 4464 && fft_window_turn(4712) == 496, "window at G - 248 for GI 4,712");
  checker.check(fft_window_offset(743) == 495, "window at floor((G + 248) / 2) below 744");

  // Clean from GI 744, about 41.6 dB at 556
  for (int gi : {744, 756, 1000}) {
    const double db = self_interference_db(random, gi);
    checker.check(db < -55.0, "untapered window at GI " + std::to_string(gi) + ", error " + std::to_string(db) + " dB");
  }
  const double db = self_interference_db(random, 556);
  checker.check(std::fabs(db + 41.6) < 1.0, "window at GI 556 about 41.6 dB clean, measured " + std::to_string(db) + " dB");
  return checker.finish();
}
