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

#ifndef NKS_TEST_NAME
#define NKS_TEST_NAME "top_loopback_clean"
#endif

constexpr int kStationNumber[kStations] = {0x11, 0x22};
constexpr long kFrameWait = 2000000;   // descriptor to the end of its PPDU, a beacon period wait included
constexpr long kRecordWait = 400000;   // cycles from the end of a PPDU to its last record

// A line period of 150,000 samples keeps a wait for the first crossing short.
// Both directions share the mains phase.
BenchConfig bench_config(double noise_rms) {
  BenchConfig config;
  config.mains_period = 150000;
  config.channel.noise_rms = noise_rms;
  return config;
}

StationSetup station_setup(int station, const BenchConfig &config, const ToneMap &map, const CarrierMask &mask,
                           bool commit_mask) {
  StationSetup setup;
  setup.station_number = kStationNumber[station];
  setup.line_cycles = int(config.mains_period * kCyclesPerSample);
  setup.map = map;
  setup.mask = mask;
  setup.commit_mask = commit_mask;
  return setup;
}

// A few random notches inside the 30 MHz band, never below 128 used carriers.
CarrierMask random_mask(Random &random) {
  CarrierMask mask;
  for (int notch = 0; notch < 3; ++notch) {
    const int width = 1 + int(random.below(60));
    const int first = kFirstCarrier + int(random.below(uint32_t(kLastCarrier30 - kFirstCarrier - width)));
    for (int k = first; k < first + width; ++k) mask.notched[k] = 1;
  }
  return mask;
}

void release(Bench &bench, int station) {
  bench.set_reset(station, false);
  bench.run(3);
}

// PPDU AND PRS

// The next burst of afe_tx_en, or a stop when none comes in time.
DacBurst next_burst(Bench &bench, int station, long limit, const char *what) {
  if (!bench.run_until([&] { return !bench.bursts[station].empty(); }, limit)) {
    bench.fail(std::string("no ") + what + " on dac_data of station " + std::to_string(station) + " within " +
               std::to_string(limit) + " cycles");
  }
  DacBurst burst = bench.bursts[station].front();
  bench.bursts[station].pop_front();
  return burst;
}

void check_burst(Bench &bench, const DacBurst &burst, const std::vector<int32_t> &expected, const std::string &what) {
  bench.check(burst.after_tick, what + ": afe_tx_en rose in a cycle that does not follow afe_tick");
  bench.check(burst.cycles == long(expected.size()) * kCyclesPerSample,
              what + ": afe_tx_en high for " + std::to_string(burst.cycles) + " cycles, model PPDU gives " +
                  std::to_string(expected.size() * kCyclesPerSample));
  size_t mismatches = 0;
  size_t first = 0;
  const size_t common = std::min(burst.samples.size(), expected.size());
  for (size_t n = 0; n < common; ++n) {
    if (burst.samples[n] != expected[n]) {
      if (mismatches == 0) first = n;
      ++mismatches;
    }
  }
  bench.check(burst.samples.size() == expected.size(),
              what + ": " + std::to_string(burst.samples.size()) + " samples, model gives " +
                  std::to_string(expected.size()));
  bench.check(mismatches == 0, what + ": " + std::to_string(mismatches) + " samples differ from the model, first " +
                                   (mismatches ? std::to_string(first) + " (" + std::to_string(burst.samples[first]) +
                                                     ", model " + std::to_string(expected[first]) + ")"
                                               : std::string()));
}

// Priority slots: 3 signals in both, 2 in slot 0 and 1 in slot 1.
int prs_count(int priority) { return priority == 3 ? 2 : priority == 0 ? 0 : 1; }

// The PRS bursts of a frame, then its PPDU against the model. The PRS comes
// from the period of the station's committed mask.
DacBurst check_transmission(Bench &bench, int station, int priority, const TxResult &model, const std::string &what,
                            const CarrierMask &mask) {
  const std::vector<int32_t> prs = shape_prs(syncp_period(mask));
  for (int k = 0; k < prs_count(priority); ++k) {
    const DacBurst burst = next_burst(bench, station, kFrameWait, "PRS");
    check_burst(bench, burst, prs, what + " PRS " + std::to_string(k));
  }
  DacBurst burst = next_burst(bench, station, kFrameWait, "PPDU");
  if (burst.samples.size() == prs.size()) bench.fail(what + ": a PRS where the PPDU was expected");
  check_burst(bench, burst, model.dac, what + " PPDU");
  return burst;
}

