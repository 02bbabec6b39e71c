#include <cmath>
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "boundary.h"
#include "loopback.h"

using namespace nks;
using namespace nks::top;

namespace {

constexpr int kStationNumber[kStations] = {0x31, 0x42};
constexpr long kFrameWait = 600000;   // descriptor to the end of its PPDU
constexpr long kRecordWait = 400000;  // end of a PPDU to its last record
constexpr int kGi = 756;

// LINK

StationSetup setup_for(int station, const BenchConfig &config) {
  StationSetup setup;
  setup.station_number = kStationNumber[station];
  setup.line_cycles = int(config.mains_period * kCyclesPerSample);
  setup.map = qpsk_map(CodeRate::half, kGi);
  return setup;
}

void start(Bench &bench, const BenchConfig &config) {
  for (int s = 0; s < kStations; ++s) bench.set_reset(s, false);
  bench.run(3);
  for (int s = 0; s < kStations; ++s) bench.setup(s, setup_for(s, config));
}

// Mean power of the SYNCP periods of a model PPDU, full scale 1
double syncp_power(const TxResult &model) {
  double power = 0;
  for (int n = 512; n < 3584; ++n) power += double(model.dac[size_t(n)]) * model.dac[size_t(n)];
  return power / 3072.0 / (2048.0 * 2048.0);
}

HostFrame frame_for(Random &random, int tag, int pbs) {
  return random_data_frame(random, tag, pbs, 0, 0, true, kStationNumber[kStationB]);
}

// ONE FRAME FROM A TO B

struct Outcome {
  bool sent = false;       // the PPDU left A's DAC
  long start_cycle = -1;   // cycle in which afe_tx_en rose
  bool fc = false;         // B recorded the right FC
  int passed = 0;          // PBs that passed with the body sent
  bool status = false;     // A's TX status says sent, with the SACK of every PB
};

Outcome send_frame(Bench &bench, const BenchConfig &config, const HostFrame &frame, const std::string &what) {
  Outcome outcome;
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], setup_for(kStationA, config));
  bench.tx[kStationA].push(frame);
  if (!bench.run_until([&] { return !bench.bursts[kStationA].empty(); }, kFrameWait)) {
    dump_state(bench, kStationA);
    bench.check(false, what + ": station A sent no PPDU");
    return outcome;
  }
  const DacBurst burst = bench.bursts[kStationA].front();
  bench.bursts[kStationA].pop_front();
  outcome.sent = true;
  outcome.start_cycle = burst.start;
  bench.check(burst.samples == model.dac, what + ": the PPDU on A's DAC differs from the model");

  // B's FC record, then one packet per PB
  auto &records = bench.rx[kStationB].records;
  if (!bench.run_until([&] { return !records.empty(); }, kRecordWait)) return outcome;
  const RxRecord fc = records.front();
  records.pop_front();
  outcome.fc = fc.words == fc_record(model.fc, true);
  bench.check(outcome.fc, what + ": FC record " + words_text(fc.words) + ", model " +
                              words_text(fc_record(model.fc, true)));
  const size_t count = frame.bodies.size();
  auto &packets = bench.rx[kStationB].packets;
  bench.run_until([&] { return packets.size() >= count; }, kRecordWait);
  for (size_t i = 0; i < count && !packets.empty(); ++i) {
    const RxPacket packet = packets.front();
    packets.pop_front();
    const bool pass = ((packet.status >> 13) & 3) == uint32_t(rx::PbResult::pass);
    outcome.passed += pass && packet.body == frame.bodies[i] ? 1 : 0;
  }

  // A's TX status after any SACK FC record it heard
  auto &own = bench.rx[kStationA].records;
  const uint32_t all = (1u << count) - 1;
  for (;;) {
    if (!bench.run_until([&] { return !own.empty(); }, kRecordWait)) break;
    const RxRecord record = own.front();
    own.pop_front();
    if ((record.words[0] & 0xf) != kRecordTxStatus) continue;
    const uint32_t word0 = kRecordTxStatus | (uint32_t(frame.descriptor[0] & 0xff) << 8) |
                           (uint32_t(TxResultCode::sent) << 16) | (1u << 18);
    outcome.status = record.words == std::vector<uint32_t>{word0, all};
    bench.check(outcome.status, what + ": TX status " + words_text(record.words));
    break;
  }

  // B's SACK burst is not a PPDU of A
  bench.run(4 * 4096);
  bench.bursts[kStationB].clear();
  return outcome;
}

