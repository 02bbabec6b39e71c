// Mode combinations and corner cases of the two-station loopback.
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <iterator>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "boundary.h"
#include "loopback.h"
#include "mode_bench.h"
#include "mode_plan.h"

using namespace nks;
using namespace nks::top;
using namespace nks::modes;

namespace nks::modes {

// STATION SETUP

StationSetup base_setup(int station, const BenchConfig &config, const CarrierMask &mask) {
  StationSetup setup;
  setup.station_number = kStationNumber[station];
  setup.line_cycles = int(config.mains_period * kCyclesPerSample);
  setup.tone_map = 0;
  setup.map = uniform_map(ToneCode::qpsk, CodeRate::half, 756);
  setup.mask = mask;
  setup.commit_mask = mask.band != Band::mhz30 || used_carriers(mask).size() != size_t(kLastCarrier30 - kFirstCarrier + 1);
  return setup;
}

// Stages `map` and commits it to logical map `slot`, with MAP_INFO read back.
void commit_map(Bench &bench, int station, int slot, const ToneMap &map, const CarrierMask &mask) {
  for (int w = 0; w < kCarriers / 8; ++w) {
    uint32_t word = 0;
    for (int k = 0; k < 8; ++k) word |= uint32_t(map.code[size_t(8 * w + k)] & 0xf) << (4 * k);
    bench.write_ok(station, kRegTmStage + 4 * uint32_t(w), word);
  }
  bench.write_ok(station, kRegTmStageCfg, uint32_t(map.rate) | (uint32_t(map.gi) << 16));
  bench.commit(station, uint32_t(slot));
  const MapTotals totals = map_totals(map, mask);
  const uint32_t info_a = uint32_t(totals.bits_per_symbol) | (uint32_t(totals.reserved) << 15) |
                          (uint32_t(totals.loaded_carriers) << 16);
  const uint32_t seen_a = bench.read_ok(station, kRegMapInfoA + 8 * uint32_t(slot));
  bench.check(seen_a == info_a, "MAP_INFO_A of map " + std::to_string(slot) + " reads " + hex(seen_a) +
                                    ", model totals give " + hex(info_a));
}

HostFrame mode_frame(Random &random, int tag, const FrameSetting &setting, int destination) {
  HostFrame frame;
  const PbSize size = setting.pb_size();
  frame.descriptor[0] = uint32_t(tag & 0xff) | (uint32_t(size) << 10) | (uint32_t(setting.robo) << 12) |
                        (uint32_t(kMapSlot) << 14) | (uint32_t(setting.pbs) << 18);
  frame.descriptor[1] = uint32_t(destination & 0xff);
  frame.descriptor[2] = uint32_t(random.next());
  const int words = geometry(size, CodeRate::half).host_octets / 4;
  for (int p = 0; p < setting.pbs; ++p) {
    std::vector<uint32_t> body(static_cast<size_t>(words));
    for (auto &word : body) word = uint32_t(random.next() >> 32);
    frame.bodies.push_back(body);
  }
  return frame;
}

// CHECKS OF ONE FRAME

bool heartbeat(Bench &bench) {
  if (bench.now() % 100000 == 0) {
    std::fprintf(stderr, "  cycle %ld, afe_tx_en %d%d\n", bench.now(), int(bench.pins[kStationA].afe_tx_en()),
                 int(bench.pins[kStationB].afe_tx_en()));
  }
  return false;
}

void check_ppdu(Bench &bench, int station, const TxResult &model, const std::string &what) {
  if (!bench.run_until([&] { return heartbeat(bench) || !bench.bursts[station].empty() || bench.pins[station].afe_tx_en(); },
                       kFrameWait)) {
    dump_state(bench, station);
    bench.fail(what + ": no PPDU on dac_data");
  }
  const long air = long(model.dac.size()) * kCyclesPerSample + 1000;
  if (!bench.run_until([&] { return heartbeat(bench) || !bench.bursts[station].empty(); }, air)) {
    bench.fail(what + ": afe_tx_en still high " + std::to_string(air) + " cycles after it rose");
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
  bench.check(burst.samples.size() == model.dac.size(), what + ": " + std::to_string(burst.samples.size()) +
                                                             " samples on air, the model PPDU has " +
                                                             std::to_string(model.dac.size()));
  bench.check(differ == 0, what + ": " + std::to_string(differ) + " samples differ from the model, first at " +
                               std::to_string(first));
}

RxRecord next_record(Bench &bench, int station, const std::string &what) {
  if (!bench.run_until([&] { return heartbeat(bench) || !bench.rx[station].records.empty(); }, kRecordWait)) {
    dump_state(bench, station);
    bench.fail(what + ": no record on m_axis_rxfc of station " + std::to_string(station));
  }
  const RxRecord record = bench.rx[station].records.front();
  bench.rx[station].records.pop_front();
  return record;
}

// B's FC record equal to the model's, and every PB of the frame passed with
// its body and an iteration count within B's limit
void check_received(Bench &bench, const StationSetup &receiver, const TxResult &model, const HostFrame &frame,
                    const std::string &what) {
  const int tag = int(frame.descriptor[0] & 0xff);
  const int count = int(frame.bodies.size());
  const RxRecord fc = next_record(bench, kStationB, what + " FC record");
  bench.check(fc.words == fc_record(model.fc, true),
              what + ": FC record " + words_text(fc.words) + ", model gives " + words_text(fc_record(model.fc, true)));

  auto &queue = bench.rx[kStationB].packets;
  if (!bench.run_until([&] { return heartbeat(bench) || int(queue.size()) >= count; }, kRecordWait)) {
    bench.fail(what + ": " + std::to_string(queue.size()) + " of " + std::to_string(count) + " PB packets");
  }
  for (int i = 0; i < count; ++i) {
    const RxPacket packet = queue.front();
    queue.pop_front();
    const std::string pb = what + " PB " + std::to_string(i);
    bench.check((packet.status & 0x7fff) == status_low(tag, i, rx::PbResult::pass),
                pb + ": status " + hex(packet.status) + ", expected a pass of frame " + std::to_string(tag));
    bench.check(packet.body == frame.bodies[size_t(i)], pb + ": body differs from the one sent");
    const int iterations = int((packet.status >> 15) & 0x1f);
    bench.check(iterations >= 1 && iterations <= receiver.iteration_limit,
                pb + ": " + std::to_string(iterations) + " iterations");
  }
}

// Model PPDU at the DAC, FC record, every PB exact, and a sent TX status.
void send_exact(Bench &bench, const StationSetup (&setup)[kStations], const HostFrame &frame, const std::string &what) {
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], setup[kStationA]);
  const int tag = int(frame.descriptor[0] & 0xff);
  const int count = int(frame.bodies.size());
  std::fprintf(stderr, "  %s: %d PBs in %d payload symbols, %zu samples\n", what.c_str(), count, model.fc.symbols,
               model.dac.size());
  const long queued = bench.now();
  bench.tx[kStationA].push(frame);
  check_ppdu(bench, kStationA, model, what);
  const long sent = bench.now();

