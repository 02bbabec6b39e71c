#include <cmath>
#include <complex>
#include <vector>

#include "afe_model.h"
#include "channel_model.h"
#include "nks_model.h"
#include "tx_selftest.h"

using namespace nks;
using namespace nks::top;
using nks::selftest::Checker;
using nks::selftest::Random;

namespace {

using Complex = std::complex<double>;

TxResult qpsk_frame(Random &random, int gi) {
  TxFrame frame;
  frame.pb_size = PbSize::small;
  frame.map.gi = gi;
  for (int k = 0; k < kCarriers; ++k) frame.map.code[k] = 2;
  for (int p = 0; p < 4; ++p) {
    Bits pb(132 * 8);
    for (auto &bit : pb) bit = uint8_t(random.bit());
    frame.pbs.push_back(pb);
  }
  return transmit(frame);
}

// The frame through the DAC, the channel and the ADC, one sample a tick.
std::vector<int> through(const TxResult &tx, Channel &channel, int gain_code) {
  Afe dac;
  Afe adc;
  std::vector<int> received;
  const size_t total = tx.dac.size() + 2048;
  while (received.size() < total) {
    const bool tick = dac.clock();
    adc.clock();
    if (!tick) continue;
    const size_t n = received.size();
    const int code = n < tx.dac.size() ? tx.dac[n] : 0;
    received.push_back(adc.adc(channel.step(dac.dac(code, true)), gain_code, true));
  }
  return received;
}

std::vector<Complex> window_spectrum(const std::vector<int> &samples, long first) {
  std::vector<Complex> x(kFftSize);
  for (int n = 0; n < kFftSize; ++n) x[n] = double(samples.at(size_t(first + n)));
  nks::selftest::fft_double(x);
  return x;
}

// Payload symbol s starts (extended) at this transmitter sample.
long symbol_start(const TxResult &tx, int s) {
  return kPreambleLength + 4096 + 756 + long(s) * (4096 + tx.fc.gi);
}

// Noise and multipath: the measured SNR per carrier follows from the
// channel's noise level. A point X comes out of the window as 4 X DAC codes,
// and the ADC at gain g returns g H times the codes plus noise of 4096
// (2048 g sigma)^2 per bin, so the point sees an SNR of |H|^2 / (16 sigma^2).
void check_noise_and_taps(Checker &checker, Random &random) {
  const TxResult tx = qpsk_frame(random, 1000);
  ChannelConfig config;
  config.taps = {{0, 1.0}, {3, -0.25}, {11, 0.1}};
  config.noise_rms = 0.01;
  config.latency = 64;
  config.seed = random.next();
  Channel channel(config);
  // 3 dB down, so the taps never drive the ADC into clipping
  const int gain_code = 29;
  const double gain = std::pow(10.0, -3.0 / 20.0);
  const std::vector<int> rx = through(tx, channel, gain_code);

  double error = 0;
  double expected_noise = 0;
  int points = 0;
  int bit_errors = 0;
  const Loading loading = qpsk_loading(CarrierMask{});
  for (int s = 0; s < tx.fc.symbols; ++s) {
    const long first = symbol_start(tx, s) + fft_window_offset(tx.fc.gi) + config.latency;
    const std::vector<Complex> y = window_spectrum(rx, first);
    for (int k : loading.carrier) {
      Complex response = 0;
      for (const Tap &tap : config.taps) response += tap.gain * std::polar(1.0, -2.0 * M_PI * k * tap.delay / 4096.0);
      const Complex point =
          y[k] * std::polar(1.0, 2.0 * M_PI * k * fft_window_turn(tx.fc.gi) / 4096.0) / (4.0 * gain * response);
      const Complex sent(tx.bins[s + 1][k].re, tx.bins[s + 1][k].im);
      error += std::norm(point - sent) / 67108864.0;
      expected_noise += 16.0 * config.noise_rms * config.noise_rms / std::norm(response);
      ++points;
      // A QPSK point stays in its quadrant while it is within pi/4 of the
      // point sent.
      bit_errors += std::fabs(std::arg(point * std::conj(sent))) >= M_PI / 4 ? 1 : 0;
    }
  }
  const double measured_db = 10.0 * std::log10(error / points);
  const double expected_db = 10.0 * std::log10(expected_noise / points);
  checker.check(std::fabs(measured_db - expected_db) < 0.5,
                "noise per carrier " + std::to_string(measured_db) + " dB against " + std::to_string(expected_db) + " dB");
  checker.check(bit_errors == 0, "no QPSK point crosses a decision line at this SNR");
}

// Sample-clock offset: with the window placed on the nominal timing, every
// carrier turns by 2 pi k delta / 4096, where delta is how late the window
// has drifted (receiver sample n is transmitter time n (1 + ppm 1e-6)).
void check_clock_offset(Checker &checker, Random &random) {
  const double ppm = 40.0;
  const TxResult tx = qpsk_frame(random, 1000);
  ChannelConfig config;
  config.clock_offset_ppm = ppm;
  config.latency = 160;
  Channel channel(config);
  const std::vector<int> rx = through(tx, channel, 32);

  bool slopes = true;
  double last_slope = 0;
  for (int s = 0; s < tx.fc.symbols; ++s) {
    const long nominal = symbol_start(tx, s) + fft_window_offset(tx.fc.gi);
    const long first = nominal + config.latency;  // no drift correction
    const std::vector<Complex> y = window_spectrum(rx, first);
    // Mean drift over the window, in transmitter samples.
    const double delta = ppm * 1e-6 * (double(first) + 2047.5);
    double numerator = 0;
    double denominator = 0;
    Complex previous = 0;
    double unwrapped = 0;
    for (int k = kFirstCarrier; k <= kLastCarrier30; ++k) {
      const Complex sent(tx.bins[s + 1][k].re, tx.bins[s + 1][k].im);
      const Complex turn = y[k] * std::polar(1.0, 2.0 * M_PI * k * fft_window_turn(tx.fc.gi) / 4096.0) * std::conj(sent);
      if (k > kFirstCarrier) unwrapped += std::arg(turn * std::conj(previous));
      else unwrapped = std::arg(turn);
      previous = turn;
      numerator += unwrapped * k;
      denominator += double(k) * k;
    }
    // Least squares through the origin.
    const double slope = numerator / denominator;
    const double expected = 2.0 * M_PI * delta / 4096.0;
    slopes &= std::fabs(slope / expected - 1.0) < 0.02;
    if (s > 0) slopes &= slope > last_slope;
    last_slope = slope;
  }
  checker.check(slopes, "phase slope across carriers follows the window drift at +40 ppm");
}

}  // namespace

int main(int argc, char **argv) {
  Checker checker("test_channel_frames");
  Random random(nks::selftest::seed_from_args(argc, argv));
  check_noise_and_taps(checker, random);
  check_clock_offset(checker, random);
  return checker.finish();
}
