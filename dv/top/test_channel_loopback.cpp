#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "boundary.h"
#include "loopback.h"

using namespace nks;
using namespace nks::top;

namespace {

#ifndef NKS_TEST_NAME
#define NKS_TEST_NAME "top_channel_impairments"
#endif

constexpr int kStationNumber[kStations] = {0x11, 0x22};
constexpr long kFrameWait = 4000000;
constexpr long kRecordWait = 400000;

// RMS of a full QPSK frame's payload on the 30 MHz band, in full-scale units.
double payload_rms(const StationSetup &setup) {
  Random random(7);
  const HostFrame frame = random_data_frame(random, 1, 4, 0, 0, false, 0);
  const TxResult model = model_ppdu(frame, 0, setup);
  double power = 0;
  size_t count = 0;
  for (size_t n = kPreambleLength; n < model.dac.size(); ++n, ++count) power += double(model.dac[n]) * model.dac[n];
  return std::sqrt(power / double(count)) / 2048.0;
}

StationSetup station_setup(int station, const BenchConfig &config, int gi) {
  StationSetup setup;
  setup.station_number = kStationNumber[station];
  setup.line_cycles = int(config.mains_period * kCyclesPerSample);
  setup.map = qpsk_map(CodeRate::half, gi);
  return setup;
}

// The next PPDU of a station, skipping its PRS bursts.
DacBurst next_ppdu(Bench &bench, int station, const std::string &what) {
  for (;;) {
    if (!bench.run_until([&] { return !bench.bursts[station].empty(); }, kFrameWait)) {
      bench.fail(what + ": no PPDU on dac_data of station " + std::to_string(station));
    }
    DacBurst burst = bench.bursts[station].front();
    bench.bursts[station].pop_front();
    if (burst.samples.size() != size_t(kPrsLength)) return burst;
  }
}

// A frame from A to B: the DAC against the model, B's FC record, and every
// PB packet. With `require_pass`, every PB must pass with its body intact.
void send_and_check(Bench &bench, const StationSetup setup[kStations], const HostFrame &frame, bool require_pass,
                    const std::string &what) {
  const int tag = int(frame.descriptor[0] & 0xff);
  const int count = int(frame.bodies.size());
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], setup[kStationA]);
  bench.tx[kStationA].push(frame);

  const DacBurst burst = next_ppdu(bench, kStationA, what);
  size_t mismatches = burst.samples.size() == model.dac.size() ? 0 : 1;
  for (size_t n = 0; n < std::min(burst.samples.size(), model.dac.size()); ++n) {
    mismatches += burst.samples[n] != model.dac[n] ? 1 : 0;
  }
  bench.check(mismatches == 0, what + ": PPDU differs from the model in " + std::to_string(mismatches) + " samples");

  if (!bench.run_until([&] { return !bench.rx[kStationB].records.empty(); }, kRecordWait)) {
    bench.fail(what + ": no FC record at the receiver");
  }
  const RxRecord fc = bench.rx[kStationB].records.front();
  bench.rx[kStationB].records.pop_front();
  bench.check(fc.words == fc_record(model.fc, true), what + ": FC record differs from the model's FC");

  auto &packets = bench.rx[kStationB].packets;
  if (!bench.run_until([&] { return int(packets.size()) >= count; }, kRecordWait)) {
    bench.fail(what + ": " + std::to_string(packets.size()) + " of " + std::to_string(count) + " PB packets");
  }
  int passed = 0;
  for (int i = 0; i < count; ++i) {
    const RxPacket packet = packets.front();
    packets.pop_front();
    const std::string pb = what + " PB " + std::to_string(i);
    const bool pass = ((packet.status >> 13) & 3) == 0;
    passed += pass ? 1 : 0;
    bench.check((packet.status & 0xff) == uint32_t(tag), pb + ": status " + hex(packet.status) + " carries another frame ID than " + hex(tag));
    bench.check(((packet.status >> 8) & 0x1f) == uint32_t(i), pb + ": status " + hex(packet.status) + " carries another index");
    if (pass) bench.check(packet.body == frame.bodies[size_t(i)], pb + ": passed with a body that differs");
  }
  std::fprintf(stderr, "  %s: %d of %d PBs passed\n", what.c_str(), passed, count);
  if (require_pass) bench.check(passed == count, what + ": " + std::to_string(count - passed) + " PBs failed");

  // The sender's own records (its TX status and the SACK it heard)
  bench.run(kRecordWait / 4);
  bench.rx[kStationA].records.clear();
}

// Multipath, noise, two interferers and a sample-clock offset long enough for
// several window slips in one frame. Every PB must come back.
void impairments(Bench &bench, const BenchConfig &config, int frames, int max_pbs) {
  StationSetup setup[kStations];
  for (int s = 0; s < kStations; ++s) setup[s] = station_setup(s, config, 756);
  for (int s = 0; s < kStations; ++s) bench.set_reset(s, false);
  bench.run(3);
  for (int s = 0; s < kStations; ++s) bench.setup(s, setup[s]);

  for (int f = 0; f < frames; ++f) {
    const int count = f == 0 ? max_pbs : 1 + int(bench.random.below(uint32_t(max_pbs)));
    const HostFrame frame =
        random_data_frame(bench.random, int(bench.random.below(256)), count, 0, 0, true, kStationNumber[kStationB]);
    send_and_check(bench, setup, frame, true, "frame " + std::to_string(f));
  }
}