// RECORDS

RxRecord next_record(Bench &bench, int station, long limit, const std::string &what) {
  if (!bench.run_until([&] { return !bench.rx[station].records.empty(); }, limit)) {
    dump_state(bench, station);
    bench.fail("no " + what + " on m_axis_rxfc of station " + std::to_string(station));
  }
  RxRecord record = bench.rx[station].records.front();
  bench.rx[station].records.pop_front();
  return record;
}

void check_tx_status(Bench &bench, const RxRecord &record, int tag, TxResultCode result, bool response_seen,
                     bool collision, uint32_t sack_bits, const std::string &what) {
  const uint32_t word0 = kRecordTxStatus | (uint32_t(tag) << 8) | (uint32_t(result) << 16) |
                         (uint32_t(response_seen) << 18) | (uint32_t(collision) << 19);
  const std::vector<uint32_t> expected = {word0, sack_bits};
  bench.check(record.words == expected,
              what + ": TX status " + words_text(record.words) + ", expected " + words_text(expected));
}

// Every PB of an admitted frame: one packet, in index order, with its body.
void check_pb_packets(Bench &bench, int station, const HostFrame &frame, int iteration_limit, bool require_pass,
                      const std::string &what) {
  const int tag = int(frame.descriptor[0] & 0xff);
  const int count = int(frame.bodies.size());
  auto &packets = bench.rx[station].packets;
  if (!bench.run_until([&] { return int(packets.size()) >= count; }, kRecordWait)) {
    bench.fail(what + ": " + std::to_string(packets.size()) + " of " + std::to_string(count) +
               " PB packets on m_axis_rxpb");
  }
  for (int i = 0; i < count; ++i) {
    const RxPacket packet = packets.front();
    packets.pop_front();
    const std::string pb = what + " PB " + std::to_string(i);
    const uint32_t low = packet.status & 0x7fff;
    const int iterations = int((packet.status >> 15) & 0x1f);
    const bool passed = low == status_low(tag, i, rx::PbResult::pass);
    if (require_pass) {
      bench.check(passed, pb + ": status " + hex(packet.status) + ", expected frame " + hex(tag) + " index " +
                              std::to_string(i) + " pass");
      bench.check(packet.body == frame.bodies[size_t(i)], pb + ": body differs from the one sent (" +
                                                              std::to_string(packet.body.size()) + " words)");
    } else {
      bench.check((low & 0x1fff) == (status_low(tag, i, rx::PbResult::pass) & 0x1fff),
                  pb + ": status " + hex(packet.status) + " names another frame or index");
    }
    if (passed) {
      bench.check(iterations >= 1 && iterations <= iteration_limit,
                  pb + ": " + std::to_string(iterations) + " iterations with a limit of " +
                      std::to_string(iteration_limit));
    }
    bench.check((packet.status >> 28) == 0, pb + ": status bits 31:28 set in " + hex(packet.status));
  }
}

// A SACK FC heard by the sender may come as an FC record. It must then
// acknowledge the frame.
void accept_sack_records(Bench &bench, int station, int tag, uint32_t sack_bits, const std::string &what) {
  auto &records = bench.rx[station].records;
  while (!records.empty() && (records.front().words[0] & 0xf) == kRecordFc) {
    const RxRecord record = records.front();
    records.pop_front();
    bench.check(record.words.size() == 5 && (record.words[0] & 0x10), what + ": FC record " +
                                                                         words_text(record.words));
    if (record.words.size() != 5) continue;
    std::vector<uint8_t> octets;
    for (int k = 0; k < 13; ++k) octets.push_back(uint8_t(record.words[1 + k / 4] >> (8 * (k % 4))));
    const Bits bits = bits_from_octets(octets);
    const bool is_sack = bits_field(bits, 0, 2) == uint64_t(FrameType::sack);
    bench.check(is_sack && int(bits_field(bits, 48, 8)) == tag && bits_field(bits, 72, 32) == sack_bits,
                what + ": FC record heard by the sender is not the SACK of the frame: " + words_text(record.words));
  }
}