  check_received(bench, setup[kStationB], model, frame, what);

  const RxRecord status = next_record(bench, kStationA, what + " TX status");
  std::fprintf(stderr, "  %s: queued at cycle %ld, on air until %ld, every record by %ld\n", what.c_str(), queued, sent,
               bench.now());
  const std::vector<uint32_t> expected = {kRecordTxStatus | (uint32_t(tag) << 8), 0};
  bench.check(status.words == expected,
              what + ": TX status " + words_text(status.words) + ", expected " + words_text(expected));
}

void check_drained(Bench &bench) {
  bench.run(20000);
  for (int s = 0; s < kStations; ++s) {
    const std::string station = "station " + std::to_string(s);
    bench.check(bench.rx[s].records.empty(), station + " has records left over");
    bench.check(bench.rx[s].packets.empty(), station + " has PB packets left over");
    bench.check(bench.tx[s].idle(), station + " did not take every TX beat");
    bench.check(bench.bursts[s].empty(), station + " sent a PPDU that no check expected");
  }
}

// The PRS bursts that a frame of `priority` sends ahead of it, each equal
// to the PRS of the station's committed mask.
void check_prs(Bench &bench, int station, int priority, const CarrierMask &mask, const std::string &what) {
  const std::vector<int32_t> prs = shape_prs(syncp_period(mask));
  const int count = priority == 3 ? 2 : priority == 0 ? 0 : 1;
  for (int k = 0; k < count; ++k) {
    if (!bench.run_until([&] { return heartbeat(bench) || !bench.bursts[station].empty(); }, kFrameWait)) {
      dump_state(bench, station);
      bench.fail(what + ": no PRS " + std::to_string(k) + " on dac_data");
    }
    const DacBurst burst = bench.bursts[station].front();
    bench.bursts[station].pop_front();
    bench.check(burst.samples == prs, what + ": PRS " + std::to_string(k) + " of " +
                                          std::to_string(burst.samples.size()) + " samples differs from the model's " +
                                          std::to_string(prs.size()));
  }
}

