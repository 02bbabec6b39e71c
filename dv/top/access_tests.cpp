#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "backoff_ref.h"
#include "loopback.h"

using namespace nks;
using namespace nks::top;

namespace {

constexpr int kStationNumber[kStations] = {0x11, 0x22};
constexpr long kAuCycles = 4096;
constexpr long kSlotCycles = 14336;
constexpr long kSwitchGap = 16;
constexpr long kPrsOffset = kSwitchGap + 1;   // PRS start within its slot
constexpr long kCrossingDelay = 4097;         // synchronizer and glitch filter
constexpr long kPhaseLimit = 4096;
constexpr long kSackStartWindow = 4096;       // a SACK that cannot start in this is dropped
constexpr long kLastPbTarget = 28000;
constexpr int kAccessEntries = 16;
constexpr int kTmEntries = 8;
constexpr long kDrainCycles = 20000;        // records after the last TX status
constexpr long kStepIntoFrame = 45000;      // mains step this far into a frame, past its FC symbol

// The reference places period starts from the cycle in which the bench drives
// mains_zc high, which may be a cycle or two off the design's own count, so
// boundaries are checked to within this many cycles.
constexpr long kEdgeTolerance = 8;

// REGION TABLE

enum class Kind { beacon = 0, csma = 1, tdma = 2, stay_out = 3 };

const char *kind_name(Kind kind) {
  static const char *names[] = {"beacon", "CSMA", "TDMA", "stay-out"};
  return names[int(kind)];
}

uint32_t access_word(int start_au, Kind kind, int link = 0) {
  return (1u << 31) | (uint32_t(link & 0xff) << 16) | (uint32_t(kind) << 12) | uint32_t(start_au & 0xfff);
}

uint32_t tm_word(int start_au, int map) { return (1u << 31) | (uint32_t(map & 0xf) << 16) | uint32_t(start_au & 0xfff); }

using AccessTable = std::array<uint32_t, kAccessEntries>;

struct Region {
  Kind kind = Kind::stay_out;
  int link = 0;
  long begin = 0;
  long end = 0;
};

// The regions of one beacon period by the access chapter: entries in index
// order up to the first invalid one or the first start not above the one
// before, a start of 0 begins at cycle 1, and every gap is stay-out.
std::vector<Region> period_regions(const AccessTable &table, long start, long length) {
  std::vector<Region> regions;
  long previous = -1;
  for (int n = 0; n < kAccessEntries; ++n) {
    const uint32_t word = table[size_t(n)];
    if (!(word >> 31)) break;
    const long start_au = long(word & 0xfff);
    if (start_au <= previous) break;
    previous = start_au;
    const long begin = std::max<long>(1, start_au * kAuCycles);
    if (begin >= length) break;
    if (!regions.empty()) regions.back().end = start + begin;
    regions.push_back({Kind((word >> 12) & 3), int((word >> 16) & 0xff), start + begin, start + length});
  }
  return regions;
}

// LINE TIMER REFERENCE

struct Period {
  long start = 0;
  long length = 0;
  long line = 0;  // line period the length was formed from
  std::vector<Region> regions;
};

// Beacon periods of one station from its mains crossings, by the line-timer
// rule of the access chapter, with the table in force at each period start.
class LineReference {
 public:
  explicit LineReference(long line_cfg) : line_cfg_(line_cfg) {}

  void set_table(const AccessTable &table) { table_ = table; }

  void step(long cycle, long rise) {
    if (rise >= 0 && rise != last_rise_) {
      last_rise_ = rise;
      taken.push_back(rise + kCrossingDelay);
    }
    if (periods.empty()) {
      if (!taken.empty() && cycle >= taken.front() + 1) open(taken.front() + 1, 2 * line_cfg_, line_cfg_);
      return;
    }
    const Period &running = periods.back();
    if (cycle < running.start + running.length) return;

    // The next length, fixed in the last cycle of the running period
    const long last = running.start + running.length - 1;
    const long line = line_period(last);
    long error = 0;
    bool phase_seen = false;
    for (long crossing : taken) {
      if (crossing < running.start || crossing >= last) continue;
      const long q = crossing - running.start;
      if (q < running.length / 4) {
        error = q + 1 - applied_;
        phase_seen = true;
      } else if (q >= running.length - running.length / 4) {
        error = q + 1 - running.length;
        phase_seen = true;
      }
    }
    error = std::max(-kPhaseLimit, std::min(kPhaseLimit, error));
    applied_ = phase_seen ? error : 0;
    open(running.start + running.length, 2 * line + error, line);
  }

  // The line period in force in cycle `last`. An interval is taken if it lies
  // within 1/8 of the period in force or of the interval before it, and the
  // crossing that ends a free-run measures nothing.
  long line_period(long last) const {
    const auto within = [](long interval, long reference) {
      return interval >= reference - (reference >> 3) && interval <= reference + (reference >> 3);
    };
    long line = line_cfg_;
    long previous = -1;
    for (size_t j = 1; j < taken.size() && taken[j] < last; ++j) {
      const long interval = taken[j] - taken[j - 1];
      if (interval > line + (line >> 2) + 2) {
        previous = -1;
        continue;
      }
      if (within(interval, line) || (previous >= 0 && within(interval, previous))) line = interval;
      previous = interval;
    }
    return line;
  }

  // The period that holds `cycle`, or null before the first one.
  const Period *period_at(long cycle) const {
    for (auto it = periods.rbegin(); it != periods.rend(); ++it) {
      if (cycle >= it->start) return cycle < it->start + it->length ? &*it : nullptr;
    }
    return nullptr;
  }

  // The region that holds `cycle`. Cycle 0 of a period, gaps and time
  // outside every period are stay-out.
  Region region_at(long cycle) const {
    const Period *period = period_at(cycle);
    if (!period) return Region{Kind::stay_out, 0, cycle, cycle + 1};
    Region gap{Kind::stay_out, 0, period->start, period->start + period->length};
    for (const Region &region : period->regions) {
      if (cycle < region.begin) {
        gap.end = region.begin;
        return gap;
      }
      if (cycle < region.end) return region;
      gap.begin = region.end;
    }
    return gap;
  }

  std::vector<long> taken;
  std::vector<Period> periods;

 private:
  void open(long start, long length, long line) {
    Period period;
    period.start = start;
    period.length = length;
    period.line = line;
    period.regions = period_regions(table_, start, length);
    periods.push_back(period);
  }

  long line_cfg_;
  long last_rise_ = -1;
  long applied_ = 0;
  AccessTable table_{};
};

// Priority slots in which a station signals (slot 0, slot 1)
bool sends_prs(int priority, int slot) { return slot == 0 ? priority >= 2 : (priority & 1) != 0; }

// FRAMES AND THEIR PLACE

struct Expected {
  HostFrame frame;
  TxResult model;
  int from = 0;
  Kind kind = Kind::csma;
  int link = 0;
  bool response = false;
  bool answered = true;   // false when the destination never answers
  bool heard = true;      // false when the other station's receiver is off
  bool timed_records = true;  // false when the receiver's host holds its RX streams
  bool rejected = false;
  int region_map = -1;    // map of the tone-map region a region-map frame must use
  int iteration_limit = 8;
  // Filled in as the run goes
  bool seen = false;
  DacBurst burst;
};

int frame_tag(const HostFrame &frame) { return int(frame.descriptor[0] & 0xff); }
uint32_t all_pbs(int count) { return count >= 32 ? 0xffffffffu : (1u << count) - 1; }

HostFrame make_frame(Random &random, int tag, int count, int map, int priority, bool response, int destination,
                     Kind kind, int link) {
  HostFrame frame = random_data_frame(random, tag, count, map, priority, response, destination);
  if (kind == Kind::beacon) frame.descriptor[0] |= uint32_t(FrameType::beacon) << 8;
  if (kind == Kind::tdma) {
    frame.descriptor[0] |= 1u << 27;
    frame.descriptor[1] |= uint32_t(link & 0xff) << 8;
  }
  return frame;
}

// The SACK's PPDU length from the model: an FC-only frame at the ROBO GI.
long sack_air_cycles(const StationSetup &setup) {
  TxFrame sack;
  sack.fc.type = FrameType::sack;
  sack.map = setup.map;
  sack.mask = setup.mask;
  sack.robo_gi = setup.robo_gi;
  return long(transmit(sack).dac.size()) * kCyclesPerSample;
}

// THE ACCESS BENCH

struct AccessConfig {
  long line_cfg = 0;
  AccessTable table{};
  std::array<uint32_t, kTmEntries> tm_table{};
  bool second_map = false;
  uint32_t cifs = 40000;
  uint32_t lfsr_seed[kStations] = {0xACE1, 0xACE1};
  bool strict_rifs = false;  // the SACK no earlier than RIFS after the last sample on air
  std::vector<std::pair<uint32_t, uint32_t>> writes;  // further registers of both stations, address and value
  std::vector<std::pair<int, ToneMap>> maps;          // further logical maps of both stations
  int station_number[kStations] = {kStationNumber[kStationA], kStationNumber[kStationB]};  // STATION
};

class AccessRun {
 public:
  AccessRun(Bench &bench, const BenchConfig &bench_config, const AccessConfig &config)
      : bench_(bench), config_(config), latency_(long(bench_config.channel.latency) * kCyclesPerSample),
        line_{LineReference(config.line_cfg), LineReference(config.line_cfg)} {
    for (int s = 0; s < kStations; ++s) {
      setup[s].station_number = config.station_number[s];
      setup[s].line_cycles = int(config.line_cfg);
      setup[s].map = qpsk_map(CodeRate::half, 756);
      second[s] = setup[s];
      second[s].map = qpsk_map(CodeRate::r16_21, 556);
      line_[s].set_table(single_csma());
    }
    sack_cycles_ = sack_air_cycles(setup[kStationA]);
  }

  StationSetup setup[kStations];
  StationSetup second[kStations];  // logical map 1
  std::vector<Expected> frames;
  std::vector<DacBurst> prs[kStations];
  std::vector<DacBurst> sacks[kStations];
  long rifs = 36000;
  long resp_wait = 100000;
  bool watch_stay_out = true;

  static AccessTable single_csma() {
    AccessTable table{};
    table[0] = access_word(0, Kind::csma);
    return table;
  }

  // The interface chapter's setup, then the region tables, the second map
  // and the interframe space, all before the first crossing is taken.
  void start() {
    for (int s = 0; s < kStations; ++s) {
      prs_model_[s] = shape_prs(syncp_period(setup[s].commit_mask ? setup[s].mask : CarrierMask{}));
      bench_.set_reset(s, false);
    }
    cycle();
    cycle();
    cycle();
    for (int s = 0; s < kStations; ++s) bench_.setup(s, setup[s]);
    for (int s = 0; s < kStations; ++s) {
      for (int n = 0; n < kAccessEntries; ++n) write(s, kRegAccessRegion + 4 * uint32_t(n), config_.table[size_t(n)]);
      for (int n = 0; n < kTmEntries; ++n) write(s, kRegTmRegion + 4 * uint32_t(n), config_.tm_table[size_t(n)]);
      write(s, kRegCifs, config_.cifs);
      write(s, kRegLfsrSeed, config_.lfsr_seed[s]);
      for (const auto &[address, value] : config_.writes) write(s, address, value);
      line_[s].set_table(config_.table);
      if (config_.second_map) commit_map(s, 1, second[s].map);
      for (const auto &[number, map] : config_.maps) commit_map(s, number, map);
    }
    for (int s = 0; s < kStations; ++s) {
      bench_.check(line_[s].periods.empty(),
                   "station " + std::to_string(s) + " setup ran into the first beacon period, cycle " +
                       std::to_string(bench_.now()));
    }
    rifs = long(read(kStationA, kRegRifs));
    resp_wait = long(read(kStationA, kRegRespWait));
    std::fprintf(stderr, "  setup done at cycle %ld, SACK %ld cycles, RIFS %ld\n", bench_.now(), sack_cycles_, rifs);
  }

  // The station's setup with logical map `number` in place of map 0
  StationSetup setup_for_map(int s, int number) const {
    if (number == 1 && config_.second_map) return second[s];
    StationSetup result = setup[s];
    for (const auto &[logical, map] : config_.maps) {
      if (logical == number) result.map = map;
    }
    return result;
  }

  void queue(Expected expected) {
    // A region-map frame goes out as a frame on the map of its tone-map region
    HostFrame sent = expected.frame;
    int map = int(sent.descriptor[0] >> 14 & 0xf);
    if (expected.region_map >= 0) {
      map = expected.region_map;
      sent.descriptor[0] = (sent.descriptor[0] & ~(0xfu << 14) & ~(1u << 28)) | uint32_t(map) << 14;
    }
    expected.model = model_ppdu(sent, config_.station_number[expected.from], setup_for_map(expected.from, map));
    expected.iteration_limit = setup[1 - expected.from].iteration_limit;
    bench_.tx[expected.from].push(expected.frame);
    std::fprintf(stderr, "  station %d queues tag %d: %s, %zu PBs, priority %u%s, %ld cycles on air%s\n",
                 expected.from, frame_tag(expected.frame), kind_name(expected.kind), expected.frame.bodies.size(),
                 (expected.frame.descriptor[0] >> 24) & 3, expected.response ? ", response" : "",
                 long(expected.model.dac.size()) * kCyclesPerSample, expected.rejected ? ", to be rejected" : "");
    frames.push_back(expected);
  }