// WHOLE FRAMES

struct Link {
  StationSetup setup[kStations];
};

// A frame from `from` to `to`, checked at the DAC, on the receiver's streams
// and in the sender's TX status.
void send_and_check(Bench &bench, const Link &link, int from, const HostFrame &frame, const std::string &what,
                    bool bodies_queued = false) {
  const int to = 1 - from;
  const int tag = int(frame.descriptor[0] & 0xff);
  const int priority = int((frame.descriptor[0] >> 24) & 3);
  const int count = int(frame.bodies.size());
  const TxResult model = model_ppdu(frame, kStationNumber[from], link.setup[from]);

  if (bodies_queued) {
    bench.tx[from].push_descriptor_words({frame.descriptor.begin(), frame.descriptor.end()});
  } else {
    bench.tx[from].push(frame);
  }
  check_transmission(bench, from, priority, model, what, link.setup[from].mask);

  const RxRecord fc = next_record(bench, to, kRecordWait, what + " FC record");
  bench.check(fc.words == fc_record(model.fc, true),
              what + ": FC record " + words_text(fc.words) + ", model gives " + words_text(fc_record(model.fc, true)));
  check_pb_packets(bench, to, frame, link.setup[to].iteration_limit, true, what);

  // The SACK sent back RIFS after the frame
  const DacBurst sack = next_burst(bench, to, kRecordWait, "SACK");
  bench.check(sack.samples.size() < model.dac.size(), what + ": the SACK burst is as long as a data frame");

  const uint32_t all = count == 32 ? 0xffffffffu : (1u << count) - 1;
  const RxRecord status = [&] {
    for (;;) {
      accept_sack_records(bench, from, tag, all, what);
      if (!bench.rx[from].records.empty()) {
        const RxRecord record = bench.rx[from].records.front();
        bench.rx[from].records.pop_front();
        return record;
      }
      if (!bench.run_until([&] { return !bench.rx[from].records.empty(); }, kRecordWait)) {
        bench.fail(what + ": no TX status on m_axis_rxfc of the sender");
      }
    }
  }();
  check_tx_status(bench, status, tag, TxResultCode::sent, true, false, all, what);
  accept_sack_records(bench, from, tag, all, what);
}

// Nothing left over once every frame is accounted for.
void check_drained(Bench &bench) {
  bench.run(20000);
  for (int s = 0; s < kStations; ++s) {
    bench.check(bench.rx[s].records.empty(), "station " + std::to_string(s) + " has " +
                                                 std::to_string(bench.rx[s].records.size()) + " extra records, first " +
                                                 (bench.rx[s].records.empty() ? std::string()
                                                                              : words_text(bench.rx[s].records.front().words)));
    bench.check(bench.rx[s].packets.empty(), "station " + std::to_string(s) + " has " +
                                                 std::to_string(bench.rx[s].packets.size()) + " extra PB packets");
    bench.check(bench.tx[s].idle(), "station " + std::to_string(s) + " did not take every TX beat");
  }
}

bool read_irq_bit(Bench &bench, int station, int bit) {
  return (bench.read_ok(station, kRegIrqStatus) >> bit) & 1;
}

// Payload RMS of a model QPSK frame on the 30 MHz band, in full-scale units
double payload_rms() {
  Random random(1);
  StationSetup setup;
  setup.map = qpsk_map(CodeRate::half, 756);
  const HostFrame frame = random_data_frame(random, 1, 4, 0, 0, false, 0);
  const TxResult model = model_ppdu(frame, 0, setup);
  double power = 0;
  size_t count = 0;
  for (size_t n = kPreambleLength; n < model.dac.size(); ++n, ++count) power += double(model.dac[n]) * model.dac[n];
  return std::sqrt(power / double(count)) / 2048.0;
}

// TESTS

