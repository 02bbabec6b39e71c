// Gain-control figures of the synchronizer model: frames whose first detection
// fails, over seeds and SNR, and frames found under a strong tone over its phase.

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

constexpr double kPi = 3.14159265358979323846;

uint64_t mix(uint64_t v) {
  v ^= v >> 33;
  v *= 0xff51afd7ed558ccdULL;
  v ^= v >> 33;
  v *= 0xc4ceb9fe1a85ec53ULL;
  return v ^ (v >> 33);
}

double unit_draw(uint64_t seed, uint64_t salt) {
  return double(mix(seed * 0x9e3779b97f4a7c15ULL + salt) >> 11) / 9007199254740992.0;
}

// One PPDU after a lead of idle medium. Samples are counted on the receiver,
// and the PPDU's first sample arrives at `arrival`.
struct Trial {
  nks::sync::Synchronizer model;
  long arrival = 0;
};

void run_trial(Trial &trial, const std::vector<std::vector<double>> &ppdus, double level, double snr_db,
               const std::vector<nks::top::Interferer> &tones, uint64_t seed, long lead, long gap) {
  nks::top::ChannelConfig channel;
  channel.noise_rms = level * kSyncpRms * std::pow(10.0, -snr_db / 20.0);
  channel.interferers = tones;
  channel.seed = seed;
  nks::top::Channel medium(channel);
  nks::top::AfeConfig afe_config;
  afe_config.seed = seed + 7;
  nks::top::Afe afe(afe_config);
  std::vector<double> sent(size_t(lead), 0.0);
  for (const std::vector<double> &ppdu : ppdus) {
    for (double v : ppdu) sent.push_back(level * v);
    sent.insert(sent.end(), size_t(gap), 0.0);
  }
  trial.arrival = lead + channel.latency;
  for (size_t n = 0; n < sent.size(); ++n) {
    trial.model.sample(afe.adc(medium.step(sent[n]), trial.model.gain(), true));
  }
}

// GAIN STEP AFTER AN EARLY DETECTION

struct StepCount {
  int frames = 0;
  int found = 0;          // F within 24 samples of 32 before the true start
  int first_failed = 0;   // the first detection in the preamble established no frame
  int stepped = 0;        // of those, the gain moved between detection and failure
  int lost = 0;           // of those, no frame found
  int periods[5] = {};    // M of the frames found
  int later_periods[5] = {};  // M of the frames found by a later detection
};

void gain_step_figures(int first_seed, int seeds, double snr_db, uint64_t base, bool verbose) {
  const std::vector<std::vector<double>> ppdu = {sound_ppdu()};
  StepCount count;
  for (int s = first_seed; s < first_seed + seeds; ++s) {
    const uint64_t seed = base * 100000 + uint64_t(s);
    const double level_db = -20.0 + 30.0 * unit_draw(seed, 1);
    const long lead = 3000 + long(6000.0 * unit_draw(seed, 2));
    Trial trial;
    run_trial(trial, ppdu, std::pow(10.0, level_db / 20.0), snr_db, {}, seed, lead, 12000);
    const long expected = trial.arrival - 32;
    ++count.frames;

    const nks::sync::FrameTiming *frame = nullptr;
    for (const nks::sync::FrameTiming &f : trial.model.frames) {
      if (std::labs(f.start - expected) <= 24) frame = &f;
    }
    if (frame) {
      ++count.found;
      ++count.periods[frame->periods];
    }
    const nks::sync::Detection *first = nullptr;
    for (const nks::sync::Detection &d : trial.model.detections) {
      if (!first && d.sample >= trial.arrival) first = &d;
    }
    if (verbose && frame && frame->periods < 4) {
      std::printf("  seed %llu level %.1f dB: M %d, detection %ld into the PPDU, gain", (unsigned long long)seed,
                  level_db, frame->periods, frame->detect - trial.arrival);
      for (const nks::sync::GainStep &g : trial.model.gains) {
        if (g.sample > trial.arrival - 1024 && g.sample < trial.arrival + 5000) {
          std::printf(" %d at %ld", g.gain, g.sample - trial.arrival);
        }
      }
      std::printf("\n");
    }
    if (!first || (frame && frame->detect == first->sample)) continue;
    ++count.first_failed;
    bool step = false;
    for (const nks::sync::GainStep &g : trial.model.gains) {
      step |= g.sample > first->sample && g.sample <= first->sample + 1536;
    }
    count.stepped += step ? 1 : 0;
    if (frame) {
      ++count.later_periods[frame->periods];
    } else {
      ++count.lost;
    }
    if (verbose) {
      std::printf("  seed %llu level %.1f dB: first detection %ld into the PPDU%s, %s\n", (unsigned long long)seed,
                  level_db, first->sample - trial.arrival, step ? " then a gain step" : "",
                  frame ? ("found again at " + std::to_string(frame->detect - trial.arrival) + ", M " +
                           std::to_string(frame->periods)).c_str()
                        : "lost");
    }
  }
  std::printf("SNR %4.1f dB: %d frames, %d found (M 4/2/1: %d/%d/%d); first detection failed %d, after a gain "
              "step %d, lost %d, found later with M 4/2/1: %d/%d/%d\n",
              snr_db, count.frames, count.found, count.periods[4], count.periods[2], count.periods[1],
              count.first_failed, count.stepped, count.lost, count.later_periods[4], count.later_periods[2],
              count.later_periods[1]);
}

