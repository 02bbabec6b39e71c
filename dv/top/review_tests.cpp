#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "backoff_ref.h"
#include "boundary.h"
#include "loopback.h"

using namespace nks;
using namespace nks::top;

namespace {

constexpr int kStationNumber[kStations] = {0x11, 0x22};
constexpr long kFrameWait = 400000;  // descriptor to the first sample of its PPDU
constexpr long kRecordWait = 400000;  // end of a PPDU to its last record
constexpr int kCommitIrq = 3;
constexpr int kUnderrunIrq = 8;
#ifdef NKS_TEST_NAME
constexpr const char *kDefaultTest = NKS_TEST_NAME;
#else
constexpr const char *kDefaultTest = "top_review";
#endif

// LINK SETUP

struct Link {
  StationSetup setup[kStations];
};

StationSetup station_setup(int station, const BenchConfig &config, const ToneMap &map, const CarrierMask &mask) {
  StationSetup setup;
  setup.station_number = kStationNumber[station];
  setup.line_cycles = int(config.mains_period * kCyclesPerSample);
  setup.map = map;
  setup.mask = mask;
  setup.commit_mask = mask.band != Band::mhz30 || used_carriers(mask).size() != size_t(kLastCarrier30 - kFirstCarrier + 1);
  return setup;
}

void start_link(Bench &bench, const Link &link) {
  for (int s = 0; s < kStations; ++s) bench.set_reset(s, false);
  bench.run(3);

  // The first beacon period starts at the first mains crossing and runs on
  // the line period and tables in force then. A mask commit makes a station's
  // setup longer than the time to that crossing, so both stations get their
  // line period and regions before either setup starts.
  for (int s = 0; s < kStations; ++s) {
    bench.write_ok(s, kRegLineCfg, uint32_t(link.setup[s].line_cycles));
    bench.write_ok(s, kRegAccessRegion, link.setup[s].access_region);
    bench.write_ok(s, kRegTmRegion, (1u << 31) | (uint32_t(link.setup[s].tone_map) << 16));
  }
  for (int s = 0; s < kStations; ++s) bench.setup(s, link.setup[s]);
  for (int s = 0; s < kStations; ++s) {
    const uint32_t period = bench.read_ok(s, kRegLinePeriod);
    bench.check(period == 0 || period == uint32_t(link.setup[s].line_cycles),
                "station " + std::to_string(s) + " runs its first beacon period on a line period of " +
                    std::to_string(period) + " cycles, not on LINE_CFG");
  }
}

ToneMap uniform_map(ToneCode code, CodeRate rate, int gi) {
  ToneMap map;
  map.rate = rate;
  map.gi = gi;
  map.code.fill(uint8_t(code));
  return map;
}

// A few random notches inside the 30 MHz band, never near 128 used carriers.
CarrierMask random_mask(Random &random, Band band) {
  CarrierMask mask;
  mask.band = band;
  for (int notch = 0; notch < 3; ++notch) {
    const int width = 1 + int(random.below(60));
    const int first = kFirstCarrier + int(random.below(uint32_t(kLastCarrier30 - kFirstCarrier - width)));
    for (int k = first; k < first + width; ++k) mask.notched[size_t(k)] = 1;
  }
  return mask;
}

// A data frame at priority 0. PB bodies are random, 33 or 129 words.
HostFrame data_frame(Random &random, int tag, int count, PbSize size, int map, bool response, int destination) {
  HostFrame frame;
  frame.descriptor[0] = uint32_t(tag & 0xff) | (uint32_t(size) << 10) | (uint32_t(map & 0xf) << 14) |
                        (uint32_t(count) << 18) | (uint32_t(response) << 26);
  frame.descriptor[1] = uint32_t(destination & 0xff);
  frame.descriptor[2] = uint32_t(random.next());
  const int words = geometry(size, CodeRate::half).host_octets / 4;
  for (int p = 0; p < count; ++p) {
    std::vector<uint32_t> body(static_cast<size_t>(words));
    for (auto &word : body) word = uint32_t(random.next() >> 32);
    frame.bodies.push_back(body);
  }
  return frame;
}

int frame_tag(const HostFrame &frame) { return int(frame.descriptor[0] & 0xff); }

uint32_t all_pbs(int count) { return count >= 32 ? 0xffffffffu : (1u << count) - 1; }

// Mean power of the SYNCP part of a model preamble, in full-scale units.
double syncp_power(const TxResult &model) {
  double power = 0;
  const int first = 512;
  const int last = 3584;
  for (int n = first; n < last; ++n) power += double(model.dac[size_t(n)]) * model.dac[size_t(n)];
  return power / double(last - first) / (2048.0 * 2048.0);
}

// ONE FRAME

// A line in the log every 100,000 cycles while a check waits, with the
// enables of both stations.
bool heartbeat(Bench &bench) {
  if (bench.now() % 100000 == 0) {
    std::fprintf(stderr, "  cycle %ld, afe_tx_en %d%d, afe_rx_en %d%d\n", bench.now(),
                 int(bench.pins[kStationA].afe_tx_en()), int(bench.pins[kStationB].afe_tx_en()),
                 int(bench.pins[kStationA].afe_rx_en()), int(bench.pins[kStationB].afe_rx_en()));
  }
  return false;
}

// The next PPDU of a station against the model, sample by sample.
DacBurst check_ppdu(Bench &bench, int station, const TxResult &model, const std::string &what) {
  if (!bench.run_until([&] { return heartbeat(bench) || bench.pins[station].afe_tx_en() || !bench.bursts[station].empty(); },
                       kFrameWait)) {
    dump_state(bench, station);
    bench.fail(what + ": no PPDU on dac_data of station " + std::to_string(station));
  }
  const long air = long(model.dac.size()) * kCyclesPerSample + 1000;
  if (!bench.run_until([&] { return heartbeat(bench) || !bench.bursts[station].empty(); }, air)) {
    dump_state(bench, station);
    bench.fail(what + ": afe_tx_en still high " + std::to_string(air) + " cycles after it rose, the model PPDU has " +
               std::to_string(model.dac.size()) + " samples");
  }
  const DacBurst burst = bench.bursts[station].front();
  bench.bursts[station].pop_front();
  size_t differ = 0;
  size_t first = 0;
  const size_t common = std::min(burst.samples.size(), model.dac.size());
  for (size_t n = 0; n < common; ++n) {
    if (burst.samples[n] != model.dac[n]) {
      if (differ == 0) first = n;
      ++differ;
    }
  }
  bench.check(burst.after_tick, what + ": afe_tx_en rose in a cycle that does not follow afe_tick");
  bench.check(burst.samples.size() == model.dac.size(), what + ": " + std::to_string(burst.samples.size()) +
                                                             " samples on air, the model PPDU has " +
                                                             std::to_string(model.dac.size()));
  bench.check(differ == 0, what + ": " + std::to_string(differ) + " samples differ from the model, first at " +
                               std::to_string(first));
  return burst;
}

RxRecord next_record(Bench &bench, int station, long limit, const std::string &what) {
  if (!bench.run_until([&] { return heartbeat(bench) || !bench.rx[station].records.empty(); }, limit)) {
    dump_state(bench, station);
    bench.fail(what + ": no record on m_axis_rxfc of station " + std::to_string(station));
  }
  const RxRecord record = bench.rx[station].records.front();
  bench.rx[station].records.pop_front();
  return record;
}

void check_fc_record(Bench &bench, int station, const TxResult &model, const std::string &what) {
  const RxRecord fc = next_record(bench, station, kRecordWait, what + " FC record");
  bench.check(fc.words == fc_record(model.fc, true),
              what + ": FC record " + words_text(fc.words) + ", model gives " + words_text(fc_record(model.fc, true)));
}

// Exactly one packet per PB, in index order, with the frame's ID. The
// caller judges the results.
std::vector<RxPacket> take_packets(Bench &bench, int station, const HostFrame &frame, long limit,
                                   const std::string &what) {
  const int tag = frame_tag(frame);
  const int count = int(frame.bodies.size());
  auto &queue = bench.rx[station].packets;
  if (!bench.run_until([&] { return heartbeat(bench) || int(queue.size()) >= count; }, limit)) {
    bench.fail(what + ": " + std::to_string(queue.size()) + " of " + std::to_string(count) +
               " PB packets on m_axis_rxpb");
  }
  std::vector<RxPacket> packets(queue.begin(), queue.begin() + count);
  queue.erase(queue.begin(), queue.begin() + count);
  for (int i = 0; i < count; ++i) {
    const uint32_t status = packets[size_t(i)].status;
    bench.check((status & 0x1fff) == (status_low(tag, i, rx::PbResult::pass) & 0x1fff),
                what + " PB " + std::to_string(i) + ": status " + hex(status) + " names another frame or index");
    bench.check((status >> 28) == 0, what + " PB " + std::to_string(i) + ": status bits 31:28 set in " + hex(status));
  }
  return packets;
}

rx::PbResult pb_result(const RxPacket &packet) { return rx::PbResult((packet.status >> 13) & 3); }
int pb_iterations(const RxPacket &packet) { return int((packet.status >> 15) & 0x1f); }

// Every PB passed with the body that was sent.
void check_all_pass(Bench &bench, const std::vector<RxPacket> &packets, const HostFrame &frame, int limit,
                    const std::string &what) {
  for (size_t i = 0; i < packets.size(); ++i) {
    const std::string pb = what + " PB " + std::to_string(i);
    bench.check(pb_result(packets[i]) == rx::PbResult::pass, pb + ": status " + hex(packets[i].status) + " is not a pass");
    bench.check(packets[i].body == frame.bodies[i], pb + ": body differs from the one sent");
    bench.check(pb_iterations(packets[i]) >= 1 && pb_iterations(packets[i]) <= limit,
                pb + ": " + std::to_string(pb_iterations(packets[i])) + " iterations with a limit of " +
                    std::to_string(limit));
  }
}

// The sender's TX status, after any SACK FC records that it heard.
RxRecord take_tx_status(Bench &bench, int station, int tag, const std::string &what) {
  for (;;) {
    const RxRecord record = next_record(bench, station, kRecordWait, what + " TX status");
    if ((record.words[0] & 0xf) == kRecordTxStatus) return record;
    bench.check(record.words.size() == 5 && (record.words[0] & 0x10), what + ": record " + words_text(record.words) +
                                                                          " at the sender");
    if (record.words.size() != 5) continue;
    std::vector<uint8_t> octets;
    for (int k = 0; k < 13; ++k) octets.push_back(uint8_t(record.words[size_t(1 + k / 4)] >> (8 * (k % 4))));
    const Bits bits = bits_from_octets(octets);
    bench.check(bits_field(bits, 0, 2) == uint64_t(FrameType::sack) && int(bits_field(bits, 48, 8)) == tag,
                what + ": FC record at the sender is not the SACK of the frame: " + words_text(record.words));
  }
}

void check_tx_status(Bench &bench, const RxRecord &record, int tag, TxResultCode result, bool response_seen,
                     bool collision, uint32_t sack, const std::string &what) {
  const uint32_t word0 = kRecordTxStatus | (uint32_t(tag) << 8) | (uint32_t(result) << 16) |
                         (uint32_t(response_seen) << 18) | (uint32_t(collision) << 19);
  const std::vector<uint32_t> expected = {word0, sack};
  bench.check(record.words == expected,
              what + ": TX status " + words_text(record.words) + ", expected " + words_text(expected));
}

void check_sent_status(Bench &bench, int station, const RxRecord &record, int tag, TxResultCode result,
                       uint32_t sack, const std::string &what) {
  const bool collision = (record.words[0] >> 19) & 1;
  check_tx_status(bench, record, tag, result, true, false, sack, what);
  if (collision) dump_state(bench, station);
}

// Waits out the SACK burst of the receiver so that it is not taken for a PPDU.
void drop_sack_burst(Bench &bench, int receiver) {
  bench.run(4 * 4096);
  if (bench.bursts[receiver].empty()) std::fprintf(stderr, "  station %d sent no SACK\n", receiver);
  bench.bursts[receiver].clear();
}

// A frame from `from`, exact at the DAC, at the receiver and in the TX status.
DacBurst send_exact(Bench &bench, const Link &link, int from, const HostFrame &frame, const std::string &what) {
  const int to = 1 - from;
  const TxResult model = model_ppdu(frame, kStationNumber[from], link.setup[from]);
  bench.tx[from].push(frame);
  const DacBurst burst = check_ppdu(bench, from, model, what);
  check_fc_record(bench, to, model, what);
  const std::vector<RxPacket> packets = take_packets(bench, to, frame, kRecordWait, what);
  check_all_pass(bench, packets, frame, link.setup[to].iteration_limit, what);
  const RxRecord status = take_tx_status(bench, from, frame_tag(frame), what);
  check_sent_status(bench, from, status, frame_tag(frame), TxResultCode::sent, all_pbs(int(frame.bodies.size())),
                    what);
  drop_sack_burst(bench, to);
  return burst;
}

void check_drained(Bench &bench) {
  bench.run(20000);
  for (int s = 0; s < kStations; ++s) {
    const std::string station = "station " + std::to_string(s);
    bench.check(bench.rx[s].records.empty(), station + " has " + std::to_string(bench.rx[s].records.size()) +
                                                 " records left over");
    bench.check(bench.rx[s].packets.empty(), station + " has " + std::to_string(bench.rx[s].packets.size()) +
                                                 " PB packets left over");
    bench.check(bench.tx[s].idle(), station + " did not take every TX beat");
  }
}

// SEQUENCES OF QPSK FRAMES

// Frames of 1 to 20 PBs until the run's PB budget is spent.
void qpsk_frames(Bench &bench, const BenchConfig &config, int budget) {
  Link link;
  for (int s = 0; s < kStations; ++s) {
    link.setup[s] = station_setup(s, config, qpsk_map(CodeRate::half, 756), CarrierMask{});
  }
  start_link(bench, link);
  bench.tx[kStationA].gap = 0.2;
  bench.rx[kStationB].ready = 0.7;

  int spent = 0;
  for (int f = 0;; ++f) {
    const int count = 1 + int(bench.random.below(20));
    if (f > 0 && spent + count > budget) break;
    spent += count;
    const HostFrame frame =
        data_frame(bench.random, int(bench.random.below(256)), count, PbSize::small, 0, true, kStationNumber[kStationB]);
    std::fprintf(stderr, "  frame %d: tag %d, %d PBs\n", f, frame_tag(frame), count);
    send_exact(bench, link, kStationA, frame, "frame " + std::to_string(f));
  }
  check_drained(bench);
}

// SAMPLE-CLOCK OFFSET

// One long frame under the channel's clock offset. The window slips by
// about one sample per 1e6 / ppm samples, and every PB must still pass.
void clock_offset(Bench &bench, const BenchConfig &config, int gi, int count) {
  Link link;
  for (int s = 0; s < kStations; ++s) {
    link.setup[s] = station_setup(s, config, qpsk_map(CodeRate::half, gi), CarrierMask{});
  }
  start_link(bench, link);
  const HostFrame frame =
      data_frame(bench.random, int(bench.random.below(256)), count, PbSize::small, 0, true, kStationNumber[kStationB]);
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], link.setup[kStationA]);
  const double drift = std::fabs(config.channel.clock_offset_ppm) * 1e-6 * double(model.dac.size());
  std::fprintf(stderr, "  %+.0f ppm, GI %d, %d PBs in %d payload symbols, drift over the PPDU %.1f samples\n",
               config.channel.clock_offset_ppm, gi, count, model.fc.symbols, drift);
  send_exact(bench, link, kStationA, frame, "frame");
  check_drained(bench);
}