// Impulse bursts locked to the mains phase over every frame. PBs may fail,
// but every PB still gets exactly one record, in order.
void impulses(Bench &bench, const BenchConfig &config, int frames, int max_pbs) {
  StationSetup setup[kStations];
  for (int s = 0; s < kStations; ++s) setup[s] = station_setup(s, config, 756);
  for (int s = 0; s < kStations; ++s) bench.set_reset(s, false);
  bench.run(3);
  for (int s = 0; s < kStations; ++s) bench.setup(s, setup[s]);

  for (int f = 0; f < frames; ++f) {
    const int count = 1 + int(bench.random.below(uint32_t(max_pbs)));
    const HostFrame frame =
        random_data_frame(bench.random, int(bench.random.below(256)), count, 0, 0, true, kStationNumber[kStationB]);
    send_and_check(bench, setup, frame, false, "frame " + std::to_string(f));
  }
}

// A frame of QPSK PBs with a strong burst placed on payload symbols, so some
// PBs fail while the FC passes. Every status record, failed or passed, must
// equal the one the models give from the RTL's own LLR rows (result,
// iterations under the RX_CFG limit, mean LLR magnitude and body), and the
// SACK must name exactly the PBs that passed.
void impulse_fail(Bench &bench, const BenchConfig &config, const BoundaryCheck &boundary, int pbs,
                  const std::vector<int> &hit_symbols) {
  StationSetup setup[kStations];
  for (int s = 0; s < kStations; ++s) setup[s] = station_setup(s, config, 756);
  for (int s = 0; s < kStations; ++s) bench.set_reset(s, false);
  bench.run(3);
  for (int s = 0; s < kStations; ++s) bench.setup(s, setup[s]);

  const int tag = 0x5c;
  const HostFrame frame = random_data_frame(bench.random, tag, pbs, 0, 0, true, kStationNumber[kStationB]);
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], setup[kStationA]);
  bench.tx[kStationA].push(frame);

  // Bursts at B's ADC, timed from A's rise and the channel's latency
  if (!bench.run_until([&] { return bench.pins[kStationA].afe_tx_en() != 0; }, kFrameWait)) {
    bench.fail("no PPDU from station A");
  }
  const int gi = setup[kStationA].map.gi;
  const long first = bench.channel(kStationA).samples() + config.channel.latency;
  for (int symbol : hit_symbols) {
    bench.channel(kStationA).add_burst(first + kPreambleLength + long(kFftSize + gi) * (1 + symbol) + gi);
  }
  const DacBurst burst = next_ppdu(bench, kStationA, "frame");
  bench.check(burst.samples == model.dac, "frame: PPDU differs from the model");

  if (!bench.run_until([&] { return !bench.rx[kStationB].records.empty(); }, kRecordWait)) {
    bench.fail("no FC record at the receiver");
  }
  const RxRecord fc = bench.rx[kStationB].records.front();
  bench.rx[kStationB].records.pop_front();
  bench.check(fc.words == fc_record(model.fc, true), "FC record differs from the model's FC");

  auto &packets = bench.rx[kStationB].packets;
  if (!bench.run_until([&] { return int(packets.size()) >= pbs; }, kRecordWait)) {
    bench.fail(std::to_string(packets.size()) + " of " + std::to_string(pbs) + " PB packets");
  }
  const auto &verdicts = boundary.pb_verdicts(kStationB);
  bench.check(verdicts.size() == size_t(pbs), std::to_string(verdicts.size()) + " PB done tokens at the receiver for " +
                                                 std::to_string(pbs) + " PBs");
  const int limit = setup[kStationB].iteration_limit;
  int passed = 0;
  uint32_t sack_bits = 0;
  for (int i = 0; i < pbs && i < int(verdicts.size()); ++i) {
    const RxPacket packet = packets.front();
    packets.pop_front();
    const auto &verdict = verdicts[size_t(i)];
    rx::PbResult result = rx::PbResult::short_pb;
    int iterations = 0;
    int mean_llr = 0;
    std::vector<uint32_t> body;
    if (verdict.decoded) {
      const bool pass = verdict.result.passed && verdict.result.iterations <= limit;
      result = pass ? rx::PbResult::pass : rx::PbResult::fail;
      iterations = pass ? verdict.result.iterations : limit;
      mean_llr = verdict.result.mean_llr;
      body = rx::body_words(verdict.result.streams[size_t(iterations - 1)]);
    }
    const uint32_t status = rx::status_word(tag, i, result, iterations, mean_llr);
    const std::string pb = "PB " + std::to_string(i);
    bench.check(packet.status == status, pb + ": status " + hex(packet.status) + ", the models give " + hex(status));
    bench.check(packet.body == body, pb + ": body of " + std::to_string(packet.body.size()) +
                                         " words differs from the models' last decisions");
    if (result == rx::PbResult::pass) {
      bench.check(packet.body == frame.bodies[size_t(i)], pb + ": passed with a body that differs from the one sent");
      sack_bits |= 1u << i;
      ++passed;
    }
    std::fprintf(stderr, "  %s: status %s, %s after %d iterations, mean LLR %d\n", pb.c_str(),
                 hex(packet.status).c_str(), result == rx::PbResult::pass ? "passed" : "failed", iterations, mean_llr);
  }
  std::fprintf(stderr, "  %d of %d PBs passed\n", passed, pbs);
  bench.check(passed < pbs, "no PB failed, so the records of failed PBs were not exercised");
  bench.check(passed > 0, "every PB failed");

  // The sender may hear the SACK as an FC record before its TX status
  auto &records = bench.rx[kStationA].records;
  for (;;) {
    if (!bench.run_until([&] { return !records.empty(); }, kRecordWait)) bench.fail("no TX status at the sender");
    const RxRecord record = records.front();
    records.pop_front();
    if ((record.words[0] & 0xf) == kRecordTxStatus) {
      const std::vector<uint32_t> expected = {kRecordTxStatus | (uint32_t(tag) << 8) | (1u << 18), sack_bits};
      bench.check(record.words == expected,
                  "TX status " + words_text(record.words) + ", expected " + words_text(expected));
      break;
    }
    std::vector<uint8_t> octets;
    for (int k = 0; k < 13 && record.words.size() == 5; ++k) {
      octets.push_back(uint8_t(record.words[1 + k / 4] >> (8 * (k % 4))));
    }
    const Bits bits = octets.size() == 13 ? bits_from_octets(octets) : Bits(104, 0);
    bench.check(bits_field(bits, 0, 2) == uint64_t(FrameType::sack) && bits_field(bits, 72, 32) == sack_bits,
                "record at the sender is not the frame's SACK: " + words_text(record.words));
  }
}

}  // namespace