bool received(const Outcome &o, const HostFrame &frame) {
  return o.sent && o.fc && o.passed == int(frame.bodies.size()) && o.status;
}

// B's synchronizer model fed with the same ADC samples: its gain steps,
// detections and frames
void print_sync_model(int station, const sync::Synchronizer &model) {
  const char name = char('A' + station);
  for (const sync::GainStep &step : model.gains) {
    std::fprintf(stderr, "  station %c model: gain %d from sample %ld\n", name, step.gain, step.sample);
  }
  for (const sync::Detection &d : model.detections) {
    std::fprintf(stderr, "  station %c model: detection at %ld%s\n", name, d.sample, d.prs ? " in a PRS slot" : "");
  }
  for (const sync::FrameTiming &f : model.frames) {
    std::fprintf(stderr, "  station %c model: frame %d detected %ld, peak %ld, boundary %ld, F %ld, M %d, keep %x, "
                 "gain %d\n", name, f.frame_id, f.detect, f.peak, f.boundary, f.start, f.periods, f.keep,
                 model.gain_at(f.frozen));
  }
}

// TESTS

// Frames from A to B under the tones of the configuration. A sends in the CSMA
// region, so its own carrier sense must stay low under the same tones.
void frames_under_tones(Bench &bench, const BenchConfig &config, int frames, bool strict) {
  start(bench, config);
  int ok = 0;
  for (int f = 0; f < frames; ++f) {
    const int pbs = 1 + int(bench.random.below(4));
    const HostFrame frame = frame_for(bench.random, 0x50 + f, pbs);
    const Outcome o = send_frame(bench, config, frame, "frame " + std::to_string(f));
    ok += received(o, frame) ? 1 : 0;
    std::fprintf(stderr, "  frame %d: %d PBs, sent %d, FC %d, %d passed, status %d", f, pbs, int(o.sent), int(o.fc),
                 o.passed, int(o.status));
    if (!config.channel.interferers.empty() && o.sent) {
      // The first tone's phase in cycles at the PPDU's first sample on B's input
      const nks::top::Interferer &tone = config.channel.interferers.front();
      const long first = o.start_cycle / kCyclesPerSample + config.channel.latency;
      double cycles = tone.phase / (2.0 * M_PI) + tone.frequency_hz * double(first) / 1.0e8;
      cycles -= std::floor(cycles);
      std::fprintf(stderr, ", tone phase %.3f at sample %ld", cycles, first);
    }
    std::fprintf(stderr, "\n");
  }
  std::printf("  frames received %d of %d\n", ok, frames);
  if (strict) bench.check(ok == frames, std::to_string(ok) + " of " + std::to_string(frames) + " frames received");
}