// COMMITS AROUND FRAMES

// Cycle of the latest irq rise of each station, watched every cycle.
struct IrqWatch {
  long rise[kStations] = {-1, -1};
  bool level[kStations] = {false, false};

  void sample(Bench &bench) {
    for (int s = 0; s < kStations; ++s) {
      const bool high = bench.pins[s].irq();
      if (high && !level[s]) rise[s] = bench.now();
      level[s] = high;
    }
  }
};

// Register accesses and waits that keep the watch running.
class Watched {
 public:
  Watched(Bench &bench, IrqWatch &watch) : bench_(bench), watch_(watch) {}

  void cycle() {
    bench_.cycle();
    watch_.sample(bench_);
  }

  bool until(const std::function<bool()> &done, long limit) {
    for (long k = 0; k < limit; ++k) {
      if (done()) return true;
      cycle();
    }
    return done();
  }

  Access write(int s, uint32_t address, uint32_t data) {
    bench_.start_write(s, address, data);
    PendingAccess &w = bench_.pending_write[s];
    if (!until([&] { return w.done; }, 2000)) bench_.fail("write to " + hex(address) + " never answered");
    w.active = false;
    return w.result;
  }

  Access read(int s, uint32_t address) {
    bench_.start_read(s, address);
    PendingAccess &r = bench_.pending_read[s];
    if (!until([&] { return r.done; }, 2000)) bench_.fail("read of " + hex(address) + " never answered");
    r.active = false;
    return r.result;
  }

  void write_ok(int s, uint32_t address, uint32_t data) {
    const Access access = write(s, address, data);
    bench_.check(access.resp == kRespOkay, "write of " + hex(data) + " to " + hex(address) + " on station " +
                                               std::to_string(s) + " answered " + hex(access.resp));
  }

  uint32_t read_ok(int s, uint32_t address) {
    const Access access = read(s, address);
    bench_.check(access.resp == kRespOkay, "read of " + hex(address) + " answered " + hex(access.resp));
    return access.data;
  }

 private:
  Bench &bench_;
  IrqWatch &watch_;
};

void stage_map(Watched &port, int s, const ToneMap &map) {
  for (int w = 0; w < kCarriers / 8; ++w) {
    uint32_t word = 0;
    for (int k = 0; k < 8; ++k) word |= uint32_t(map.code[size_t(8 * w + k)] & 0xf) << (4 * k);
    port.write_ok(s, kRegTmStage + 4 * uint32_t(w), word);
  }
  port.write_ok(s, kRegTmStageCfg, uint32_t(map.rate) | (uint32_t(map.gi) << 16));
}

void stage_mask(Watched &port, int s, const CarrierMask &mask) {
  for (int w = 0; w < kCarriers / 32; ++w) {
    uint32_t word = 0;
    for (int k = 0; k < 32; ++k) word |= uint32_t(mask.notched[size_t(32 * w + k)] & 1) << k;
    port.write_ok(s, kRegMaskStage + 4 * uint32_t(w), word);
  }
  port.write_ok(s, kRegBandStage, uint32_t(mask.band));
}

// A commit requested while a frame of `s` is in flight: pending at once, and
// a staging write meanwhile gets SLVERR and changes nothing.
void request_commit(Bench &bench, Watched &port, int s, uint32_t request, uint32_t flight_bit,
                    const std::string &what) {
  port.write_ok(s, kRegIrqStatus, 0x1ff);
  const uint32_t staged = port.read_ok(s, kRegTmStage);
  port.write_ok(s, kRegTmCommit, request);
  const uint32_t commit = port.read_ok(s, kRegTmCommit);
  const uint32_t status = port.read_ok(s, kRegStatus);
  bench.check(commit == (request | (1u << 31)), what + ": TM_COMMIT reads " + hex(commit) + " after request " +
                                                    hex(request) + ", expected it pending");
  bench.check((status & flight_bit) && (status & (1u << 4)),
              what + ": STATUS reads " + hex(status) + ", expected the frame in flight and the commit pending");
  const Access refused = port.write(s, kRegTmStage, ~staged);
  bench.check(refused.resp == kRespSlvErr, what + ": a staging write during the pending commit answered " +
                                               hex(refused.resp));
  bench.check(port.read_ok(s, kRegTmStage) == staged, what + ": a refused staging write changed TM_STAGE[0]");
}

void check_committed(Bench &bench, Watched &port, int s, const ToneMap &map, const CarrierMask &mask,
                     const std::string &what) {
  const uint32_t commit = port.read_ok(s, kRegTmCommit);
  bench.check(!(commit & (3u << 30)), what + ": TM_COMMIT reads " + hex(commit) + " after the commit");
  const MapTotals totals = map_totals(map, mask);
  const uint32_t info_a = uint32_t(totals.bits_per_symbol) | (uint32_t(totals.reserved) << 15) |
                          (uint32_t(totals.loaded_carriers) << 16);
  const uint32_t info_b = uint32_t(map.rate) | (uint32_t(map.gi) << 16) | (1u << 31);
  const uint32_t used = uint32_t(used_carriers(mask).size()) | (uint32_t(mask.band) << 16);
  bench.check(port.read_ok(s, kRegMapInfoA) == info_a, what + ": MAP_INFO_A[0] differs from the model's totals " +
                                                           hex(info_a));
  bench.check(port.read_ok(s, kRegMapInfoB) == info_b, what + ": MAP_INFO_B[0] is not " + hex(info_b));
  bench.check(port.read_ok(s, kRegMaskInfo) == used, what + ": MASK_INFO is not " + hex(used));
}