  // One bench cycle with the line references, the stay-out check and the
  // burst sorting.
  void cycle() {
    bench_.cycle();
    const long now = bench_.now();
    for (int s = 0; s < kStations; ++s) {
      // The bench's previous mains level starts low, so a mains_zc that is
      // high from the start shows a rise in cycle 0. No rise before the
      // release is an edge that the station can see.
      const long rise = bench_.mains_rise[s] > bench_.release_cycle[s] ? bench_.mains_rise[s] : -1;
      line_[s].step(now, rise);
      if (watch_stay_out && bench_.pins[s].afe_tx_en()) check_not_stay_out(s, now);
      while (!bench_.bursts[s].empty()) {
        sort_burst(s, bench_.bursts[s].front());
        bench_.bursts[s].pop_front();
      }
    }
    if (now % 200000 == 0) {
      std::fprintf(stderr, "  cycle %ld, afe_tx_en %d%d, %zu beacon periods\n", now,
                   int(bench_.pins[kStationA].afe_tx_en()), int(bench_.pins[kStationB].afe_tx_en()),
                   line_[kStationA].periods.size());
    }
  }

  template <typename Done>
  bool until(Done done, long limit) {
    for (long k = 0; k < limit; ++k) {
      if (done()) return true;
      cycle();
    }
    return done();
  }

  uint32_t read(int s, uint32_t address) {
    bench_.start_read(s, address);
    PendingAccess &r = bench_.pending_read[s];
    if (!until([&] { return r.done; }, 2000)) bench_.fail("read of " + hex(address) + " never answered");
    r.active = false;
    bench_.check(r.result.resp == kRespOkay, "read of " + hex(address) + " answered " + hex(r.result.resp));
    return r.result.data;
  }

  void write(int s, uint32_t address, uint32_t data) {
    bench_.start_write(s, address, data);
    PendingAccess &w = bench_.pending_write[s];
    if (!until([&] { return w.done; }, 2000)) bench_.fail("write to " + hex(address) + " never answered");
    w.active = false;
    bench_.check(w.result.resp == kRespOkay, "write of " + hex(data) + " to " + hex(address) + " on station " +
                                                 std::to_string(s) + " answered " + hex(w.result.resp));
  }

  // Every frame's TX status at its sender, then the SACKs and records settle.
  bool statuses_done() const {
    for (int s = 0; s < kStations; ++s) {
      size_t statuses = 0;
      for (const RxRecord &record : bench_.rx[s].records) statuses += (record.words[0] & 0xf) == kRecordTxStatus;
      size_t queued = 0;
      for (const Expected &e : frames) queued += e.from == s;
      if (statuses < queued) return false;
    }
    return true;
  }

  void wait_for_statuses(long limit) {
    if (!until([&] { return statuses_done(); }, limit)) {
      for (int s = 0; s < kStations; ++s) dump_state(bench_, s);
      bench_.fail("not every frame has its TX status after " + std::to_string(limit) + " cycles (deadlock?)");
    }
    until([] { return false; }, kDrainCycles);
  }

  // Records and packets of every frame, against the model, and the SACK's
  // place after each frame that asked for one.
  void check_frames() {
    for (int s = 0; s < kStations; ++s) check_station_records(s);
    for (Expected &e : frames) {
      const std::string what = "tag " + std::to_string(frame_tag(e.frame));
      if (e.rejected) {
        bench_.check(!e.seen, what + ": a frame to be rejected went on air");
        continue;
      }
      if (!bench_.check(e.seen, what + ": never on air")) continue;
      check_place(e, what);
      if (e.response && e.answered) check_sack(e, what);
    }
    for (int s = 0; s < kStations; ++s) {
      bench_.check(bench_.tx[s].idle(), "station " + std::to_string(s) + " did not take every TX beat");
      bench_.check(bench_.rx[s].packets.empty(), "station " + std::to_string(s) + " has " +
                                                     std::to_string(bench_.rx[s].packets.size()) +
                                                     " PB packets that no frame explains");
    }
    for (int s = 0; s < kStations; ++s) {
      if (line_[s].periods.empty()) continue;
      const Period &period = line_[s].periods.back();
      const uint32_t measured = read(s, kRegLinePeriod) & 0xffffff;
      std::fprintf(stderr, "  station %d: %zu beacon periods, the last %ld cycles from a line period of %ld, "
                   "LINE_PERIOD %u\n", s, line_[s].periods.size(), period.length, period.line, measured);
      bench_.check(long(measured) == period.line, "station " + std::to_string(s) + ": LINE_PERIOD " +
                                                     std::to_string(measured) + ", the line-timer rule gives " +
                                                     std::to_string(period.line));
    }
  }

  // The cycle in which the frame's last sample reached the other station
  long heard_end(const Expected &e) const { return e.burst.start + e.burst.cycles + latency_; }

  // The first SACK of station s that starts after `after`, or null
  const DacBurst *sack_after(int s, long after) const {
    for (const DacBurst &burst : sacks[s]) {
      if (burst.start > after) return &burst;
    }
    return nullptr;
  }

  LineReference &line(int s) { return line_[s]; }

  void check_stay_out() {
    for (int s = 0; s < kStations; ++s) {
      bench_.check(stay_out_[s] == 0, "station " + std::to_string(s) + ": afe_tx_en high in stay-out for " +
                                          std::to_string(stay_out_[s]) + " cycles");
    }
  }
  long sack_cycles() const { return sack_cycles_; }

 private:
  void commit_map(int s, int number, const ToneMap &map) {
    for (int w = 0; w < kCarriers / 8; ++w) {
      uint32_t word = 0;
      for (int k = 0; k < 8; ++k) word |= uint32_t(map.code[size_t(8 * w + k)] & 0xf) << (4 * k);
      write(s, kRegTmStage + 4 * uint32_t(w), word);
    }
    write(s, kRegTmStageCfg, uint32_t(map.rate) | (uint32_t(map.gi) << 16));
    const std::string what = "commit of map " + std::to_string(number);
    write(s, kRegTmCommit, uint32_t(number));
    if (!until([&] { return !(read(s, kRegTmCommit) & (1u << 31)); }, 20000)) bench_.fail(what + " pending");
    bench_.check(!(read(s, kRegTmCommit) & (1u << 30)), what + " refused");
  }

  void check_not_stay_out(int s, long now) {
    const bool before = line_[s].region_at(now - kEdgeTolerance).kind == Kind::stay_out;
    const bool here = line_[s].region_at(now).kind == Kind::stay_out;
    const bool after = line_[s].region_at(now + kEdgeTolerance).kind == Kind::stay_out;
    if (before && here && after) {
      if (stay_out_[s] == 0) {
        const Region region = line_[s].region_at(now);
        bench_.check(false, "station " + std::to_string(s) + " afe_tx_en high in stay-out at cycle " +
                                std::to_string(now) + " (stay-out from " + std::to_string(region.begin) + " to " +
                                std::to_string(region.end) + ")");
      }
      ++stay_out_[s];
    }
  }

  void sort_burst(int s, const DacBurst &burst) {
    if (burst.samples == prs_model_[s]) {
      prs[s].push_back(burst);
      const Region region = line_[s].region_at(burst.start + kEdgeTolerance);
      bench_.check(region.kind == Kind::csma, "station " + std::to_string(s) + " PRS at cycle " +
                                                  std::to_string(burst.start) + " in a " + kind_name(region.kind) +
                                                  " region");
      return;
    }
    for (Expected &e : frames) {
      if (e.from != s || e.seen || e.rejected) continue;
      if (burst.samples == e.model.dac) {
        e.seen = true;
        e.burst = burst;
        std::fprintf(stderr, "  station %d sends tag %d at cycle %ld for %ld cycles\n", s, frame_tag(e.frame),
                     burst.start, burst.cycles);
        return;
      }
      break;  // frames leave in descriptor order
    }
    if (burst.cycles == sack_cycles_) {
      sacks[s].push_back(burst);
      return;
    }
    bench_.check(false, "station " + std::to_string(s) + " burst at cycle " + std::to_string(burst.start) + " of " +
                            std::to_string(burst.cycles) + " cycles is neither a PRS, the next queued frame on the "
                                                           "model nor a SACK");
  }

  // The whole frame, with RIFS and its SACK when it asks for one, inside one
  // region of its kind.
  void check_place(const Expected &e, const std::string &what) {
    const Region region = line_[e.from].region_at(e.burst.start + kEdgeTolerance);
    const long end = e.burst.start + e.burst.cycles + (e.response ? rifs + sack_cycles_ : 0);
    std::fprintf(stderr, "  %s: %s region from %ld to %ld, frame from %ld, ends with its response at %ld\n",
                 what.c_str(), kind_name(region.kind), region.begin, region.end, e.burst.start, end);
    bench_.check(region.kind == e.kind, what + ": started in a " + std::string(kind_name(region.kind)) +
                                            " region, expected " + kind_name(e.kind));
    if (e.kind == Kind::tdma) {
      bench_.check(region.link == e.link, what + ": started in the TDMA region of link " +
                                              std::to_string(region.link) + ", its own is " + std::to_string(e.link));
    }
    bench_.check(end <= region.end + kEdgeTolerance, what + ": ends at " + std::to_string(end) +
                                                         ", past its region's end at " + std::to_string(region.end));
  }

  void check_sack(const Expected &e, const std::string &what) {
    const int to = 1 - e.from;
    const long heard_end = e.burst.start + e.burst.cycles + latency_;
    const DacBurst *sack = nullptr;
    for (const DacBurst &burst : sacks[to]) {
      if (burst.start > heard_end) {
        sack = &burst;
        break;
      }
    }
    if (!bench_.check(sack != nullptr, what + ": no SACK from station " + std::to_string(to))) return;
    const long delay = sack->start - heard_end;
    std::fprintf(stderr, "  %s: SACK on afe_tx_en %ld cycles after the last sample reached station %d, RIFS %ld\n",
                 what.c_str(), delay, to, rifs);
    if (config_.strict_rifs) {
      bench_.check(delay >= rifs + kSwitchGap, what + ": SACK " + std::to_string(delay) +
                                                   " cycles after the frame's end, before RIFS and the switch gap");
    }
    bench_.check(delay <= rifs + kSwitchGap + kSackStartWindow,
                 what + ": SACK " + std::to_string(delay) + " cycles after the frame's end, later than RIFS, the "
                                                            "switch gap and the start window");
    const Region region = line_[to].region_at(sack->start + kEdgeTolerance);
    bench_.check(region.kind != Kind::stay_out, what + ": SACK in stay-out");
  }

