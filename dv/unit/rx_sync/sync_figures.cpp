// Detection figures of the synchronizer model: missed frames in noise and false
// detections on noise alone and on a tone alone.

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "afe_model.h"
#include "channel_model.h"
#include "figures.h"
#include "nks_model.h"
#include "nks_model_sync.h"

namespace {


// Frames one by one at `snr_db` below the SYNCP's power. A frame counts as found
// when the model establishes it with F within 24 samples of 32 before its start.
int missed_frames(int frames, double snr_db, uint64_t seed) {
  const std::vector<double> ppdu = sound_ppdu();
  int missed = 0;
  for (int f = 0; f < frames; ++f) {
    nks::top::ChannelConfig channel;
    channel.noise_rms = kSyncpRms * std::pow(10.0, -snr_db / 20.0);
    channel.seed = seed * 1000 + uint64_t(f);
    nks::top::Channel medium(channel);
    nks::top::AfeConfig afe_config;
    afe_config.seed = seed * 1000 + uint64_t(f) + 500;
    nks::top::Afe afe(afe_config);
    nks::sync::Synchronizer model;
    const long lead = 3000 + long((seed * 7919 + uint64_t(f) * 104729) % 6000);
    const long total = lead + long(ppdu.size()) + 4000;
    for (long n = 0; n < total; ++n) {
      const long k = n - lead;
      const double sent = k >= 0 && k < long(ppdu.size()) ? ppdu[size_t(k)] : 0.0;
      model.sample(afe.adc(medium.step(sent), model.gain(), true));
    }
    const long expected = lead + channel.latency - 32;
    bool found = false;
    for (const nks::sync::FrameTiming &frame : model.frames) found |= std::labs(frame.start - expected) <= 24;
    if (std::getenv("SYNC_FIGURES_LOG")) {
      for (const nks::sync::Detection &d : model.detections)
        std::printf("  frame %d: detection at %ld of the PPDU, %d agreeing\n", f, d.sample - lead - channel.latency,
                    d.agreeing);
      for (const nks::sync::FrameTiming &frame : model.frames)
        std::printf("  frame %d: F %ld against %ld\n", f, frame.start, expected);
    }
    missed += found ? 0 : 1;
  }
  return missed;
}

// Detections over `samples` samples of noise, or of a tone at `tone_hz` with
// noise 30 dB below it.
struct FalseCount {
  long detections = 0;
  long passed = 0;
  long frames = 0;
};

FalseCount false_detections(long samples, double tone_hz, uint64_t seed) {
  nks::top::ChannelConfig channel;
  channel.seed = seed;
  if (tone_hz > 0) {
    channel.interferers.push_back({tone_hz, kSyncpRms * 1.41, 0.7});
    channel.noise_rms = kSyncpRms * 0.0316;
  } else {
    channel.noise_rms = kSyncpRms;
  }
  nks::top::Channel medium(channel);
  nks::top::AfeConfig afe_config;
  afe_config.seed = seed + 1;
  nks::top::Afe afe(afe_config);
  nks::sync::Synchronizer model;
  FalseCount count;
  for (long n = 0; n < samples; ++n) {
    model.sample(afe.adc(medium.step(0.0), model.gain(), true));
  }
  count.detections = long(model.detections.size());
  for (const nks::sync::Detection &d : model.detections) count.passed += d.passed ? 1 : 0;
  count.frames = long(model.frames.size());
  return count;
}

}  // namespace

int main(int argc, char **argv) {
  const uint64_t seed = uint64_t(argument(argc, argv, "seed", 1));
  const int frames = int(argument(argc, argv, "frames", 100));
  const double snr_db = argument(argc, argv, "snr", -7.0);
  const long samples = long(argument(argc, argv, "samples", 1e7));

  const int missed = missed_frames(frames, snr_db, seed);
  std::printf("missed detection at %.1f dB (SYNCP power to noise over 0 to 50 MHz): %d of %d frames\n", snr_db,
              missed, frames);

  const FalseCount noise = false_detections(samples, 0.0, seed);
  std::printf("noise alone, %ld samples: %ld detections, %ld passed probes, %ld frames\n", samples,
              noise.detections, noise.passed, noise.frames);
  const FalseCount tone = false_detections(samples, 9.765625e6, seed + 2);
  std::printf("tone at 9.765625 MHz alone, %ld samples: %ld detections, %ld passed probes, %ld frames\n", samples,
              tone.detections, tone.passed, tone.frames);
  const FalseCount off = false_detections(samples, 9.765625e6 + 0.2 * 195312.5, seed + 4);
  std::printf("tone at 9.804688 MHz alone, %ld samples: %ld detections, %ld passed probes, %ld frames\n", samples,
              off.detections, off.passed, off.frames);
  return 0;
}