// A sender commits while its frame is on air and a second frame waits in its
// queue. The receiver commits the same change once it has parsed the first
// frame's FC. The first frame must use the old map or mask throughout, the
// second the new one. Map commits go from A to B, mask and band commits from
// B to A.
void commits(Bench &bench, const BenchConfig &config, bool mask_commit, Band band) {
  const int from = mask_commit ? kStationB : kStationA;
  const int to = 1 - from;
  const ToneMap old_map = qpsk_map(CodeRate::half, 756);
  const ToneMap new_map = mask_commit ? old_map : uniform_map(ToneCode::qam16, CodeRate::r16_21, 556);
  const CarrierMask old_mask;
  const CarrierMask new_mask = mask_commit ? random_mask(bench.random, band) : old_mask;

  Link before;
  for (int s = 0; s < kStations; ++s) before.setup[s] = station_setup(s, config, old_map, old_mask);
  start_link(bench, before);
  Link after = before;
  for (int s = 0; s < kStations; ++s) {
    after.setup[s].map = new_map;
    after.setup[s].mask = new_mask;
  }
  IrqWatch watch;
  Watched port(bench, watch);
  for (int s = 0; s < kStations; ++s) port.write_ok(s, kRegIrqEnable, 1u << kCommitIrq);

  const int destination = kStationNumber[to];
  const HostFrame first = data_frame(bench.random, 0x41, 2, PbSize::small, 0, true, destination);
  const HostFrame second = data_frame(bench.random, 0x42, 2, PbSize::small, 0, true, destination);
  const TxResult first_model = model_ppdu(first, kStationNumber[from], before.setup[from]);
  const TxResult second_model = model_ppdu(second, kStationNumber[from], after.setup[from]);
  std::fprintf(stderr, "  %s commit from station %d: %zu to %zu used carriers, %d and %d payload symbols\n",
               mask_commit ? "mask" : "map", from, used_carriers(old_mask).size(), used_carriers(new_mask).size(),
               first_model.fc.symbols, second_model.fc.symbols);

  // Sender: the first frame on air, the second queued behind it
  bench.tx[from].push(first);
  if (!port.until([&] { return bench.pins[from].afe_tx_en() == 1; }, kFrameWait)) {
    bench.fail("the first frame never went on air");
  }
  bench.tx[from].push(second);
  if (mask_commit) {
    stage_mask(port, from, new_mask);
  } else {
    stage_map(port, from, new_map);
  }
  const uint32_t request = mask_commit ? (1u << 8) : 0u;
  request_commit(bench, port, from, request, 1u << 2, "sender");
  watch.rise[from] = -1;

  // Receiver: after the first frame's FC parse
  check_fc_record(bench, to, first_model, "first frame");
  if (mask_commit) {
    stage_mask(port, to, new_mask);
  } else {
    stage_map(port, to, new_map);
  }
  request_commit(bench, port, to, request, 1u << 3, "receiver");
  watch.rise[to] = -1;

  // The first frame, all on the old settings
  if (!port.until([&] { return !bench.bursts[from].empty(); }, kFrameWait)) bench.fail("the first frame never ended");
  const DacBurst burst = check_ppdu(bench, from, first_model, "first frame");
  const long sent_end = burst.start + burst.cycles;
  const long heard_end = sent_end + long(config.channel.latency) * kCyclesPerSample;
  auto &queue = bench.rx[to].packets;
  if (!port.until([&] { return queue.size() >= first.bodies.size() && watch.rise[from] >= 0 && watch.rise[to] >= 0; },
                  kRecordWait)) {
    bench.fail("the first frame's PB packets or a commit did not come (sender irq " + std::to_string(watch.rise[from]) +
               ", receiver irq " + std::to_string(watch.rise[to]) + ")");
  }
  const std::vector<RxPacket> packets = take_packets(bench, to, first, 1, "first frame");
  check_all_pass(bench, packets, first, before.setup[to].iteration_limit, "first frame");

  // The sender's commit follows its last sample, the receiver's the end of
  // the frame on its ADC, irq two cycles after the commit takes effect
  const long sender_delay = watch.rise[from] - sent_end;
  const long receiver_delay = watch.rise[to] - heard_end;
  std::fprintf(stderr, "  sender's commit irq %ld cycles after afe_tx_en fell, receiver's %ld cycles after the "
               "last sample reached its ADC\n", sender_delay, receiver_delay);
  bench.check(sender_delay >= 0, "the sender's commit took effect before its frame's last sample left dac_data");
  bench.check(sender_delay <= 64, "the sender's commit took effect " + std::to_string(sender_delay) +
                                      " cycles after its frame ended, with nothing else in flight");
  bench.check(receiver_delay >= 0, "the receiver's commit took effect before the frame's last sample arrived");
  check_committed(bench, port, from, new_map, new_mask, "sender");
  check_committed(bench, port, to, new_map, new_mask, "receiver");

  // The first frame's SACK and status, then the queued frame on the new settings
  const RxRecord first_status = take_tx_status(bench, from, 0x41, "first frame");
  check_sent_status(bench, from, first_status, 0x41, TxResultCode::sent, all_pbs(2), "first frame");
  drop_sack_burst(bench, to);
  check_ppdu(bench, from, second_model, "queued frame");
  check_fc_record(bench, to, second_model, "queued frame");
  check_all_pass(bench, take_packets(bench, to, second, kRecordWait, "queued frame"), second,
                 after.setup[to].iteration_limit, "queued frame");
  const RxRecord second_status = take_tx_status(bench, from, 0x42, "queued frame");
  check_sent_status(bench, from, second_status, 0x42, TxResultCode::sent, all_pbs(2), "queued frame");
  drop_sack_burst(bench, to);
  check_drained(bench);
}

// LATE PBS

// The host offers only the first `ready` bodies of a frame and the rest once
// the frame has left the DAC. The mapper then waits at the first carrier of
// PB `ready`, which the model fixes, and fills the rest with PN.
void underrun(Bench &bench, const BenchConfig &config, int count, int ready) {
  Link link;
  for (int s = 0; s < kStations; ++s) {
    link.setup[s] = station_setup(s, config, qpsk_map(CodeRate::half, 756), CarrierMask{});
  }
  start_link(bench, link);

  const HostFrame late =
      data_frame(bench.random, 0x51, count, PbSize::small, 0, true, kStationNumber[kStationB]);
  TxFrame model_frame = frame_from_descriptor(late.descriptor, late.bodies, kStationNumber[kStationA],
                                              link.setup[kStationA].map, link.setup[kStationA].mask, 756);
  const int bits_per_symbol = payload_loading(link.setup[kStationA].map, link.setup[kStationA].mask).total;
  const long first_missing = long(ready) * pb_coded_bits(PbSize::small, CodeRate::half, Robo::off);
  model_frame.underrun.symbol = 1 + int(first_missing / bits_per_symbol);
  model_frame.underrun.carrier = int((first_missing % bits_per_symbol) / 2);
  const TxResult model = transmit(model_frame);
  std::fprintf(stderr, "  %d PBs, %d offered, PN from payload symbol %d carrier %d of %d symbols\n", count, ready,
               model_frame.underrun.symbol - 1, model_frame.underrun.carrier, model.fc.symbols);

  HostFrame offered = late;
  offered.bodies.resize(size_t(ready));
  HostFrame held = late;
  held.bodies.erase(held.bodies.begin(), held.bodies.begin() + ready);
  bench.tx[kStationA].push(offered);
  if (bench.run_until([&] { return bench.pins[kStationA].afe_tx_en() == 1; }, kFrameWait)) {
    std::fprintf(stderr, "  late frame on air at cycle %ld\n", bench.now());
  }
  check_ppdu(bench, kStationA, model, "late frame");
  bench.tx[kStationA].push_bodies(held);

  // PBs before the underrun come back, the rest fail
  check_fc_record(bench, kStationB, model, "late frame");
  const std::vector<RxPacket> packets = take_packets(bench, kStationB, late, kRecordWait, "late frame");
  for (int i = 0; i < count; ++i) {
    const RxPacket &packet = packets[size_t(i)];
    const std::string pb = "late frame PB " + std::to_string(i);
    if (i < ready) {
      bench.check(pb_result(packet) == rx::PbResult::pass && packet.body == late.bodies[size_t(i)],
                  pb + ": sent whole, status " + hex(packet.status) + (packet.body == late.bodies[size_t(i)] ? "" : ", body differs"));
    } else {
      bench.check(pb_result(packet) == rx::PbResult::fail, pb + ": sent as PN, status " + hex(packet.status));
    }
  }
  const RxRecord status = take_tx_status(bench, kStationA, 0x51, "late frame");
  check_sent_status(bench, kStationA, status, 0x51, TxResultCode::underrun, all_pbs(ready), "late frame");
  const uint32_t causes = bench.read_ok(kStationA, kRegIrqStatus);
  bench.check(causes & (1u << kUnderrunIrq), "IRQ_STATUS " + hex(causes) + " without the underrun cause");
  bench.write_ok(kStationA, kRegIrqStatus, 0x1ff);
  drop_sack_burst(bench, kStationB);
  bench.check(bench.tx[kStationA].idle(), "the late bodies were not all taken after the frame");

  // The next frame takes its own bodies
  const HostFrame next = data_frame(bench.random, 0x52, 3, PbSize::small, 0, true, kStationNumber[kStationB]);
  send_exact(bench, link, kStationA, next, "next frame");
  const uint32_t after = bench.read_ok(kStationA, kRegIrqStatus);
  bench.check(!(after & (1u << kUnderrunIrq)), "the next frame set the underrun cause");
  check_drained(bench);
}

// TOP MODE WITH ERASURES

// Receiver samples in impulse bursts, from a copy of the channel that feeds
// station `to`. The copy draws the same random numbers, because impulse
// timing never depends on the signal.
std::vector<std::pair<long, long>> impulse_bursts(const Bench &bench, const BenchConfig &config, int from,
                                                  long samples) {
  ChannelConfig copy = config.channel;
  copy.impulses.mains_period = config.mains_period;
  copy.mains_phase = config.mains_phase;
  copy.seed = bench.seed * 16 + 8 + uint64_t(from);
  Channel channel(copy);
  std::vector<std::pair<long, long>> bursts;
  bool open = false;
  for (long n = 0; n < samples; ++n) {
    channel.step(0.0);
    if (channel.in_burst() && !open) bursts.push_back({n, n});
    if (channel.in_burst()) bursts.back().second = n;
    open = channel.in_burst();
  }
  return bursts;
}

// 4096-QAM at rate 8/9 on every carrier of the band and 520-octet PBs, an
// iteration limit of 16 at the receiver unless the run sets one. With
// impulses, PBs whose symbols were all clear must pass, the others pass exact
// or fail. A PB that fails must report at least four iterations, because the
// backlog cap and the deadline may only end a PB after four.
struct TopModeRun {
  int count = 32;
  int gi = 556;
  Band band = Band::mhz50;
  bool impulses = false;
  BoundaryCheck *boundary = nullptr;
  bool report_rate = false;
  int iteration_limit = 16;
  bool early_stop = true;
};

// Deadline of the decoder chapter, from the frame's last payload sample
constexpr long kDecoderDeadline = 21000;

