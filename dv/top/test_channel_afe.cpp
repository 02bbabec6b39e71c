#include <cmath>
#include <vector>

#include "afe_model.h"
#include "channel_model.h"
#include "tx_selftest.h"

using namespace nks::top;
using nks::selftest::Checker;

namespace {

void check_tick(Checker &checker) {
  for (int phase = 0; phase < 4; ++phase) {
    AfeConfig config;
    config.tick_phase = phase;
    Afe afe(config);
    int ticks = 0;
    bool spaced = true;
    long last = -10;
    for (long cycle = 0; cycle < 4000; ++cycle) {
      if (afe.clock()) {
        ++ticks;
        if (last >= 0) spaced &= cycle - last == 4;
        last = cycle;
        spaced &= cycle % 4 == phase;
      }
    }
    checker.check(ticks == 1000 && spaced, "afe_tick one cycle in four at phase " + std::to_string(phase));
  }
}

void check_converters(Checker &checker) {
  Afe afe;
  const int unity = 32;  // 0 dB with the default configuration

  // DAC: codes map linearly onto full scale, nothing while disabled.
  checker.check(afe.dac(2047, true) == 2047.0 / 2048.0 && afe.dac(-2048, true) == -1.0 && afe.dac(0, true) == 0.0,
                "DAC full-scale codes");
  checker.check(afe.dac(1000, false) == 0.0, "DAC silent while afe_tx_en is low");

  // ADC saturation exactly at the converter limits.
  Afe adc;
  checker.check(adc.adc(0.99, unity, true) == 2028 && !adc.clipped(), "ADC in range");
  checker.check(adc.adc(1.5, unity, true) == 2047 && adc.clipped(), "ADC clips at +2047");
  checker.check(adc.adc(-1.5, unity, true) == -2048 && adc.clipped(), "ADC clips at -2048");
  checker.check(adc.adc(2047.4 / 2048.0, unity, true) == 2047 && !adc.clipped(), "top code without clipping");
  checker.check(adc.adc(0.5, unity, false) == 0, "ADC reads 0 while afe_rx_en is low");

  // Gain steps of 1 dB: six steps double the amplitude.
  AfeConfig config;
  config.gain_latency = 0;
  Afe gain(config);
  const int low = gain.adc(0.05, unity, true);
  const int high = gain.adc(0.05, unity + 6, true);
  checker.check(std::fabs(double(high) / low - std::pow(10.0, 6.0 / 20.0)) < 0.01, "six 1 dB steps double the level");
  checker.check(gain.gain_db(0) == -32.0 && gain.gain_db(63) == 31.0, "gain range of the 6-bit code");

  // A new code applies after the configured latency.
  AfeConfig late;
  late.gain_latency = 2;
  Afe pipe(late);
  std::vector<int> codes;
  for (int k = 0; k < 6; ++k) codes.push_back(pipe.adc(0.01, k < 3 ? unity : unity + 20, true));
  checker.check(codes[3] == codes[0] && codes[4] == codes[0] && codes[5] > 5 * codes[0],
                "gain change lands two conversions later");
}

// DAC to channel to ADC at 0 dB over a flat channel returns the code.
void check_path(Checker &checker) {
  Afe tx;
  Afe rx;
  ChannelConfig config;
  config.latency = 40;
  Channel channel(config);
  std::vector<int> sent;
  std::vector<int> received;
  for (long cycle = 0; cycle < 4 * 3000; ++cycle) {
    const bool tick = tx.clock();
    rx.clock();
    if (!tick) continue;
    const int code = int(std::lround(1500.0 * std::sin(0.05 * double(sent.size()))));
    sent.push_back(code);
    received.push_back(rx.adc(channel.step(tx.dac(code, true)), 32, true));
  }
  bool same = true;
  for (size_t n = 40; n < sent.size(); ++n) same &= received[n] == sent[n - 40];
  checker.check(same, "a flat channel at 0 dB returns every DAC code");
}

}  // namespace

int main(int argc, char **argv) {
  (void)argc;
  (void)argv;
  Checker checker("test_channel_afe");
  check_tick(checker);
  check_converters(checker);
  check_path(checker);
  return checker.finish();
}