// A CSMA frame that asks for a response: its PRS, the model PPDU, B's FC
// record and every PB exact, B's SACK burst, the SACK's FC record at A and
// A's TX status with the SACK's results.
void send_csma(Bench &bench, const StationSetup (&setup)[kStations], const HostFrame &frame, const std::string &what) {
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], setup[kStationA]);
  const int tag = int(frame.descriptor[0] & 0xff);
  const int priority = int((frame.descriptor[0] >> 24) & 3);
  const int count = int(frame.bodies.size());
  std::fprintf(stderr, "  %s: priority %d, %d PBs in %d payload symbols, %zu samples\n", what.c_str(), priority, count,
               model.fc.symbols, model.dac.size());
  const long queued = bench.now();
  bench.tx[kStationA].push(frame);
  check_prs(bench, kStationA, priority, setup[kStationA].mask, what);
  check_ppdu(bench, kStationA, model, what);
  const long sent = bench.now();

  check_received(bench, setup[kStationB], model, frame, what);

  // B's SACK
  if (!bench.run_until([&] { return heartbeat(bench) || !bench.bursts[kStationB].empty(); }, kRecordWait)) {
    dump_state(bench, kStationB);
    bench.fail(what + ": no SACK on dac_data of station B");
  }
  const DacBurst sack = bench.bursts[kStationB].front();
  bench.bursts[kStationB].pop_front();
  bench.check(sack.samples.size() < model.dac.size(), what + ": B's SACK burst is as long as the frame");

  // The SACK's FC record and the TX status, in either order
  const uint32_t all = count == 32 ? 0xffffffffu : (1u << count) - 1;
  int heard = 0;
  RxRecord status;
  while (status.words.empty() || heard == 0) {
    const RxRecord record = next_record(bench, kStationA, what + (heard ? " TX status" : " SACK record"));
    if ((record.words[0] & 0xf) == kRecordTxStatus) {
      bench.check(status.words.empty(), what + ": a second TX status " + words_text(record.words));
      status = record;
      continue;
    }
    ++heard;
    bench.check(heard == 1, what + ": A heard a second FC record " + words_text(record.words));
    bench.check((record.words[0] & 0x1f) == (kRecordFc | 0x10) && record.words.size() == 5,
                what + ": A's record " + words_text(record.words) + " is not an FC that passed");
    if (record.words.size() != 5) continue;
    std::vector<uint8_t> octets;
    for (int k = 0; k < 13; ++k) octets.push_back(uint8_t(record.words[size_t(1 + k / 4)] >> (8 * (k % 4))));
    const Bits bits = bits_from_octets(octets);
    bench.check(bits_field(bits, 0, 2) == uint64_t(FrameType::sack) && int(bits_field(bits, 48, 8)) == tag &&
                    bits_field(bits, 72, 32) == all,
                what + ": the FC that A heard is not the SACK of the frame: " + words_text(record.words));
  }

  std::fprintf(stderr, "  %s: queued at cycle %ld, on air until %ld, every record by %ld\n", what.c_str(), queued, sent,
               bench.now());
  const std::vector<uint32_t> expected = {kRecordTxStatus | (uint32_t(tag) << 8) | (1u << 18), all};
  bench.check(status.words == expected,
              what + ": TX status " + words_text(status.words) + ", expected " + words_text(expected));
}

}  // namespace nks::modes