void top_mode(Bench &bench, const BenchConfig &config, const TopModeRun &run) {
  const int count = run.count;
  const bool impulses = run.impulses;
  CarrierMask mask;
  mask.band = run.band;
  const ToneMap map = uniform_map(ToneCode::qam4096, CodeRate::r8_9, run.gi);
  Link link;
  for (int s = 0; s < kStations; ++s) link.setup[s] = station_setup(s, config, map, mask);
  link.setup[kStationB].iteration_limit = run.iteration_limit;
  link.setup[kStationB].early_stop = run.early_stop;
  if (run.boundary) run.boundary->rx_cfg(kStationB, run.iteration_limit, run.early_stop);
  std::fprintf(stderr, "  receiver: iteration limit %d, early stop %s\n", run.iteration_limit,
               run.early_stop ? "on" : "off");
  start_link(bench, link);

  const HostFrame frame =
      data_frame(bench.random, 0x61, count, PbSize::large, 0, true, kStationNumber[kStationB]);
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], link.setup[kStationA]);
  const Loading loading = payload_loading(map, mask);
  const int coded = pb_coded_bits(PbSize::large, CodeRate::r8_9, Robo::off);
  std::fprintf(stderr, "  %zu used carriers, %d bits a symbol, GI %d, %d PBs in %d payload symbols\n",
               used_carriers(mask).size(), loading.total, run.gi, count, model.fc.symbols);

  bench.tx[kStationA].push(frame);
  const DacBurst burst = check_ppdu(bench, kStationA, model, "top-mode frame");
  check_fc_record(bench, kStationB, model, "top-mode frame");
  const std::vector<RxPacket> packets = take_packets(bench, kStationB, frame, kRecordWait, "top-mode frame");

  // Last-PB status latency from the PPDU's last sample at the receiver's ADC
  const long first_sample = (burst.start - 1) / kCyclesPerSample;
  const long last_heard = burst.start + burst.cycles + long(config.channel.latency) * kCyclesPerSample;
  const long latency = packets.back().cycle - last_heard;
  std::fprintf(stderr, "  last PB status %ld cycles after the PPDU's last sample reached the receiver's ADC\n",
               latency);
  bench.check(latency <= 28000, "last PB status " + std::to_string(latency) +
                                    " cycles after the last payload sample, target 28,000");

  // ADC conversions at the rails while the frame was heard
  const long first_heard = burst.start + long(config.channel.latency) * kCyclesPerSample;
  const long payload_heard = first_heard + long(kPreambleLength + kFftSize + link.setup[kStationA].robo_gi) *
                                               kCyclesPerSample;
  long fc_clipped = 0;
  long payload_clipped = 0;
  for (long cycle : bench.clipped[kStationB]) {
    fc_clipped += cycle >= first_heard + kPreambleLength * kCyclesPerSample && cycle < payload_heard ? 1 : 0;
    payload_clipped += cycle >= payload_heard && cycle <= last_heard ? 1 : 0;
  }
  std::fprintf(stderr, "  ADC at its rails on %ld samples of the FC symbol and %ld of the payload\n", fc_clipped,
               payload_clipped);

  // Symbols touched by impulses, with the ramps on either side
  std::vector<bool> hit(size_t(model.fc.symbols), false);
  bool preamble_or_fc_hit = false;
  if (impulses) {
    const long receiver_end = first_sample + long(config.channel.latency) + long(model.dac.size()) + 4096;
    const long fc_start = kPreambleLength;
    const long payload_start = fc_start + kFftSize + link.setup[kStationA].robo_gi;
    const long symbol = kFftSize + map.gi;
    for (const auto &span : impulse_bursts(bench, config, kStationA, receiver_end)) {
      const long first = span.first - config.channel.latency - first_sample;
      const long last = span.second - config.channel.latency - first_sample;
      if (last < 0 || first >= long(model.dac.size())) continue;
      std::fprintf(stderr, "  impulse over PPDU samples %ld to %ld\n", first, last);
      if (first < payload_start + kRolloff) preamble_or_fc_hit = true;
      for (int i = 0; i < model.fc.symbols; ++i) {
        const long start = payload_start + i * symbol - kRolloff;
        const long end = payload_start + (i + 1) * symbol + kRolloff;
        if (last >= start && first < end) hit[size_t(i)] = true;
      }
    }
  }
  const int floor = std::min(4, run.iteration_limit);
  int passed = 0;
  int hit_pbs = 0;
  std::string iterations;
  for (int i = 0; i < count; ++i) {
    const RxPacket &packet = packets[size_t(i)];
    const std::string pb = "top-mode PB " + std::to_string(i);
    const int first_symbol = int(long(i) * coded / loading.total);
    const int last_symbol = int((long(i + 1) * coded - 1) / loading.total);
    bool clear = true;
    for (int s = first_symbol; s <= last_symbol; ++s) clear = clear && !hit[size_t(s)];
    hit_pbs += clear ? 0 : 1;
    const rx::PbResult result = pb_result(packet);
    iterations += " " + std::to_string(pb_iterations(packet)) + (result == rx::PbResult::pass ? "" : "x");
    if (result == rx::PbResult::pass) {
      ++passed;
      bench.check(packet.body == frame.bodies[size_t(i)], pb + ": passed with a body that differs");
      const int least = run.early_stop ? 1 : floor;
      bench.check(pb_iterations(packet) >= least && pb_iterations(packet) <= run.iteration_limit,
                  pb + ": passed after " + std::to_string(pb_iterations(packet)) + " iterations");
    } else {
      bench.check(result == rx::PbResult::fail, pb + ": status " + hex(packet.status) + " is neither pass nor fail");
      bench.check(!clear, pb + ": failed although no impulse touched its symbols, status " + hex(packet.status));
      bench.check(pb_iterations(packet) >= floor && pb_iterations(packet) <= run.iteration_limit,
                  pb + ": failed after " + std::to_string(pb_iterations(packet)) + " iterations");
    }
  }
  std::fprintf(stderr, "  iterations by PB (x failed):%s\n", iterations.c_str());
  std::fprintf(stderr, "  %d of %d PBs passed, %d PBs on symbols with impulses%s\n", passed, count, hit_pbs,
               preamble_or_fc_hit ? ", an impulse before the payload" : "");
  if (impulses) bench.check(hit_pbs > 0, "no impulse fell on a payload symbol, so nothing was erased");

  // Decoder rate over the cycles in which a complete PB waited or was decoded
  if (run.report_rate) {
    bench.check(run.boundary != nullptr, "the decoder's rate needs the boundary check (+boundary=1)");
  }
  if (run.report_rate && run.boundary) {
    const long busy = run.boundary->decoder_busy_cycles(kStationB);
    const long bits = run.boundary->decoded_bits(kStationB);
    const double rate = busy > 0 ? double(bits) / double(busy) : 0.0;
    std::fprintf(stderr, "  decoder: %ld information bits in %ld busy cycles, %.2f bits a cycle (target 1.3)\n",
                 bits, busy, rate);
    bench.check(bits == long(count) * 2 * geometry(PbSize::large, CodeRate::r8_9).symbols,
                "the decoder finished " + std::to_string(bits) + " information bits, not every PB's");
    // Only a run in which every PB takes exactly four iterations measures the
    // four-iteration rate. Above limit 4 the decoder is busy for as long as
    // the cap lets it, so its rate follows the arrivals.
    if (!run.early_stop && run.iteration_limit == 4) {
      bench.check(rate >= 1.3, "decoder rate at four iterations below 1.3 bits a cycle");
    } else {
      std::fprintf(stderr, "  decoder rate not judged: PBs do not all take four iterations in this run\n");
    }
  }

  // Backlog cap and deadline. Without early stop a PB ends at its limit
  // unless one of them cuts it, and only after min(4, limit) iterations. The
  // deadline comes 21,000 cycles after the synchronizer's frame end, which is
  // no earlier than the last sample at the ADC, so a cut before that bound is
  // the cap's. The last PB has nothing queued behind it, so the cap cannot
  // end it.
  if (run.report_rate && run.boundary && !run.early_stop) {
    const std::vector<BoundaryCheck::PbTiming> timing = run.boundary->pb_timing(kStationB);
    bench.check(int(timing.size()) == count, "the decoder finished " + std::to_string(timing.size()) + " of " +
                                                 std::to_string(count) + " PBs");
    const long deadline = last_heard + kDecoderDeadline;
    int capped = 0;
    int late = 0;
    bool last_cut_late = false;
    std::string cuts;
    for (const BoundaryCheck::PbTiming &pb : timing) {
      const std::string name = "top-mode PB " + std::to_string(pb.pb_idx);
      bench.check(pb.model_iterations == run.iteration_limit,
                  name + ": the model stopped at " + std::to_string(pb.model_iterations) + " iterations");
      bench.check(pb.iterations >= floor, name + ": cut after " + std::to_string(pb.iterations) +
                                              " iterations, before " + std::to_string(floor));
      if (pb.iterations >= pb.model_iterations) continue;
      const bool before_deadline = pb.done < deadline;
      capped += before_deadline ? 1 : 0;
      late += before_deadline ? 0 : 1;
      if (pb.pb_idx == count - 1 && !before_deadline) last_cut_late = true;
      bench.check(pb.pb_idx != count - 1 || !before_deadline,
                  name + ": the last PB was cut before the deadline, with nothing queued behind it");
      cuts += " " + std::to_string(pb.pb_idx) + ":" + std::to_string(pb.iterations) +
              (before_deadline ? "c" : "d");
    }
    std::fprintf(stderr,
                 "  cuts (PB:iterations, c by the cap, d at or after the deadline's earliest cycle):%s\n"
                 "  %d PBs cut by the backlog cap, %d from cycle %ld on, last PB %s\n",
                 cuts.c_str(), capped, late, deadline, last_cut_late ? "cut by the deadline" : "not cut");
    if (run.iteration_limit > 4) {
      bench.check(capped > 0, "the backlog cap cut no PB, so it was not exercised");
    }
    // At limit 16 the last two PBs have nothing queued behind them, so
    // without the deadline they would take two full runs of 16 iterations
    // (about 19,600 cycles) after the FFT and demapper latency, well past
    // 21,000 cycles from the last sample.
    if (run.iteration_limit == 16) {
      bench.check(last_cut_late, "the deadline did not end the last PB");
    }
  }

  // The SACK reports exactly the PBs that passed, if it reached the sender
  uint32_t passed_bits = 0;
  for (int i = 0; i < count; ++i) passed_bits |= pb_result(packets[size_t(i)]) == rx::PbResult::pass ? 1u << i : 0u;
  const RxRecord status = take_tx_status(bench, kStationA, 0x61, "top-mode frame");
  const bool heard = (status.words[0] >> 18) & 1;
  std::fprintf(stderr, "  TX status taken %ld cycles after the PPDU's last sample\n",
               status.cycle - (burst.start + burst.cycles));
  if (impulses && !heard) {
    check_tx_status(bench, status, 0x61, TxResultCode::sent, false, true, 0, "top-mode frame");
  } else {
    check_tx_status(bench, status, 0x61, TxResultCode::sent, true, false, passed_bits, "top-mode frame");
  }
  drop_sack_burst(bench, kStationB);
  check_drained(bench);
}

// NARROWBAND TONE

// Frames from A to B with a steady tone at 9.765625 MHz on both channels,
// `tone_db` against the SYNCP's power. Every frame must come back exact.
void tone(Bench &bench, const BenchConfig &config, int frames) {
  Link link;
  for (int s = 0; s < kStations; ++s) {
    link.setup[s] = station_setup(s, config, qpsk_map(CodeRate::half, 756), CarrierMask{});
  }
  start_link(bench, link);
  for (int f = 0; f < frames; ++f) {
    const int count = 1 + int(bench.random.below(4));
    const HostFrame frame =
        data_frame(bench.random, 0x70 + f, count, PbSize::small, 0, true, kStationNumber[kStationB]);
    std::fprintf(stderr, "  frame %d: %d PBs\n", f, count);
    send_exact(bench, link, kStationA, frame, "frame " + std::to_string(f));
  }
  check_drained(bench);
}

// DETECTION AFTER MASK COMMITS

// Keeps a second synchronizer model per station one mask commit behind the
// followed one, on the same ADC samples. Where the lagging model cannot
// establish a frame that the followed model and the unit establish, the
// unit's reference has followed the commit.
class LaggingReference : public BoundaryCheck {
 public:
  explicit LaggingReference(Bench &bench) : BoundaryCheck(bench, 3, true), bench_(bench) {}

  void sample(int station, int code, bool prs_slot, bool reset) override {
    BoundaryCheck::sample(station, code, prs_slot, reset);
    Lag &lag = lags_[size_t(station)];
    if (reset) {
      if (!lag.in_reset) lag.model.reset();
      lag.in_reset = true;
      return;
    }
    lag.in_reset = false;
    lag.model.sample(code, prs_slot);
  }

  void frame(int station, const FrameFields &frame) override {
    BoundaryCheck::frame(station, frame);
    lags_[size_t(station)].model.frame_info(frame.frame_id, frame.frame_type, frame.fc_fail, frame.sym_count,
                                            frame.gi, frame.map_slot, Robo(frame.robo), Band(frame.band));
  }

  void mask_commit(int station, const ToneMap &map, const CarrierMask &mask) override {
    Lag &lag = lags_[size_t(station)];
    const std::vector<int32_t> period = syncp_period(lag.previous);
    for (int k = 0; k < kShortSymbol; ++k) lag.model.period_write(false, k, period[size_t(k)]);
    lag.model.set_staged_mask(lag.previous);
    lag.model.set_staged_level(sync::syncp_level(lag.previous));
    lag.model.mask_swap();
    lag.previous = mask;
    BoundaryCheck::mask_commit(station, map, mask);
  }