// One frame with a 30 dB burst of 200 samples centred `at` samples after the
// PPDU's first sample on B's input, locked to the mains phase.
void burst_on_preamble(int argc, char **argv, BenchConfig config, long at) {
  const int pbs = 2;
  long start_cycle = -1;
  {
    // The frame's start on air, without the burst
    Bench bench(argc, argv, "top_sync_burst_plan", config);
    bench.run(8);
    start(bench, config);
    const HostFrame frame = frame_for(bench.random, 0x60, pbs);
    start_cycle = send_frame(bench, config, frame, "planning frame").start_cycle;
  }

  Random random(1);
  const TxResult model = model_ppdu(frame_for(random, 0x60, pbs), kStationNumber[kStationA],
                                    setup_for(kStationA, config));
  const double power = syncp_power(model);
  const double period = config.mains_period;
  const long burst_start = start_cycle / kCyclesPerSample + config.channel.latency + at - 100;
  double phase = config.mains_phase + double(burst_start) / period;
  phase -= std::floor(phase);
  config.channel.impulses.enabled = true;
  config.channel.impulses.window_start = phase;
  config.channel.impulses.window_end = phase + 201.0 / period;
  config.channel.impulses.bursts_per_cycle = 1;
  config.channel.impulses.burst_length = 200;
  config.channel.impulses.decay = 1.0e9;
  config.channel.impulses.amplitude = std::sqrt(2.0 * power * 1000.0);

  Bench bench(argc, argv, "top_sync_burst", config);
  try {
    bench.run(8);
    start(bench, config);
    const HostFrame frame = frame_for(bench.random, 0x60, pbs);
    const Outcome o = send_frame(bench, config, frame, "frame under the burst");
    bench.check(o.start_cycle == start_cycle, "the frame started at cycle " + std::to_string(o.start_cycle) +
                                                  ", planned " + std::to_string(start_cycle));
    std::fprintf(stderr, "  burst from sample %ld of the PPDU, SYNCP power %.5f, FC %d, %d of %d passed\n", at - 100,
                 power, int(o.fc), o.passed, pbs);
    bench.check(received(o, frame), "the frame with a burst centred on sample " + std::to_string(at) +
                                        " was not received");
  } catch (const Failure &) {
  }
  std::exit(bench.finish());
}

}  // namespace

int main(int argc, char **argv) {
  const std::string name = test_name(argc, argv, "top_sync_tones");
  BenchConfig config;
  config.mains_period = 150000;
  config.max_cycles = plusarg(argc, argv, "max_cycles", 1500000);

  Random random(1);
  const TxResult model = model_ppdu(frame_for(random, 0x50, 1), kStationNumber[kStationA],
                                    setup_for(kStationA, config));
  const double power = syncp_power(model);
  const double snr_db = double(plusarg(argc, argv, "snr", 20));
  config.channel.noise_rms = std::sqrt(power * std::pow(10.0, -snr_db / 10.0));
  config.channel.clock_offset_ppm = double(plusarg(argc, argv, "ppm", 0));

  if (name == "top_sync_burst") {
    burst_on_preamble(argc, argv, config, plusarg(argc, argv, "at", 3964));
  }

  // Tones against the SYNCP's power, the first at 9.765625 MHz unless given
  const double first_db = double(plusarg(argc, argv, "tone_db", name == "top_sync_tone_above" ? 10 : 0));
  const double first_hz = double(plusarg(argc, argv, "tone_hz", 9765625));
  const double first_phase = 0.001 * double(plusarg(argc, argv, "tone_phase", 300));
  config.channel.interferers.push_back(
      {first_hz, std::sqrt(2.0 * power * std::pow(10.0, first_db / 10.0)), first_phase});
  if (plusarg(argc, argv, "second", name == "top_sync_tones" ? 1 : 0)) {
    const double second_hz = double(plusarg(argc, argv, "second_hz", 21234567));
    config.channel.interferers.push_back({second_hz, std::sqrt(2.0 * power), 1.1});
  }
  std::fprintf(stderr, "  SYNCP power %.5f, noise %.1f dB below, tone %.1f dB at %.0f Hz, %zu tones\n", power,
               snr_db, first_db, first_hz, config.channel.interferers.size());

  Bench bench(argc, argv, name.c_str(), config);
  std::unique_ptr<BoundaryCheck> boundary;
  if (plusarg(argc, argv, "boundary", 1)) boundary.reset(new BoundaryCheck(bench, 3, true));
  try {
    bench.run(8);
    if (name == "top_sync_tones") {
      frames_under_tones(bench, config, int(plusarg(argc, argv, "frames", 2)), true);
    } else if (name == "top_sync_tone_above") {
      frames_under_tones(bench, config, int(plusarg(argc, argv, "frames", 2)), true);
    } else {
      bench.fail("no test named " + name);
    }
  } catch (const Failure &) {
  }
  if (boundary) {
    for (int s = 0; s < kStations; ++s) print_sync_model(s, boundary->sync_model(s));
    boundary->report();
  }
  return bench.finish();
}