void top_tx_dac(Bench &bench, const BenchConfig &config) {
  Random &random = bench.random;
  const int gis[] = {556, 756, 1000, 4712};
  const int gi = gis[bench.seed % 4];
  const bool notches = bench.seed % 2 == 0;
  const CarrierMask mask = notches ? random_mask(random) : CarrierMask{};
  Link link;
  link.setup[kStationA] = station_setup(kStationA, config, qpsk_map(CodeRate::half, gi), mask, notches);

  // B stays in reset, and its outputs are checked there every cycle
  release(bench, kStationA);
  bench.setup(kStationA, link.setup[kStationA]);

  const int tag = int(random.below(256));
  const int count = 1 + int(random.below(4));
  const int priority = int(random.below(4));
  const HostFrame frame = random_data_frame(random, tag, count, 0, priority, false, kStationNumber[kStationB]);
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], link.setup[kStationA]);
  std::fprintf(stderr, "  tag %d, %d PBs, priority %d, GI %d, %zu used carriers, %zu samples\n", tag, count,
               priority, gi, used_carriers(mask).size(), model.dac.size());

  bench.tx[kStationA].push(frame);
  const DacBurst ppdu = check_transmission(bench, kStationA, priority, model, "frame", mask);

  const RxRecord status = next_record(bench, kStationA, kRecordWait, "TX status");
  bench.check(status.cycle > ppdu.start + ppdu.cycles, "TX status written before the last sample left dac_data");
  check_tx_status(bench, status, tag, TxResultCode::sent, false, false, 0, "frame");
  bench.check(read_irq_bit(bench, kStationA, 0), "IRQ_STATUS[0] not set by the TX status");
  bench.check(bench.read_ok(kStationA, kRegPbLenErrCount) == 0, "PB_LEN_ERR_COUNT is not 0");
  check_drained(bench);
}

// A priority below 0 draws one per frame.
void loopback(Bench &bench, const BenchConfig &config, int frames, int max_pbs, int fixed_priority) {
  Random &random = bench.random;
  Link link;
  for (int s = 0; s < kStations; ++s) {
    link.setup[s] = station_setup(s, config, qpsk_map(CodeRate::half, 756), CarrierMask{}, false);
  }
  for (int s = 0; s < kStations; ++s) bench.set_reset(s, false);
  bench.run(3);
  for (int s = 0; s < kStations; ++s) bench.setup(s, link.setup[s]);

  // Host gaps on the TX streams and a slow reader on the RX streams
  bench.tx[kStationA].gap = 0.2;
  bench.rx[kStationB].ready = 0.6;

  for (int f = 0; f < frames; ++f) {
    const int count = f == 0 ? max_pbs : 1 + int(random.below(uint32_t(max_pbs)));
    const int tag = int(random.below(256));
    const int drawn = int(random.below(4));
    const int priority = fixed_priority < 0 ? drawn : fixed_priority;
    const HostFrame frame = random_data_frame(random, tag, count, 0, priority, true, kStationNumber[kStationB]);
    std::fprintf(stderr, "  frame %d: tag %d, %d PBs, priority %d\n", f, tag, count, priority);
    send_and_check(bench, link, kStationA, frame, "frame " + std::to_string(f));
  }
  check_drained(bench);
}


// RESET