  // Each preamble and FC block of the unit against the lagging model's block
  // of the same frame, for the log
  void fft_in(int station, Cint sample, bool last, int exponent, const SymFields &sym) override {
    BoundaryCheck::fft_in(station, sample, last, exponent, sym);
    Lag &lag = lags_[size_t(station)];
    lag.filling.push_back(sample);
    if (!last) return;
    std::vector<Cint> block;
    block.swap(lag.filling);
    // Token kinds 0 and 1 of the unit
    const bool fc = sym.kind == 1;
    if (sym.kind != 0 && !fc) return;
    const chest::SymKind kind = fc ? chest::SymKind::fc : chest::SymKind::preamble;
    for (const sync::FftInput &model : lag.model.blocks) {
      if (model.token.frame_id != sym.frame_id || model.token.kind != kind) continue;
      bool same = model.re.size() == block.size();
      for (size_t k = 0; same && k < block.size(); ++k) same = block[k].re == model.re[k] && block[k].im == model.im[k];
      std::fprintf(stderr, "  station %d, frame %d %s block %s the lagging model's, afe_gain %d, sco_q %d\n",
                   station, sym.frame_id, fc ? "FC" : "preamble", same ? "equals" : "differs from",
                   int(bench_.pins[station].afe_gain()), lag.q);
      return;
    }
  }

  void sco(int station, int q) override {
    BoundaryCheck::sco(station, q);
    lags_[size_t(station)].q = q;
  }

  const sync::Synchronizer &lagging(int station) const { return lags_[size_t(station)].model; }

 private:
  struct Lag {
    sync::Synchronizer model;
    CarrierMask previous;
    bool in_reset = true;
    std::vector<Cint> filling;
    int q = 0;  // the unit's latest sco_q
  };
  Bench &bench_;
  std::array<Lag, kStations> lags_;
};

// The 30 MHz band split at carrier 652, between SYNCP carriers 81 and 82,
// one part notched. The two preambles share no carrier, so the reference of
// one finds no frame in the other's preamble (synchronizer model).
constexpr int kSplitCarrier = 652;

CarrierMask band_part(bool upper_kept) {
  CarrierMask mask;
  const int first = upper_kept ? kFirstCarrier : kSplitCarrier;
  const int last = upper_kept ? kSplitCarrier - 1 : kLastCarrier30;
  for (int k = first; k <= last; ++k) mask.notched[size_t(k)] = 1;
  return mask;
}

// SYNCP carriers in blocks of four, the first block and every second one
// kept, and the complement, which share no carrier either. Their
// cross-correlations have strong sidelobes.
CarrierMask syncp_blocks(bool odd) {
  CarrierMask mask;
  for (int m = kFirstSyncpM; m <= kLastSyncpM; ++m) {
    if ((((m - kFirstSyncpM) / 4) % 2 == 1) == odd) mask.notched[size_t(8 * m)] = 1;
  }
  return mask;
}

// Every SYNCP carrier notched but five pairs of neighbours, which the phase
// step of the channel estimator needs. The reset mask's reference finds no
// frame in this preamble (synchronizer model).
constexpr int kKeptSyncp[] = {17, 18, 53, 54, 97, 98, 131, 132, 150, 151};

CarrierMask sparse_syncp() {
  CarrierMask mask;
  for (int m = kFirstSyncpM; m <= kLastSyncpM; ++m) mask.notched[size_t(8 * m)] = 1;
  for (int m : kKeptSyncp) mask.notched[size_t(8 * m)] = 0;
  return mask;
}

// Notches of 41 carriers over each kept pair, 30 SYNCP carriers in all, so
// that the preamble shares no carrier with the sparse mask's reference
CarrierMask notches_over_kept() {
  CarrierMask mask;
  for (int m : kKeptSyncp) {
    for (int k = 8 * m - 20; k <= 8 * m + 20; ++k) mask.notched[size_t(k)] = 1;
  }
  return mask;
}

// SYNCP carriers 8m, m = 60 to 77, kept and every other SYNCP carrier
// notched, on `band`. The run leaves exactly the 16 usable probe carriers
// that a commit needs, and the payload keeps every other carrier, so the
// masked preamble lowers the AGC target the most.
constexpr int kSyncpRunFirst = 60;
constexpr int kSyncpMin = 18;    // receive chapter, the least kept SYNCP carriers of a commit
constexpr int kProbeFloor = 16;  // receive chapter, the least usable probe carriers of a commit
constexpr int kSyncpLevelMax = 15;

CarrierMask syncp_run(Band band) {
  CarrierMask mask;
  mask.band = band;
  for (int m = kFirstSyncpM; m <= kLastSyncpM; ++m) {
    if (m < kSyncpRunFirst || m >= kSyncpRunFirst + kSyncpMin) mask.notched[size_t(8 * m)] = 1;
  }
  return mask;
}

// The limits of a mask commit and the AGC target offset of its preamble, by
// the receive chapter's rules: K kept SYNCP carriers, U usable probe
// carriers, N used carriers and D = min(15, max(0, L(N) - L(8K) - 1)). The
// synchronizer model gives K, U and D too, and must agree.
struct MaskLimits {
  int kept = 0;    // K
  int usable = 0;  // U
  int used = 0;    // N
  int level = 0;   // D
  bool refused() const { return used < 128 || kept < kSyncpMin || usable < kProbeFloor; }
};

MaskLimits mask_limits(const CarrierMask &mask) {
  MaskLimits limits;
  auto kept = [&](int m) { return mask.notched[size_t(8 * m)] == 0; };
  for (int m = kFirstSyncpM; m <= kLastSyncpM; ++m) limits.kept += kept(m) ? 1 : 0;
  for (int m = kFirstSyncpM + 2; m <= kLastSyncpM; ++m) limits.usable += kept(m) && kept(m - 1) && kept(m - 2) ? 1 : 0;
  limits.used = int(used_carriers(mask).size());
  const int excess = sync::agc_level(limits.used) - sync::agc_level(8 * int64_t(limits.kept)) - 1;
  limits.level = std::min(kSyncpLevelMax, std::max(0, excess));
  return limits;
}

int notched_syncp(const CarrierMask &mask) {
  int count = 0;
  for (int m = kFirstSyncpM; m <= kLastSyncpM; ++m) count += mask.notched[size_t(8 * m)];
  return count;
}

// A mask commit on both stations with the medium idle
void commit_idle(Bench &bench, LaggingReference &models, Link &link, const CarrierMask &mask,
                 const std::string &what) {
  for (int s = 0; s < kStations; ++s) {
    const std::string station = what + ", station " + std::to_string(s);
    const uint32_t before = bench.read_ok(s, kRegStatus);
    bench.check(!(before & (3u << 2)), station + ": STATUS reads " + hex(before) + " with the medium idle");
    for (int w = 0; w < kCarriers / 32; ++w) {
      uint32_t word = 0;
      for (int k = 0; k < 32; ++k) word |= uint32_t(mask.notched[size_t(32 * w + k)] & 1) << k;
      bench.write_ok(s, kRegMaskStage + 4 * uint32_t(w), word);
    }
    bench.write_ok(s, kRegBandStage, uint32_t(mask.band));
    const long requested = bench.now();
    bench.commit(s, 1u << 8);
    models.mask_commit(s, link.setup[s].map, mask);
    link.setup[s].mask = mask;
    std::fprintf(stderr, "  %s: commit done %ld cycles after the request\n", station.c_str(),
                 bench.now() - requested);

    const uint32_t used = uint32_t(used_carriers(mask).size()) | (uint32_t(mask.band) << 16);
    const MapTotals totals = map_totals(link.setup[s].map, mask);
    const uint32_t info_a = uint32_t(totals.bits_per_symbol) | (uint32_t(totals.reserved) << 15) |
                            (uint32_t(totals.loaded_carriers) << 16);
    bench.check(bench.read_ok(s, kRegMaskInfo) == used, station + ": MASK_INFO is not " + hex(used));
    bench.check(bench.read_ok(s, kRegMapInfoA) == info_a,
                station + ": MAP_INFO_A[0] differs from the model's totals " + hex(info_a));
    const uint32_t after = bench.read_ok(s, kRegStatus);
    bench.check(after & (1u << 6), station + ": STATUS reads " + hex(after) + " without PREAMBLE_READY");
  }
}

// A mask commit on both stations with the medium idle that rule 3 of the
// receive chapter refuses: nothing changes, and the host sees the refusal
void refuse_idle(Bench &bench, const Link &link, const CarrierMask &mask, const std::string &what) {
  for (int s = 0; s < kStations; ++s) {
    const std::string station = what + ", station " + std::to_string(s);
    const uint32_t info_before = bench.read_ok(s, kRegMaskInfo);
    const uint32_t map_before = bench.read_ok(s, kRegMapInfoA);
    for (int w = 0; w < kCarriers / 32; ++w) {
      uint32_t word = 0;
      for (int k = 0; k < 32; ++k) word |= uint32_t(mask.notched[size_t(32 * w + k)] & 1) << k;
      bench.write_ok(s, kRegMaskStage + 4 * uint32_t(w), word);
    }
    bench.write_ok(s, kRegBandStage, uint32_t(mask.band));
    bench.write_ok(s, kRegTmCommit, 1u << 8);
    uint32_t state = 0;
    const long start = bench.now();
    do {
      state = bench.read_ok(s, kRegTmCommit);
      if (bench.now() - start > 40000) bench.fail(station + ": the commit still pending after 40,000 cycles");
    } while (state & (1u << 31));
    bench.check(state == ((1u << 30) | (1u << 8)), station + ": TM_COMMIT reads " + hex(state) +
                                                       ", a refused mask commit gives " + hex((1u << 30) | (1u << 8)));
    const uint32_t causes = bench.read_ok(s, kRegIrqStatus);
    bench.check((causes & (1u << 4)) && !(causes & (1u << kCommitIrq)),
                station + ": IRQ_STATUS reads " + hex(causes) + " after a refused commit");
    bench.write_ok(s, kRegIrqStatus, 1u << 4);
    const uint32_t used = uint32_t(used_carriers(link.setup[s].mask).size()) | (uint32_t(link.setup[s].mask.band) << 16);
    bench.check(info_before == used && bench.read_ok(s, kRegMaskInfo) == used,
                station + ": MASK_INFO changed or is not " + hex(used));
    bench.check(bench.read_ok(s, kRegMapInfoA) == map_before, station + ": MAP_INFO_A[0] changed");
    std::fprintf(stderr, "  %s: refused %ld cycles after the request\n", station.c_str(), bench.now() - start);
  }
}

enum class Lagging { finds, misses, either };

void print_timing(int station, const char *name, const sync::FrameTiming &f, const sync::Synchronizer &model) {
  std::fprintf(stderr, "  station %d, %s model: frame %d detected %ld, peak %ld, boundary %ld, F %ld, M %d, "
               "keep %x, sco_q %d, gain %d\n", station, name, f.frame_id, f.detect, f.peak, f.boundary, f.start,
               f.periods, f.keep, f.sco_q, model.gain_at(f.frozen));
}

