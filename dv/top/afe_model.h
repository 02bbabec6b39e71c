#pragma once

#include <cstdint>
#include <deque>

namespace nks::top {

// The analog front end behind the 100 MSa/s sample interface. Analog levels
// are in full-scale units, as in the channel model.
struct AfeConfig {
  int bits = 12;
  int tick_phase = 0;             // cycle of the four in which afe_tick is high
  double gain_step_db = 1.0;      // per afe_gain step
  double gain_at_zero_db = -32.0; // receive gain at afe_gain = 0
  int gain_latency = 2;           // samples before a new afe_gain code applies
  double adc_noise_rms = 0.0;     // in ADC codes, added before quantization
  uint64_t seed = 1;
};

class Afe {
 public:
  explicit Afe(const AfeConfig &config = AfeConfig{});

  // Advances one 400 MHz cycle and returns afe_tick for that cycle.
  bool clock();
  bool tick() const { return tick_; }
  long cycles() const { return cycles_; }

  // DAC: the code sampled in a tick cycle, as an analog level. Zero while
  // afe_tx_en is low.
  double dac(int code, bool tx_enable) const;

  // ADC: one conversion in a tick cycle, with the gain code in force after
  // the latency, rounding and saturation to the converter's range. Zero
  // while afe_rx_en is low.
  int adc(double analog, int gain_code, bool rx_enable);

  double gain_db(int gain_code) const;
  int code_max() const { return (1 << (config_.bits - 1)) - 1; }
  int code_min() const { return -(1 << (config_.bits - 1)); }
  bool clipped() const { return clipped_; }

 private:
  double gaussian();

  AfeConfig config_;
  long cycles_ = 0;
  bool tick_ = false;
  std::deque<int> gain_pipe_;
  bool clipped_ = false;
  uint64_t state_;
};

}  // namespace nks::top