  // The receiver's FC records and PB packets in air order, and the sender's
  // SACK FC records and TX status.
  void check_station_records(int s) {
    std::vector<const Expected *> heard;
    for (const Expected &e : frames) {
      if (e.from != s && e.seen && e.heard) heard.push_back(&e);
    }
    std::sort(heard.begin(), heard.end(), [](const Expected *a, const Expected *b) { return a->burst.start < b->burst.start; });

    std::vector<RxRecord> fcs;
    std::vector<RxRecord> sack_fcs;
    std::vector<RxRecord> statuses;
    for (const RxRecord &record : bench_.rx[s].records) {
      if ((record.words[0] & 0xf) == kRecordTxStatus) {
        statuses.push_back(record);
        continue;
      }
      if (record.words.size() == 5) {
        std::vector<uint8_t> octets;
        for (int k = 0; k < 13; ++k) octets.push_back(uint8_t(record.words[size_t(1 + k / 4)] >> (8 * (k % 4))));
        const Bits bits = bits_from_octets(octets);
        if (bits_field(bits, 0, 2) == uint64_t(FrameType::sack)) {
          sack_fcs.push_back(record);
          continue;
        }
      }
      fcs.push_back(record);
    }
    bench_.rx[s].records.clear();

    const std::string station = "station " + std::to_string(s);
    bench_.check(fcs.size() == heard.size(), station + ": " + std::to_string(fcs.size()) + " FC records for " +
                                                 std::to_string(heard.size()) + " frames heard");
    auto &packets = bench_.rx[s].packets;
    for (size_t f = 0; f < heard.size() && f < fcs.size(); ++f) {
      const Expected &e = *heard[f];
      const std::string what = station + " tag " + std::to_string(frame_tag(e.frame));
      const std::vector<uint32_t> expected = fc_record(e.model.fc, true);
      bench_.check(fcs[f].words == expected, what + ": FC record " + words_text(fcs[f].words) + ", model gives " +
                                                 words_text(expected));
      const size_t count = e.frame.bodies.size();
      if (!bench_.check(packets.size() >= count, what + ": " + std::to_string(packets.size()) + " PB packets left for " +
                                                     std::to_string(count) + " PBs")) {
        return;
      }
      for (size_t i = 0; i < count; ++i) {
        const RxPacket &packet = packets[i];
        const std::string pb = what + " PB " + std::to_string(i);
        bench_.check((packet.status & 0x7fff) == status_low(frame_tag(e.frame), int(i), rx::PbResult::pass),
                     pb + ": status " + hex(packet.status) + " is not a pass of this frame and index");
        bench_.check(packet.body == e.frame.bodies[i], pb + ": body differs from the one sent");
      }
      if (e.response && e.timed_records) {
        const long heard_end = e.burst.start + e.burst.cycles + latency_;
        const long last_status = packets[count - 1].cycle - heard_end;
        const DacBurst *sack = nullptr;
        for (const DacBurst &burst : sacks[s]) {
          if (burst.start > heard_end) {
            sack = &burst;
            break;
          }
        }
        std::fprintf(stderr, "  %s: last PB status %ld cycles after the last sample reached the receiver\n",
                     what.c_str(), last_status);
        bench_.check(last_status <= kLastPbTarget, what + ": last PB status " + std::to_string(last_status) +
                                                       " cycles after the frame's end, target 28,000");
        if (sack) {
          bench_.check(packets[count - 1].cycle < sack->start, what + ": last PB status after the SACK started");
        }
      }
      packets.erase(packets.begin(), packets.begin() + long(count));
    }

    // The sender's side
    std::vector<const Expected *> sent;
    for (const Expected &e : frames) {
      if (e.from == s) sent.push_back(&e);
    }
    bench_.check(statuses.size() == sent.size(), station + ": " + std::to_string(statuses.size()) +
                                                     " TX status records for " + std::to_string(sent.size()) +
                                                     " frames queued");
    for (size_t f = 0; f < sent.size() && f < statuses.size(); ++f) {
      const Expected &e = *sent[f];
      const int tag = frame_tag(e.frame);
      const TxResultCode result = e.rejected ? TxResultCode::rejected : TxResultCode::sent;
      const bool answered = e.response && !e.rejected && e.answered;
      const bool collided = e.response && !e.rejected && !e.answered;
      const uint32_t word0 = kRecordTxStatus | (uint32_t(tag) << 8) | (uint32_t(result) << 16) |
                             (uint32_t(answered) << 18) | (uint32_t(collided) << 19);
      const std::vector<uint32_t> expected = {word0, answered ? all_pbs(int(e.frame.bodies.size())) : 0u};
      bench_.check(statuses[f].words == expected, station + " tag " + std::to_string(tag) + ": TX status " +
                                                      words_text(statuses[f].words) + ", expected " +
                                                      words_text(expected));
      if (answered && e.seen) {
        // The response window's use, for the margin of RESP_WAIT
        std::fprintf(stderr, "  %s tag %d: TX status taken %ld cycles after its last sample, RESP_WAIT %ld\n",
                     station.c_str(), tag, statuses[f].cycle - (e.burst.start + e.burst.cycles), resp_wait);
      }
    }
    size_t answered = 0;
    for (const Expected *e : sent) answered += e->response && !e->rejected && e->answered;
    bench_.check(sack_fcs.size() == answered, station + ": " + std::to_string(sack_fcs.size()) + " SACK FC records for " +
                                                  std::to_string(answered) + " frames that asked for one");
  }

  Bench &bench_;
  AccessConfig config_;
  long latency_;
  LineReference line_[kStations];
  long sack_cycles_ = 0;
  long stay_out_[kStations] = {0, 0};
  std::vector<int32_t> prs_model_[kStations];  // the PRS of each station's committed mask
};

// REGIONS

// A beacon period of beacon, TDMA, CSMA and stay-out regions and three
// tone-map regions. Station A sends a beacon, a TDMA frame of its link with a
// SACK and a CSMA frame. Station B sends a TDMA frame for a link that has no
// region, which is rejected, and a CSMA frame on map 1.
void regions(Bench &bench, const BenchConfig &bench_config) {
  AccessConfig config;
  config.line_cfg = long(bench_config.mains_period) * kCyclesPerSample;
  config.table[0] = access_word(1, Kind::beacon);
  config.table[1] = access_word(20, Kind::stay_out);
  config.table[2] = access_word(24, Kind::tdma, 7);
  config.table[3] = access_word(66, Kind::csma);
  config.table[4] = access_word(150, Kind::stay_out);
  config.table[5] = access_word(160, Kind::csma);
  config.tm_table[0] = tm_word(0, 0);
  config.tm_table[1] = tm_word(40, 1);
  config.tm_table[2] = tm_word(70, 0);
  config.second_map = true;
  config.cifs = 8000;
  config.lfsr_seed[kStationB] = 0x5A5A;
  config.strict_rifs = true;
  AccessRun run(bench, bench_config, config);
  run.start();

  Random &random = bench.random;
  const int a = kStationNumber[kStationA];
  const int b = kStationNumber[kStationB];
  Expected beacon;
  beacon.frame = make_frame(random, 0x21, 1, 0, 0, false, b, Kind::beacon, 0);
  beacon.kind = Kind::beacon;
  run.queue(beacon);
  Expected tdma;
  tdma.frame = make_frame(random, 0x22, 2, 1, 0, true, b, Kind::tdma, 7);
  tdma.kind = Kind::tdma;
  tdma.link = 7;
  tdma.response = true;
  run.queue(tdma);
  Expected csma_a;
  csma_a.frame = make_frame(random, 0x23, 1, 0, 1, false, b, Kind::csma, 0);
  run.queue(csma_a);
  Expected orphan;
  orphan.from = kStationB;
  orphan.frame = make_frame(random, 0x31, 1, 0, 0, false, a, Kind::tdma, 9);
  orphan.kind = Kind::tdma;
  orphan.link = 9;
  orphan.rejected = true;
  run.queue(orphan);
  Expected csma_b;
  csma_b.from = kStationB;
  csma_b.frame = make_frame(random, 0x32, 2, 1, 1, false, a, Kind::csma, 0);
  run.queue(csma_b);

  run.wait_for_statuses(3 * 2 * config.line_cfg);
  run.check_frames();
  run.check_stay_out();
}

// CONTENTION

// One reading of BACKOFF_STATE[p]. The count means something only while a
// count is held.
struct CounterState {
  int bpc = 0;
  int deferral = 0;
  int count = -1;  // -1 when no count is held