// Frames that the followed model established from `first` on, and how many of
// them the lagging model established at the same start
void check_lagging(Bench &bench, const LaggingReference &models, const size_t (&first)[kStations],
                   Lagging expect, const std::string &what) {
  for (int s = 0; s < kStations; ++s) {
    const auto &followed = models.sync_model(s).frames;
    const auto &lagging = models.lagging(s).frames;
    int same = 0;
    for (size_t f = first[s]; f < followed.size(); ++f) {
      for (const sync::FrameTiming &other : lagging) same += other.start == followed[f].start ? 1 : 0;
    }
    for (size_t f = first[s]; f < followed.size(); ++f) print_timing(s, "followed", followed[f], models.sync_model(s));
    for (const sync::FrameTiming &other : lagging) {
      if (!followed.empty() && first[s] < followed.size() && other.detect >= followed[first[s]].detect - 4096) {
        print_timing(s, "lagging", other, models.lagging(s));
      }
    }
    const int heard = int(followed.size() - std::min(first[s], followed.size()));
    std::fprintf(stderr, "  %s, station %d: %d frames, %d of them at the same start with the previous reference\n",
                 what.c_str(), s, heard, same);
    bench.check(heard > 0, what + ": the synchronizer model of station " + std::to_string(s) +
                               " established no frame");
    if (expect == Lagging::finds) {
      bench.check(same == heard, what + ": the lagging model found " + std::to_string(same) + " of station " +
                                     std::to_string(s) + "'s " + std::to_string(heard) + " frames");
    } else if (expect == Lagging::misses) {
      bench.check(same == 0, what + ": the previous reference still finds " + std::to_string(same) +
                                 " frames at station " + std::to_string(s) + ", so the mask does not tell the "
                                 "references apart");
    }
  }
}

// Detections and frames of both models at `station` from sample `from` on
void print_models(const LaggingReference &models, int station, long from) {
  const sync::Synchronizer *copies[2] = {&models.sync_model(station), &models.lagging(station)};
  const char *names[2] = {"followed", "lagging"};
  for (int c = 0; c < 2; ++c) {
    for (const sync::Detection &d : copies[c]->detections) {
      if (d.sample < from) continue;
      std::fprintf(stderr, "  station %d, %s model: detection at sample %ld%s, %d agreeing, probe %s\n", station,
                   names[c], d.sample, d.prs ? " in a PRS slot" : "", d.agreeing, d.passed ? "passed" : "failed");
    }
    for (const sync::FrameTiming &f : copies[c]->frames) {
      if (f.detect < from) continue;
      std::fprintf(stderr, "  station %d, %s model: frame %d detected %ld, peak %ld, boundary %ld, F %ld, M %d\n",
                   station, names[c], f.frame_id, f.detect, f.peak, f.boundary, f.start, f.periods);
    }
  }
}

// The FC record comes while the payload is still being decoded, so a quarter
// of the usual wait is ample
constexpr long kFcWait = kRecordWait / 4;

// A frame from A exact at the DAC, at B and in A's TX status. A wrong FC
// record stops the run, because no PB of that frame can follow.
void send_after_commit(Bench &bench, const Link &link, const HostFrame &frame, const std::string &what) {
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], link.setup[kStationA]);
  bench.tx[kStationA].push(frame);
  check_ppdu(bench, kStationA, model, what);
  const RxRecord fc = next_record(bench, kStationB, kFcWait, what + " FC record");
  if (fc.words != fc_record(model.fc, true)) {
    bench.fail(what + ": FC record " + words_text(fc.words) + ", model gives " + words_text(fc_record(model.fc, true)));
  }
  check_all_pass(bench, take_packets(bench, kStationB, frame, kRecordWait, what), frame,
                 link.setup[kStationB].iteration_limit, what);
  const int count = int(frame.bodies.size());
  const RxRecord status = take_tx_status(bench, kStationA, frame_tag(frame), what);
  check_sent_status(bench, kStationA, status, frame_tag(frame), TxResultCode::sent, all_pbs(count), what);
  drop_sack_burst(bench, kStationB);
}

enum class MaskPlan { halves, blocks, sparse, syncp_min };

// A frame on the reset mask, a mask commit on both stations, a frame, a
// second commit and a frame. Each frame and its SACK must be received exact,
// and the synchronizers must match the model whose reference follows every
// commit block for block. The sparse plan's first mask keeps ten SYNCP
// carriers, which rule 3 of the receive chapter refuses, so its frame comes
// on the reset mask. The syncp_min plan keeps exactly 18 SYNCP carriers in
// one run, first on the 50 MHz band and then on the 30 MHz band, where the
// preamble's AGC target offset is largest. In the halves and blocks plans
// only the second commit changes the reference beyond what the previous one
// finds, because every preamble shares its carriers with the reset mask's
// reference.
void mask_detect(Bench &bench, const BenchConfig &config, LaggingReference &models, MaskPlan plan) {
  Link link;
  for (int s = 0; s < kStations; ++s) {
    link.setup[s] = station_setup(s, config, qpsk_map(CodeRate::half, 756), CarrierMask{});
  }
  start_link(bench, link);
  const int destination = kStationNumber[kStationB];
  const bool sparse = plan == MaskPlan::sparse;
  CarrierMask masks[2] = {band_part(false), band_part(true)};
  if (plan == MaskPlan::blocks) {
    masks[0] = syncp_blocks(true);
    masks[1] = syncp_blocks(false);
  } else if (sparse) {
    masks[0] = sparse_syncp();
    masks[1] = notches_over_kept();
  } else if (plan == MaskPlan::syncp_min) {
    masks[0] = syncp_run(Band::mhz50);
    masks[1] = syncp_run(Band::mhz30);
  }
  const char *names[2] = {"first commit", "second commit"};
  size_t first[kStations];

  // Reset mask: the lagging model must find the frame too
  for (int s = 0; s < kStations; ++s) first[s] = models.sync_model(s).frames.size();
  send_after_commit(bench, link, data_frame(bench.random, 0x81, 1, PbSize::small, 0, true, destination),
                    "reset-mask frame");
  check_lagging(bench, models, first, Lagging::finds, "reset-mask frame");

  bool refused_before = false;
  for (int c = 0; c < 2; ++c) {
    const MaskLimits limits = mask_limits(masks[c]);
    const sync::SyncpKeep keep = sync::syncp_keep(masks[c]);
    bench.check(sync::syncp_kept(keep) == limits.kept && sync::probe_usable(keep) == limits.usable &&
                    sync::syncp_level(masks[c]) == limits.level,
                std::string(names[c]) + ": the synchronizer model gives K " + std::to_string(sync::syncp_kept(keep)) +
                    ", U " + std::to_string(sync::probe_usable(keep)) + ", D " +
                    std::to_string(sync::syncp_level(masks[c])));
    std::fprintf(stderr, "  %s: %d used carriers, %d of 144 SYNCP carriers notched, K %d, U %d, D %d%s\n",
                 names[c], limits.used, notched_syncp(masks[c]), limits.kept, limits.usable, limits.level,
                 limits.refused() ? ", refused by the receive chapter's limits" : "");
    if (limits.refused()) {
      refuse_idle(bench, link, masks[c], names[c]);
    } else {
      commit_idle(bench, models, link, masks[c], names[c]);
    }
    for (int s = 0; s < kStations; ++s) first[s] = models.sync_model(s).frames.size();
    const std::string what = std::string("frame after the ") + names[c];
    const long heard_from = models.sync_model(kStationB).next_sample();
    try {
      send_after_commit(bench, link, data_frame(bench.random, 0x82 + c, 2 + c, PbSize::small, 0, true, destination),
                        what);
    } catch (const Failure &) {
      print_models(models, kStationB, heard_from);
      throw;
    }
    Lagging expect = c == 1 ? Lagging::misses : Lagging::either;
    if (limits.refused()) expect = Lagging::finds;
    if (refused_before || plan == MaskPlan::syncp_min) expect = Lagging::either;
    check_lagging(bench, models, first, expect, what);
    refused_before = limits.refused();
  }
  check_drained(bench);
}

// LATE BODY OF A TDMA FRAME

constexpr int kTdmaLink = 5;

// Two 136-octet PBs on 16-QAM at rate 1/2 over the 1,155 carriers of the
// 30 MHz band fill one payload symbol. Only the first body comes with the
// descriptor, so the mapper waits at the carrier that starts PB 1 and the
// deadline of that symbol puts it in underrun. The second body is offered
// `late` cycles after afe_tx_en rises, or `before_end` samples ahead of the
// PPDU's last sample.
void tdma_underrun(Bench &bench, const BenchConfig &config, long late, long before_end) {
  Link link;
  for (int s = 0; s < kStations; ++s) {
    link.setup[s] = station_setup(s, config, uniform_map(ToneCode::qam16, CodeRate::half, 1000), CarrierMask{});
  }
  link.setup[kStationA].access_region = (1u << 31) | (uint32_t(kTdmaLink) << 16) | (2u << 12);
  start_link(bench, link);

  const int tag = 0x61;
  HostFrame frame = data_frame(bench.random, tag, 2, PbSize::small, 0, false, kStationNumber[kStationB]);
  frame.descriptor[0] |= 1u << 27;
  frame.descriptor[1] |= uint32_t(kTdmaLink) << 8;

  // Where the model puts the PN fill
  const StationSetup &sender = link.setup[kStationA];
  TxFrame model_frame = frame_from_descriptor(frame.descriptor, frame.bodies, kStationNumber[kStationA], sender.map,
                                              sender.mask, sender.robo_gi);
  model_frame.preamble_mask = sender.mask;
  const Loading loading = payload_loading(sender.map, sender.mask);
  const long first_missing = pb_coded_bits(PbSize::small, CodeRate::half, Robo::off);
  model_frame.underrun.symbol = 1 + int(first_missing / loading.total);
  long bits = first_missing % loading.total;
  int carrier = 0;
  while (bits >= loading.bits[size_t(carrier)]) bits -= loading.bits[size_t(carrier++)];
  model_frame.underrun.carrier = carrier;
  const TxResult model = transmit(model_frame);
  const long air = long(model.dac.size()) * kCyclesPerSample;
  if (before_end > 0) late = air - before_end * kCyclesPerSample;
  std::fprintf(stderr, "  %zu samples, %d payload symbols, PN from payload symbol %d carrier %d, late body at cycle %ld of %ld\n",
               model.dac.size(), model.fc.symbols, model_frame.underrun.symbol - 1, carrier, late, air);
  if (model.fc.symbols != 1 || late < 20000 || (before_end > 0) != (late < air)) {
    bench.fail("the run does not give one payload symbol with the late body on the side of the frame's end it names");
  }

  HostFrame offered = frame;
  offered.bodies.resize(1);
  HostFrame held = frame;
  held.bodies.erase(held.bodies.begin());
  bench.tx[kStationA].push(offered);
  if (!bench.run_until([&] { return heartbeat(bench) || bench.pins[kStationA].afe_tx_en() == 1; }, kFrameWait)) {
    dump_state(bench, kStationA);
    bench.fail("TDMA frame: no PPDU on dac_data of station 0");
  }
  const long start = bench.now();
  bench.run_until([&] { return heartbeat(bench) || bench.now() >= start + late; }, late + 1);
  bench.tx[kStationA].push_bodies(held);
  check_ppdu(bench, kStationA, model, "TDMA frame");

  // PB 0 comes back, PB 1 was sent as PN
  check_fc_record(bench, kStationB, model, "TDMA frame");
  const std::vector<RxPacket> packets = take_packets(bench, kStationB, frame, kRecordWait, "TDMA frame");
  bench.check(pb_result(packets[0]) == rx::PbResult::pass && packets[0].body == frame.bodies[0],
              "TDMA frame PB 0: sent whole, status " + hex(packets[0].status));
  bench.check(pb_result(packets[1]) == rx::PbResult::fail, "TDMA frame PB 1: sent as PN, status " + hex(packets[1].status));

  // The late body is taken, then the record and the cause are read
  if (!bench.run_until([&] { return heartbeat(bench) || bench.tx[kStationA].idle(); }, 4 * kFrameWait)) {
    bench.fail("TDMA frame: the late body was not taken");
  }
  const RxRecord status = take_tx_status(bench, kStationA, tag, "TDMA frame");
  check_tx_status(bench, status, tag, TxResultCode::underrun, false, false, 0, "TDMA frame");
  const uint32_t causes = bench.read_ok(kStationA, kRegIrqStatus);
  bench.check(causes & (1u << kUnderrunIrq), "IRQ_STATUS " + hex(causes) + " without the underrun cause");
  check_drained(bench);
}