namespace {

#ifdef NKS_TEST_NAME
constexpr const char *kDefaultTest = NKS_TEST_NAME;
#else
constexpr const char *kDefaultTest = "top_modes";
#endif

constexpr int kTdmaLink = 5;

// B's synchronizer model on the same ADC samples: where it detected and why a
// detection was given up
void print_detections(const sync::Synchronizer &model) {
  static const char *const kCause[] = {"boundary", "gain", "impulse"};
  for (const sync::Detection &d : model.detections) {
    std::fprintf(stderr, "  station B model: detection at sample %ld%s\n", d.sample, d.prs ? " in a PRS slot" : "");
  }
  for (const sync::Failure &f : model.failures) {
    std::fprintf(stderr, "  station B model: %s failure at sample %ld, search again from %ld\n",
                 kCause[int(f.cause)], f.sample, f.n0);
  }
  for (const sync::FrameTiming &f : model.frames) {
    std::fprintf(stderr, "  station B model: frame %d detected %ld, peak %ld, boundary %ld, M %d\n", f.frame_id,
                 f.detect, f.peak, f.boundary, f.periods);
  }
}

// Runs 5 and 11 of the pairwise plan: four frames on a 30 MHz mask of many
// notches (HS-ROBO, MINI-ROBO, BPSK, QPSK), and six on the 50 MHz band with
// random notches, among them MINI-ROBO at GI 4,712 and 4096-QAM at rate 1/2.
constexpr int kCsmaRuns[2] = {4, 10};

// A SACK at a ROBO_GI of 4,712 needs a longer response wait than the reset
// value (access chapter).
constexpr uint32_t kCsmaRespWait = 150000;
constexpr long kCsmaFrameCycles = 400000;  // watchdog allowance a frame

// A RUN OF FRAMES

// Every frame of one run goes from A to B on the run's band and mask. Each
// frame's map is committed to logical map 1 at both stations, and ROBO_GI is
// written at both before a ROBO frame, since it is also the FC's GI. Frames
// go in a TDMA region over the whole beacon period, so they wait BIFS rather
// than CIFS, two priority slots and a back-off. With `csma` the region is
// CSMA instead, and frame f of run k contends at priority (f + k) mod 4 and
// asks for a SACK.
void run_frames(Bench &bench, const BenchConfig &config, const PlanRun &run, const CarrierMask &mask, Random &random,
                BoundaryCheck *boundary, bool csma = false, int run_number = 0) {
  StationSetup setup[kStations];
  for (int s = 0; s < kStations; ++s) {
    setup[s] = base_setup(s, config, mask);
    if (!csma) setup[s].access_region = (1u << 31) | (2u << 12) | (uint32_t(kTdmaLink) << 16);
  }
  for (int s = 0; s < kStations; ++s) bench.set_reset(s, false);
  bench.run(3);
  for (int s = 0; s < kStations; ++s) {
    bench.setup(s, setup[s]);
    if (csma) bench.write_ok(s, kRegRespWait, kCsmaRespWait);
    if (boundary && setup[s].commit_mask) boundary->mask_commit(s, setup[s].map, mask);
  }
  std::fprintf(stderr, "  band %s, %s, %zu used carriers\n", run.band == Band::mhz50 ? "50 MHz" : "30 MHz",
               notch_name(run.notches), used_carriers(mask).size());

  for (size_t f = 0; f < run.frames.size(); ++f) {
    const FrameSetting &setting = run.frames[f];
    const std::string what = "frame " + std::to_string(f) + " (" + setting_text(setting) + ")";
    const ToneMap map = frame_map(random, setting, mask);
    for (int s = 0; s < kStations; ++s) {
      if (setting.robo != Robo::off) {
        setup[s].robo_gi = setting.gi;
        bench.write_ok(s, kRegRoboGi, uint32_t(setting.gi));
        if (boundary) boundary->robo_gi(s, setting.gi);
      } else {
        commit_map(bench, s, kMapSlot, map, mask);
        if (boundary) boundary->tables(s, map, mask);
      }
      setup[s].map = map;
    }
    HostFrame frame = mode_frame(random, 0x40 + int(f), setting, kStationNumber[kStationB]);
    if (csma) {
      frame.descriptor[0] |= (uint32_t(int(f) + run_number) % 4) << 24 | 1u << 26;
    } else {
      frame.descriptor[0] |= 1u << 27;
      frame.descriptor[1] |= uint32_t(kTdmaLink) << 8;
    }

    // Pad carriers of the last symbol, from the model
    const TxResult model = model_ppdu(frame, kStationNumber[kStationA], setup[kStationA]);
    const Loading loading = setting.robo == Robo::off ? payload_loading(map, mask) : qpsk_loading(mask);
    const long pad = long(model.fc.symbols) * loading.total - long(model.payload_item.size());
    std::fprintf(stderr, "  %s: %ld pad bits in the last symbol\n", what.c_str(), pad);
    if (setting.pad >= 0) {
      bench.check((pad > 0) == (setting.pad > 0), what + ": " + std::to_string(pad) + " pad bits, the case needs " +
                                                      (setting.pad > 0 ? "some" : "none"));
    }
    if (csma) {
      send_csma(bench, setup, frame, what);
    } else {
      send_exact(bench, setup, frame, what);
    }
  }
  check_drained(bench);
}

// CORNER CASES

// 1: ROBO copies across many notches in each ROBO mode.
// 2: the last symbol padded with PN fill, then a mask of exactly 1,088 used
//    carriers whose QPSK frames at rate 1/2 fill their last symbol.
// 3: one loaded carrier, a 136-octet PB over about a hundred symbols.
PlanRun corner_run(int corner, Random &random, CarrierMask &mask) {
  PlanRun run;
  FrameSetting s;
  if (corner == 1) {
    run.notches = kNotchesMany;
    for (int robo = 1; robo <= 3; ++robo) {
      s.robo = Robo(robo);
      s.notches = kNotchesMany;
      run.frames.push_back(s);
    }
    mask = run_mask(random, run.band, run.notches);
  } else if (corner == 2) {
    s.map = 1;
    s.rate = CodeRate::r16_21;
    s.pad = 1;
    run.frames.push_back(s);
    s.rate = CodeRate::half;
    s.pbs = 2;
    s.pad = 0;
    run.frames.push_back(s);
    mask = exact_mask(random);
    run.notches = 1;
  } else {
    s.map = kSingleMap;
    s.rate = CodeRate::r8_9;
    run.frames.push_back(s);
    mask = CarrierMask{};
  }
  return run;
}

}  // namespace

