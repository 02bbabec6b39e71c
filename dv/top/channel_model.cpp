#include "channel_model.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

namespace nks::top {

namespace {

constexpr double kSampleRate = 100.0e6;
constexpr int kHalfTaps = 32;     // interpolator reach on each side
constexpr int kPhases = 512;      // kernel rows between two samples
constexpr double kKaiserBeta = 5.65;

double bessel_i0(double x) {
  double sum = 1.0;
  double term = 1.0;
  for (int k = 1; k < 40; ++k) {
    term *= (x / (2.0 * k)) * (x / (2.0 * k));
    sum += term;
  }
  return sum;
}

[[noreturn]] void channel_fail(const char *what) {
  std::fprintf(stderr, "channel model: %s\n", what);
  std::abort();
}

}  // namespace

Channel::Channel(const ChannelConfig &config) : config_(config) {
  state_ = config.seed * 0x9e3779b97f4a7c15ull + 0x2545f4914f6cdd1dull;
  if (state_ == 0) state_ = 1;
  if (config_.taps.empty()) channel_fail("no taps");
  if (config_.latency < kHalfTaps + 2) channel_fail("latency shorter than the interpolator");

  // Colouring filter scaled to the requested RMS
  double filter_power = 0;
  for (double h : config_.noise_filter) filter_power += h * h;
  if (filter_power <= 0) channel_fail("noise filter has no power");
  noise_scale_ = config_.noise_rms / std::sqrt(filter_power);
  noise_history_.assign(config_.noise_filter.size(), 0.0);

  // Kaiser-windowed sinc, one row per phase plus a closing row for
  // interpolation between phases.
  kernel_.assign(size_t(kPhases + 1) * 2 * kHalfTaps, 0.0);
  const double norm = bessel_i0(kKaiserBeta);
  for (int p = 0; p <= kPhases; ++p) {
    const double fraction = double(p) / kPhases;
    for (int k = 0; k < 2 * kHalfTaps; ++k) {
      const double x = double(k - kHalfTaps + 1) - fraction;  // tap at floor(t) - H + 1 + k
      const double sinc = std::fabs(x) < 1e-12 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
      const double r = x / kHalfTaps;
      const double window = std::fabs(r) >= 1.0 ? 0.0 : bessel_i0(kKaiserBeta * std::sqrt(1.0 - r * r)) / norm;
      kernel_[size_t(p) * 2 * kHalfTaps + k] = sinc * window;
    }
  }

  int longest = 0;
  for (const Tap &tap : config_.taps) longest = std::max(longest, tap.delay);
  if (longest < 0 || longest > 100000) channel_fail("tap delay out of range");
  tx_history_.assign(size_t(longest) + 1, 0.0);
}

double Channel::uniform() {
  state_ ^= state_ >> 12;
  state_ ^= state_ << 25;
  state_ ^= state_ >> 27;
  return double((state_ * 0x2545f4914f6cdd1dull) >> 11) * (1.0 / 9007199254740992.0);
}

double Channel::gaussian() {
  const double u1 = std::max(uniform(), 1e-300);
  const double u2 = uniform();
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
}

double Channel::mains_phase() const {
  const double phase = config_.mains_phase + double(received_) / config_.impulses.mains_period;
  return phase - std::floor(phase);
}

void Channel::set_mains_period(double period) {
  const double phase = config_.mains_phase + double(received_) / config_.impulses.mains_period;
  config_.impulses.mains_period = period;
  config_.mains_phase = phase - double(received_) / period;
}

double Channel::interpolate(double time) const {
  const double base = std::floor(time);
  const double fraction = time - base;
  const double row = fraction * kPhases;
  const int p = std::min(int(row), kPhases - 1);
  const double blend = row - p;
  const double *low = &kernel_[size_t(p) * 2 * kHalfTaps];
  const double *high = low + 2 * kHalfTaps;
  double sum = 0;
  for (int k = 0; k < 2 * kHalfTaps; ++k) {
    const long index = long(base) - kHalfTaps + 1 + k;
    if (index < faded_first_) continue;  // before the first sample, silence
    const double sample = faded_.at(size_t(index - faded_first_));
    sum += sample * (low[k] + blend * (high[k] - low[k]));
  }
  return sum;
}

void Channel::schedule_bursts(long cycle) {
  const ImpulseNoise &noise = config_.impulses;
  double end = noise.window_end;
  if (end <= noise.window_start) end += 1.0;
  const double period = noise.mains_period;
  const long first = long(std::ceil((double(cycle) + noise.window_start - config_.mains_phase) * period));
  const long last = long(std::floor((double(cycle) + end - config_.mains_phase) * period)) - noise.burst_length;
  std::vector<long> starts;
  for (int b = 0; b < noise.bursts_per_cycle && last >= first; ++b) {
    starts.push_back(first + long(uniform() * double(last - first + 1)));
  }
  std::sort(starts.begin(), starts.end());
  for (long start : starts) add_burst(start);
}

void Channel::add_burst(long start) {
  burst_starts_.insert(std::upper_bound(burst_starts_.begin(), burst_starts_.end(), start), start);
}

double Channel::impulse_sample() {
  const ImpulseNoise &noise = config_.impulses;
  burst_active_ = false;
  if (!noise.enabled) return 0.0;

  // Bursts of the current and the next mains cycle, so a wrapping window is
  // scheduled before it opens.
  const long cycle = long(std::floor(config_.mains_phase + double(received_) / noise.mains_period));
  while (scheduled_cycle_ < cycle + 1) schedule_bursts(++scheduled_cycle_);

  while (!burst_starts_.empty() && burst_starts_.front() <= received_) {
    if (burst_starts_.front() == received_) {
      burst_start_ = received_;
      burst_phase_ = uniform() * 2.0 * M_PI;
      burst_sign_ = uniform() < 0.5 ? -1.0 : 1.0;
    }
    burst_starts_.pop_front();
  }
  if (burst_start_ < 0) return 0.0;
  const long offset = received_ - burst_start_;
  if (offset >= noise.burst_length) return 0.0;
  burst_active_ = true;
  return burst_sign_ * noise.amplitude * std::exp(-double(offset) / noise.decay) *
         std::cos(2.0 * M_PI * noise.ring_hz * double(offset) / kSampleRate + burst_phase_);
}

double Channel::step(double transmitted) {
  // Multipath
  const size_t depth = tx_history_.size();
  tx_index_ = (tx_index_ + 1) % depth;
  tx_history_[tx_index_] = transmitted;
  double faded = 0;
  for (const Tap &tap : config_.taps) faded += tap.gain * tx_history_[(tx_index_ + depth - size_t(tap.delay)) % depth];
  faded_.push_back(faded);
  ++transmitted_;

  // Sample-clock offset
  const double time = double(received_) * (1.0 + config_.clock_offset_ppm * 1e-6) - config_.latency;
  if (long(std::floor(time)) + kHalfTaps >= transmitted_) {
    channel_fail("clock offset has used up the resampler latency, raise ChannelConfig::latency");
  }
  double received = interpolate(time);
  while (!faded_.empty() && faded_first_ < long(std::floor(time)) - kHalfTaps) {
    faded_.pop_front();
    ++faded_first_;
  }

  // Coloured noise
  if (config_.noise_rms > 0) {
    noise_history_[noise_index_] = gaussian();
    double noise = 0;
    const size_t taps = noise_history_.size();
    for (size_t k = 0; k < taps; ++k) {
      noise += config_.noise_filter[k] * noise_history_[(noise_index_ + taps - k) % taps];
    }
    noise_index_ = (noise_index_ + 1) % taps;
    received += noise * noise_scale_;
  }

  // Narrowband interferers at their own frequency, sampled on the receiver's clock
  const double seconds = double(received_) * (1.0 + config_.clock_offset_ppm * 1e-6) / kSampleRate;
  for (const Interferer &tone : config_.interferers) {
    received += tone.amplitude * std::cos(2.0 * M_PI * tone.frequency_hz * seconds + tone.phase);
  }

  received += impulse_sample();
  ++received_;
  return received;
}

}  // namespace nks::top