  bool operator==(const CounterState &other) const {
    return bpc == other.bpc && deferral == other.deferral && count == other.count;
  }
};

std::string state_text(const CounterState &state) {
  return "(BPC " + std::to_string(state.bpc) + ", deferral " + std::to_string(state.deferral) +
         (state.count < 0 ? ", no count)" : ", count " + std::to_string(state.count) + ")");
}

std::string states_text(const std::vector<CounterState> &states) {
  std::string text;
  for (const CounterState &state : states) text += (text.empty() ? "" : " ") + state_text(state);
  return text;
}

// A count held from `from` down to `to`, one state a slot, at `bpc` and `deferral`
void count_down(std::vector<CounterState> &states, int bpc, int deferral, int from, int to) {
  for (int count = from; count >= to; --count) states.push_back({bpc, deferral, count});
}

// Both stations queue a frame with a SACK at one priority in the same cycle,
// in one CSMA region. The station with the smaller draw sends first. The
// other defers. With the default table it passes the deferral limit of BPC 0,
// so its count is dropped and its next round draws from the window of BPC 1.
// With `limit` above 0 written as the deferral limit of BPC 0, it keeps its
// count and goes on with it. Every 400 cycles the bench reads both stations'
// BACKOFF_STATE of the priority, and the distinct states must follow the
// back-off rules of the access chapter exactly. Slot counts are also read
// from afe_tx_en: a round's PRS starts 17 cycles into its slot, and the frame
// starts in slot 2 + count after slot 0.
void contention(Bench &bench, const BenchConfig &bench_config, int priority, int apart, int limit) {
  AccessConfig config;
  config.line_cfg = long(bench_config.mains_period) * kCyclesPerSample;
  config.table[0] = access_word(0, Kind::csma);
  config.cifs = 8000;
  if (limit >= 0) {
    config.writes.push_back({kRegBackoff + 16 * uint32_t(priority),
                             uint32_t(default_window(priority, 0)) | uint32_t(limit) << 8});
  }
  const int limit0 = limit >= 0 ? limit : default_deferral_limit(0);

  // Seeds whose first draws are `apart` slots apart, so that the first round
  // has a winner
  BackoffDraw draws[kStations];
  config.lfsr_seed[kStationA] = uint32_t(0x1D2B + bench.seed);
  config.lfsr_seed[kStationB] = 0x3C4D;
  int first[kStations] = {0, 0};
  for (;;) {
    for (int s = 0; s < kStations; ++s) {
      draws[s].seed(config.lfsr_seed[s]);
      first[s] = draws[s].draw(default_window(priority, 0));
    }
    if (std::abs(first[kStationA] - first[kStationB]) == apart) break;
    if (++config.lfsr_seed[kStationB] > 0xffff) bench.fail("no seed gives draws " + std::to_string(apart) + " apart");
  }
  const int winner = first[kStationA] < first[kStationB] ? kStationA : kStationB;
  const int loser = 1 - winner;
  const int left = first[loser] - first[winner];  // the loser's count when the winner's frame comes
  const bool passes_limit = limit0 == 0;
  const int second = passes_limit ? draws[loser].draw(default_window(priority, 1)) : left;

  // Expected distinct states of each station's counters
  std::vector<CounterState> expected[kStations];
  expected[winner].push_back({0, 0, -1});
  count_down(expected[winner], 0, 0, first[winner], 0);
  expected[winner].push_back({0, 0, -1});
  expected[loser].push_back({0, 0, -1});
  count_down(expected[loser], 0, 0, first[loser], left);
  if (passes_limit) {
    expected[loser].push_back({1, 0, -1});
    count_down(expected[loser], 1, 0, second, 0);
  } else {
    count_down(expected[loser], 0, 1, left, 0);
  }
  expected[loser].push_back({0, 0, -1});
  std::fprintf(stderr, "  priority %d, seeds %#x and %#x, deferral limit %d at BPC 0: draws %d and %d, station %d "
               "first; station %d then counts %d slots%s\n", priority, config.lfsr_seed[0], config.lfsr_seed[1],
               limit0, first[0], first[1], winner, loser, second,
               passes_limit ? (" from window " + std::to_string(default_window(priority, 1))).c_str() : ", kept");

  AccessRun run(bench, bench_config, config);
  run.start();
  // Both descriptors offered in one cycle, after the first period has begun
  if (!run.until([&] { return !run.line(kStationA).periods.empty() && !run.line(kStationB).periods.empty(); },
                 4 * config.line_cfg)) {
    bench.fail("no beacon period began");
  }
  for (int s = 0; s < kStations; ++s) {
    Expected e;
    e.from = s;
    e.frame = make_frame(bench.random, 0x40 + s, 1, 0, priority, true, kStationNumber[1 - s], Kind::csma, 0);
    e.response = true;
    run.queue(e);
  }

  // The counters of both stations until every status is in
  std::vector<CounterState> seen[kStations];
  const uint32_t state_address = kRegBackoffState + 4 * uint32_t(priority);
  const long deadline = bench.now() + 4 * config.line_cfg;
  while (!run.statuses_done() && bench.now() < deadline) {
    for (int s = 0; s < kStations; ++s) {
      const BackoffState word = backoff_state(run.read(s, state_address));
      const CounterState state{word.bpc, word.deferral, word.held ? word.count : -1};
      if (seen[s].empty() || !(seen[s].back() == state)) seen[s].push_back(state);
    }
    run.until([] { return false; }, 400);
  }
  run.wait_for_statuses(4 * config.line_cfg);
  for (int s = 0; s < kStations; ++s) {
    const BackoffState word = backoff_state(run.read(s, state_address));
    const CounterState state{word.bpc, word.deferral, word.held ? word.count : -1};
    if (seen[s].empty() || !(seen[s].back() == state)) seen[s].push_back(state);
  }
  run.check_frames();

  for (int s = 0; s < kStations; ++s) {
    const std::string station = "station " + std::to_string(s);
    std::fprintf(stderr, "  %s BACKOFF_STATE[%d]: %s\n", station.c_str(), priority, states_text(seen[s]).c_str());
    bench.check(seen[s] == expected[s], station + ": BACKOFF_STATE[" + std::to_string(priority) + "] went " +
                                            states_text(seen[s]) + ", the back-off rules give " +
                                            states_text(expected[s]));
  }

  // Rounds on afe_tx_en: the winner's first, the loser's second
  const int signals = int(sends_prs(priority, 0)) + int(sends_prs(priority, 1));
  const Expected *sent[kStations] = {&run.frames[0], &run.frames[1]};
  bench.check(sent[winner]->seen && sent[loser]->seen &&
                  sent[winner]->burst.start < sent[loser]->burst.start,
              "station " + std::to_string(winner) + ", whose draw was smaller, did not send first");
  const int counts[kStations] = {winner == kStationA ? first[kStationA] : second,
                                 winner == kStationB ? first[kStationB] : second};
  for (int s = 0; s < kStations; ++s) {
    const std::string station = "station " + std::to_string(s);
    const std::vector<DacBurst> &signalled = run.prs[s];
    const int rounds = s == winner ? 1 : 2;
    bench.check(long(signalled.size()) == long(rounds * signals),
                station + ": " + std::to_string(signalled.size()) + " PRS bursts for " + std::to_string(rounds) +
                    " rounds at priority " + std::to_string(priority));
    if (signals == 0 || long(signalled.size()) != long(rounds * signals) || !sent[s]->seen) continue;
    const DacBurst &last_round = signalled[size_t((rounds - 1) * signals)];
    if (signals == 2) {
      const long spacing = signalled[size_t((rounds - 1) * signals + 1)].start - last_round.start;
      bench.check(spacing == kSlotCycles, station + ": PRS in slots 0 and 1 " + std::to_string(spacing) +
                                              " cycles apart, a slot is 14,336");
    }
    const long slot0 = last_round.start - kPrsOffset - (sends_prs(priority, 0) ? 0 : kSlotCycles);
    const long elapsed = sent[s]->burst.start - slot0;
    const long slots = elapsed / kSlotCycles - 2;
    std::fprintf(stderr, "  %s: frame %ld cycles after slot 0 of its round, %ld back-off slots and %ld cycles, "
                 "count %d\n", station.c_str(), elapsed, slots, elapsed % kSlotCycles, counts[s]);
    bench.check(slots == counts[s], station + ": " + std::to_string(slots) + " back-off slots before the frame, the "
                                              "back-off rules give " + std::to_string(counts[s]));
  }
}

// PRS UNDER A MASK

// Both stations commit one notch mask at setup and queue a frame in the same
// cycle, station A at priority `high` and B at `low`. B listens in a slot where
// A signals, so it must detect A's PRS under the mask and lose the round
// without a draw. The seeds are chosen so that B's first draw is smaller than
// A's, so a missed PRS would send B's frame first. A's counters follow its
// draw, and B's follow its first draw in the round after A's frame. With
// `response` each frame asks for a SACK, which B owes while its round is lost.
void prs_mask(Bench &bench, const BenchConfig &bench_config, int high, int low, int kind, bool response) {
  AccessConfig config;
  config.line_cfg = long(bench_config.mains_period) * kCyclesPerSample;
  config.table[0] = access_word(0, Kind::csma);
  config.cifs = 8000;

  // Half of the 30 MHz band notched, so 70 of the 142 probe carriers are
  // usable, or with `kind` 0 the reset mask
  CarrierMask mask;
  const int split = 652;
  const int first_notched = kind == 1 ? split : kFirstCarrier;
  const int last_notched = kind == 0 ? kFirstCarrier - 1 : kind == 1 ? kLastCarrier30 : split - 1;
  for (int k = first_notched; k <= last_notched; ++k) mask.notched[size_t(k)] = 1;
  int kept = 0;
  for (int m = kFirstSyncpM; m <= kLastSyncpM; ++m) kept += !mask.notched[size_t(8 * m)];

  BackoffDraw draws[kStations];
  config.lfsr_seed[kStationA] = uint32_t(0x2E3F + bench.seed);
  config.lfsr_seed[kStationB] = 0x4A5B;
  int first[kStations] = {0, 0};
  const int priority[kStations] = {high, low};
  for (;;) {
    for (int s = 0; s < kStations; ++s) {
      draws[s].seed(config.lfsr_seed[s]);
      first[s] = draws[s].draw(default_window(priority[s], 0));
    }
    if (first[kStationB] + 2 <= first[kStationA]) break;
    if (first[kStationA] < 2 || ++config.lfsr_seed[kStationB] > 0xffff) {
      config.lfsr_seed[kStationB] = 0x4A5B;
      if (++config.lfsr_seed[kStationA] > 0xffff) bench.fail("no seeds give B the smaller draw");
    }
  }
  std::vector<CounterState> expected[kStations];
  for (int s = 0; s < kStations; ++s) {
    expected[s].push_back({0, 0, -1});
    count_down(expected[s], 0, 0, first[s], 0);
    expected[s].push_back({0, 0, -1});
  }
  std::fprintf(stderr, "  priorities %d and %d, %d of 144 SYNCP carriers kept, seeds %#x and %#x, draws %d and %d\n",
               high, low, kept, config.lfsr_seed[0], config.lfsr_seed[1], first[0], first[1]);

  AccessRun run(bench, bench_config, config);
  for (int s = 0; s < kStations; ++s) {
    run.setup[s].commit_mask = kind != 0;
    run.setup[s].mask = mask;
  }
  run.start();
  if (!run.until([&] { return !run.line(kStationA).periods.empty() && !run.line(kStationB).periods.empty(); },
                 4 * config.line_cfg)) {
    bench.fail("no beacon period began");
  }
  for (int s = 0; s < kStations; ++s) {
    Expected e;
    e.from = s;
    e.frame = make_frame(bench.random, 0x60 + s, 1, 0, priority[s], response, kStationNumber[1 - s], Kind::csma, 0);
    e.response = response;
    run.queue(e);
  }

  std::vector<CounterState> seen[kStations];
  const auto read_states = [&] {
    for (int s = 0; s < kStations; ++s) {
      const BackoffState word = backoff_state(run.read(s, kRegBackoffState + 4 * uint32_t(priority[s])));
      const CounterState state{word.bpc, word.deferral, word.held ? word.count : -1};
      if (seen[s].empty() || !(seen[s].back() == state)) seen[s].push_back(state);
    }
  };
  const long deadline = bench.now() + 4 * config.line_cfg;
  while (!run.statuses_done() && bench.now() < deadline) {
    read_states();
    run.until([] { return false; }, 400);
  }
  run.wait_for_statuses(4 * config.line_cfg);
  read_states();
  run.check_frames();

  for (int s = 0; s < kStations; ++s) {
    const std::string station = "station " + std::to_string(s);
    std::fprintf(stderr, "  %s BACKOFF_STATE[%d]: %s\n", station.c_str(), priority[s], states_text(seen[s]).c_str());
    bench.check(seen[s] == expected[s], station + ": BACKOFF_STATE[" + std::to_string(priority[s]) + "] went " +
                                            states_text(seen[s]) + ", the back-off rules give " +
                                            states_text(expected[s]));
  }
  const Expected &a = run.frames[0];
  const Expected &b = run.frames[1];
  bench.check(a.seen && b.seen && a.burst.start < b.burst.start,
              "station 1 did not wait for station 0's frame, so it missed the PRS of priority " +
                  std::to_string(high));

  // Slot counts from afe_tx_en, one round for A and two for B
  for (int s = 0; s < kStations; ++s) {
    const std::string station = "station " + std::to_string(s);
    const int signals = int(sends_prs(priority[s], 0)) + int(sends_prs(priority[s], 1));
    const std::vector<DacBurst> &signalled = run.prs[s];
    const int rounds = s == kStationA ? 1 : 2;
    const int sent_prs = s == kStationA ? signals : int(sends_prs(low, 0)) + signals;
    bench.check(long(signalled.size()) == long(sent_prs),
                station + ": " + std::to_string(signalled.size()) + " PRS bursts, the table gives " +
                    std::to_string(sent_prs) + " over " + std::to_string(rounds) + " rounds");
    if (signals == 0 || long(signalled.size()) != long(sent_prs) || !run.frames[size_t(s)].seen) continue;
    const DacBurst &last_round = signalled[size_t(sent_prs - signals)];
    const long slot0 = last_round.start - kPrsOffset - (sends_prs(priority[s], 0) ? 0 : kSlotCycles);
    const long elapsed = run.frames[size_t(s)].burst.start - slot0;
    const long slots = elapsed / kSlotCycles - 2;
    std::fprintf(stderr, "  %s: frame %ld back-off slots after its round's slot 1, count %d\n", station.c_str(),
                 slots, first[s]);
    bench.check(slots == first[s], station + ": " + std::to_string(slots) + " back-off slots before the frame, the "
                                             "back-off rules give " + std::to_string(first[s]));
  }
}

// MAINS

// The line period in force for the first beacon period is LINE_CFG, and the
// mains runs `step` per mille away from it, so the crossing that should end a
// period comes early or late. Both stations send a frame with a SACK, and the
// frames run across crossings. With `jump` not 0 the mains period steps to
// `jump` per mille away from LINE_CFG, phase continuous, while the first
// frame is on air. With `shift` not 0 the mains phase moves by `shift` per
// mille of a period at that moment instead, with the period kept.
void mains(Bench &bench, const BenchConfig &bench_config, long line_cfg, long jump, long shift) {
  AccessConfig config;
  config.line_cfg = line_cfg;
  const long period_au = 2 * line_cfg / kAuCycles;
  config.table[0] = access_word(1, Kind::csma);
  config.table[1] = access_word(int(period_au - 3), Kind::stay_out);
  config.cifs = 8000;
  config.lfsr_seed[kStationB] = 0x7E57;
  AccessRun run(bench, bench_config, config);
  run.start();
  std::fprintf(stderr, "  LINE_CFG %ld cycles, mains period %.0f cycles, stay-out from AU %ld\n", line_cfg,
               bench_config.mains_period * kCyclesPerSample, period_au - 3);
  for (int s = 0; s < kStations; ++s) {
    Expected e;
    e.from = s;
    e.frame = make_frame(bench.random, 0x50 + s, 3, 0, 1, true, kStationNumber[1 - s], Kind::csma, 0);
    e.response = true;
    run.queue(e);
  }
  long jumped = -1;
  const bool stepped = jump != 0 || shift != 0;
  if (stepped) {
    // Into the first frame, past its preamble and FC symbol: afe_tx_en high
    // for longer than a PRS and those two
    long high = 0;
    const auto into_frame = [&] {
      high = bench.pins[kStationA].afe_tx_en() || bench.pins[kStationB].afe_tx_en() ? high + 1 : 0;
      return high > kStepIntoFrame;
    };
    if (!run.until(into_frame, 4 * line_cfg)) bench.fail("no frame went on air");
    jumped = bench.now();
    if (jump != 0) {
      const double period = double(line_cfg) / kCyclesPerSample * (1.0 + double(jump) / 1000.0);
      bench.set_mains_period(period);
      std::fprintf(stderr, "  mains period steps to %.0f cycles at cycle %ld, inside a frame\n",
                   period * kCyclesPerSample, jumped);
    } else {
      bench.shift_mains_phase(double(shift) / 1000.0);
      std::fprintf(stderr, "  mains phase moves by %ld per mille at cycle %ld, inside a frame\n", shift, jumped);
    }
  }
  run.wait_for_statuses(8 * line_cfg);
  if (stepped) {
    bool inside_frame = false;
    for (const Expected &e : run.frames) {
      inside_frame = inside_frame || (e.seen && jumped > e.burst.start && jumped < e.burst.start + e.burst.cycles);
    }
    bench.check(inside_frame, "the mains step at cycle " + std::to_string(jumped) + " came outside every frame");
    // Run on until a beacon period opens on a line period measured wholly
    // after the step, so that LINE_PERIOD is checked at the new frequency
    const auto measured_after = [&] {
      int crossings = 0;
      for (long crossing : run.line(kStationA).taken) {
        if (crossing > jumped && ++crossings == 2) return run.line(kStationA).periods.back().start > crossing;
      }
      return false;
    };
    bench.check(run.until(measured_after, 6 * line_cfg),
                "no beacon period opened on a line period measured after the mains step");
  }
  run.check_frames();

  // Crossings taken while a frame or its SACK was on air, and period lengths
  int inside = 0;
  for (long crossing : run.line(kStationA).taken) {
    for (const Expected &e : run.frames) {
      if (e.seen && crossing >= e.burst.start && crossing < e.burst.start + e.burst.cycles + run.rifs + run.sack_cycles()) {
        ++inside;
        std::fprintf(stderr, "  crossing taken at %ld during tag %d\n", crossing, frame_tag(e.frame));
      }
    }
  }
  for (const Period &period : run.line(kStationA).periods) {
    std::fprintf(stderr, "  beacon period from %ld, %ld cycles\n", period.start, period.length);
  }
  bench.check(run.line(kStationA).periods.size() >= 2, "the run did not reach a second beacon period");
  bench.check(inside > 0, "no crossing was taken while a frame or its response was on air");
  run.check_stay_out();
}

// AUTOMATIC SACK WHILE THE ENGINE WAITS

// Frame `e` from station 1 asked station 0 for a SACK. Runs until the SACK's
// start window and its air time have passed, then checks that it started
// RIFS plus the switch gap after the frame's last sample, inside the window.
void check_sack_on_time(AccessRun &run, Bench &bench, size_t index, const std::string &engine_state) {
  const Expected &e = run.frames[index];
  const std::string what = "tag " + std::to_string(frame_tag(e.frame)) + " from station " + std::to_string(e.from);
  const long end = run.heard_end(e);
  const long due = end + run.rifs + kSwitchGap;
  run.until([] { return false; }, due + kSackStartWindow + run.sack_cycles() + kEdgeTolerance - bench.now());
  const DacBurst *sack = run.sack_after(1 - e.from, end);
  if (!sack) {
    bench.check(false, what + ": no SACK from station " + std::to_string(1 - e.from) + " by cycle " +
                           std::to_string(bench.now()) + ", due at cycle " + std::to_string(due) +
                           " (RIFS and the switch gap after the frame's last sample) while " + engine_state);
    return;
  }
  std::fprintf(stderr, "  %s: SACK at cycle %ld, %ld cycles after the last sample, due after %ld\n", what.c_str(),
               sack->start, sack->start - end, run.rifs + kSwitchGap);
  bench.check(sack->start >= due && sack->start <= due + kSackStartWindow,
              what + ": SACK at cycle " + std::to_string(sack->start) + ", due at " + std::to_string(due) +
                  " and no later than " + std::to_string(due + kSackStartWindow));
}

// Station 0 sends four TDMA frames while its host takes no record, so three
// TX status records fill the record path and the fourth stays in the engine.
// Station 1 then sends two PBs that ask station 0 for a SACK. Both RX streams
// of station 0 are held, because the bench's PB order check needs each FC
// record taken before the PB statuses of its frame. The body buffer holds
// four PBs, so both PBs still pass.
void sack_status(Bench &bench, const BenchConfig &bench_config) {
  AccessConfig config;
  config.line_cfg = long(bench_config.mains_period) * kCyclesPerSample;
  config.table[0] = access_word(1, Kind::tdma, 6);
  config.strict_rifs = true;
  AccessRun run(bench, bench_config, config);
  run.start();
  bench.rx[kStationA].ready = 0.0;

  Random &random = bench.random;
  for (int n = 0; n < 4; ++n) {
    Expected e;
    e.frame = make_frame(random, 0x61 + n, 1, 0, 0, false, kStationNumber[kStationB], Kind::tdma, 6);
    e.kind = Kind::tdma;
    e.link = 6;
    run.queue(e);
  }
  if (!run.until([&] { return run.frames[3].seen; }, 4 * config.line_cfg)) bench.fail("station 0 did not send four frames");

  Expected remote;
  remote.from = kStationB;
  remote.frame = make_frame(random, 0x71, 2, 0, 0, true, kStationNumber[kStationA], Kind::tdma, 6);
  remote.kind = Kind::tdma;
  remote.link = 6;
  remote.response = true;
  remote.timed_records = false;
  run.queue(remote);
  if (!run.until([&] { return run.frames[4].seen; }, config.line_cfg)) bench.fail("station 1 did not send its frame");
  check_sack_on_time(run, bench, 4, "station 0 holds the TX status of tag 100 with its record path full");

  bench.rx[kStationA].ready = 1.0;
  run.wait_for_statuses(2 * config.line_cfg);
  run.check_frames();
}

// Station 0 sends a TDMA frame that asks a station that does not exist for a
// SACK and then waits RESP_WAIT. Station 1 has its receiver off for that
// frame, so it does not defer to it, and sends two PBs that ask station 0 for
// a SACK shortly after its end.
void sack_resp(Bench &bench, const BenchConfig &bench_config) {
  constexpr int kSilentStation = 0x44;
  constexpr long kRemoteDelay = 2000;   // station 1's descriptor after station 0's frame
  constexpr long kRemoteEarliest = 1000;
  constexpr long kRemoteLatest = 8000;
  AccessConfig config;
  config.line_cfg = long(bench_config.mains_period) * kCyclesPerSample;
  config.table[0] = access_word(1, Kind::tdma, 6);
  config.strict_rifs = true;
  config.writes.push_back({kRegRespWait, 400000});
  AccessRun run(bench, bench_config, config);
  run.start();
  run.write(kStationB, kRegCtrl, 0x5);

  Random &random = bench.random;
  Expected own;
  own.frame = make_frame(random, 0x65, 1, 0, 0, true, kSilentStation, Kind::tdma, 6);
  own.kind = Kind::tdma;
  own.link = 6;
  own.response = true;
  own.answered = false;
  own.heard = false;
  run.queue(own);
  if (!run.until([&] { return run.frames[0].seen; }, 4 * config.line_cfg)) bench.fail("station 0 did not send its frame");
  const long own_end = run.frames[0].burst.start + run.frames[0].burst.cycles;
  run.until([] { return false; }, own_end + kRemoteDelay - bench.now());

  Expected remote;
  remote.from = kStationB;
  remote.frame = make_frame(random, 0x72, 2, 0, 0, true, kStationNumber[kStationA], Kind::tdma, 6);
  remote.kind = Kind::tdma;
  remote.link = 6;
  remote.response = true;
  run.queue(remote);
  if (!run.until([&] { return bench.pins[kStationB].afe_tx_en() != 0; }, config.line_cfg)) {
    bench.fail("station 1 did not send its frame");
  }
  const long remote_start = bench.now();
  std::fprintf(stderr, "  station 1's frame starts %ld cycles after station 0's\n", remote_start - own_end);
  if (remote_start - own_end < kRemoteEarliest || remote_start - own_end > kRemoteLatest) {
    bench.fail("station 1's frame started " + std::to_string(remote_start - own_end) +
               " cycles after station 0's frame, outside 1,000 to 8,000");
  }
  run.write(kStationB, kRegCtrl, 0x7);
  if (!run.until([&] { return run.frames[1].seen; }, config.line_cfg)) bench.fail("station 1's frame did not end");
  check_sack_on_time(run, bench, 1, "station 0 waits RESP_WAIT for the response to tag 101");

  run.wait_for_statuses(run.resp_wait + 2 * config.line_cfg);
  for (const RxRecord &record : bench.rx[kStationA].records) {
    if ((record.words[0] & 0xf) != kRecordTxStatus || ((record.words[0] >> 8) & 0xff) != 0x65) continue;
    bench.check(record.cycle >= own_end + run.resp_wait,
                "tag 101: TX status at cycle " + std::to_string(record.cycle) + ", before RESP_WAIT ran out at " +
                    std::to_string(own_end + run.resp_wait));
  }
  run.check_frames();
}

// MAINS HIGH AT RESET

// mains_zc is high from before the reset to the middle of its first period,
// so the first crossing is its first rising edge. The station's one TDMA
// frame starts at the TDMA region of that first beacon period.
void reset_mains(Bench &bench, const BenchConfig &bench_config) {
  constexpr long kStartAllowance = 128;  // sizing, switch gap and two ticks
  AccessConfig config;
  config.line_cfg = long(bench_config.mains_period) * kCyclesPerSample;
  config.table[0] = access_word(1, Kind::tdma, 1);
  AccessRun run(bench, bench_config, config);
  for (int s = 0; s < kStations; ++s) {
    run.setup[s].access_region = config.table[0];
    run.setup[s].commit_mask = true;
  }
  run.watch_stay_out = false;
  run.start();
  const long release = bench.release_cycle[kStationA];

  Expected e;
  e.frame = make_frame(bench.random, 0x31, 1, 0, 0, false, kStationNumber[kStationB], Kind::tdma, 1);
  e.kind = Kind::tdma;
  e.link = 1;
  run.queue(e);
  std::fprintf(stderr, "  queued at cycle %ld, %ld cycles after the reset release\n", bench.now(), bench.now() - release);

  long first_tx = -1;
  const auto due_passed = [&] {
    if (first_tx < 0 && bench.pins[kStationA].afe_tx_en()) first_tx = bench.now();
    const LineReference &line = run.line(kStationA);
    return !line.periods.empty() && bench.now() > line.periods.front().start + kAuCycles + kStartAllowance;
  };
  if (!run.until(due_passed, 2 * config.line_cfg)) bench.fail("no beacon period began within two line periods");

  const LineReference &line = run.line(kStationA);
  const long crossing = line.taken.front();
  const long start = line.periods.front().start;
  const long due = start + kAuCycles;
  std::fprintf(stderr, "  mains rise at %ld, crossing taken at %ld, first beacon period from %ld, TDMA region from %ld "
               "(%ld cycles after the reset release)\n", crossing - kCrossingDelay, crossing, start, due, due - release);
  if (first_tx < 0) {
    bench.check(false, "tag 49: not on air by cycle " + std::to_string(bench.now()) + ", the TDMA region of link 1 "
                       "opened at " + std::to_string(due));
  } else {
    bench.check(first_tx >= due && first_tx <= due + kStartAllowance,
                "tag 49: on air at cycle " + std::to_string(first_tx) + ", " + std::to_string(first_tx - release) +
                    " cycles after the reset release; the first mains rise after the release is at " +
                    std::to_string(crossing - kCrossingDelay) + ", so the first beacon period starts at " +
                    std::to_string(start) + " and the TDMA region of link 1 at " + std::to_string(due));
  }
  run.watch_stay_out = true;
  run.wait_for_statuses(2 * config.line_cfg);
  run.check_frames();
}

// REGION-MAP FRAME THAT FITS NO TONE-MAP REGION

// TDMA links 5 and 6 with a stay-out between them, and two tone-map regions
// whose boundary lies at AU `boundary` of each line cycle. The region-map
// frame of link 6 fits tone-map region 1 of the second line cycle. The
// region-map frame of link 5 fits neither part of link 5's region, on either
// map, so it must be rejected, and the plain frame behind it must go out.
void region_map_reject(Bench &bench, const BenchConfig &bench_config, int boundary) {
  constexpr int kFirstLink = 5;
  constexpr int kSecondLink = 6;
  constexpr int kStayOutAu = 20;
  constexpr int kSecondLinkAu = 25;
  AccessConfig config;
  config.line_cfg = long(bench_config.mains_period) * kCyclesPerSample;
  config.table[0] = access_word(1, Kind::tdma, kFirstLink);
  config.table[1] = access_word(kStayOutAu, Kind::stay_out);
  config.table[2] = access_word(kSecondLinkAu, Kind::tdma, kSecondLink);
  config.tm_table[0] = tm_word(0, 3);
  config.tm_table[1] = tm_word(boundary, 7);
  config.cifs = 8000;
  ToneMap dense;
  dense.rate = CodeRate::r8_9;
  dense.gi = 556;
  ToneMap medium = dense;
  medium.rate = CodeRate::r16_21;
  for (int k = 0; k < kCarriers; ++k) {
    dense.code[size_t(k)] = uint8_t(ToneCode::qam4096);
    medium.code[size_t(k)] = uint8_t(ToneCode::qam256);
  }
  config.maps = {{3, dense}, {7, medium}};

  // The access chapter names no start attempt at a tone-map region's start,
  // and the block tries a TDMA frame that did not fit again about BIFS later.
  // With the reset BIFS the link 6 frame then misses tone-map region 1 at AU 9.
  config.writes.push_back({kRegBifs, 1000});
  AccessRun run(bench, bench_config, config);
  for (int s = 0; s < kStations; ++s) {
    run.setup[s].commit_mask = true;
    run.setup[s].mask.band = Band::mhz50;
  }
  run.start();

  Random &random = bench.random;
  const int b = kStationNumber[kStationB];
  Expected second_link;
  second_link.frame = make_frame(random, 0x51, 1, 0, 0, false, b, Kind::tdma, kSecondLink);
  second_link.frame.descriptor[0] |= 1u << 28;
  second_link.region_map = 7;
  second_link.kind = Kind::tdma;
  second_link.link = kSecondLink;
  run.queue(second_link);
  Expected misfit;
  misfit.frame = make_frame(random, 0x52, 1, 0, 0, false, b, Kind::tdma, kFirstLink);
  misfit.frame.descriptor[0] |= 1u << 28;
  misfit.region_map = 3;
  misfit.kind = Kind::tdma;
  misfit.link = kFirstLink;
  misfit.rejected = true;
  run.queue(misfit);
  Expected plain;
  plain.frame = make_frame(random, 0x53, 1, 0, 0, false, b, Kind::tdma, kFirstLink);
  plain.kind = Kind::tdma;
  plain.link = kFirstLink;
  run.queue(plain);

  // The case as the model sizes it: a window is the PPDU and the shaper start
  const auto window = [&](int map) {
    HostFrame frame = misfit.frame;
    frame.descriptor[0] = (frame.descriptor[0] & ~(0xfu << 14) & ~(1u << 28)) | uint32_t(map) << 14;
    return long(model_ppdu(frame, kStationNumber[kStationA], run.setup_for_map(kStationA, map)).dac.size()) *
               kCyclesPerSample + kSwitchGap;
  };
  const long window3 = window(3);
  const long window7 = window(7);
  const long before_boundary = long(boundary - 1) * kAuCycles;
  const long after_boundary = long(kStayOutAu - boundary) * kAuCycles;
  const long second_line_region = config.line_cfg - long(boundary) * kAuCycles;
  std::fprintf(stderr, "  windows %ld cycles on map 3 and %ld on map 7; link 5 holds %ld cycles of tone-map region 0 "
               "and %ld of region 1\n", window3, window7, before_boundary, after_boundary);
  if (window3 <= before_boundary || window7 <= after_boundary || window7 > second_line_region) {
    bench.fail("the maps do not give the case: a link 5 part holds the frame, or region 1 cannot");
  }

  // The probe at a beacon period start rejects at the latest, so the plain
  // frame goes out in link 5's region of the period after the link 6 frame.
  const auto settled = [&] {
    if (run.statuses_done()) return true;
    const Expected &first = run.frames[0];
    if (!first.seen) return false;
    const Period *period = run.line(kStationA).period_at(first.burst.start);
    const std::vector<Period> &periods = run.line(kStationA).periods;
    if (!period || &periods.back() == period) return false;
    const Period &next = *(period + 1);
    return bench.now() > next.start + long(kStayOutAu) * kAuCycles + kDrainCycles;
  };
  run.until(settled, 6 * config.line_cfg);

  const Expected &first = run.frames[0];
  if (first.seen) {
    const Period *period = run.line(kStationA).period_at(first.burst.start);
    const long begin = period ? period->start + period->length / 2 + long(boundary) * kAuCycles : 0;
    const long end = period ? period->start + period->length : 0;
    std::fprintf(stderr, "  tag 81 from %ld to %ld, tone-map region 1 of the second line cycle from %ld to %ld\n",
                 first.burst.start, first.burst.start + first.burst.cycles, begin, end);
    bench.check(period && first.burst.start >= begin && first.burst.start + first.burst.cycles <= end + kEdgeTolerance,
                "tag 81: on air from " + std::to_string(first.burst.start) + " to " +
                    std::to_string(first.burst.start + first.burst.cycles) +
                    ", outside tone-map region 1 of the second line cycle, " + std::to_string(begin) + " to " +
                    std::to_string(end));
  }
  bool rejected_status = false;
  for (const RxRecord &record : bench.rx[kStationA].records) {
    rejected_status = rejected_status || ((record.words[0] & 0xf) == kRecordTxStatus &&
                                          ((record.words[0] >> 8) & 0xff) == 0x52);
  }
  if (!rejected_status) {
    bench.check(false, "tag 82: region-map frame of link 5 has no TX status at cycle " + std::to_string(bench.now()) +
                           ", past link 5's region in the beacon period after tag 81; its window of " + std::to_string(window3) + " or " +
                           std::to_string(window7) + " cycles fits neither tone-map part of link 5's region (" +
                           std::to_string(before_boundary) + " and " + std::to_string(after_boundary) +
                           " cycles), so it must be rejected and tag 83 sent");
  }
  run.wait_for_statuses(kDrainCycles);
  run.check_frames();
}

// LFSR RELOAD

// Each of two priority-3 frames is the only contender of its round, so its
// back-off count is the first draw after LFSR_SEED was written with the seed.
void lfsr_reload(Bench &bench, const BenchConfig &bench_config) {
  constexpr int kPriority = 3;
  AccessConfig config;
  config.line_cfg = long(bench_config.mains_period) * kCyclesPerSample;
  config.table[0] = access_word(0, Kind::csma);
  config.cifs = 8000;

  // A seed whose first two draws differ, the first small to keep the run short
  const int window = default_window(kPriority, 0);
  uint32_t seed = uint32_t(0x1357 + bench.seed);
  int first = 0;
  int next = 0;
  for (;; ++seed) {
    if (seed > 0xffff) bench.fail("no seed gives two different draws");
    if (seed == 0 || seed == 0xACE1) continue;
    BackoffDraw draw;
    draw.seed(seed);
    first = draw.draw(window);
    next = draw.draw(window);
    if (first != next && first <= 3) break;
  }
  config.lfsr_seed[kStationA] = seed;
  std::fprintf(stderr, "  seed %#x: draws %d then %d in window %d\n", seed, first, next, window);

  AccessRun run(bench, bench_config, config);
  run.start();
  if (!run.until([&] { return !run.line(kStationA).periods.empty(); }, 4 * config.line_cfg)) {
    bench.fail("no beacon period began");
  }
  const auto sent_status = [&](size_t count) {
    size_t statuses = 0;
    for (const RxRecord &record : bench.rx[kStationA].records) statuses += (record.words[0] & 0xf) == kRecordTxStatus;
    return statuses >= count;
  };
  for (int n = 0; n < 2; ++n) {
    if (n == 1) run.write(kStationA, kRegLfsrSeed, seed);
    Expected e;
    e.frame = make_frame(bench.random, 0x41 + n, 1, 0, kPriority, false, kStationNumber[kStationB], Kind::csma, 0);
    run.queue(e);
    if (!run.until([&] { return sent_status(size_t(n + 1)); }, 2 * config.line_cfg)) {
      bench.fail("no TX status for tag " + std::to_string(0x41 + n));
    }
  }

  // Slots from afe_tx_en: both PRS of a round, then the frame in slot 2 + count
  for (int n = 0; n < 2; ++n) {
    const Expected &e = run.frames[size_t(n)];
    const std::string what = "tag " + std::to_string(frame_tag(e.frame));
    std::vector<DacBurst> before;
    for (const DacBurst &burst : run.prs[kStationA]) {
      if (burst.start < e.burst.start) before.push_back(burst);
    }
    if (!bench.check(before.size() >= 2, what + ": fewer than two PRS before the frame")) continue;
    const DacBurst &slot0_prs = before[before.size() - 2];
    const long elapsed = e.burst.start - (slot0_prs.start - kPrsOffset);
    const long slots = elapsed / kSlotCycles - 2;
    std::fprintf(stderr, "  %s: %ld back-off slots, %ld cycles into its slot\n", what.c_str(), slots,
                 elapsed % kSlotCycles);
    bench.check(slots == first, what + ": " + std::to_string(slots) + " back-off slots, LFSR_SEED was written with " +
                                    hex(seed) + (n == 0 ? "" : " again") + " before it, so the count is that seed's "
                                    "first draw " + std::to_string(first) + " (its second is " + std::to_string(next) +
                                    ")");
  }
  run.wait_for_statuses(config.line_cfg);
  run.check_frames();
}

// TRYING A FRAME

constexpr long kShaperStart = 16;      // in the checked air time
constexpr long kStartNeed = 45;
constexpr long kCommandAfterSizing = 43;  // 27 to the result, the cycle into the gap, the gap
constexpr long kCodedPb136Half = 2176;    // coded bits of a 136-octet PB at rate 1/2

// The cycle after the second afe_tick that follows the shaper's command,
// in which sample 0 is on dac_data and afe_tx_en rises
long first_sample_cycle(long command, int tick_phase) {
  long tick = command + 1;
  while (tick % 4 != tick_phase) ++tick;
  return tick + 5;
}

// Checked air time of a frame of 136-octet PBs at rate 1/2, by the frame chapter
long frame_chapter_air(int pb_count, const StationSetup &setup) {
  const long bits = long(map_totals(setup.map, setup.mask).bits_per_symbol);
  const long symbols = (pb_count * kCodedPb136Half + bits - 1) / bits;
  return kCyclesPerSample * (5120 + 4096 + setup.robo_gi + symbols * (4096 + setup.map.gi) + 248) + kShaperStart;
}

// The model's PPDU and the shaper start, held against the frame chapter's count
long checked_air(Bench &bench, const Expected &e, const StationSetup &setup) {
  const long air = long(e.model.dac.size()) * kCyclesPerSample + kShaperStart;
  const long chapter = frame_chapter_air(int(e.frame.bodies.size()), setup);
  bench.check(air == chapter, "tag " + std::to_string(frame_tag(e.frame)) + ": the model's PPDU gives a checked air "
                              "time of " + std::to_string(air) + " cycles, the frame chapter " + std::to_string(chapter));
  return air;
}

// The first sample of a frame whose final sizing is due in cycle `sizing`.
// The access chapter counts 43 cycles from there to the shaper command, and
// the top chapter's 26 cycles of sizing put it one cycle earlier, so both
// first samples pass. afe_tx_en must then fall by `region_end`.
void check_start(Bench &bench, const Expected &e, long sizing, long region_begin, long region_end, int tick_phase) {
  const std::string what = "tag " + std::to_string(frame_tag(e.frame));
  const long earliest = first_sample_cycle(sizing + kCommandAfterSizing - 1, tick_phase);
  const long latest = first_sample_cycle(sizing + kCommandAfterSizing, tick_phase);
  if (!bench.check(e.seen, what + ": never on air, its final sizing was due at cycle " + std::to_string(sizing))) {
    return;
  }
  const long end = e.burst.start + e.burst.cycles;
  std::fprintf(stderr, "  %s: afe_tx_en from %ld to %ld, sizing due at %ld gives the first sample at %ld%s, "
               "region from %ld to %ld, %ld cycles left at its end\n", what.c_str(), e.burst.start, end, sizing,
               latest, earliest == latest ? "" : (" or " + std::to_string(earliest)).c_str(), region_begin,
               region_end, region_end - end);
  bench.check(e.burst.start >= earliest && e.burst.start <= latest,
              what + ": afe_tx_en rose at cycle " + std::to_string(e.burst.start) + ", " +
                  std::to_string(e.burst.start - sizing) + " cycles after the region's first cycle " +
                  std::to_string(sizing) + "; a sizing there puts the first sample at " + std::to_string(latest) +
                  (earliest == latest ? "" : " (or " + std::to_string(earliest) + ")"));
  bench.check(e.burst.start >= region_begin && end <= region_end,
              what + ": afe_tx_en high from " + std::to_string(e.burst.start) + " to " + std::to_string(end) +
                  ", outside its region from " + std::to_string(region_begin) + " to " + std::to_string(region_end));
}

// Waits up to four beacon periods for every TX status, then drains.
void wait_for_tries(AccessRun &run, Bench &bench, long line_cfg) {
  if (run.until([&] { return run.statuses_done(); }, 8 * line_cfg)) {
    run.until([] { return false; }, kDrainCycles);
    return;
  }
  std::string seen;
  for (const Expected &e : run.frames) {
    seen += " tag " + std::to_string(frame_tag(e.frame)) +
            (e.seen ? " on air at " + std::to_string(e.burst.start) + "," : " never on air,");
  }
  dump_state(bench, kStationA);
  bench.fail("TX status missing four beacon periods after the frames were queued:" + seen.substr(0, seen.size() - 1));
}

// Descriptors taken before the first beacon period, as the case needs
void queue_before_first_period(AccessRun &run, Bench &bench) {
  const long beats = long(run.frames.size()) * 3;
  if (!run.until([&] { return bench.tx[kStationA].descriptor_beats >= beats; }, 4000)) {
    bench.fail("station 0 did not take its descriptors");
  }
  if (!run.line(kStationA).periods.empty()) {
    bench.fail("test setup: the first beacon period began at cycle " +
               std::to_string(run.line(kStationA).periods.front().start) + ", before the descriptors were taken");
  }
  std::fprintf(stderr, "  descriptors taken by cycle %ld\n", bench.now());
}

// TDMA link 5 in two adjacent regions, of 2 and 18 AU, then stay-out. The
// frame on map 0 (GI 4,267) fits only the second region, with less to spare
// than BIFS, so a try in the first region would push it past its start. It
// must start from that region's first cycle in the first beacon period. The
// frame on map 1 (GI 556) then goes out the same way in the next period.
void try_adjacent(Bench &bench, const BenchConfig &bench_config) {
  constexpr int kLink = 5;
  constexpr int kFirstAu = 1;
  constexpr int kSecondAu = 3;
  constexpr int kStayOutAu = 21;
  constexpr uint32_t kBifs = 3936;
  AccessConfig config;
  config.line_cfg = long(bench_config.mains_period) * kCyclesPerSample;
  config.table[0] = access_word(kFirstAu, Kind::tdma, kLink);
  config.table[1] = access_word(kSecondAu, Kind::tdma, kLink);
  config.table[2] = access_word(kStayOutAu, Kind::stay_out);
  config.second_map = true;
  config.writes.push_back({kRegBifs, kBifs});
  AccessRun run(bench, bench_config, config);
  for (int s = 0; s < kStations; ++s) {
    run.setup[s].robo_gi = 556;
    run.setup[s].commit_mask = true;
    run.setup[s].mask.band = Band::mhz50;
    run.setup[s].map = qpsk_map(CodeRate::half, 4267);
    run.second[s] = run.setup[s];
    run.second[s].map = qpsk_map(CodeRate::half, 556);
  }
  run.start();

  const int b = kStationNumber[kStationB];
  for (int map = 0; map < 2; ++map) {
    Expected e;
    e.frame = make_frame(bench.random, 0x91 + map, 1, map, 0, false, b, Kind::tdma, kLink);
    e.kind = Kind::tdma;
    e.link = kLink;
    run.queue(e);
  }
  queue_before_first_period(run, bench);

  // The case
  const long air[2] = {checked_air(bench, run.frames[0], run.setup[kStationA]),
                       checked_air(bench, run.frames[1], run.second[kStationA])};
  const long first_room = long(kSecondAu - kFirstAu) * kAuCycles;
  const long second_room = long(kStayOutAu - kSecondAu) * kAuCycles;
  const long spare = second_room - air[0] - kStartNeed;
  std::fprintf(stderr, "  checked air times %ld and %ld cycles, start need %ld; regions of %ld and %ld cycles, "
               "%ld to spare in the second\n", air[0], air[1], kStartNeed, first_room, second_room, spare);
  if (air[0] + kStartNeed <= first_room || spare < 0 || spare >= long(kBifs) ||
      air[1] + kStartNeed > second_room) {
    bench.fail("test setup: the maps do not give the case");
  }

  wait_for_tries(run, bench, config.line_cfg);

  const int phase = bench_config.tick_phase[kStationA];
  const std::vector<Period> &periods = run.line(kStationA).periods;
  for (size_t n = 0; n < 2; ++n) {
    if (!bench.check(periods.size() > n && periods[n].regions.size() == 3, "beacon period " + std::to_string(n) +
                                                                             " missing or without its three regions")) {
      continue;
    }
    const Region &second = periods[n].regions[1];
    check_start(bench, run.frames[n], second.begin, second.begin, second.end, phase);
  }
  run.check_frames();
  run.check_stay_out();
}

// One TDMA region of link 5, from AU 1 to AU 32, over two tone-map regions
// of the first line cycle, map 2 (GI 4,267) to AU 17 and map 1 (GI 1,200)
// after it. On map 2 the region-map frame does not fit its 16 AU of the
// region. On map 1 it would, but that map is not in force there, and its
// own 15 AU hold the frame only from their first cycle, with less to spare
// than BIFS. Each of two such frames must start there, one a beacon period.
void try_map(Bench &bench, const BenchConfig &bench_config) {
  constexpr int kLink = 5;
  constexpr int kFirstAu = 1;
  constexpr int kBoundaryAu = 17;
  constexpr int kStayOutAu = 32;
  constexpr int kFastMap = 1;
  constexpr int kSlowMap = 2;
  constexpr uint32_t kBifs = 3936;
  AccessConfig config;
  config.line_cfg = long(bench_config.mains_period) * kCyclesPerSample;
  config.table[0] = access_word(kFirstAu, Kind::tdma, kLink);
  config.table[1] = access_word(kStayOutAu, Kind::stay_out);
  config.tm_table[0] = tm_word(0, kSlowMap);
  config.tm_table[1] = tm_word(kBoundaryAu, kFastMap);
  config.maps = {{kFastMap, qpsk_map(CodeRate::half, 1200)}, {kSlowMap, qpsk_map(CodeRate::half, 4267)}};
  config.writes.push_back({kRegBifs, kBifs});
  AccessRun run(bench, bench_config, config);
  for (int s = 0; s < kStations; ++s) {
    run.setup[s].robo_gi = 556;
    run.setup[s].commit_mask = true;
    run.setup[s].mask.band = Band::mhz50;
  }
  run.start();

  const int b = kStationNumber[kStationB];
  for (int n = 0; n < 2; ++n) {
    Expected e;
    e.frame = make_frame(bench.random, 0x95 + n, 1, 0, 0, false, b, Kind::tdma, kLink);
    e.frame.descriptor[0] |= 1u << 28;
    e.region_map = kFastMap;
    e.kind = Kind::tdma;
    e.link = kLink;
    run.queue(e);
  }
  queue_before_first_period(run, bench);

  // The case, on the walk's two maps
  Expected slow = run.frames[0];
  slow.frame.descriptor[0] = (slow.frame.descriptor[0] & ~(0xfu << 14) & ~(1u << 28)) | uint32_t(kSlowMap) << 14;
  slow.model = model_ppdu(slow.frame, kStationNumber[kStationA], run.setup_for_map(kStationA, kSlowMap));
  const long slow_air = checked_air(bench, slow, run.setup_for_map(kStationA, kSlowMap));
  const long fast_air = checked_air(bench, run.frames[0], run.setup_for_map(kStationA, kFastMap));
  const long first_overlap = long(kBoundaryAu - kFirstAu) * kAuCycles;
  const long second_overlap = long(kStayOutAu - kBoundaryAu) * kAuCycles;
  const long spare = second_overlap - fast_air - kStartNeed;
  std::fprintf(stderr, "  checked air times %ld cycles on map %d and %ld on map %d, start need %ld; overlaps of %ld "
               "and %ld cycles, %ld to spare in the second\n", slow_air, kSlowMap, fast_air, kFastMap, kStartNeed,
               first_overlap, second_overlap, spare);
  if (slow_air + kStartNeed <= first_overlap || fast_air + kStartNeed > first_overlap || spare < 0 ||
      spare >= long(kBifs) || long(kStayOutAu) * kAuCycles >= config.line_cfg) {
    bench.fail("test setup: the maps do not give the case");
  }

  wait_for_tries(run, bench, config.line_cfg);

  const int phase = bench_config.tick_phase[kStationA];
  const std::vector<Period> &periods = run.line(kStationA).periods;
  for (size_t n = 0; n < 2; ++n) {
    if (!bench.check(periods.size() > n && !periods[n].regions.empty(), "beacon period " + std::to_string(n) +
                                                                            " missing or without its TDMA region")) {
      continue;
    }
    const long boundary = periods[n].start + long(kBoundaryAu) * kAuCycles;
    check_start(bench, run.frames[n], boundary, boundary, periods[n].regions[0].end, phase);
  }
  run.check_frames();
  run.check_stay_out();
}

// MISSING A ROOM

constexpr long kCsmaEarliest = 28673;  // two priority slots and the first back-off cycle
constexpr int kLowWindow = 7;          // CW of priorities 0 and 1 at BPC 0

// The frame-information tokens at each station's engine, which start its
// virtual carrier sense. The cycle is taken in the DPI call, so it may lie a
// cycle off the engine's own.
class TokenTap : public BoundaryTap {
 public:
  struct Token {
    long cycle = 0;
    FrameFields fields;
  };