int main(int argc, char **argv) {
  const std::string name = test_name(argc, argv, kDefaultTest);
  BenchConfig config;
  config.mains_period = 150000;
  config.max_cycles = plusarg(argc, argv, "max_cycles", 1500000);
  const int index = int(plusarg(argc, argv, "run", 1));

  // The runs of this test: plan runs without the top mode, with it, with
  // CSMA access, the whole product, a sample of it, or a corner case.
  // top_modes_single runs a run of the whole product when given +full=K.
  const long full_run = name == "top_modes_single" ? plusarg(argc, argv, "full", 0) : 0;
  const bool product = name == "top_modes_full" || name == "top_modes_sample" || full_run > 0;
  const Plan plan = product ? full_plan() : pairwise_plan(kPlanSeed);
  std::vector<int> runs;
  if (name == "top_modes_full") {
    for (size_t r = 0; r < plan.runs.size(); ++r) runs.push_back(int(r));
  } else if (name == "top_modes_sample") {
    runs = sample_runs(kSampleSeed, kSampleRuns);
  } else if (full_run > 0 && full_run <= long(plan.runs.size())) {
    runs.push_back(int(full_run - 1));
  } else if (name == "top_modes" || name == "top_modes_top") {
    runs = plan_runs(plan, name == "top_modes_top");
  } else if (name == "top_modes_csma") {
    runs.assign(std::begin(kCsmaRuns), std::end(kCsmaRuns));
  }
  if (plusarg(argc, argv, "list", 0)) {
    std::fprintf(stderr, "%s: %zu runs\n", name.c_str(), runs.size());
    for (int r : runs) print_run(plan, r);
    return 0;
  }

  if (name.rfind("top_errors", 0) == 0) return error_test(argc, argv, name, config);

  // A beacon period of 8,000,000 cycles holds every plan run, so no frame
  // waits for the next period because its air time passes the end of this
  // one. Frames of the whole product run to 24,500,000 cycles, so it takes
  // a line period near the longest that LINE_CFG holds.
  config.mains_period = product ? 4000000 : 1000000;

  // The run's place in the plan, and the number that seeds its mask and map.
  // A run of the whole product takes its seed from its number there, so a
  // sample or single-carrier run is the same as in top_modes_full.
  const int slot = full_run > 0 ? 1 : index;
  const int run = slot >= 1 && slot <= int(runs.size()) ? runs[size_t(slot - 1)] : -1;
  const int seed_index = product && run >= 0 ? run + 1 : index;

  // The watchdog grows with the run's air time, for the long frames of the
  // full product, and with its frames under CSMA, where each one also waits
  // for its priority slots, back-off, SACK and records
  if (run >= 0) {
    long samples = 0;
    for (const FrameSetting &s : plan.runs[size_t(run)].frames) samples += planned_samples(s);
    config.max_cycles = std::max(config.max_cycles, 1000000 + 6 * samples);
    if (name == "top_modes_csma") config.max_cycles += kCsmaFrameCycles * long(plan.runs[size_t(run)].frames.size());
  }

  Bench bench(argc, argv, name.c_str(), config);
  std::unique_ptr<BoundaryCheck> boundary;
  if (plusarg(argc, argv, "boundary", 0)) {
    boundary.reset(new BoundaryCheck(bench, 3, plusarg(argc, argv, "sync_model", 0) != 0));
  }
  try {
    Random random(bench.seed * 1000 + uint64_t(seed_index));
    bench.run(8);
    if (name == "top_modes_corners" || (name == "top_modes_single" && full_run == 0)) {
      CarrierMask mask;
      const PlanRun corner = corner_run(index, random, mask);
      run_frames(bench, config, corner, mask, random, boundary.get());
    } else if (run >= 0) {
      print_run(plan, run);
      const PlanRun &frames = plan.runs[size_t(run)];
      const CarrierMask mask = run_mask(random, frames.band, frames.notches);
      run_frames(bench, config, frames, mask, random, boundary.get(), name == "top_modes_csma", index);
    } else {
      bench.fail("no run " + std::to_string(full_run > 0 ? full_run : index) + " in the " +
                 std::to_string(full_run > 0 ? plan.runs.size() : runs.size()) + " runs of " + name);
    }
  } catch (const Failure &) {
  }
  if (boundary && plusarg(argc, argv, "sync_model", 0)) print_detections(boundary->sync_model(kStationB));
  if (boundary) boundary->report();
  return bench.finish();
}
