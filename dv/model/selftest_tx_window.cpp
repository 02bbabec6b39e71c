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

// Error power of the payload points seen through the receiver's FFT window
// at S + G - 248, relative to the points sent, over a noiseless channel.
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
  int start = kPreambleLength + 4096 + frame.robo_gi;
  for (size_t s = 1; s < tx.bins.size(); ++s) {
    std::vector<Complex> x(kFftSize);
    for (int n = 0; n < kFftSize; ++n) x[n] = double(tx.dac[start + gi - kRampTail + n]);
    nks::selftest::fft_double(x);
    for (int k = kFirstCarrier; k <= kLastCarrier30; ++k) {
      const Complex received = x[k] * std::polar(1.0, 2.0 * M_PI * k * 496 / 4096.0) / 4.0;
      const Complex sent(tx.bins[s][k].re, tx.bins[s][k].im);
      error += std::norm(received - sent);
      signal += std::norm(sent);
    }
    start += 4096 + gi;
  }
  return 10.0 * std::log10(error / signal);
}

}  // namespace

// The symbol chapter states that at G = 556 the receiver's window, placed at
// S + G - 248, sees about 41.6 dB of inter-carrier interference, and that it
// is untapered from G = 744.
int main(int argc, char **argv) {
  Checker checker("selftest_tx_window");
  Random random(nks::selftest::seed_from_args(argc, argv));
  for (int gi : {744, 756, 1000}) {
    const double db = self_interference_db(random, gi);
    checker.check(db < -55.0, "untapered window at GI " + std::to_string(gi) + ", error " + std::to_string(db) + " dB");
  }
  const double db = self_interference_db(random, 556);
  checker.check(db < -40.0, "window at GI 556 about 41.6 dB clean, measured " + std::to_string(db) + " dB");
  return checker.finish();
}
