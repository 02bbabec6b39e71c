#include "channel_model.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

namespace nks::top {

namespace {

constexpr double kSampleRate = 100.0e6;
constexpr int kPhases = 256;      // kernel rows between two samples
constexpr double kKaiserBeta = 7.0;
constexpr int kLongestReach = 8192;

double bessel_i0(double x) {
  double sum = 1.0;
  double term = 1.0;
  for (int k = 1; k < 60; ++k) {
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
  reach_ = config_.resampler_reach;
  if (reach_ < 8 || reach_ > kLongestReach) channel_fail("resampler reach out of range");
  if (config_.latency < 0) channel_fail("negative latency");
  if (config_.clock_offset_ppm != 0 && config_.latency < reach_ + 2) {
    channel_fail("latency shorter than the resampler's reach");
  }

  // Colouring filter scaled to the requested RMS
  double filter_power = 0;
  for (double h : config_.noise_filter) filter_power += h * h;
  if (filter_power <= 0) channel_fail("noise filter has no power");
  noise_scale_ = config_.noise_rms / std::sqrt(filter_power);
  noise_history_.assign(config_.noise_filter.size(), 0.0);

  // Kaiser-windowed sinc, one row per phase plus a closing row, so that a
  // fraction between two rows blends them. Linear blending over 256 rows is
  // within -94 dB at half the sample rate.
  if (config_.clock_offset_ppm != 0) {
    const size_t width = size_t(2 * reach_);
    kernel_.assign(size_t(kPhases + 1) * width, 0.0);
    const double norm = bessel_i0(kKaiserBeta);
    for (int p = 0; p <= kPhases; ++p) {
      const double fraction = double(p) / kPhases;
      for (size_t k = 0; k < width; ++k) {
        const double x = double(long(k) - reach_ + 1) - fraction;  // tap at floor(t) - reach + 1 + k
        const double sinc = std::fabs(x) < 1e-12 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
        const double r = x / reach_;
        const double window = std::fabs(r) >= 1.0 ? 0.0 : bessel_i0(kKaiserBeta * std::sqrt(1.0 - r * r)) / norm;
        kernel_[size_t(p) * width + k] = sinc * window;
      }
    }
  }

  // Silence ahead of the first transmitted sample, as far back as the first
  // receiver sample reaches
  faded_first_ = -long(config_.latency) - reach_ - 2;
  faded_.assign(size_t(-faded_first_), 0.0);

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

double Channel::resample(double time) const {
  const double base = std::floor(time);
  const double fraction = time - base;
  const long first = long(base) - reach_ + 1;
  if (first < faded_first_) channel_fail("resampler history lost");
  const double *sample = faded_.data() + faded_head_ + size_t(first - faded_first_);
  if (fraction == 0.0) return sample[reach_ - 1];

  const double row = fraction * kPhases;
  const int p = std::min(int(row), kPhases - 1);
  const double blend = row - p;
  const size_t width = size_t(2 * reach_);
  const double *low = &kernel_[size_t(p) * width];
  const double *high = low + width;
  double low_sum = 0;
  double high_sum = 0;
  for (size_t k = 0; k < width; ++k) {
    low_sum += sample[k] * low[k];
    high_sum += sample[k] * high[k];
  }
  return low_sum + blend * (high_sum - low_sum);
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
  const long base = long(std::floor(time));
  if (base + (config_.clock_offset_ppm != 0 ? reach_ : 0) >= transmitted_) {
    channel_fail("clock offset has used up the resampler latency, raise ChannelConfig::latency");
  }
  double received = resample(time);

  // Drop what no later sample reaches, in large steps to keep the copy rare
  const long keep = base - reach_;
  if (keep > faded_first_) {
    faded_head_ += size_t(keep - faded_first_);
    faded_first_ = keep;
  }
  if (faded_head_ >= 65536 && faded_head_ * 2 >= faded_.size()) {
    faded_.erase(faded_.begin(), faded_.begin() + long(faded_head_));
    faded_head_ = 0;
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