// GUARD INTERVAL 743

// A frame of four 136-octet PBs at payload GI 743 and FC GI 756 over the
// noiseless 30 MHz band. The falling ramp of such a window starts at sample
// 4,096 of it, one past the window's 12-bit range.
void guard_743(Bench &bench, const BenchConfig &config, ToneCode code, CodeRate rate) {
  Link link;
  for (int s = 0; s < kStations; ++s) {
    link.setup[s] = station_setup(s, config, uniform_map(code, rate, 743), CarrierMask{});
  }
  start_link(bench, link);

  const int tag = 0x71;
  const HostFrame frame = data_frame(bench.random, tag, 4, PbSize::small, 0, false, kStationNumber[kStationB]);
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], link.setup[kStationA]);
  std::fprintf(stderr, "  %zu samples, %d payload symbols of code %d at rate %d and GI %d, FC GI %d\n", model.dac.size(),
               model.fc.symbols, int(code), int(rate), model.fc.gi, link.setup[kStationA].robo_gi);
  bench.tx[kStationA].push(frame);
  check_ppdu(bench, kStationA, model, "GI 743 frame");
  check_fc_record(bench, kStationB, model, "GI 743 frame");
  const std::vector<RxPacket> packets = take_packets(bench, kStationB, frame, kRecordWait, "GI 743 frame");
  check_all_pass(bench, packets, frame, link.setup[kStationB].iteration_limit, "GI 743 frame");
  for (size_t i = 0; i < packets.size(); ++i) {
    bench.check(pb_iterations(packets[i]) == 1, "GI 743 frame PB " + std::to_string(i) + ": " +
                                                    std::to_string(pb_iterations(packets[i])) +
                                                    " decoder iterations on a noiseless channel, one expected");
  }
  const RxRecord status = take_tx_status(bench, kStationA, tag, "GI 743 frame");
  check_tx_status(bench, status, tag, TxResultCode::sent, false, false, 0, "GI 743 frame");
  check_drained(bench);
}

// RX FC STREAM HELD

constexpr int kRemoteStation = 0x33;
constexpr int kOtherStation = 0x44;
constexpr long kRemoteGap = 5000;       // samples between the remote station's PPDUs
constexpr long kDecodeWait = 32000;     // last remote sample to the last PB packet, above the 28,000-cycle target
constexpr int kMissedIrq = 5;

struct RemoteFrame {
  int tag = 0;
  bool data = false;
  HostFrame host;
  TxResult model;
};

// A third station sends one-PB QPSK data frames to B and SACKs to a station
// that is not on the bench, in random order, while B's host leaves
// m_axis_rxfc alone and takes m_axis_rxpb. Every FC must then have its record
// or be counted in MISSED_COUNT, and no PB packet may come without its frame's
// record.
void held_fc_stream(Bench &bench, const BenchConfig &config, int count) {
  Link link;
  for (int s = 0; s < kStations; ++s) {
    link.setup[s] = station_setup(s, config, qpsk_map(CodeRate::half, 756), CarrierMask{});
  }
  start_link(bench, link);
  const StationSetup &remote = link.setup[kStationB];

  std::vector<bool> data(size_t(count), false);
  for (;;) {
    for (size_t i = 0; i < data.size(); ++i) data[i] = bench.random.below(2) == 0;
    if (std::count(data.begin(), data.end(), true) != 0 && std::count(data.begin(), data.end(), false) != 0) break;
  }
  std::vector<RemoteFrame> frames;
  std::string order;
  for (int i = 0; i < count; ++i) {
    RemoteFrame frame;
    frame.tag = 0x90 + i;
    frame.data = data[size_t(i)];
    if (frame.data) {
      frame.host = data_frame(bench.random, frame.tag, 1, PbSize::small, 0, false, kStationNumber[kStationB]);
      frame.model = model_ppdu(frame.host, kRemoteStation, remote);
    } else {
      TxFrame sack;
      sack.fc.type = FrameType::sack;
      sack.fc.frame_id = frame.tag;
      sack.fc.source = kRemoteStation;
      sack.fc.destination = kOtherStation;
      sack.fc.host = uint32_t(bench.random.next() >> 32);
      sack.map = remote.map;
      sack.mask = remote.mask;
      sack.robo_gi = remote.robo_gi;
      sack.preamble_mask = remote.mask;
      frame.model = transmit(sack);
    }
    order += std::string(i ? ", " : "") + (frame.data ? "data" : "SACK");
    frames.push_back(frame);
  }
  std::fprintf(stderr, "  remote frames %s, %ld samples apart\n", order.c_str(), kRemoteGap);

  RxSink &sink = bench.rx[kStationB];
  sink.fc_held = true;
  sink.check_order = false;
  long samples = 0;
  for (const RemoteFrame &frame : frames) {
    if (samples > 0) bench.remote[kStationB].insert(bench.remote[kStationB].end(), size_t(kRemoteGap), 0);
    bench.remote[kStationB].insert(bench.remote[kStationB].end(), frame.model.dac.begin(), frame.model.dac.end());
    samples += long(frame.model.dac.size()) + kRemoteGap;
  }
  if (!bench.run_until([&] { return heartbeat(bench) || bench.remote[kStationB].empty(); },
                       samples * kCyclesPerSample + 16)) {
    bench.fail("the remote frames were not all heard");
  }
  bench.run(kDecodeWait);
  std::fprintf(stderr, "  %zu PB packets taken while m_axis_rxfc was held\n", sink.packets.size());
  sink.fc_held = false;
  bench.run(4000);

  // Records in frame order, each frame with its record or counted
  std::vector<int> admitted_tags;
  size_t next = 0;
  uint32_t counted = 0;
  for (const RemoteFrame &frame : frames) {
    const std::string what = std::string(frame.data ? "data frame " : "SACK ") + hex(uint32_t(frame.tag));
    const std::vector<uint32_t> expected = fc_record(frame.model.fc, true);
    const bool recorded = next < sink.records.size() && sink.records[next].words.size() == 5 &&
                          std::equal(expected.begin() + 1, expected.end(), sink.records[next].words.begin() + 1);
    if (recorded) {
      const uint32_t word0 = sink.records[next++].words[0];
      const bool missed = (word0 >> 6) & 1;
      const uint32_t expected0 = missed ? (kRecordFc | (1u << 4) | (1u << 6)) : expected[0];
      bench.check(word0 == expected0 && !(missed && !frame.data),
                  what + ": record word 0 " + hex(word0) + ", expected " + hex(expected[0]) +
                      (frame.data ? " or the missed form" : ""));
      if (missed) ++counted;
      if (frame.data && !missed) admitted_tags.push_back(frame.tag);
      continue;
    }
    ++counted;
    if (frame.data) {
      const bool delivered = std::any_of(sink.packets.begin(), sink.packets.end(),
                                         [&](const RxPacket &packet) { return int(packet.status & 0xff) == frame.tag; });
      bench.check(!delivered, what + ": its PB packet came on m_axis_rxpb without its FC record");
    }
    std::fprintf(stderr, "  %s has no record\n", what.c_str());
  }
  bench.check(next == sink.records.size(), std::to_string(sink.records.size() - next) +
                                               " records on m_axis_rxfc that match no remote frame in order, first " +
                                               (next < sink.records.size() ? words_text(sink.records[next].words) : ""));

  // One passing packet for each admitted data frame, in frame order
  bench.check(sink.packets.size() == admitted_tags.size(),
              std::to_string(sink.packets.size()) + " PB packets for " + std::to_string(admitted_tags.size()) +
                  " admitted data frames");
  for (size_t i = 0; i < std::min(sink.packets.size(), admitted_tags.size()); ++i) {
    const RxPacket &packet = sink.packets[i];
    const RemoteFrame &frame = frames[size_t(admitted_tags[i] - 0x90)];
    bench.check((packet.status & 0x1fff) == (status_low(frame.tag, 0, rx::PbResult::pass) & 0x1fff) &&
                    pb_result(packet) == rx::PbResult::pass && packet.body == frame.host.bodies[0],
                "PB packet " + std::to_string(i) + ": status " + hex(packet.status) + ", frame " +
                    hex(uint32_t(frame.tag)) + " expected to pass with its body");
  }
  const uint32_t missed = bench.read_ok(kStationB, kRegMissedCount);
  bench.check(missed == counted, "MISSED_COUNT reads " + std::to_string(missed) + ", " + std::to_string(counted) +
                                     " frames went without a record or were recorded as missed");
  const uint32_t causes = bench.read_ok(kStationB, kRegIrqStatus);
  bench.check(bool(causes & (1u << kMissedIrq)) == (counted > 0),
              "IRQ_STATUS " + hex(causes) + " with " + std::to_string(counted) + " frames missed");
}

// PROBE BLOCK AT SIZING

constexpr int kProbeRunFirst = 60;  // SYNCP carriers 8m kept in the PRS, m = 60 to 83
constexpr int kProbeRunLength = 24;
constexpr int kSlotCycles = 14336;
constexpr int kPrsStart = 17;        // cycles into the slot
constexpr uint32_t kCifs = 2000;
constexpr long kFftGuard = 2048;    // no receive grant in the last cycles of slot 1 (top chapter)
constexpr long kSizingLimit = 1000;  // end of slot 1 to afe_tx_en, sizing and the switch gap with room

// Station A's listening slots and the probe blocks that its FFT takes, from
// the testbench's taps
class ProbeWatch : public BoundaryTap {
 public:
  explicit ProbeWatch(const Bench &bench) : bench_(bench) { boundary_tap = this; }
  ~ProbeWatch() override {
    if (boundary_tap == this) boundary_tap = nullptr;
  }
  void tables(int, const ToneMap &, const CarrierMask &) override {}
  void sample(int station, int, bool prs_slot, bool) override {
    if (station != kStationA) return;
    if (prs_slot && !listening_) slot_rise = bench_.now();
    if (!prs_slot && listening_) slot_fall = bench_.now();
    listening_ = prs_slot;
  }
  void fft_in(int station, Cint, bool, int, const SymFields &sym) override {
    if (station == kStationA && sym.kind == 4 && probe_first < 0) probe_first = bench_.now();
  }
  void fft_out(int, int, Cint, bool, bool, int) override {}
  void sco(int, int) override {}
  void frame(int, const FrameFields &) override {}
  void reenc(int, int, int, bool, int) override {}
  void eq(int, const chest::Beat &, const SymFields &) override {}
  void row(int, const RowFields &) override {}
  void hd(int, uint32_t, bool, int, int, bool, int) override {}
  void done(int, int, int, bool, bool, int, int) override {}

  long slot_rise = -1;
  long slot_fall = -1;
  long probe_first = -1;  // first probe sample into the FFT

 private:
  const Bench &bench_;
  bool listening_ = false;
};

// The least LFSR seed whose first draw in `window` is 0
uint32_t zero_draw_seed(int window) {
  for (uint32_t seed = 1; seed < 0x10000; ++seed) {
    BackoffDraw draw;
    draw.seed(seed);
    if (draw.draw(window) == 0) return seed;
  }
  return 0;
}