// STRONG TONE OVER ITS PHASE

void tone_phase_figures(int phases, double tone_db, double snr_db, uint64_t base, bool verbose) {
  const std::vector<double> one = sound_ppdu();
  const std::vector<std::vector<double>> ppdus = {one, one};
  const long gap = 20000;
  const double frequency = 9765625.0;
  int found_total = 0;
  for (int p = 0; p < phases; ++p) {
    const double phase = 2.0 * kPi * p / phases;
    const double amplitude = kSyncpRms * std::sqrt(2.0) * std::pow(10.0, tone_db / 20.0);
    Trial trial;
    run_trial(trial, ppdus, 1.0, snr_db, {{frequency, amplitude, phase}}, base * 1000 + uint64_t(p), 6000, gap);
    for (size_t k = 0; k < ppdus.size(); ++k) {
      const long arrival = trial.arrival + long(k) * (long(one.size()) + gap);
      const nks::sync::FrameTiming *hit = nullptr;
      for (const nks::sync::FrameTiming &f : trial.model.frames) {
        if (std::labs(f.start - (arrival - 32)) <= 40) hit = &f;
      }
      found_total += hit ? 1 : 0;
      // The tone's phase in cycles at the PPDU's first sample
      double cycles = p / double(phases) + frequency * double(arrival) / 1.0e8;
      cycles -= std::floor(cycles);
      if (verbose || !hit) {
        std::printf("  tone phase %.3f at the PPDU: %s\n", cycles,
                    hit ? ("found, M " + std::to_string(hit->periods)).c_str() : "lost");
      }
    }
  }
  std::printf("tone %.1f dB at 9.765625 MHz, noise %.1f dB below the SYNCP: %d of %d frames over %d phases\n",
              tone_db, snr_db, found_total, 2 * phases, phases);
}

}  // namespace

int main(int argc, char **argv) {
  const uint64_t seed = uint64_t(argument(argc, argv, "seed", 1));
  const bool verbose = argument(argc, argv, "verbose", 0) != 0;
  if (argument(argc, argv, "tone", 0) != 0) {
    tone_phase_figures(int(argument(argc, argv, "phases", 8)), argument(argc, argv, "tone_db", 10.0),
                       argument(argc, argv, "snr", 20.0), seed, verbose);
    return 0;
  }
  const int seeds = int(argument(argc, argv, "seeds", 200));
  const int first = int(argument(argc, argv, "first", 0));
  const double snr = argument(argc, argv, "snr", 0);
  if (snr > 0) {
    gain_step_figures(first, seeds, snr, seed, verbose);
    return 0;
  }
  for (double each : {10.0, 12.5, 15.0, 17.5, 20.0, 25.0, 30.0}) gain_step_figures(first, seeds, each, seed, verbose);
  return 0;
}