int main(int argc, char **argv) {
  const std::string name = test_name(argc, argv, NKS_TEST_NAME);
  BenchConfig config;
  config.mains_period = 150000;
  config.max_cycles = plusarg(argc, argv, "max_cycles", 20000000);
  const double rms = payload_rms(station_setup(kStationA, config, 756));

  if (name == "top_channel_impairments") {
    const double snr_db = double(plusarg(argc, argv, "snr_db", 20));
    config.channel.taps = {{0, 1.0}, {9, 0.3}, {23, -0.12}};
    config.channel.noise_rms = rms * std::pow(10.0, -snr_db / 20.0);
    config.channel.noise_filter = {1.0, 0.5};
    config.channel.interferers = {{7.1e6, 0.3 * rms, 0.0}, {21.45e6, 0.1 * rms, 1.0}};
    config.channel.clock_offset_ppm = double(plusarg(argc, argv, "ppm", 40));
    std::fprintf(stderr, "  SNR %.1f dB, clock offset %.1f ppm\n", snr_db, config.channel.clock_offset_ppm);
  } else if (name == "top_channel_impulse_fail") {
    // Bursts only where the sequence places them, 30 times the payload RMS
    // and ringing through a whole FFT window
    config.channel.impulses.enabled = true;
    config.channel.impulses.bursts_per_cycle = 0;
    config.channel.impulses.burst_length = 4096;
    config.channel.impulses.decay = 4000.0;
    config.channel.impulses.amplitude = 30.0 * rms;
  } else if (name == "top_channel_impulses") {
    config.channel.impulses.enabled = true;
    config.channel.impulses.window_start = 0.0;
    config.channel.impulses.window_end = 0.5;
    config.channel.impulses.bursts_per_cycle = 2;
    config.channel.impulses.burst_length = 300;
    config.channel.impulses.amplitude = 4.0 * rms;
  }

  Bench bench(argc, argv, name.c_str(), config);
  std::unique_ptr<BoundaryCheck> boundary;
  if (plusarg(argc, argv, "boundary", 1)) {
    boundary.reset(new BoundaryCheck(bench, 3, plusarg(argc, argv, "sync_model", 0) != 0));
  }
  try {
    bench.run(8);
    const int frames = int(plusarg(argc, argv, "frames", 2));
    const int max_pbs = int(plusarg(argc, argv, "max_pbs", 20));
    if (name == "top_channel_impairments") {
      impairments(bench, config, frames, max_pbs);
    } else if (name == "top_channel_impulses") {
      impulses(bench, config, frames, max_pbs);
    } else if (name == "top_channel_impulse_fail" && boundary) {
      std::vector<int> symbols;
      for (long k = plusarg(argc, argv, "hit", 3), n = plusarg(argc, argv, "hits", 2); n > 0; --n, ++k) {
        symbols.push_back(int(k));
      }
      impulse_fail(bench, config, *boundary, max_pbs, symbols);
    } else {
      bench.fail("no test named " + name);
    }
  } catch (const Failure &) {
  }
  if (boundary) boundary->report();
  return bench.finish();
}