  explicit TokenTap(Bench &bench) : bench_(bench) { boundary_tap = this; }
  ~TokenTap() override {
    if (boundary_tap == this) boundary_tap = nullptr;
  }

  void tables(int, const ToneMap &, const CarrierMask &) override {}
  void sample(int, int, bool, bool) override {}
  void fft_in(int, Cint, bool, int, const SymFields &) override {}
  void fft_out(int, int, Cint, bool, bool, int) override {}
  void sco(int, int) override {}
  void frame(int station, const FrameFields &fields) override { tokens[station].push_back({bench_.now(), fields}); }
  void reenc(int, int, int, bool, int) override {}
  void eq(int, const chest::Beat &, const SymFields &) override {}
  void row(int, const RowFields &) override {}
  void hd(int, uint32_t, bool, int, int, bool, int) override {}
  void done(int, int, int, bool, bool, int, int) override {}

  // End of the virtual carrier sense of the last token before `cycle`, or -1.
  // The frames here ask for no response, so no RIFS or SACK is added.
  long busy_end(int station, long cycle) const {
    long end = -1;
    for (const Token &token : tokens[station]) {
      if (token.cycle >= cycle) break;
      end = token.cycle + kCyclesPerSample * (long(token.fields.sym_count) * (4096 + token.fields.gi) + 248);
    }
    return end;
  }

