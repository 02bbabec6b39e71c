#include "afe_model.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

namespace nks::top {

Afe::Afe(const AfeConfig &config) : config_(config) {
  if (config_.bits < 2 || config_.bits > 24 || config_.tick_phase < 0 || config_.tick_phase > 3 ||
      config_.gain_latency < 0) {
    std::fprintf(stderr, "AFE model: bad configuration\n");
    std::abort();
  }
  state_ = config.seed * 0x9e3779b97f4a7c15ull + 0x632be59bd9b4e019ull;
  if (state_ == 0) state_ = 1;
}

bool Afe::clock() {
  tick_ = cycles_ % 4 == config_.tick_phase;
  ++cycles_;
  return tick_;
}

double Afe::dac(int code, bool tx_enable) const {
  if (!tx_enable) return 0.0;
  const int clamped = code > code_max() ? code_max() : code < code_min() ? code_min() : code;
  return double(clamped) / double(code_max() + 1);
}

double Afe::gain_db(int gain_code) const { return config_.gain_at_zero_db + gain_code * config_.gain_step_db; }

double Afe::gaussian() {
  auto uniform = [this]() {
    state_ ^= state_ >> 12;
    state_ ^= state_ << 25;
    state_ ^= state_ >> 27;
    return double((state_ * 0x2545f4914f6cdd1dull) >> 11) * (1.0 / 9007199254740992.0);
  };
  const double u1 = std::max(uniform(), 1e-300);
  const double u2 = uniform();
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
}

int Afe::adc(double analog, int gain_code, bool rx_enable) {
  // Gain code pipeline, one entry per conversion
  gain_pipe_.push_back(gain_code);
  while (int(gain_pipe_.size()) > config_.gain_latency + 1) gain_pipe_.pop_front();
  const int code_in_force = gain_pipe_.front();

  clipped_ = false;
  if (!rx_enable) return 0;
  double value = analog * std::pow(10.0, gain_db(code_in_force) / 20.0) * double(code_max() + 1);
  if (config_.adc_noise_rms > 0) value += config_.adc_noise_rms * gaussian();
  const double rounded = std::floor(value + 0.5);
  if (rounded > code_max()) {
    clipped_ = true;
    return code_max();
  }
  if (rounded < code_min()) {
    clipped_ = true;
    return code_min();
  }
  return int(rounded);
}

}  // namespace nks::top