// A priority-2 frame signals in slot 0 and listens in slot 1, where a PRS
// of another station's mask arrives `offset` samples into the slot. The
// probe fails under the reset mask, so the round is won, and with a count of
// 0 the frame is sized as slot 1 ends, when the probe block asks for the FFT.
// That block is granted before the guard or after the frame, never between.
void probe_sizing(Bench &bench, const BenchConfig &config, long offset) {
  Link link;
  for (int s = 0; s < kStations; ++s) {
    link.setup[s] = station_setup(s, config, qpsk_map(CodeRate::half, 756), CarrierMask{});
    link.setup[s].access_region = (1u << 31) | (1u << 12) | 1u;
  }
  start_link(bench, link);
  const int priority = 2;
  const uint32_t seed = zero_draw_seed(default_window(priority, 0));
  for (int s = 0; s < kStations; ++s) bench.write_ok(s, kRegCifs, kCifs);
  bench.write_ok(kStationA, kRegLfsrSeed, seed);

  CarrierMask other;
  for (int m = kFirstSyncpM; m <= kLastSyncpM; ++m) {
    if (m < kProbeRunFirst || m >= kProbeRunFirst + kProbeRunLength) other.notched[size_t(8 * m)] = 1;
  }
  const std::vector<int32_t> prs = shape_prs(syncp_period(other));

  ProbeWatch watch(bench);
  const int tag = 0x81;
  const HostFrame frame =
      random_data_frame(bench.random, tag, 1, 0, priority, false, kStationNumber[kStationB]);
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], link.setup[kStationA]);
  std::fprintf(stderr, "  LFSR seed %s, PRS of %zu samples from %ld samples into slot 1, frame of %zu samples\n",
               hex(seed).c_str(), prs.size(), offset, model.dac.size());
  bench.tx[kStationA].push(frame);

  // Slot 0 from A's own PRS
  if (!bench.run_until([&] { return heartbeat(bench) || !bench.bursts[kStationA].empty(); }, kFrameWait)) {
    dump_state(bench, kStationA);
    bench.fail("no PRS from station 0 in slot 0");
  }
  const DacBurst signal = bench.bursts[kStationA].front();
  bench.bursts[kStationA].pop_front();
  bench.check(signal.samples == shape_prs(), "slot 0 burst of " + std::to_string(signal.samples.size()) +
                                                " samples is not the model's PRS of " + std::to_string(kPrsLength));
  const long slot1 = signal.start - kPrsStart + kSlotCycles;
  std::fprintf(stderr, "  PRS on air at cycle %ld, slot 1 from cycle %ld\n", signal.start, slot1);
  bench.run_until([&] { return heartbeat(bench) || bench.now() >= slot1 + offset * kCyclesPerSample; },
                  kSlotCycles + offset * kCyclesPerSample);
  bench.remote[kStationA].assign(prs.begin(), prs.end());

  const DacBurst sent = check_ppdu(bench, kStationA, model, "frame after the probe");
  const long slot_end = slot1 + kSlotCycles;
  std::fprintf(stderr, "  frame on air %ld cycles after slot 1 ended, prs_slot from %ld to %ld, probe block from %ld\n",
               sent.start - slot_end, watch.slot_rise, watch.slot_fall, watch.probe_first);
  bench.check(watch.probe_first < slot_end - kFftGuard || watch.probe_first >= sent.start + long(model.dac.size()) * kCyclesPerSample,
              "the probe block entered the FFT at cycle " + std::to_string(watch.probe_first) +
                  ", inside the guard before slot 1 ends at " + std::to_string(slot_end) + " or during the frame");
  bench.check(sent.start > slot_end && sent.start < slot_end + kSizingLimit,
              "the frame went on air " + std::to_string(sent.start - slot_end) +
                  " cycles after slot 1 ended, not sized as the count of 0 runs out");
  const RxRecord status = take_tx_status(bench, kStationA, tag, "frame after the probe");
  check_tx_status(bench, status, tag, TxResultCode::sent, false, false, 0, "frame after the probe");

  // The far station decodes the frame
  RxRecord fc = next_record(bench, kStationB, kRecordWait, "frame after the probe FC record");
  while (fc.words.size() == 1 && fc.words[0] == kRecordFc) {
    std::fprintf(stderr, "  station 1 reports a failed FC at cycle %ld\n", fc.cycle);
    fc = next_record(bench, kStationB, kRecordWait, "frame after the probe FC record");
  }
  bench.check(fc.words == fc_record(model.fc, true), "frame after the probe: FC record " + words_text(fc.words) +
                                                         ", model gives " + words_text(fc_record(model.fc, true)));
  check_all_pass(bench, take_packets(bench, kStationB, frame, kRecordWait, "frame after the probe"), frame,
                 link.setup[kStationB].iteration_limit, "frame after the probe");
  check_drained(bench);
}

}  // namespace

int main(int argc, char **argv) {
  const std::string name = test_name(argc, argv, kDefaultTest);
  BenchConfig config;
  config.mains_period = 150000;
  config.max_cycles = plusarg(argc, argv, "max_cycles", 1200000);

  if (name == "top_review_sco") {
    config.channel.clock_offset_ppm = double(plusarg(argc, argv, "ppm", 40));
  } else if (name == "top_review_top_mode" && plusarg(argc, argv, "impulses", 1)) {
    // Bursts 18 dB above the payload's RMS
    StationSetup setup;
    setup.map = uniform_map(ToneCode::qam4096, CodeRate::r8_9, 556);
    setup.mask.band = Band::mhz50;
    Random random(1);
    const TxResult model = model_ppdu(data_frame(random, 1, 8, PbSize::large, 0, false, 0), 0, setup);
    double power = 0;
    for (size_t n = kPreambleLength; n < model.dac.size(); ++n) power += double(model.dac[n]) * model.dac[n];
    const double rms = std::sqrt(power / double(model.dac.size() - kPreambleLength)) / 2048.0;
    config.channel.impulses.enabled = true;
    config.channel.impulses.window_start = double(plusarg(argc, argv, "window_start", 0)) / 1000.0;
    config.channel.impulses.window_end = double(plusarg(argc, argv, "window_end", 1000)) / 1000.0;
    config.channel.impulses.bursts_per_cycle = int(plusarg(argc, argv, "bursts", 6));
    config.channel.impulses.burst_length = 300;
    config.channel.impulses.amplitude = 8.0 * rms;
    std::fprintf(stderr, "  payload RMS %.4f of full scale, impulse peak %.4f\n", rms, 8.0 * rms);
  } else if (name == "top_mode_channels" || name == "top_mode_channels_all") {
    const long medium = plusarg(argc, argv, "medium", 1);
    if (medium == 1) config.channel.taps = {{0, 1.0}, {9, 0.3}, {23, -0.12}};
    if (medium == 2) config.channel.clock_offset_ppm = double(plusarg(argc, argv, "ppm", 150));
    std::fprintf(stderr, "  %s\n", medium == 1 ? "three taps" : medium == 2 ? "clock offset" : "ideal channel");
  } else if (name == "top_review_tone" || name == "top_review_tone_strong") {
    StationSetup setup;
    setup.map = qpsk_map(CodeRate::half, 756);
    Random random(1);
    const HostFrame frame = data_frame(random, 1, 1, PbSize::small, 0, false, 0);
    const double power = syncp_power(model_ppdu(frame, 0, setup));
    const double tone_db = double(plusarg(argc, argv, "tone_db", name == "top_review_tone" ? -10 : 0));
    const double amplitude = std::sqrt(2.0 * power * std::pow(10.0, tone_db / 10.0));
    config.channel.interferers = {{9.765625e6, amplitude, 0.3}};
    std::fprintf(stderr, "  tone at 9.765625 MHz, %.1f dB against the SYNCP, amplitude %.4f\n", tone_db, amplitude);
  }

  Bench bench(argc, argv, name.c_str(), config);
  const bool top_mode_test = name == "top_review_top_mode" || name == "top_sustained" || name == "top_mode_channels" ||
                             name == "top_mode_channels_all";
  std::unique_ptr<BoundaryCheck> boundary;
  LaggingReference *lagging = nullptr;
  const bool mask_test =
      name == "top_review_mask_detect" || name == "top_review_mask_blocks" || name == "top_review_mask_sparse";
  if (mask_test) {
    lagging = new LaggingReference(bench);
    boundary.reset(lagging);
  } else if (plusarg(argc, argv, "boundary", top_mode_test ? 1 : 0)) {
    boundary.reset(new BoundaryCheck(bench, 3, plusarg(argc, argv, "sync_model", top_mode_test ? 1 : 0) != 0));
  }
  try {
    bench.run(8);
    if (name == "top_review_frames") {
      qpsk_frames(bench, config, int(plusarg(argc, argv, "budget", 16)));
    } else if (name == "top_review_sco") {
      clock_offset(bench, config, int(plusarg(argc, argv, "gi", 556)), int(plusarg(argc, argv, "pbs", 14)));
    } else if (name == "top_review_commits") {
      commits(bench, config, plusarg(argc, argv, "mask", 0) != 0, Band(plusarg(argc, argv, "band", 0)));
    } else if (name == "top_review_underrun") {
      underrun(bench, config, int(plusarg(argc, argv, "pbs", 6)), int(plusarg(argc, argv, "ready", 2)));
    } else if (top_mode_test) {
      TopModeRun run;
      run.count = int(plusarg(argc, argv, "pbs", 32));
      run.gi = int(plusarg(argc, argv, "gi", 556));
      run.band = Band(plusarg(argc, argv, "band", 1));
      run.impulses = name == "top_review_top_mode" && plusarg(argc, argv, "impulses", 1) != 0;
      run.boundary = boundary.get();
      run.report_rate = name == "top_sustained";
      run.iteration_limit = int(plusarg(argc, argv, "limit", 16));
      run.early_stop = plusarg(argc, argv, "early_stop", 1) != 0;
      top_mode(bench, config, run);
    } else if (name == "top_rxtx_underrun") {
      tdma_underrun(bench, config, plusarg(argc, argv, "late", 80000), plusarg(argc, argv, "before_end", 0));
    } else if (name == "top_rxtx_gi743") {
      const bool top = plusarg(argc, argv, "qam", 4096) == 4096;
      guard_743(bench, config, top ? ToneCode::qam4096 : ToneCode::qam1024, top ? CodeRate::r8_9 : CodeRate::r16_21);
    } else if (name == "top_rxtx_fc_held") {
      held_fc_stream(bench, config, int(plusarg(argc, argv, "frames", 5)));
    } else if (name == "top_rxtx_probe_sizing") {
      probe_sizing(bench, config, plusarg(argc, argv, "offset", 2000));
    } else if (name == "top_review_tone" || name == "top_review_tone_strong") {
      tone(bench, config, int(plusarg(argc, argv, "frames", 2)));
    } else if (mask_test) {
      MaskPlan plan = name == "top_review_mask_blocks"   ? MaskPlan::blocks
                      : name == "top_review_mask_sparse" ? MaskPlan::sparse
                                                         : MaskPlan::halves;
      if (plan == MaskPlan::sparse && plusarg(argc, argv, "syncp_min", 0)) plan = MaskPlan::syncp_min;
      mask_detect(bench, config, *lagging, plan);
    } else {
      bench.fail("no test named " + name);
    }
  } catch (const Failure &) {
  }
  if (boundary) boundary->report();
  return bench.finish();
}