  std::vector<Token> tokens[kStations];

 private:
  Bench &bench_;
};

// The first cycle of A's last tries in a period: the final sizing of a TDMA
// frame, or the opening of a contention round
long last_room_cycle(const Region &region, long air, bool csma) {
  return region.end - air - kStartNeed - (csma ? kCsmaEarliest : 0);
}

// The start of a frame whose final sizing is due in `sizing` by a count that
// the chapter fixes only to within `tolerance` cycles
void check_start_near(Bench &bench, const Expected &e, long sizing, long tolerance, int tick_phase,
                      const std::string &reason) {
  const std::string what = "tag " + std::to_string(frame_tag(e.frame));
  if (!bench.check(e.seen, what + ": never on air, its final sizing was due at cycle " + std::to_string(sizing))) {
    return;
  }
  const long earliest = first_sample_cycle(sizing + kCommandAfterSizing - 1, tick_phase) - tolerance;
  const long latest = first_sample_cycle(sizing + kCommandAfterSizing, tick_phase) + tolerance;
  std::fprintf(stderr, "  %s: afe_tx_en from %ld, sizing due at %ld (%s) gives %ld to %ld\n", what.c_str(),
               e.burst.start, sizing, reason.c_str(), earliest, latest);
  bench.check(e.burst.start >= earliest && e.burst.start <= latest,
              what + ": afe_tx_en rose at cycle " + std::to_string(e.burst.start) + ", its final sizing was due at " +
                  std::to_string(sizing) + " (" + reason + "), which puts the first sample from " +
                  std::to_string(earliest) + " to " + std::to_string(latest));
}

// The priority-1 PRS of a round whose slot 0 begins in `slot0`. Its command
// is due 17 cycles into slot 1, and afe_tx_en rises after the ticks that
// follow, as for a frame.
void check_round(Bench &bench, AccessRun &run, long slot0, long before, long tolerance, int tick_phase,
                 const std::string &what) {
  const DacBurst *signal = nullptr;
  for (const DacBurst &burst : run.prs[kStationA]) {
    if (burst.start < before) signal = &burst;
  }
  const long due = first_sample_cycle(slot0 + kSlotCycles + kPrsOffset, tick_phase);
  if (!bench.check(signal != nullptr, what + ": no PRS before the frame, slot 1 of its round was due at " +
                                          std::to_string(due))) {
    return;
  }
  std::fprintf(stderr, "  %s: PRS at %ld, slot 1 of a round from %ld puts it at %ld\n", what.c_str(), signal->start,
               slot0, due);
  bench.check(std::abs(signal->start - due) <= tolerance,
              what + ": PRS at cycle " + std::to_string(signal->start) + ", slot 1 of a round from " +
                  std::to_string(slot0) + " puts it at " + std::to_string(due));
}

// Station B (STATION 40) sends station A (STATION 14) a one-PB TDMA frame of
// link 6 in every beacon period, whose last sample reaches A `gap` cycles
// before A's region: TDMA link 5, or with `csma` a CSMA region. A queues a
// frame that its region has room for only from its earliest cycle, then a
// shorter one. With `idle` the gap leaves the interframe space free before
// the region, and both frames go out at its first cycle, one a period.
// Otherwise the first frame misses its room in two periods and is rejected
// there, and the second goes out once the medium has been idle for the
// interframe space.
void try_ifs(Bench &bench, const BenchConfig &bench_config, bool csma, bool idle) {
  constexpr int kStation[kStations] = {14, 40};
  constexpr int kOwnLink = 5;
  constexpr int kOtherLink = 6;
  constexpr int kPriority = 1;
  constexpr uint32_t kBifs = 7485;
  constexpr uint32_t kCifs = 7407;
  constexpr long kTrafficPeriods[2] = {3, 4};  // beacon periods of the same traffic, at most
  const long ifs = csma ? kCifs : kBifs;
  const int region_au = csma ? (idle ? 22 : 19) : (idle ? 21 : 18);
  const int stay_out_au = region_au + (csma ? 27 : 20);
  const long gap = idle ? ifs + 11000 : (csma ? 2465 : 3159);

  AccessConfig config;
  config.line_cfg = long(bench_config.mains_period) * kCyclesPerSample;
  config.table[0] = access_word(1, Kind::tdma, kOtherLink);
  config.table[1] = csma ? access_word(region_au, Kind::csma) : access_word(region_au, Kind::tdma, kOwnLink);
  config.table[2] = access_word(stay_out_au, Kind::stay_out);
  config.second_map = true;
  config.cifs = kCifs;
  config.writes.push_back({kRegBifs, kBifs});
  config.station_number[kStationA] = kStation[kStationA];
  config.station_number[kStationB] = kStation[kStationB];

  // A seed whose first draw is 0, so that the round that A's frame opens
  // needs no back-off slot. The second draw, which the next frame of the
  // idle run takes, is 0 as well.
  uint32_t seed = 0x2468;
  for (;; ++seed) {
    if (seed > 0xffff) bench.fail("no seed gives two draws of 0");
    BackoffDraw draw;
    draw.seed(seed);
    const int first = draw.draw(kLowWindow);
    if (first == 0 && draw.draw(kLowWindow) == 0) break;
  }
  config.lfsr_seed[kStationA] = seed;

  AccessRun run(bench, bench_config, config);
  for (int s = 0; s < kStations; ++s) {
    run.setup[s].robo_gi = 556;
    run.setup[s].commit_mask = true;
    run.setup[s].mask.band = Band::mhz50;
    run.setup[s].map = qpsk_map(CodeRate::half, csma ? 1090 : 1125);
    run.second[s] = run.setup[s];
    run.second[s].map = qpsk_map(CodeRate::half, 556);
  }
  TokenTap tap(bench);
  run.start();
  std::fprintf(stderr, "  LFSR_SEED %#x\n", seed);

  // A's two frames before the first period
  const Kind kind = csma ? Kind::csma : Kind::tdma;
  const int link = csma ? 0 : kOwnLink;
  const int counts[2] = {csma ? 2 : 3, 1};
  for (int n = 0; n < 2; ++n) {
    Expected e;
    e.frame = make_frame(bench.random, 0xA1 + n, counts[n], n, csma ? kPriority : 0, false, kStation[kStationB], kind,
                         link);
    e.kind = kind;
    e.link = link;
    e.rejected = !idle && n == 0;
    run.queue(e);
  }
  queue_before_first_period(run, bench);

  // The case, from the frame chapter's air times and the room rule
  const long air[2] = {checked_air(bench, run.frames[0], run.setup[kStationA]),
                       checked_air(bench, run.frames[1], run.second[kStationA])};
  const long region_length = long(stay_out_au - region_au) * kAuCycles;
  const long contention = csma ? kCsmaEarliest : 0;
  const long spare[2] = {region_length - air[0] - kStartNeed - contention,
                         region_length - air[1] - kStartNeed - contention};
  std::fprintf(stderr, "  checked air times %ld and %ld cycles, each with the start need%s takes %ld and %ld of the "
               "region's %ld cycles; the other frame ends %ld cycles before it, interframe space %ld\n", air[0], air[1],
               csma ? " and the round" : "", region_length - spare[0], region_length - spare[1], region_length, gap,
               ifs);
  // The virtual carrier sense ends after the last sample, so a gap shorter
  // than the interframe space less the spare cycles makes the frame miss its
  // room. For the idle runs the end of the virtual carrier sense is held
  // against the region below.
  if (spare[0] < 0 || (idle ? gap <= ifs : ifs - gap <= spare[0]) || spare[1] <= ifs ||
      long(stay_out_au) * kAuCycles > 2 * config.line_cfg) {
    bench.fail("test setup: the maps and gaps do not give the case");
  }

  // B's frame in every period, until A has its statuses or the old engine's
  // hold is shown. The lead from the push to B's first sample is measured in
  // each period and used for the next.
  HostFrame probe = make_frame(bench.random, 0, 1, 1, 0, false, kStation[kStationA], Kind::tdma, kOtherLink);
  const long other_cycles = long(model_ppdu(probe, kStation[kStationB], run.second[kStationB]).dac.size()) *
                            kCyclesPerSample;
  const long latency = long(bench_config.channel.latency) * kCyclesPerSample;
  long lead = 85;
  const auto own_statuses = [&] {
    size_t statuses = 0;
    for (const RxRecord &record : bench.rx[kStationA].records) statuses += (record.words[0] & 0xf) == kRecordTxStatus;
    return statuses;
  };
  const long periods_held = kTrafficPeriods[csma];
  const LineReference &line_a = run.line(kStationA);
  for (long n = 0; n < periods_held && own_statuses() < 2; ++n) {
    if (!run.until([&] { return long(line_a.periods.size()) > n; }, 3 * config.line_cfg)) {
      bench.fail("beacon period " + std::to_string(n) + " never began");
    }
    const long target = line_a.periods[size_t(n)].start + long(region_au) * kAuCycles - gap;
    const long push = target - latency - other_cycles - lead;
    run.until([&] { return bench.now() >= push; }, 2 * config.line_cfg);
    Expected other;
    other.from = kStationB;
    other.frame = make_frame(bench.random, 0xB1 + int(n), 1, 1, 0, false, kStation[kStationA], Kind::tdma, kOtherLink);
    other.kind = Kind::tdma;
    other.link = kOtherLink;
    run.queue(other);
    Expected &sent = run.frames.back();
    if (!run.until([&] { return sent.seen; }, config.line_cfg)) bench.fail("station 1 did not send its frame");
    const long heard = run.heard_end(sent);
    std::fprintf(stderr, "  period %ld: station 1's frame reaches station 0 from %ld to %ld, %ld cycles before the "
                 "region\n", n, sent.burst.start + latency, heard, target + gap - heard);
    lead += heard - target;
    if (!bench.check(std::abs(heard - target) <= kEdgeTolerance,
                     "test setup: station 1's frame ends " + std::to_string(heard - target) + " cycles off its mark")) {
      break;
    }
    run.until([&] { return own_statuses() >= 2 || long(line_a.periods.size()) > n + 1; }, 2 * config.line_cfg);
  }
  if (own_statuses() < 2) {
    std::string seen;
    for (int n = 0; n < 2; ++n) {
      const Expected &e = run.frames[size_t(n)];
      seen += " tag " + std::to_string(frame_tag(e.frame)) +
              (e.seen ? " on air at " + std::to_string(e.burst.start) : " never on air");
    }
    dump_state(bench, kStationA);
    bench.fail("station 0 has " + std::to_string(own_statuses()) + " of its 2 TX statuses after " +
               std::to_string(periods_held) + " beacon periods of the same traffic," + seen + ", " +
               std::to_string(run.prs[kStationA].size()) + " PRS");
  }
  long rejected = -1;
  for (const RxRecord &record : bench.rx[kStationA].records) {
    const bool status = (record.words[0] & 0xf) == kRecordTxStatus;
    if (status && int((record.words[0] >> 8) & 0xff) == frame_tag(run.frames[0].frame)) rejected = record.cycle;
  }
  run.wait_for_statuses(2 * config.line_cfg);

  // Places against the room rule, then records and packets against the model
  const int phase = bench_config.tick_phase[kStationA];
  const std::vector<Period> &periods = line_a.periods;
  if (!bench.check(periods.size() >= 2 && periods[0].regions.size() == 3 && periods[1].regions.size() == 3,
                   "the first two beacon periods do not hold their three regions")) {
    run.check_frames();
    return;
  }
  const Expected &second = run.frames[1];
  if (idle) {
    for (size_t n = 0; n < 2; ++n) {
      const Region &region = periods[n].regions[1];
      const Expected &e = run.frames[n];
      const long idle_from = tap.busy_end(kStationA, region.begin);
      std::fprintf(stderr, "  beacon period %zu: virtual carrier sense of station 1's frame ends at %ld, %ld cycles "
                   "before the region\n", n, idle_from, region.begin - idle_from);
      if (!bench.check(idle_from >= 0 && idle_from + ifs < region.begin,
                       "test setup: the virtual carrier sense of station 1's frame ends at " +
                           std::to_string(idle_from) + ", less than the interframe space before the region at " +
                           std::to_string(region.begin))) {
        continue;
      }
      if (!csma) {
        check_start(bench, e, region.begin, region.begin, region.end, phase);
        continue;
      }
      if (e.seen) {
        check_round(bench, run, region.begin, e.burst.start, kEdgeTolerance, phase,
                    "tag " + std::to_string(frame_tag(e.frame)));
      }
      check_start_near(bench, e, region.begin + kCsmaEarliest + 1, kEdgeTolerance, phase,
                       "a fresh count of 0 in a round opened at the region's first cycle");
      bench.check(!e.seen || (e.burst.start >= region.begin && e.burst.start + e.burst.cycles <= region.end),
                  "tag " + std::to_string(frame_tag(e.frame)) + ": outside its region in beacon period " +
                      std::to_string(n));
    }
  } else {
    const Region &room = periods[1].regions[1];
    const long room_last = last_room_cycle(room, air[0], csma);
    std::fprintf(stderr, "  tag 161: room in beacon period 1 from %ld to %ld, rejected with its TX status at %ld\n",
                 room.begin, room_last, rejected);
    bench.check(rejected > room_last, "tag 161: TX status at cycle " + std::to_string(rejected) +
                                          ", before its room in beacon period 1 passed at " + std::to_string(room_last));
    bench.check(!second.seen || rejected < second.burst.start,
                "tag 161: TX status at cycle " + std::to_string(rejected) + ", after tag 162 started at " +
                    std::to_string(second.burst.start));
    for (const DacBurst &burst : run.prs[kStationA]) {
      bench.check(burst.start > rejected, "station 0 PRS at cycle " + std::to_string(burst.start) +
                                              ", before tag 161 was rejected at " + std::to_string(rejected));
    }
    if (bench.check(second.seen, "tag 162: never on air")) {
      bench.check(line_a.period_at(second.burst.start) == &periods[1] && second.burst.start >= room.begin &&
                      second.burst.start + second.burst.cycles <= room.end,
                  "tag 162: on air from " + std::to_string(second.burst.start) + ", outside the region from " +
                      std::to_string(room.begin) + " to " + std::to_string(room.end) + " in which tag 161 was rejected");
      const long idle_from = tap.busy_end(kStationA, second.burst.start);
      if (bench.check(idle_from > room.begin - gap, "tag 162: no frame information from station 1 before it")) {
        // The chapter does not say whether the idle count starts in the last
        // cycle of the virtual carrier sense or the cycle after, and the
        // token's cycle comes from the DPI call, so both are allowed for.
        if (csma) {
          check_round(bench, run, idle_from + ifs, second.burst.start, kEdgeTolerance, phase, "tag 162");
          check_start_near(bench, second, idle_from + ifs + kCsmaEarliest + 1, kEdgeTolerance, phase,
                           "a fresh count of 0 in a round opened CIFS after the virtual carrier sense");
        } else {
          check_start_near(bench, second, idle_from + ifs, kEdgeTolerance, phase,
                           "BIFS after the virtual carrier sense");
        }
      }
    }
  }
  run.check_frames();
  run.check_stay_out();
}

}  // namespace