// Register values that every reset restores, from the register table.
void check_reset_values(Bench &bench, int s) {
  const std::pair<uint32_t, uint32_t> table[] = {
      {kRegId, kBlockId},        {kRegCtrl, 0},          {kRegStation, 0},        {kRegRxCfg, 0x108},
      {kRegRoboGi, 756},         {kRegRifs, 36000},      {kRegCifs, 40000},       {kRegEifs, 1168256},
      {kRegBifs, 8000},          {kRegRespWait, 100000}, {kRegLfsrSeed, 0xACE1},  {kRegLineCfg, 8000000},
      {kRegTmCommit, 0},         {kRegTmStageCfg, 0},    {kRegBandStage, 0},      {kRegMissedCount, 0},
      {kRegDroppedCount, 0},     {kRegFcFailCount, 0},   {kRegTxQueue, 0},
  };
  for (const auto &entry : table) {
    const uint32_t value = bench.read_ok(s, entry.first);
    bench.check(value == entry.second, "station " + std::to_string(s) + " register " + hex(entry.first) +
                                           " reads " + hex(value) + " after reset, reset value " + hex(entry.second));
  }
  const int windows[2][4] = {{7, 15, 31, 63}, {7, 15, 15, 31}};
  const int limits[4] = {0, 1, 3, 15};
  for (int p = 0; p < 4; ++p) {
    for (int b = 0; b < 4; ++b) {
      const uint32_t expected = uint32_t(windows[p / 2][b]) | (uint32_t(limits[b]) << 8);
      const uint32_t value = bench.read_ok(s, kRegBackoff + 16 * uint32_t(p) + 4 * uint32_t(b));
      bench.check(value == expected, "BACKOFF[" + std::to_string(p) + "][" + std::to_string(b) + "] reads " +
                                         hex(value) + " after reset, default " + hex(expected));
    }
  }
  for (int n = 0; n < 16; ++n) {
    const uint32_t region = bench.read_ok(s, kRegAccessRegion + 4 * uint32_t(n));
    bench.check(region == 0, "ACCESS_REGION[" + std::to_string(n) + "] reads " + hex(region) + " after reset");
    const uint32_t info_a = bench.read_ok(s, kRegMapInfoA + 8 * uint32_t(n));
    const uint32_t info_b = bench.read_ok(s, kRegMapInfoB + 8 * uint32_t(n));
    bench.check(info_a == 0 && info_b == 0, "map " + std::to_string(n) + " not unloaded after reset: MAP_INFO " +
                                               hex(info_a) + " " + hex(info_b));
  }
  for (int n = 0; n < 8; ++n) {
    const uint32_t region = bench.read_ok(s, kRegTmRegion + 4 * uint32_t(n));
    bench.check(region == 0, "TM_REGION[" + std::to_string(n) + "] reads " + hex(region) + " after reset");
  }
}

// Releases rst_n with an access waiting on every port: a register write and
// read, a one-word descriptor (a length error), the first body word of the
// station's next frame, and both RX streams ready. Every port must take its
// access in the third cycle with rst_n high and not before.
void first_cycle_access(Bench &bench, int s, const HostFrame *next_frame) {
  const std::string station = "station " + std::to_string(s);

  // Records that completed before the reset are not looked at again
  bench.rx[s].records.clear();
  bench.rx[s].packets.clear();

  bench.tx[s].push_descriptor_words({0x0badu});
  if (next_frame) {
    bench.tx[s].push_bodies(*next_frame);
  } else {
    // A station that sends nothing keeps this word in its body slice
    HostFrame stray;
    stray.bodies.push_back({0x5a5a5a5au});
    bench.tx[s].push_bodies(stray);
  }
  bench.rx[s].ready = 1.0;
  bench.set_reset(s, false);
  const long release = bench.release_cycle[s];
  bench.start_write(s, kRegIrqEnable, 0x1ff);
  bench.start_read(s, kRegRxCfg);
  PendingAccess &write = bench.pending_write[s];
  PendingAccess &read = bench.pending_read[s];
  TxSource &tx = bench.tx[s];
  if (!bench.run_until([&] { return write.done && read.done && tx.first_descriptor_cycle >= 0 && tx.first_body_cycle >= 0; },
                       200)) {
    bench.fail(station + ": an access offered at reset release was not answered within 200 cycles");
  }
  const long expected = release + 2;
  auto taken = [&](const char *port, long cycle) {
    bench.check(cycle == expected, station + ": " + port + " taken " + std::to_string(cycle - release) +
                                       " cycles after the first cycle with rst_n high, expected 2");
  };
  taken("AW", write.address_cycle);
  taken("W", write.data_cycle);
  taken("AR", read.address_cycle);
  taken("s_axis_txfc", tx.first_descriptor_cycle);
  taken("s_axis_txpb", tx.first_body_cycle);
  write.active = false;
  read.active = false;
  bench.check(write.result.resp == kRespOkay, station + ": first write answered " + hex(write.result.resp));
  bench.check(read.result.resp == kRespOkay && read.result.data == 0x108,
              station + ": first read of RX_CFG gave " + hex(read.result.data) + " resp " + hex(read.result.resp));
  bench.check(bench.rx[s].records.empty() && bench.rx[s].packets.empty(), station + ": RX streams not empty after reset");
  bench.check(bench.read_ok(s, kRegIrqEnable) == 0x1ff, station + ": IRQ_ENABLE written in the first cycle reads back wrong");
  bench.check(bench.read_ok(s, kRegPbLenErrCount) == 1, station + ": the one-word descriptor is not counted in PB_LEN_ERR_COUNT");
  bench.check(bench.read_ok(s, kRegIrqStatus) == (1u << 7), station + ": IRQ_STATUS after the one-word descriptor");
  check_reset_values(bench, s);
  bench.write_ok(s, kRegIrqStatus, 0x1ff);
}

