#pragma once

#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

namespace nks::top {

// Analog levels are in converter full-scale units: 1.0 is the DAC's largest
// code and the ADC's clipping level at 0 dB gain.

struct Tap {
  int delay = 0;      // samples
  double gain = 1.0;
};

struct Interferer {
  double frequency_hz = 0;
  double amplitude = 0;  // peak
  double phase = 0;      // radians at receiver sample 0
};

// Bursts locked to the mains phase. The phase runs from 0 to 1 over one
// mains period, and 0 is the positive-going zero crossing.
struct ImpulseNoise {
  bool enabled = false;
  double mains_period = 2000000.0;    // samples, 50 Hz as LINE_CFG resets
  double window_start = 0.25;         // phase window of the bursts
  double window_end = 0.30;           // below window_start means it wraps
  int bursts_per_cycle = 1;
  int burst_length = 400;             // samples
  double amplitude = 0.5;             // peak at the burst start
  double decay = 100.0;               // samples per e-fold
  double ring_hz = 5.0e6;             // ringing frequency
};

struct ChannelConfig {
  std::vector<Tap> taps = {Tap{}};
  double noise_rms = 0;                    // after colouring
  std::vector<double> noise_filter = {1.0};  // FIR on white noise
  std::vector<Interferer> interferers;
  ImpulseNoise impulses;
  double mains_phase = 0;                  // mains phase at receiver sample 0
  double clock_offset_ppm = 0;             // receiver sample period longer by this much
  int latency = 256;                       // samples, lookahead of the resampler
  int resampler_reach = 128;               // input samples on each side of a resampled one
  uint64_t seed = 1;
};

// One direction of the medium at 100 MSa/s. Each call to step() takes the
// transmitter's next sample and returns the receiver's next sample. The
// receiver's sample n is taken at transmitter time n (1 + ppm 1e-6) - latency,
// so the two clocks drift apart while the tick counts stay equal. A positive
// offset eats into the latency by ppm 1e-6 samples a sample, and the model
// stops when less than the resampler's reach is left, so long runs need a
// larger latency or a negative offset.
//
// The resampler is a Kaiser-windowed sinc over 2 x resampler_reach samples.
// With the default reach of 128 it is within -79 dB of exact band-limited
// resampling up to 48.4 MHz (carrier 1,983) and within -48 dB at carrier
// 2,015. Above that a real signal cannot be resampled in so few samples,
// because its images at the other side of half the sample rate come too close
// (a reach of 6,144 holds -68 dB at carrier 2,047). Without a clock offset
// the samples pass unfiltered.
class Channel {
 public:
  explicit Channel(const ChannelConfig &config);

  double step(double transmitted);

  // Mains phase of the receiver sample that the next step() returns, and the
  // zero-cross detector output derived from it (high for phase below 0.5).
  double mains_phase() const;
  bool mains_high() const { return mains_phase() < 0.5; }

  // A new mains period in samples from the next sample on, with the phase
  // kept continuous.
  void set_mains_period(double period);
  // The mains phase moved by `turns` of a period from the next sample on.
  void shift_mains_phase(double turns) { config_.mains_phase += turns; }

  // True while the last returned sample held impulse noise.
  bool in_burst() const { return burst_active_; }

  // A burst of the configured shape starting at receiver sample `start`,
  // beside the scheduled ones. Impulses must be enabled.
  void add_burst(long start);

  long samples() const { return received_; }

 private:
  double gaussian();
  double uniform();
  double resample(double time) const;
  double impulse_sample();
  void schedule_bursts(long cycle);

  ChannelConfig config_;
  uint64_t state_;
  double noise_scale_;
  std::vector<double> noise_history_;
  size_t noise_index_ = 0;
  std::vector<double> kernel_;             // windowed sinc, per phase
  int reach_ = 0;
  std::vector<double> faded_;              // channel output before resampling
  size_t faded_head_ = 0;                  // first element still needed
  long faded_first_ = 0;                   // transmitter index of faded_[faded_head_]
  std::vector<double> tx_history_;         // ring for the taps
  size_t tx_index_ = 0;
  long transmitted_ = 0;
  long received_ = 0;
  long scheduled_cycle_ = -1;
  std::deque<long> burst_starts_;
  long burst_start_ = -1;
  double burst_phase_ = 0;
  double burst_sign_ = 1;
  bool burst_active_ = false;
};

}  // namespace nks::top