int main(int argc, char **argv) {
  const std::string name = test_name(argc, argv, NKS_TEST_NAME);
  BenchConfig config;
  config.max_cycles = plusarg(argc, argv, "max_cycles", 3000000);
  // The first crossing after setup, so that every period runs on the test's tables
  config.mains_phase = 0.97;
  long line_cfg = 0;
  if (name == "top_access_regions") {
    config.mains_period = 100000;
  } else if (name == "top_access_contention" || name == "top_access_adjacent") {
    config.mains_period = 150000;
  } else if (name == "top_access_prs_mask" || name == "top_access_prs_sack") {
    // The mask commits lengthen the setup, so the first crossing comes later
    config.mains_period = 150000;
    config.mains_phase = 0.9;
  } else if (name == "top_access_sack_status" || name == "top_access_sack_resp") {
    config.mains_period = 62500;
    config.mains_phase = 0.95;
  } else if (name == "top_access_reset_mains") {
    // High from sample 0, through the reset, for half a period
    config.mains_period = 50000;
    config.mains_phase = 0.0;
  } else if (name == "top_access_region_map_reject") {
    // Three maps and a band commit make the setup longer
    config.mains_period = 25000;
    config.mains_phase = 0.7;
  } else if (name == "top_access_lfsr_reload") {
    config.mains_period = 150000;
  } else if (name == "top_access_try_adjacent") {
    // The first crossing after the setup and its two commits
    config.mains_period = 15000;
    config.mains_phase = 0.5;
    config.max_cycles = plusarg(argc, argv, "max_cycles", 800000);
  } else if (name == "top_access_try_map") {
    config.mains_period = 37500;
    config.mains_phase = 0.8;
    config.max_cycles = plusarg(argc, argv, "max_cycles", 1600000);
  } else if (name == "top_access_try_ifs") {
    config.mains_period = plusarg(argc, argv, "csma", 0) ? 26250 : 22500;
    config.mains_phase = 0.5;
    config.max_cycles = plusarg(argc, argv, "max_cycles", 1300000);
  } else if (name == "top_access_mains") {
    line_cfg = 150000;
    const double step = double(plusarg(argc, argv, "step", -50)) / 1000.0;
    config.mains_period = double(line_cfg) / kCyclesPerSample * (1.0 + step);
  }

  Bench bench(argc, argv, name.c_str(), config);
  try {
    bench.run(8);
    if (name == "top_access_regions") {
      regions(bench, config);
    } else if (name == "top_access_contention" || name == "top_access_adjacent") {
      contention(bench, config, int(plusarg(argc, argv, "priority", 0)), int(plusarg(argc, argv, "apart", 2)),
                 int(plusarg(argc, argv, "limit", -1)));
    } else if (name == "top_access_prs_mask" || name == "top_access_prs_sack") {
      prs_mask(bench, config, int(plusarg(argc, argv, "high", 3)), int(plusarg(argc, argv, "low", 2)),
               int(plusarg(argc, argv, "mask", 1)), name == "top_access_prs_sack");
    } else if (name == "top_access_mains") {
      mains(bench, config, line_cfg, plusarg(argc, argv, "jump", 0), plusarg(argc, argv, "shift", 0));
    } else if (name == "top_access_sack_status") {
      sack_status(bench, config);
    } else if (name == "top_access_sack_resp") {
      sack_resp(bench, config);
    } else if (name == "top_access_reset_mains") {
      reset_mains(bench, config);
    } else if (name == "top_access_region_map_reject") {
      region_map_reject(bench, config, int(plusarg(argc, argv, "boundary", 6)));
    } else if (name == "top_access_lfsr_reload") {
      lfsr_reload(bench, config);
    } else if (name == "top_access_try_adjacent") {
      try_adjacent(bench, config);
    } else if (name == "top_access_try_map") {
      try_map(bench, config);
    } else if (name == "top_access_try_ifs") {
      try_ifs(bench, config, plusarg(argc, argv, "csma", 0) != 0, plusarg(argc, argv, "idle", 0) != 0);
    } else {
      bench.fail("no test named " + name);
    }
  } catch (const Failure &) {
  }
  return bench.finish();
}