// Holds rst_n low for a few cycles while the rest of the bench runs on.
void pulse_reset(Bench &bench, int s) {
  bench.set_reset(s, true);
  bench.run(6);
}

void wait_for_tx_enable(Bench &bench, int s) {
  if (!bench.run_until([&] { return bench.pins[s].afe_tx_en() == 1; }, kFrameWait)) {
    bench.fail("station " + std::to_string(s) + " never raised afe_tx_en");
  }
}

// A line timer restarted by reset has no beacon period, and so no region for
// a SACK, until its first crossing.
void wait_for_crossing(Bench &bench, int s) {
  const long since = bench.now();
  if (!bench.run_until([&] { return bench.mains_rise[s] >= since; }, 4000000)) {
    bench.fail("no mains crossing");
  }
  bench.run(2 * 4096);
}

// SACK FC records of an earlier frame may reach the sender's stream late.
void drop_sack_records(Bench &bench, int s) {
  auto &records = bench.rx[s].records;
  for (auto it = records.begin(); it != records.end();) {
    if ((it->words[0] & 0xf) == kRecordFc && it->words.size() == 5 && (it->words[1] & 3) == uint32_t(FrameType::sack)) {
      it = records.erase(it);
    } else {
      ++it;
    }
  }
}

constexpr int kResetPbs = 4;
constexpr long kSymbolCycles = (4096 + 756) * kCyclesPerSample;
constexpr long kIntoPayload = (kPreambleLength + 4096 + 756) * kCyclesPerSample + 2 * kSymbolCycles;

// Run 0 resets the sender in mid-transmit, run 1 the receiver in mid-receive.
void top_loopback_reset(Bench &bench, const BenchConfig &config, int which) {
  Random &random = bench.random;
  Link link;
  for (int s = 0; s < kStations; ++s) {
    link.setup[s] = station_setup(s, config, qpsk_map(CodeRate::half, 756), CarrierMask{}, false);
  }
  for (int s = 0; s < kStations; ++s) bench.set_reset(s, false);
  bench.run(3);
  for (int s = 0; s < kStations; ++s) bench.setup(s, link.setup[s]);
  const int to_b = kStationNumber[kStationB];

  if (which == 0) {
    const HostFrame cut = random_data_frame(random, 0x31, kResetPbs, 0, 0, true, to_b);
    const TxResult cut_model = model_ppdu(cut, kStationNumber[kStationA], link.setup[kStationA]);
    bench.tx[kStationA].push(cut);
    wait_for_tx_enable(bench, kStationA);
    bench.run(kIntoPayload);
    pulse_reset(bench, kStationA);
    const HostFrame after_tx_reset = random_data_frame(random, 0x32, kResetPbs, 0, 0, true, to_b);
    first_cycle_access(bench, kStationA, &after_tx_reset);
    bench.setup(kStationA, link.setup[kStationA]);

    // The receiver reports the cut frame, one status for each PB it admitted,
    // and may answer it with a SACK that nobody waits for
    const RxRecord cut_fc = next_record(bench, kStationB, kRecordWait, "FC record of the cut frame");
    bench.check(cut_fc.words == fc_record(cut_model.fc, true),
                "cut frame: FC record " + words_text(cut_fc.words) + ", model gives " +
                    words_text(fc_record(cut_model.fc, true)));
    check_pb_packets(bench, kStationB, cut, link.setup[kStationB].iteration_limit, false, "cut frame");
    bench.run_until([&] { return !bench.bursts[kStationB].empty(); }, kRecordWait);
    bench.run(kSymbolCycles);
    bench.bursts[kStationA].clear();
    bench.bursts[kStationB].clear();
    drop_sack_records(bench, kStationA);
    send_and_check(bench, link, kStationA, after_tx_reset, "frame after the sender's reset", true);
  } else {
    const HostFrame lost = random_data_frame(random, 0x33, kResetPbs, 0, 0, true, to_b);
    const TxResult lost_model = model_ppdu(lost, kStationNumber[kStationA], link.setup[kStationA]);
    bench.tx[kStationA].push(lost);
    wait_for_tx_enable(bench, kStationA);
    bench.run(kIntoPayload);
    pulse_reset(bench, kStationB);
    first_cycle_access(bench, kStationB, nullptr);
    bench.setup(kStationB, link.setup[kStationB]);
    const DacBurst lost_burst = next_burst(bench, kStationA, kFrameWait, "PPDU");
    check_burst(bench, lost_burst, lost_model.dac, "frame lost by the receiver");
    const RxRecord lost_status = next_record(bench, kStationA, 2 * kRecordWait, "TX status of the lost frame");
    check_tx_status(bench, lost_status, 0x33, TxResultCode::sent, false, true, 0, "frame lost by the receiver");

    // Only a failed FC may follow, if the synchronizer fires on the rest of the frame
    for (const RxRecord &record : bench.rx[kStationB].records) {
      bench.check(record.words.size() == 1 && record.words[0] == kRecordFc,
                  "the receiver reported a record for a frame that began before its reset: " + words_text(record.words));
    }
    bench.check(bench.rx[kStationB].packets.empty(), "the receiver sent PB packets for a frame that began before its reset");
    bench.rx[kStationB].records.clear();
    bench.rx[kStationB].packets.clear();

    wait_for_crossing(bench, kStationB);
    const HostFrame after_rx_reset = random_data_frame(random, 0x34, kResetPbs, 0, 0, true, to_b);
    send_and_check(bench, link, kStationA, after_rx_reset, "frame after the receiver's reset");
  }
  check_drained(bench);
}

}  // namespace

int main(int argc, char **argv) {
  const std::string name = test_name(argc, argv, NKS_TEST_NAME);
  double noise = 0;
  if (name == "top_loopback_awgn") {
    // SNR in dB against the RMS of a full QPSK frame on the 30 MHz band
    const double snr_db = double(plusarg(argc, argv, "snr_db", 10));
    noise = payload_rms() * std::pow(10.0, -snr_db / 20.0);
    std::fprintf(stderr, "  noise RMS %.5f of full scale for %.1f dB\n", noise, snr_db);
  }
  BenchConfig config = bench_config(noise);
  config.max_cycles = plusarg(argc, argv, "max_cycles", 4000000);
  Bench bench(argc, argv, name.c_str(), config);
  std::unique_ptr<BoundaryCheck> boundary;
  if (plusarg(argc, argv, "boundary", name == "top_loopback_awgn" ? 1 : 0)) {
    boundary.reset(new BoundaryCheck(bench, 3, plusarg(argc, argv, "sync_model", 0) != 0));
  }
  try {
    bench.run(8);
    if (name == "top_tx_dac") {
      top_tx_dac(bench, config);
    } else if (name == "top_loopback_clean" || name == "top_loopback_awgn") {
      loopback(bench, config, int(plusarg(argc, argv, "frames", 1)), int(plusarg(argc, argv, "max_pbs", 20)),
               int(plusarg(argc, argv, "priority", -1)));
    } else if (name == "top_loopback_reset") {
      top_loopback_reset(bench, config, int(plusarg(argc, argv, "receiver", 0)));
    } else if (name == "top_random_init") {
      // Every flop starts from the simulator's random state under reset
      loopback(bench, config, 1, 8, -1);
    } else {
      bench.fail("no test named " + name);
    }
  } catch (const Failure &) {
  }
  if (boundary) boundary->report();
  return bench.finish();
}
