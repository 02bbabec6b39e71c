// Host stalls, refused, rejected and aborted frames on the two-station loopback.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "backoff_ref.h"
#include "boundary.h"
#include "loopback.h"
#include "mode_bench.h"

using namespace nks;
using namespace nks::top;

namespace nks::modes {

namespace {

constexpr int kBodySlots = 4;        // RX body buffer, in PBs
constexpr int kStatusDepth = 32;     // RX status FIFO, in records
constexpr uint32_t kFcMissed = 1u << 6;
constexpr int kCommitDelay = 2000;   // samples after the preamble at B's ADC
constexpr long kCommitWait = 400000; // TM_COMMIT polled for this long

struct Link {
  StationSetup setup[kStations];
};

// Both stations on the 30 MHz band with `map` in logical map 1.
Link start_link(Bench &bench, const BenchConfig &config, const ToneMap &map) {
  Link link;
  for (int s = 0; s < kStations; ++s) link.setup[s] = base_setup(s, config, CarrierMask{});
  for (int s = 0; s < kStations; ++s) bench.set_reset(s, false);
  bench.run(3);
  for (int s = 0; s < kStations; ++s) {
    bench.setup(s, link.setup[s]);
    commit_map(bench, s, kMapSlot, map, CarrierMask{});
    link.setup[s].map = map;
  }
  return link;
}

FrameSetting small_frame(int pbs) {
  FrameSetting s;
  s.size = PbSize::small;
  s.rate = CodeRate::r8_9;
  s.map = 4;  // 64-QAM
  s.gi = 756;
  s.pbs = pbs;
  return s;
}

HostFrame frame_with(Random &random, int tag, int pbs, bool response, int destination) {
  HostFrame frame = mode_frame(random, tag, small_frame(pbs), destination);
  frame.descriptor[0] |= uint32_t(response) << 26;
  return frame;
}

int tag_of(const HostFrame &frame) { return int(frame.descriptor[0] & 0xff); }

long body_words(const HostFrame &frame) {
  long words = 0;
  for (const auto &body : frame.bodies) words += long(body.size());
  return words;
}

// Station A's TX PB stream must have taken exactly `expected` words by now,
// and take no more in the next 4,000 cycles.
void check_bodies_taken(Bench &bench, long expected, const std::string &what) {
  bench.run_until([&] { return bench.tx[kStationA].body_beats >= expected; }, 4000);
  bench.run(4000);
  bench.check(bench.tx[kStationA].body_beats == expected,
              what + ": station A took " + std::to_string(bench.tx[kStationA].body_beats) + " body words, expected " +
                  std::to_string(expected));
}

uint32_t tx_word0(int tag, TxResultCode result, bool response_seen) {
  return kRecordTxStatus | (uint32_t(tag) << 8) | (uint32_t(result) << 16) | (uint32_t(response_seen) << 18);
}

// The sender's TX status, after any SACK FC records that it heard.
RxRecord tx_status(Bench &bench, int station, const std::string &what) {
  for (;;) {
    const RxRecord record = next_record(bench, station, what + " TX status");
    if ((record.words[0] & 0xf) == kRecordTxStatus) return record;
  }
}

void expect_tx_status(Bench &bench, int station, int tag, TxResultCode result, bool response_seen, uint32_t sack,
                      const std::string &what) {
  const RxRecord record = tx_status(bench, station, what);
  const std::vector<uint32_t> expected = {tx_word0(tag, result, response_seen), sack};
  bench.check(record.words == expected,
              what + ": TX status " + words_text(record.words) + ", expected " + words_text(expected));
}

// Waits for `count` PB packets of station `station` and returns them.
std::vector<RxPacket> packets_of(Bench &bench, int station, int count, const std::string &what) {
  auto &queue = bench.rx[station].packets;
  if (!bench.run_until([&] { return heartbeat(bench) || int(queue.size()) >= count; }, kRecordWait)) {
    bench.fail(what + ": " + std::to_string(queue.size()) + " of " + std::to_string(count) + " PB packets");
  }
  std::vector<RxPacket> packets(queue.begin(), queue.begin() + count);
  queue.erase(queue.begin(), queue.begin() + count);
  return packets;
}

rx::PbResult result_of(const RxPacket &packet) { return rx::PbResult((packet.status >> 13) & 3); }

// Waits out a SACK burst so that it is not taken for the next PPDU.
void drop_bursts(Bench &bench, int station) {
  bench.run(4 * 4096);
  bench.bursts[station].clear();
}

// RX BACKPRESSURE

// B's host takes nothing from m_axis_rxfc and m_axis_rxpb while a frame of
// `pbs` PBs arrives. The back-end model, told of no host read, gives the PBs
// that keep a body. The rest are dropped, the SACK reports them as not
// received, and A's TX status shows them. Sent again with the host reading,
// every PB is exact.
void backpressure(Bench &bench, const BenchConfig &config, int pbs) {
  const Link link = start_link(bench, config, uniform_map(ToneCode::qam64, CodeRate::r8_9, 756));
  Random &random = bench.random;
  const HostFrame frame = frame_with(random, 0x31, pbs, true, kStationNumber[kStationB]);
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], link.setup[kStationA]);

  // Expected drops from the back-end model
  rx::BackEnd back;
  const Loading loading = payload_loading(link.setup[kStationB].map, CarrierMask{});
  const rx::MapInfo info{kMapSlot, loading.total, int(used_carriers(CarrierMask{}).size())};
  back.fc_done(0, model.fc_block, info, link.setup[kStationB].iteration_limit);
  uint32_t kept = 0;
  for (int p = 0; p < pbs; ++p) {
    const Bits sent = scramble(crc32_append(bits_from_words(frame.bodies[size_t(p)], 132)));
    back.pb_stream(0, p, sent);
    const rx::BackEnd::Record record = back.pb_done(0, p, false, 1, 0);
    if (!record.body.empty()) kept |= 1u << p;
  }
  std::fprintf(stderr, "  %d PBs, the model keeps bodies %s\n", pbs, hex(kept).c_str());
  bench.check(kept == (1u << kBodySlots) - 1, "back-end model kept " + hex(kept) + ", the body buffer holds 4 PBs");

  bench.rx[kStationB].ready = 0.0;
  bench.tx[kStationA].push(frame);
  check_ppdu(bench, kStationA, model, "stalled frame");
  expect_tx_status(bench, kStationA, tag_of(frame), TxResultCode::sent, true, kept, "stalled frame");
  drop_bursts(bench, kStationB);
  bench.check(bench.rx[kStationB].packets.empty(), "a PB packet left station B while its host stalled");

  bench.rx[kStationB].ready = 1.0;
  const RxRecord fc = next_record(bench, kStationB, "stalled frame FC record");
  bench.check(fc.words == fc_record(model.fc, true), "stalled frame: FC record " + words_text(fc.words));
  const std::vector<RxPacket> packets = packets_of(bench, kStationB, pbs, "stalled frame");
  for (int p = 0; p < pbs; ++p) {
    const RxPacket &packet = packets[size_t(p)];
    const bool has_body = (kept >> p) & 1;
    const std::string pb = "stalled frame PB " + std::to_string(p);
    bench.check((packet.status & 0x1fff) == (status_low(tag_of(frame), p, rx::PbResult::pass) & 0x1fff),
                pb + ": status " + hex(packet.status) + " names another frame or index");
    if (has_body) {
      bench.check(result_of(packet) == rx::PbResult::pass && packet.body == frame.bodies[size_t(p)],
                  pb + ": expected a pass with its body, status " + hex(packet.status));
    } else {
      bench.check(result_of(packet) == rx::PbResult::dropped && packet.body.empty() && ((packet.status >> 15) & 0x1f) == 0,
                  pb + ": expected a dropped record without a body, status " + hex(packet.status));
    }
  }
  const uint32_t dropped = bench.read_ok(kStationB, kRegDroppedCount);
  bench.check(dropped == uint32_t(pbs - kBodySlots), "DROPPED_COUNT reads " + std::to_string(dropped));

  // The dropped PBs again, with the host reading
  HostFrame again = frame_with(random, 0x32, pbs - kBodySlots, true, kStationNumber[kStationB]);
  for (int p = kBodySlots; p < pbs; ++p) again.bodies[size_t(p - kBodySlots)] = frame.bodies[size_t(p)];
  const TxResult model_again = model_ppdu(again, kStationNumber[kStationA], link.setup[kStationA]);
  bench.tx[kStationA].push(again);
  check_ppdu(bench, kStationA, model_again, "frame sent again");
  const RxRecord fc_again = next_record(bench, kStationB, "frame sent again FC record");
  bench.check(fc_again.words == fc_record(model_again.fc, true), "frame sent again: FC record " + words_text(fc_again.words));
  const std::vector<RxPacket> received = packets_of(bench, kStationB, pbs - kBodySlots, "frame sent again");
  for (size_t p = 0; p < received.size(); ++p) {
    bench.check(result_of(received[p]) == rx::PbResult::pass && received[p].body == again.bodies[p],
                "frame sent again PB " + std::to_string(p) + ": status " + hex(received[p].status));
  }
  const int rest = pbs - kBodySlots;
  expect_tx_status(bench, kStationA, tag_of(again), TxResultCode::sent, true, rest >= 32 ? ~0u : (1u << rest) - 1,
                   "frame sent again");
  drop_bursts(bench, kStationB);
  check_drained(bench);
}

// REFUSED AT ADMISSION

// Seeds for both stations' LFSRs whose first draws at priority 0 and BPC 0
// put station A `apart` slots ahead of station B, and whose second draw of B,
// from the window of BPC 1, is at most 2 to keep the run short.
void seed_draws(Bench &bench, int apart, int draws[kStations]) {
  uint32_t seed[kStations] = {uint32_t(0x2468 + bench.seed), 0x1357};
  int again = 0;
  for (;;) {
    for (int s = 0; s < kStations; ++s) {
      BackoffDraw draw;
      draw.seed(seed[s]);
      draws[s] = draw.draw(default_window(0, 0));
      if (s == kStationB) again = draw.draw(default_window(0, 1));
    }
    if (draws[kStationB] - draws[kStationA] == apart && again <= 2) break;
    // The next draw takes bits of the last, so both seeds move
    if (++seed[kStationB] > 0xffff) {
      seed[kStationB] = 1;
      if (++seed[kStationA] > 0xffff) bench.fail("no seeds give draws " + std::to_string(apart) + " apart");
    }
  }
  for (int s = 0; s < kStations; ++s) bench.write_ok(s, kRegLfsrSeed, seed[s]);
  std::fprintf(stderr, "  seeds %#x and %#x: draws %d and %d, then %d for B\n", seed[kStationA], seed[kStationB],
               draws[kStationA], draws[kStationB], again);
}

// B's host stalls while a frame of `pbs` PBs is admitted and its records
// wait. A second frame of as many PBs does not fit the status FIFO, so B
// refuses it: an FC record with the missed bit, MISSED_COUNT 1 and no PB
// packet. B queues a frame of its own in the same cycle as A's second
// descriptor, at the same priority, and draws the larger back-off, so its
// count is still running when the refused frame arrives. B defers, which at
// BPC 0 passes the deferral limit, and must not go on air before the refused
// PPDU and CIFS have passed at its ADC, although no PB of it is decoded.
void refused(Bench &bench, const BenchConfig &config, int pbs) {
  const Link link = start_link(bench, config, uniform_map(ToneCode::qam64, CodeRate::r8_9, 756));
  Random &random = bench.random;
  bench.check(2 * pbs > kStatusDepth && pbs <= kStatusDepth, "the two frames must overflow the status FIFO");
  const long cifs = long(bench.read_ok(kStationB, kRegCifs));

  bench.rx[kStationB].ready = 0.0;
  const HostFrame first = frame_with(random, 0x41, pbs, false, kStationNumber[kStationB]);
  const TxResult first_model = model_ppdu(first, kStationNumber[kStationA], link.setup[kStationA]);
  bench.tx[kStationA].push(first);
  check_ppdu(bench, kStationA, first_model, "admitted frame");
  expect_tx_status(bench, kStationA, tag_of(first), TxResultCode::sent, false, 0, "admitted frame");

  // Both stations idle for more than CIFS, then both descriptors in one cycle
  bench.run(cifs + 10000);
  int draws[kStations];
  seed_draws(bench, 3, draws);
  const HostFrame second = frame_with(random, 0x42, pbs, false, kStationNumber[kStationB]);
  const TxResult second_model = model_ppdu(second, kStationNumber[kStationA], link.setup[kStationA]);
  const HostFrame reply = frame_with(random, 0x43, 1, false, kStationNumber[kStationA]);
  const TxResult reply_model = model_ppdu(reply, kStationNumber[kStationB], link.setup[kStationB]);
  bench.tx[kStationA].push(second);
  bench.tx[kStationB].push(reply);
  if (!bench.run_until([&] { return heartbeat(bench) || bench.pins[kStationA].afe_tx_en() ||
                                    bench.pins[kStationB].afe_tx_en(); }, kFrameWait)) {
    bench.fail("refused frame: neither station went on air");
  }
  bench.check(bench.pins[kStationA].afe_tx_en() && !bench.pins[kStationB].afe_tx_en(),
              "station B, whose draw was larger, went on air first");
  const long second_start = bench.now();
  check_ppdu(bench, kStationA, second_model, "refused frame");
  const long second_end_at_b = second_start + long(second_model.dac.size()) * kCyclesPerSample +
                               long(config.channel.latency) * kCyclesPerSample;
  expect_tx_status(bench, kStationA, tag_of(second), TxResultCode::sent, false, 0, "refused frame");

  // B deferred in back-off: at BPC 0 the deferral limit is 0, so BPC 1, no count
  const BackoffState deferred = backoff_state(bench.read_ok(kStationB, kRegBackoffState));
  std::fprintf(stderr, "  B's priority 0 after the deferral: BPC %d, deferral %d, count %d%s\n", deferred.bpc,
               deferred.deferral, deferred.count, deferred.held ? " held" : "");
  bench.check(deferred.bpc == 1 && deferred.deferral == 0 && !deferred.held,
              "station B's BACKOFF_STATE[0] after the deferral: BPC " + std::to_string(deferred.bpc) + ", deferral " +
                  std::to_string(deferred.deferral) + (deferred.held ? ", a count held" : "") +
                  ", expected BPC 1, deferral 0 and no count");

  if (!bench.run_until([&] { return heartbeat(bench) || bench.pins[kStationB].afe_tx_en(); }, kFrameWait)) {
    bench.fail("station B never sent its queued frame");
  }
  const long reply_start = bench.now();
  std::fprintf(stderr, "  B's frame rose %ld cycles after A's refused PPDU ended at B\n", reply_start - second_end_at_b);
  bench.check(reply_start > second_end_at_b + cifs,
              "station B went on air " + std::to_string(reply_start - second_end_at_b) +
                  " cycles after A's refused PPDU ended at its ADC, before CIFS (" + std::to_string(cifs) + ")");
  check_ppdu(bench, kStationB, reply_model, "B's frame");
  const RxRecord reply_fc = next_record(bench, kStationA, "B's frame FC record");
  bench.check(reply_fc.words == fc_record(reply_model.fc, true), "B's frame: FC record " + words_text(reply_fc.words));
  const std::vector<RxPacket> reply_packets = packets_of(bench, kStationA, 1, "B's frame");
  bench.check(result_of(reply_packets[0]) == rx::PbResult::pass && reply_packets[0].body == reply.bodies[0],
              "B's frame PB 0: status " + hex(reply_packets[0].status));

  // B's host reads everything: the first frame's PBs, the refused FC, no PB
  // of it. The record merge alternates its sources, so B's own TX status may
  // come between the two FC records.
  bench.rx[kStationB].ready = 1.0;
  std::vector<RxRecord> fcs;
  std::vector<RxRecord> statuses;
  for (int r = 0; r < 3; ++r) {
    const RxRecord record = next_record(bench, kStationB, "station B record " + std::to_string(r));
    ((record.words[0] & 0xf) == kRecordTxStatus ? statuses : fcs).push_back(record);
  }
  bench.check(fcs.size() == 2 && statuses.size() == 1,
              "station B gave " + std::to_string(fcs.size()) + " FC records and " + std::to_string(statuses.size()) +
                  " TX status records, expected 2 and 1");
  if (fcs.size() == 2 && statuses.size() == 1) {
    bench.check(fcs[0].words == fc_record(first_model.fc, true), "admitted frame: FC record " + words_text(fcs[0].words));
    // The model's FC fields, passed, not admitted and missed
    std::vector<uint32_t> refused_record = fc_record(second_model.fc, false);
    refused_record[0] |= kFcMissed;
    bench.check(fcs[1].words == refused_record, "refused frame: FC record " + words_text(fcs[1].words) +
                                                    ", expected " + words_text(refused_record));
    const std::vector<uint32_t> status = {tx_word0(tag_of(reply), TxResultCode::sent, false), 0};
    bench.check(statuses[0].words == status, "B's frame: TX status " + words_text(statuses[0].words) + ", expected " +
                                                 words_text(status));
  }
  const std::vector<RxPacket> packets = packets_of(bench, kStationB, pbs, "admitted frame");
  for (int p = 0; p < pbs; ++p) {
    const RxPacket &packet = packets[size_t(p)];
    const rx::PbResult expected = p < kBodySlots ? rx::PbResult::pass : rx::PbResult::dropped;
    bench.check((packet.status & 0x7fff) == status_low(tag_of(first), p, expected),
                "admitted frame PB " + std::to_string(p) + ": status " + hex(packet.status));
  }
  bench.run(20000);
  bench.check(bench.rx[kStationB].packets.empty(), "station B sent a PB packet of the refused frame");
  const uint32_t missed = bench.read_ok(kStationB, kRegMissedCount);
  bench.check(missed == 1, "MISSED_COUNT reads " + std::to_string(missed));
  // The refused frame's symbols are discarded as refused, not as orphans
  const uint32_t orphans = bench.read_ok(kStationB, kRegOrphanCount);
  bench.check(orphans == 0, "ORPHAN_COUNT reads " + std::to_string(orphans));

  // The link still carries a frame exact
  const HostFrame last = frame_with(random, 0x44, 2, false, kStationNumber[kStationB]);
  send_exact(bench, link.setup, last, "frame after the refusal");
  check_drained(bench);
}

// LOST PRIORITY ROUND

// B queues a frame at priority 0 as A's PPDU starts, so A's preamble reaches
// B in its listening slot. B takes it for a PRS, loses the round and receives
// nothing of the frame (receive chapter). A detection without frame
// information does not end the lost round, so B waits for EIFS of idle
// medium and must not go on air before A's PPDU has ended at its ADC. B's
// EIFS is set to `eifs` cycles, longer than A's frame. That B keeps no record
// of A's frame shows that the preamble was taken for a PRS.
void lost_round(Bench &bench, const BenchConfig &config, int pbs, long eifs) {
  const Link link = start_link(bench, config, uniform_map(ToneCode::qam64, CodeRate::r8_9, 756));
  Random &random = bench.random;
  bench.write_ok(kStationB, kRegEifs, uint32_t(eifs));
  const HostFrame frame = frame_with(random, 0x71, pbs, false, kStationNumber[kStationB]);
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], link.setup[kStationA]);
  const HostFrame reply = frame_with(random, 0x72, 1, false, kStationNumber[kStationA]);
  const TxResult reply_model = model_ppdu(reply, kStationNumber[kStationB], link.setup[kStationB]);
  const long frame_cycles = long(model.dac.size()) * kCyclesPerSample;
  bench.check(frame_cycles < eifs, "A's frame of " + std::to_string(frame_cycles) + " cycles is not shorter than EIFS");

  bench.tx[kStationA].push(frame);
  if (!bench.run_until([&] { return heartbeat(bench) || bench.pins[kStationA].afe_tx_en(); }, kFrameWait)) {
    bench.fail("no PPDU from station A");
  }
  const long start = bench.now();
  bench.tx[kStationB].push(reply);
  check_ppdu(bench, kStationA, model, "A's frame");
  const long end_at_b = start + frame_cycles + long(config.channel.latency) * kCyclesPerSample;
  expect_tx_status(bench, kStationA, tag_of(frame), TxResultCode::sent, false, 0, "A's frame");

  if (!bench.run_until([&] { return heartbeat(bench) || bench.pins[kStationB].afe_tx_en(); }, eifs + kFrameWait)) {
    bench.fail("station B never sent its queued frame");
  }
  const long reply_start = bench.now();
  std::fprintf(stderr, "  B's frame rose %ld cycles after A's PPDU ended at B\n", reply_start - end_at_b);
  bench.check(reply_start > end_at_b, "station B went on air " + std::to_string(end_at_b - reply_start) +
                                          " cycles before A's PPDU ended at its ADC");
  check_ppdu(bench, kStationB, reply_model, "B's frame");
  const RxRecord reply_fc = next_record(bench, kStationA, "B's frame FC record");
  bench.check(reply_fc.words == fc_record(reply_model.fc, true), "B's frame: FC record " + words_text(reply_fc.words));
  const std::vector<RxPacket> reply_packets = packets_of(bench, kStationA, 1, "B's frame");
  bench.check(result_of(reply_packets[0]) == rx::PbResult::pass && reply_packets[0].body == reply.bodies[0],
              "B's frame PB 0: status " + hex(reply_packets[0].status));
  // B's first record is its own TX status: a record of A's frame ahead of it
  // would show that the preamble was not taken for a PRS
  const RxRecord first = next_record(bench, kStationB, "B's TX status");
  const std::vector<uint32_t> status = {tx_word0(tag_of(reply), TxResultCode::sent, false), 0};
  bench.check(first.words == status, "station B's first record " + words_text(first.words) + ", expected its TX " +
                                         "status " + words_text(status));

  // B kept nothing of A's frame, which shows that its preamble was taken for
  // a PRS. Then the link carries a frame exact.
  bench.run(20000);
  std::fprintf(stderr, "  station B holds %zu records and %zu PB packets of A's frame\n",
               bench.rx[kStationB].records.size(), bench.rx[kStationB].packets.size());
  bench.check(bench.rx[kStationB].records.empty() && bench.rx[kStationB].packets.empty(),
              "station B received A's frame, so its preamble was not taken for a PRS in B's listening slot");
  const HostFrame last = frame_with(random, 0x73, 2, false, kStationNumber[kStationB]);
  send_exact(bench, link.setup, last, "frame after the lost round");
  check_drained(bench);
}

// REJECTED AND ABORTED FRAMES

// A descriptor with 40 PBs, one whose frame would need more than 4,095
// symbols, and a queued frame aborted while another is on air. Each one's
// bodies are taken, each gets its TX status, and the next frame is exact.
void rejected(Bench &bench, const BenchConfig &config) {
  Link link = start_link(bench, config, uniform_map(ToneCode::qam64, CodeRate::r8_9, 756));
  Random &random = bench.random;

  // Too many PBs: rejected without sizing
  HostFrame many = frame_with(random, 0x51, 40, false, kStationNumber[kStationB]);
  bench.tx[kStationA].push(many);
  expect_tx_status(bench, kStationA, 0x51, TxResultCode::rejected, false, 0, "40-PB descriptor");
  bench.check(bench.bursts[kStationA].empty() && !bench.pins[kStationA].afe_tx_en(), "the 40-PB frame went on air");
  long taken = body_words(many);
  check_bodies_taken(bench, taken, "40-PB descriptor");

  // Oversize: one loaded BPSK carrier in logical map 2
  ToneMap single = uniform_map(ToneCode::unloaded, CodeRate::half, 756);
  single.code[size_t(kFirstCarrier + 100)] = uint8_t(ToneCode::bpsk);
  commit_map(bench, kStationA, 2, single, CarrierMask{});
  HostFrame oversize = frame_with(random, 0x52, 2, false, kStationNumber[kStationB]);
  oversize.descriptor[0] = (oversize.descriptor[0] & ~(0xfu << 14)) | (2u << 14);
  bench.tx[kStationA].push(oversize);
  expect_tx_status(bench, kStationA, 0x52, TxResultCode::rejected, false, 0, "frame of more than 4,095 symbols");
  taken += body_words(oversize);
  check_bodies_taken(bench, taken, "frame of more than 4,095 symbols");

  // Aborted: the second of two frames, while the first is on air
  const HostFrame on_air = frame_with(random, 0x53, 8, false, kStationNumber[kStationB]);
  const HostFrame victim = frame_with(random, 0x54, 3, false, kStationNumber[kStationB]);
  const TxResult on_air_model = model_ppdu(on_air, kStationNumber[kStationA], link.setup[kStationA]);
  bench.tx[kStationA].push(on_air);
  bench.tx[kStationA].push(victim);
  if (!bench.run_until([&] { return heartbeat(bench) || bench.pins[kStationA].afe_tx_en(); }, kFrameWait)) {
    bench.fail("no PPDU for the frame ahead of the aborted one");
  }
  bench.write_ok(kStationA, kRegTxAbort, 0x54);
  check_ppdu(bench, kStationA, on_air_model, "frame ahead of the aborted one");
  const RxRecord fc = next_record(bench, kStationB, "frame ahead FC record");
  bench.check(fc.words == fc_record(on_air_model.fc, true), "frame ahead: FC record " + words_text(fc.words));
  const std::vector<RxPacket> packets = packets_of(bench, kStationB, 8, "frame ahead");
  for (int p = 0; p < 8; ++p) {
    bench.check(result_of(packets[size_t(p)]) == rx::PbResult::pass && packets[size_t(p)].body == on_air.bodies[size_t(p)],
                "frame ahead PB " + std::to_string(p) + ": status " + hex(packets[size_t(p)].status));
  }
  expect_tx_status(bench, kStationA, 0x53, TxResultCode::sent, false, 0, "frame ahead");
  expect_tx_status(bench, kStationA, 0x54, TxResultCode::aborted, false, 0, "aborted frame");

  // Every body was taken, and the next frame is exact
  taken += body_words(on_air) + body_words(victim);
  check_bodies_taken(bench, taken, "aborted frame");
  const HostFrame next = frame_with(random, 0x55, 3, false, kStationNumber[kStationB]);
  send_exact(bench, link.setup, next, "frame after the rejections");
  check_drained(bench);
}

// STALLS IN THE TX STREAMS

// One frame of 3 PBs for each stall point from `first`, `count` of them:
// before each descriptor word, and before the first, second, middle and last
// word of each body. Both TX
// streams hold tvalid low for `stall` cycles from that point, and every frame
// must come out exact with a sent status.
void stalls(Bench &bench, const BenchConfig &config, long stall, int first, int count) {
  const Link link = start_link(bench, config, uniform_map(ToneCode::qam64, CodeRate::r8_9, 756));
  Random &random = bench.random;
  struct Point {
    bool descriptor;
    long beat;
  };
  std::vector<Point> points = {{true, 0}, {true, 1}, {true, 2}};
  for (long pb = 0; pb < 3; ++pb) {
    for (long word : {0L, 1L, 16L, 32L}) points.push_back({false, 33 * pb + word});
  }
  const size_t last = std::min(points.size(), size_t(first + count));
  for (size_t k = size_t(first); k < last; ++k) {
    const Point &point = points[k];
    const std::string what = std::string("stall before ") + (point.descriptor ? "descriptor" : "body") + " word " +
                             std::to_string(point.beat);
    const HostFrame frame = frame_with(random, 0x60 + int(k), 3, false, kStationNumber[kStationB]);
    const long base = point.descriptor ? bench.tx[kStationA].descriptor_beats : bench.tx[kStationA].body_beats;
    const TxResult model = model_ppdu(frame, kStationNumber[kStationA], link.setup[kStationA]);
    bench.tx[kStationA].push(frame);
    const bool reached = bench.run_until(
        [&] {
          const long beats = point.descriptor ? bench.tx[kStationA].descriptor_beats : bench.tx[kStationA].body_beats;
          return beats >= base + point.beat;
        },
        kFrameWait);
    if (!reached) bench.fail(what + ": the stream never reached the point");
    bench.tx[kStationA].gap = 1.0;
    const bool on_air = bench.pins[kStationA].afe_tx_en() != 0;
    bench.run(stall);
    bench.tx[kStationA].gap = 0.0;
    std::fprintf(stderr, "  %s, %s\n", what.c_str(), on_air ? "frame on air" : "frame not yet on air");

    check_ppdu(bench, kStationA, model, what);
    const RxRecord fc = next_record(bench, kStationB, what + " FC record");
    bench.check(fc.words == fc_record(model.fc, true), what + ": FC record " + words_text(fc.words));
    const std::vector<RxPacket> packets = packets_of(bench, kStationB, 3, what);
    for (int p = 0; p < 3; ++p) {
      bench.check(result_of(packets[size_t(p)]) == rx::PbResult::pass && packets[size_t(p)].body == frame.bodies[size_t(p)],
                  what + " PB " + std::to_string(p) + ": status " + hex(packets[size_t(p)].status));
    }
    expect_tx_status(bench, kStationA, tag_of(frame), TxResultCode::sent, false, 0, what);
  }
  check_drained(bench);
}

// RECORDS AGAINST THE MODELS

// The receive units of B against the models, with the cycles at which B's
// FFT takes the last sample of a preamble block and the first of the FC
// block after it, and at which each payload block's last row leaves the
// demapper.
class RecordTap : public BoundaryCheck {
 public:
  RecordTap(Bench &bench, bool synchronizer) : BoundaryCheck(bench, 1u << kStationB, synchronizer), bench_(bench) {}

  void fft_in(int station, Cint sample, bool last, int exponent, const SymFields &sym) override {
    if (station == kStationB && sym.kind == 0 && last) {
      preamble_in = bench_.now();
      fc_in = -1;
    }
    if (station == kStationB && sym.kind == 1 && fc_in < 0 && preamble_in >= 0) fc_in = bench_.now();
    BoundaryCheck::fft_in(station, sample, last, exponent, sym);
  }

  void done(int station, int frame_id, int pb_idx, bool is_fc, bool fail, int iterations, int mean_llr) override {
    if (station == kStationB && !is_fc) done_iterations.push_back(iterations);
    BoundaryCheck::done(station, frame_id, pb_idx, is_fc, fail, iterations, mean_llr);
  }

  void row(int station, const RowFields &row) override {
    if (station == kStationB && !row.is_fc && row.last) {
      ++payload_blocks;
      last_payload_row = bench_.now();
    }
    BoundaryCheck::row(station, row);
  }

  long preamble_in = -1;
  long fc_in = -1;
  long payload_blocks = 0;
  long last_payload_row = -1;
  std::vector<int> done_iterations;  // B's payload done tokens, in order

 private:
  Bench &bench_;
};

// RMS of a QPSK frame's payload in full-scale units, to scale the bursts.
double payload_rms(const BenchConfig &config) {
  Random random(7);
  StationSetup setup = base_setup(kStationA, config, CarrierMask{});
  const HostFrame frame = mode_frame(random, 1, small_frame(4), kStationNumber[kStationB]);
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], setup);
  double power = 0;
  size_t count = 0;
  for (size_t n = kPreambleLength; n < model.dac.size(); ++n, ++count) power += double(model.dac[n]) * model.dac[n];
  return std::sqrt(power / double(count)) / 2048.0;
}

// B's records of a frame as the back-end model gives them from the decoder
// model's verdicts on B's own rows, from `first` on in done order. With
// `host_reads` the host takes every record at once, so slots free as they
// are written. Otherwise nothing is taken and the body buffer fills.
std::vector<rx::BackEnd::Record> model_records(Bench &bench, const RecordTap &tap, size_t first, const Link &link,
                                               const TxResult &model, int pbs, bool host_reads, const std::string &what) {
  const auto &verdicts = tap.pb_verdicts(kStationB);
  if (verdicts.size() < first + size_t(pbs)) {
    bench.fail(what + ": " + std::to_string(verdicts.size() - std::min(verdicts.size(), first)) +
               " PB done tokens at B for " + std::to_string(pbs) + " PBs");
  }
  rx::BackEnd back;
  const ToneMap &map = link.setup[kStationB].map;
  const CarrierMask &mask = link.setup[kStationB].mask;
  const rx::MapInfo info{kMapSlot, payload_loading(map, mask).total, int(used_carriers(mask).size())};
  const int limit = link.setup[kStationB].iteration_limit;
  back.fc_done(0, model.fc_block, info, limit);
  std::vector<rx::BackEnd::Record> records;
  for (int p = 0; p < pbs; ++p) {
    const BoundaryCheck::PbVerdict &verdict = verdicts[first + size_t(p)];
    if (verdict.decoded) {
      // The backlog cap and the deadline may end a block early, which the
      // decoder chapter allows from min(4, limit) iterations on. The
      // boundary check has compared each stream sent with the model's.
      int iterations = verdict.result.iterations;
      const int ended = tap.done_iterations[first + size_t(p)];
      if (ended < iterations) {
        std::fprintf(stderr, "  %s PB %d: ended after %d iterations, the model runs %d\n", what.c_str(), p, ended,
                     iterations);
        bench.check(ended >= std::min(4, limit), what + " PB " + std::to_string(p) + ": ended after " +
                                                     std::to_string(ended) + " iterations, below min(4, limit)");
        iterations = std::max(ended, 1);
      }
      for (int k = 0; k < iterations; ++k) back.pb_stream(0, p, verdict.result.streams[size_t(k)]);
      records.push_back(back.pb_done(0, p, false, iterations, verdict.result.mean_llr));
    } else {
      records.push_back(back.pb_done(0, p, true, 0, 0));
    }
    if (host_reads) back.host_took();
  }
  return records;
}

// A's records up to its TX status, with B's SACK checked against `sack`.
void expect_sack(Bench &bench, int tag, uint32_t sack, const std::string &what) {
  bool heard = false;
  for (;;) {
    const RxRecord record = next_record(bench, kStationA, what + " TX status");
    if ((record.words[0] & 0xf) == kRecordTxStatus) {
      const std::vector<uint32_t> expected = {tx_word0(tag, TxResultCode::sent, true), sack};
      bench.check(record.words == expected,
                  what + ": TX status " + words_text(record.words) + ", expected " + words_text(expected));
      break;
    }
    std::vector<uint8_t> octets;
    for (int k = 0; k < 13 && record.words.size() == 5; ++k) octets.push_back(uint8_t(record.words[1 + k / 4] >> (8 * (k % 4))));
    const Bits bits = octets.size() == 13 ? bits_from_octets(octets) : Bits(104, 0);
    bench.check(bits_field(bits, 0, 2) == uint64_t(FrameType::sack) && bits_field(bits, 72, 32) == sack,
                what + ": record at A is not a SACK of " + hex(sack) + ": " + words_text(record.words));
    heard = true;
  }
  bench.check(heard, what + ": A kept no FC record of B's SACK");
}

struct Outcome {
  int counts[4] = {0, 0, 0, 0};  // by result
  uint32_t received = 0;         // PBs that passed
};

// B's FC record and PB packets of a frame against the models' records. A
// passed PB must also carry the body that was sent.
Outcome check_packets(Bench &bench, const HostFrame &frame, const std::vector<rx::BackEnd::Record> &expected,
                      const std::string &what) {
  const int pbs = int(frame.bodies.size());
  const std::vector<RxPacket> packets = packets_of(bench, kStationB, pbs, what);
  Outcome outcome;
  for (int p = 0; p < pbs; ++p) {
    const RxPacket &packet = packets[size_t(p)];
    const rx::BackEnd::Record &record = expected[size_t(p)];
    const rx::PbResult result = rx::PbResult((record.status >> 13) & 3);
    const std::string pb = what + " PB " + std::to_string(p);
    bench.check(packet.status == record.status,
                pb + ": status " + hex(packet.status) + ", the models give " + hex(record.status));
    bench.check(packet.body == record.body, pb + ": body of " + std::to_string(packet.body.size()) +
                                                " words, the models give " + std::to_string(record.body.size()));
    if (result == rx::PbResult::pass) {
      bench.check(packet.body == frame.bodies[size_t(p)], pb + ": passed with a body that differs from the one sent");
      outcome.received |= 1u << p;
    }
    ++outcome.counts[int(result)];
    std::fprintf(stderr, "  %s: status %s, result %d, %d iterations, mean LLR %d\n", pb.c_str(),
                 hex(packet.status).c_str(), int(result), int((packet.status >> 15) & 0x1f),
                 int((packet.status >> 20) & 0xff));
  }
  std::fprintf(stderr, "  %s: %d passed, %d failed, %d dropped, %d short\n", what.c_str(), outcome.counts[0],
               outcome.counts[1], outcome.counts[2], outcome.counts[3]);
  return outcome;
}

Outcome check_records(Bench &bench, const HostFrame &frame, const TxResult &model,
                      const std::vector<rx::BackEnd::Record> &expected, const std::string &what) {
  const RxRecord fc = next_record(bench, kStationB, what + " FC record");
  bench.check(fc.words == fc_record(model.fc, true), what + ": FC record " + words_text(fc.words));
  return check_packets(bench, frame, expected, what);
}

// The PBs of `frame` that B did not receive, in a new frame.
HostFrame resend(Random &random, int tag, const HostFrame &frame, uint32_t received) {
  std::vector<std::vector<uint32_t>> bodies;
  for (size_t p = 0; p < frame.bodies.size(); ++p) {
    if (!((received >> p) & 1)) bodies.push_back(frame.bodies[p]);
  }
  HostFrame again = frame_with(random, tag, int(bodies.size()), true, kStationNumber[kStationB]);
  again.bodies = bodies;
  return again;
}

// A frame with a response from A to B, bursts at B's ADC on the payload
// symbols `hits`, and B's host stalled while it arrives if `stall`. The
// SACK, the FC record and every PB packet against the models.
Outcome exchange(Bench &bench, const BenchConfig &config, RecordTap &tap, const Link &link, const HostFrame &frame,
                 const std::vector<int> &hits, bool stall, const std::string &what) {
  const int pbs = int(frame.bodies.size());
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], link.setup[kStationA]);
  std::fprintf(stderr, "  %s: %d PBs in %d payload symbols\n", what.c_str(), pbs, model.fc.symbols);
  const size_t first = tap.pb_verdicts(kStationB).size();
  bench.rx[kStationB].ready = stall ? 0.0 : 1.0;
  bench.tx[kStationA].push(frame);
  if (!hits.empty()) {
    if (!bench.run_until([&] { return heartbeat(bench) || bench.pins[kStationA].afe_tx_en(); }, kFrameWait)) {
      bench.fail(what + ": no PPDU from station A");
    }
    const int gi = link.setup[kStationA].map.gi;
    const long start = bench.channel(kStationA).samples() + config.channel.latency;
    for (int symbol : hits) {
      bench.channel(kStationA).add_burst(start + kPreambleLength + long(kFftSize + gi) * (1 + symbol) + gi);
    }
  }
  check_ppdu(bench, kStationA, model, what);

  // Every done token has come when B sends the SACK
  bench.run_until([&] { return heartbeat(bench) || int(tap.pb_verdicts(kStationB).size() - first) >= pbs; }, kRecordWait);
  const std::vector<rx::BackEnd::Record> expected = model_records(bench, tap, first, link, model, pbs, !stall, what);
  uint32_t sack = 0;
  for (int p = 0; p < pbs; ++p) {
    if (rx::PbResult((expected[size_t(p)].status >> 13) & 3) == rx::PbResult::pass) sack |= 1u << p;
  }
  expect_sack(bench, tag_of(frame), sack, what);
  drop_bursts(bench, kStationB);
  if (stall) bench.check(bench.rx[kStationB].packets.empty(), what + ": a PB packet left B while its host stalled");
  bench.rx[kStationB].ready = 1.0;
  const Outcome outcome = check_records(bench, frame, model, expected, what);
  bench.check(outcome.received == sack, what + ": B passed PBs " + hex(outcome.received) + ", its SACK says " + hex(sack));
  return outcome;
}

// IMPULSES ON PAYLOAD SYMBOLS

// A frame of `pbs` QPSK PBs at rate 1/2 with a burst 30 times the payload
// RMS on payload symbols from `hit`, `hits` of them, so PBs fail while the
// FC passes. With `stall` B's host takes nothing while the frame arrives, so
// PBs past the body buffer are dropped. Every record, the SACK and
// DROPPED_COUNT against the models, then the PBs not received are sent again
// without bursts and must all pass.
void impulse_records(Bench &bench, const BenchConfig &config, RecordTap &tap, int pbs, int hit, int hits, bool stall) {
  const Link link = start_link(bench, config, uniform_map(ToneCode::qpsk, CodeRate::half, 756));
  tap.tables(kStationB, link.setup[kStationB].map, CarrierMask{});
  tap.rx_cfg(kStationB, link.setup[kStationB].iteration_limit, link.setup[kStationB].early_stop);
  Random &random = bench.random;
  std::vector<int> symbols;
  for (int k = 0; k < hits; ++k) symbols.push_back(hit + k);

  const HostFrame frame = frame_with(random, 0x81, pbs, true, kStationNumber[kStationB]);
  const Outcome hit_frame = exchange(bench, config, tap, link, frame, symbols, stall, "frame under bursts");
  const int results = hit_frame.counts[int(rx::PbResult::fail)] + hit_frame.counts[int(rx::PbResult::dropped)];
  bench.check(hit_frame.counts[int(rx::PbResult::fail)] > 0, "frame under bursts: no PB failed with its body");
  bench.check(!stall || hit_frame.counts[int(rx::PbResult::dropped)] > 0, "frame under bursts: no PB was dropped");
  bench.check(results < pbs, "frame under bursts: no PB passed");
  const uint32_t dropped = bench.read_ok(kStationB, kRegDroppedCount);
  bench.check(dropped == uint32_t(hit_frame.counts[int(rx::PbResult::dropped)]),
              "DROPPED_COUNT reads " + std::to_string(dropped));

  const HostFrame again = resend(random, 0x82, frame, hit_frame.received);
  const Outcome clean = exchange(bench, config, tap, link, again, {}, false, "frame sent again");
  bench.check(clean.counts[int(rx::PbResult::pass)] == int(again.bodies.size()),
              "frame sent again: " + std::to_string(clean.counts[int(rx::PbResult::pass)]) + " of " +
                  std::to_string(again.bodies.size()) + " PBs passed");
  check_drained(bench);
}

// COMMIT INSIDE A FRAME

void stage_map(Bench &bench, int station, const ToneMap &map) {
  for (int w = 0; w < kCarriers / 8; ++w) {
    uint32_t word = 0;
    for (int k = 0; k < 8; ++k) word |= uint32_t(map.code[size_t(8 * w + k)] & 0xf) << (4 * k);
    bench.write_ok(station, kRegTmStage + 4 * uint32_t(w), word);
  }
  bench.write_ok(station, kRegTmStageCfg, uint32_t(map.rate) | (uint32_t(map.gi) << 16));
}

void stage_mask(Bench &bench, int station, const CarrierMask &mask) {
  for (int w = 0; w < kCarriers / 32; ++w) {
    uint32_t word = 0;
    for (int k = 0; k < 32; ++k) word |= uint32_t(mask.notched[size_t(32 * w + k)] & 1) << k;
    bench.write_ok(station, kRegMaskStage + 4 * uint32_t(w), word);
  }
  bench.write_ok(station, kRegBandStage, uint32_t(mask.band));
}

// B commits while one of A's 64-QAM frames is between its preamble block and
// its FC block at B, timed from the preamble at B's ADC. The commit must stay
// pending until the frame's last payload row has been demapped and take
// effect before B's SACK, and the frame is received as before the commit.
//
// Without `mask_commit` B commits a QPSK map into the logical map of A's
// frames. The next frame, still 64-QAM from A, gives B fewer coded bits than
// its PBs need, so the PBs past them are short and its SACK names none of
// them. A commits the same map and sends them again, and they all pass.
//
// With `mask_commit` B commits a mask with 16 carriers notched, and the frame
// in flight asks for no response, since B answers on the new mask. A then
// commits the same mask, and the next frame must be exact.
void commit_in_flight(Bench &bench, const BenchConfig &config, RecordTap &tap, int pbs, bool mask_commit) {
  Link link = start_link(bench, config, uniform_map(ToneCode::qam64, CodeRate::r8_9, 756));
  tap.tables(kStationB, link.setup[kStationB].map, CarrierMask{});
  tap.rx_cfg(kStationB, link.setup[kStationB].iteration_limit, link.setup[kStationB].early_stop);
  Random &random = bench.random;
  const ToneMap qpsk = uniform_map(ToneCode::qpsk, CodeRate::r8_9, 756);
  CarrierMask notched;
  for (int k = 0; k < 16; ++k) notched.notched[size_t(kFirstCarrier + 300 + k)] = 1;
  if (mask_commit) {
    stage_mask(bench, kStationB, notched);
  } else {
    stage_map(bench, kStationB, qpsk);
  }
  const uint32_t request = mask_commit ? 1u << 8 : uint32_t(kMapSlot);

  // The commit, timed from the preamble at B's ADC
  const HostFrame frame = frame_with(random, 0x91, 4, !mask_commit, kStationNumber[kStationB]);
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], link.setup[kStationA]);
  const size_t first = tap.pb_verdicts(kStationB).size();
  const long blocks_before = tap.payload_blocks;
  bench.tx[kStationA].push(frame);
  if (!bench.run_until([&] { return heartbeat(bench) || bench.pins[kStationA].afe_tx_en(); }, kFrameWait)) {
    bench.fail("frame in flight: no PPDU from station A");
  }
  const long at_b = bench.channel(kStationA).samples() + config.channel.latency;
  const long commit_sample = at_b + kPreambleLength + kCommitDelay;
  const long frame_end_sample = at_b + long(model.dac.size());
  bench.run_until([&] { return bench.channel(kStationA).samples() >= commit_sample; }, kFrameWait);
  const long preamble_in = tap.preamble_in;
  bench.write_ok(kStationB, kRegTmCommit, request);
  const long written = bench.now();
  std::fprintf(stderr, "  TM_COMMIT %s written at cycle %ld, %d samples after the preamble at B's ADC; preamble "
               "block into B's FFT at %ld, FC block %s\n", hex(request).c_str(), written, kCommitDelay, preamble_in,
               tap.fc_in < 0 ? "not yet" : std::to_string(tap.fc_in).c_str());
  bench.check(preamble_in >= 0 && tap.fc_in < 0,
              "the commit was not written between the preamble block and the FC block at B's FFT");

  // Pending until the frame is demapped, and in effect before the SACK
  long pending_until = written;
  long done = -1;
  uint32_t state = 0;
  while (bench.now() - written < kCommitWait) {
    const long asked = bench.now();
    state = bench.read_ok(kStationB, kRegTmCommit);
    if (!(state & (1u << 31))) {
      done = bench.now();
      break;
    }
    pending_until = asked;
  }
  if (done < 0) bench.fail("frame in flight: the commit still pending " + std::to_string(kCommitWait) + " cycles on");
  const bool rows_done = tap.payload_blocks - blocks_before >= long(frame.bodies.size());
  std::fprintf(stderr, "  commit pending at cycle %ld, in effect by %ld; frame's last row at %ld, last sample at "
               "B's ADC by sample %ld (now %ld)\n", pending_until, done, tap.last_payload_row, frame_end_sample,
               bench.channel(kStationA).samples());
  bench.check(rows_done && tap.last_payload_row < done,
              "frame in flight: the commit took effect before the frame's last payload row left B's demapper");
  bench.check(bench.channel(kStationA).samples() > frame_end_sample - 1,
              "frame in flight: the commit took effect before the frame's last sample reached B");
  bench.check(!bench.pins[kStationB].afe_tx_en() && bench.bursts[kStationB].empty(),
              "frame in flight: B went on air before the commit took effect");
  bench.check((state & 0x10f) == request && !(state & (1u << 30)), "TM_COMMIT reads " + hex(state));
  bench.check(bench.read_ok(kStationB, kRegIrqStatus) & (1u << 3), "IRQ_STATUS[3] not set by the commit");
  bench.write_ok(kStationB, kRegIrqStatus, 1u << 3);
  const ToneMap &map_b = mask_commit ? link.setup[kStationB].map : qpsk;
  const CarrierMask &mask_b = mask_commit ? notched : link.setup[kStationB].mask;
  const MapTotals totals = map_totals(map_b, mask_b);
  const uint32_t info = uint32_t(totals.bits_per_symbol) | (uint32_t(totals.reserved) << 15) |
                        (uint32_t(totals.loaded_carriers) << 16);
  const uint32_t seen = bench.read_ok(kStationB, kRegMapInfoA + 8 * kMapSlot);
  bench.check(seen == info, "B's MAP_INFO_A of map 1 reads " + hex(seen) + ", model totals give " + hex(info));
  const uint32_t used = uint32_t(used_carriers(mask_b).size()) | (uint32_t(mask_b.band) << 16);
  const uint32_t mask_info = bench.read_ok(kStationB, kRegMaskInfo);
  bench.check(mask_info == used, "B's MASK_INFO reads " + hex(mask_info) + ", expected " + hex(used));
  if (mask_commit) tap.mask_commit(kStationB, link.setup[kStationB].map, notched);

  // The frame in flight, as before the commit
  check_ppdu(bench, kStationA, model, "frame in flight");
  bench.run_until([&] { return heartbeat(bench) || tap.pb_verdicts(kStationB).size() - first >= frame.bodies.size(); },
                  kRecordWait);
  const std::vector<rx::BackEnd::Record> expected =
      model_records(bench, tap, first, link, model, int(frame.bodies.size()), true, "frame in flight");
  const uint32_t all = (1u << frame.bodies.size()) - 1;
  if (mask_commit) {
    expect_tx_status(bench, kStationA, tag_of(frame), TxResultCode::sent, false, 0, "frame in flight");
  } else {
    expect_sack(bench, tag_of(frame), all, "frame in flight");
  }
  drop_bursts(bench, kStationB);
  const Outcome in_flight = check_records(bench, frame, model, expected, "frame in flight");
  bench.check(in_flight.received == all, "frame in flight: PBs " + hex(in_flight.received) + " passed");

  if (mask_commit) {
    // The new mask at both stations
    link.setup[kStationB].mask = notched;
    stage_mask(bench, kStationA, notched);
    bench.commit(kStationA, 1u << 8);
    link.setup[kStationA].mask = notched;
    const HostFrame next = frame_with(random, 0x94, pbs, true, kStationNumber[kStationB]);
    const Outcome clean = exchange(bench, config, tap, link, next, {}, false, "frame after the commit");
    bench.check(clean.counts[int(rx::PbResult::pass)] == pbs, "frame after the commit: " +
                                                                  std::to_string(clean.counts[0]) + " of " +
                                                                  std::to_string(pbs) + " PBs passed");
    check_drained(bench);
    return;
  }

  // The next frame on the new map at B only
  link.setup[kStationB].map = qpsk;
  tap.tables(kStationB, qpsk, link.setup[kStationB].mask);
  const HostFrame next = frame_with(random, 0x92, pbs, true, kStationNumber[kStationB]);
  const Outcome cut = exchange(bench, config, tap, link, next, {}, false, "frame after the commit");
  bench.check(cut.counts[int(rx::PbResult::short_pb)] > 0, "frame after the commit: no PB was short");

  // The PBs not received, on the new map at both stations
  commit_map(bench, kStationA, kMapSlot, qpsk, link.setup[kStationA].mask);
  link.setup[kStationA].map = qpsk;
  const HostFrame again = resend(random, 0x93, next, cut.received);
  const Outcome clean = exchange(bench, config, tap, link, again, {}, false, "frame sent again");
  bench.check(clean.counts[int(rx::PbResult::pass)] == int(again.bodies.size()),
              "frame sent again: " + std::to_string(clean.counts[int(rx::PbResult::pass)]) + " of " +
                  std::to_string(again.bodies.size()) + " PBs passed");
  check_drained(bench);
}


// MASK SWAP NEAR A FRAME

constexpr int kSwapChannelLatency = 4096;  // samples, longer than the period build of a commit
constexpr int kWriteCycles = 2;            // from a sample's afe_tick to its write into the buffer
constexpr int kFcSamples = kFftSize + 756; // FC symbol at the reset ROBO_GI, without the roll-off

// B's receive units against the models, with B's synchronizer model swapping
// its reference at the sample at which the unit swapped. A sample is
// correlated with the copy active after the cycle in which it is written, two
// cycles after its tick, so every sample of B is held until those cycles have
// passed. B's other transfers in that time queue behind it in their order.
class SwapFollower : public RecordTap {
 public:
  explicit SwapFollower(Bench &bench) : RecordTap(bench, true), bench_(bench) {}

  struct Swap {
    long cycle = 0;   // mask_swap high
    long sample = 0;  // first sample of B correlated with the new copy
  };

  struct FrameToken {
    FrameFields fields;
    long cycle = 0;
  };

  void sample(int station, int code, bool prs_slot, bool reset) override {
    if (station != kStationB) return RecordTap::sample(station, code, prs_slot, reset);
    release();
    held_ = Held{true, code, prs_slot, reset, bench_.now()};
    taken_ = reset ? 0 : taken_ + 1;
    last_tick_ = bench_.now();
  }

  void mask_swap(int station) override {
    if (station != kStationB) return;
    if (!held_.valid || held_.tick + kWriteCycles < bench_.now()) release();
    BoundaryCheck::mask_commit(kStationB, map, staged);
    swaps.push_back({bench_.now(), sync_model(kStationB).next_sample()});
  }

  void fft_in(int station, Cint sample, bool last, int exponent, const SymFields &sym) override {
    later(station, [=] { RecordTap::fft_in(station, sample, last, exponent, sym); });
  }
  void fft_out(int station, int bin, Cint sample, bool last, bool sat, int exponent) override {
    later(station, [=] { RecordTap::fft_out(station, bin, sample, last, sat, exponent); });
  }
  void sco(int station, int q) override {
    later(station, [=] { RecordTap::sco(station, q); });
  }
  void frame(int station, const FrameFields &fields) override {
    if (station == kStationB) tokens.push_back({fields, bench_.now()});
    later(station, [=] { RecordTap::frame(station, fields); });
  }
  void reenc(int station, int data, int count, bool last, int frame_id) override {
    later(station, [=] { RecordTap::reenc(station, data, count, last, frame_id); });
  }
  void eq(int station, const chest::Beat &beat, const SymFields &sym) override {
    later(station, [=] { RecordTap::eq(station, beat, sym); });
  }
  void row(int station, const RowFields &fields) override {
    later(station, [=] { RecordTap::row(station, fields); });
  }
  void hd(int station, uint32_t data, bool last, int frame_id, int pb_idx, bool is_fc, int half_iter) override {
    if (station == kStationB && is_fc) {
      fc_words_.push_back(data);
      if (last) {
        Bits bits;
        for (size_t k = 0; k < 32 * fc_words_.size(); ++k) bits.push_back(uint8_t((fc_words_[k / 32] >> (k % 32)) & 1));
        fc_streams[frame_id] = bits;
        fc_words_.clear();
      }
    }
    later(station, [=] { RecordTap::hd(station, data, last, frame_id, pb_idx, is_fc, half_iter); });
  }
  void done(int station, int frame_id, int pb_idx, bool is_fc, bool fail, int iterations, int mean_llr) override {
    if (station == kStationB && is_fc) fc_done.push_back(frame_id);
    later(station, [=] { RecordTap::done(station, frame_id, pb_idx, is_fc, fail, iterations, mean_llr); });
  }

  // B's samples so far, and the cycle of B's tick of sample n, from the latest tick
  long taken() const { return taken_; }
  long tick_cycle(long n) const { return last_tick_ + long(kCyclesPerSample) * (n - (taken_ - 1)); }

  ToneMap map;          // B's committed map
  CarrierMask staged;   // B's staged mask, which a swap commits
  std::vector<Swap> swaps;
  std::vector<FrameToken> tokens;
  std::map<int, Bits> fc_streams;  // last decision stream of each FC block of B
  std::vector<int> fc_done;        // frame IDs of B's FC done tokens

 private:
  struct Held {
    bool valid = false;
    int code = 0;
    bool prs_slot = false;
    bool reset = false;
    long tick = 0;
  };

  template <typename Event>
  void later(int station, Event event) {
    if (station == kStationB && held_.valid && held_.tick + kWriteCycles < bench_.now()) release();
    if (station == kStationB && held_.valid) {
      queued_.push_back(event);
    } else {
      event();
    }
  }

  void release() {
    if (!held_.valid) return;
    held_.valid = false;
    RecordTap::sample(kStationB, held_.code, held_.prs_slot, held_.reset);
    std::vector<std::function<void()>> events;
    events.swap(queued_);
    for (auto &event : events) event();
  }

  Bench &bench_;
  Held held_;
  std::vector<std::function<void()>> queued_;
  std::vector<uint32_t> fc_words_;
  long taken_ = 0;
  long last_tick_ = 0;
};

enum class Moment { preamble, fc, payload };

const char *moment_name(Moment moment) {
  switch (moment) {
    case Moment::preamble: return "preamble";
    case Moment::fc: return "FC";
    default: return "payload";
  }
}

// The 30 MHz band from carrier 652 up notched: 72 of the 144 SYNCP carriers
// kept, whose preamble the reset mask's reference still detects (synchronizer
// model), and an AGC target offset of 0 (L(578) = L(576) = 18)
CarrierMask upper_notched() {
  CarrierMask mask;
  for (int k = 652; k <= kLastCarrier30; ++k) mask.notched[size_t(k)] = 1;
  return mask;
}

// TM_COMMIT polled until the commit is no longer pending, then the host's
// view of a mask commit that took effect
void expect_mask_committed(Bench &bench, int station, const CarrierMask &mask, const std::string &what) {
  uint32_t state = 0;
  const long start = bench.now();
  do {
    state = bench.read_ok(station, kRegTmCommit);
    if (bench.now() - start > kCommitWait) bench.fail(what + ": the commit still pending");
  } while (state & (1u << 31));
  bench.check((state & 0x10f) == (1u << 8) && !(state & (1u << 30)), what + ": TM_COMMIT reads " + hex(state));
  const uint32_t causes = bench.read_ok(station, kRegIrqStatus);
  bench.check(causes & (1u << 3), what + ": IRQ_STATUS reads " + hex(causes) + " without bit 3");
  bench.check(!(causes & (1u << 4)), what + ": IRQ_STATUS reads " + hex(causes) + " with bit 4");
  bench.write_ok(station, kRegIrqStatus, 1u << 3);
  const uint32_t used = uint32_t(used_carriers(mask).size()) | (uint32_t(mask.band) << 16);
  const uint32_t info = bench.read_ok(station, kRegMaskInfo);
  bench.check(info == used, what + ": MASK_INFO reads " + hex(info) + ", expected " + hex(used));
}

// Cycles from the write of an idle mask commit at B to its mask_swap
long idle_commit_latency(Bench &bench, SwapFollower &follower, const CarrierMask &mask) {
  stage_mask(bench, kStationB, mask);
  follower.staged = mask;
  const size_t before = follower.swaps.size();
  const long written = bench.now();
  bench.write_ok(kStationB, kRegTmCommit, 1u << 8);
  if (!bench.run_until([&] { return follower.swaps.size() > before; }, kCommitWait)) {
    bench.fail("idle commit at B: no mask_swap");
  }
  expect_mask_committed(bench, kStationB, mask, "idle commit at B");
  return follower.swaps[before].cycle - written;
}

// One frame from A while B commits `mask` at `moment`. Which frames B
// establishes, its FC records and its PB records come from the models, with
// B's synchronizer model swapped at the unit's sample. The commit must take
// effect once, never while B has a frame in flight.
void frame_with_commit(Bench &bench, SwapFollower &follower, Link &link, const CarrierMask &mask, Moment moment,
                       long offset, long latency, int tag, int pbs, const std::string &what) {
  Random &random = bench.random;
  stage_mask(bench, kStationB, mask);
  follower.staged = mask;
  const CarrierMask before_mask = link.setup[kStationB].mask;
  const HostFrame frame = frame_with(random, tag, pbs, false, kStationNumber[kStationB]);
  const TxResult model = model_ppdu(frame, kStationNumber[kStationA], link.setup[kStationA]);
  const sync::Synchronizer &sync_b = follower.sync_model(kStationB);
  const size_t frames_before = sync_b.frames.size();
  const size_t detections_before = sync_b.detections.size();
  const size_t swaps_before = follower.swaps.size();
  const size_t tokens_before = follower.tokens.size();
  const long rows_before = follower.payload_blocks;
  const size_t verdicts_before = follower.pb_verdicts(kStationB).size();
  bench.tx[kStationA].push(frame);
  if (!bench.run_until([&] { return heartbeat(bench) || bench.pins[kStationA].afe_tx_en(); }, kFrameWait)) {
    bench.fail(what + ": no PPDU from station A");
  }

  // The PPDU's first sample at B's ADC, in B's sample count
  const long first = follower.taken() + kSwapChannelLatency;
  const long end = first + long(model.dac.size());
  const long payload = first + kPreambleLength + kFcSamples;
  long target = first + offset;
  if (moment == Moment::fc) target = first + kPreambleLength + offset;
  if (moment == Moment::payload) target = payload + offset;
  const long write_cycle = follower.tick_cycle(target) - (moment == Moment::preamble ? latency : 0);
  if (write_cycle < bench.now()) bench.fail(what + ": the commit's moment has passed when A starts sending");
  bench.run_until([&] { return bench.now() >= write_cycle; }, kFrameWait);
  const long written = bench.now();
  const long written_sample = follower.taken();
  bench.write_ok(kStationB, kRegTmCommit, 1u << 8);
  std::fprintf(stderr, "  %s: PPDU at B's samples %ld to %ld, payload from %ld; TM_COMMIT written at cycle %ld "
               "(sample %ld) for the %s\n", what.c_str(), first, end, payload, written, written_sample,
               moment_name(moment));

  check_ppdu(bench, kStationA, model, what);
  if (!bench.run_until([&] { return heartbeat(bench) || follower.swaps.size() > swaps_before; }, kCommitWait)) {
    bench.fail(what + ": no mask_swap at B");
  }
  const SwapFollower::Swap swap = follower.swaps[swaps_before];
  std::fprintf(stderr, "  %s: mask_swap at cycle %ld, %ld cycles after the write; sample %ld is the first on the new "
               "copy, %ld samples into the PPDU\n", what.c_str(), swap.cycle, swap.cycle - written, swap.sample,
               swap.sample - first);
  expect_mask_committed(bench, kStationB, mask, what);
  link.setup[kStationB].mask = mask;
  bench.run_until([&] { return heartbeat(bench) || follower.taken() > end + 2 * kFftSize; }, kRecordWait);

  // B's frames by the synchronizer model
  std::vector<sync::FrameTiming> heard(sync_b.frames.begin() + long(frames_before), sync_b.frames.end());
  for (size_t d = detections_before; d < sync_b.detections.size(); ++d) {
    const sync::Detection &detection = sync_b.detections[d];
    std::fprintf(stderr, "  %s: B's model detects at sample %ld (%ld into the PPDU)%s\n", what.c_str(),
                 detection.sample, detection.sample - first, detection.prs ? " in a PRS slot" : "");
  }
  for (const sync::FrameTiming &f : heard) {
    std::fprintf(stderr, "  %s: B's model establishes frame %d, detected %ld, peak %ld, boundary %ld, F %ld, M %d\n",
                 what.c_str(), f.frame_id, f.detect, f.peak, f.boundary, f.start, f.periods);
  }
  if (moment == Moment::preamble) {
    const bool before_detection =
        swap.sample > first && (sync_b.detections.size() == detections_before ||
                                swap.sample <= sync_b.detections[detections_before].sample);
    bench.check(before_detection, what + ": the swap did not come inside the preamble before B's detection");
  } else {
    bench.check(written_sample >= (moment == Moment::fc ? first + kPreambleLength : payload) && written_sample < end,
                what + ": the commit was not written in the " + moment_name(moment));
  }

  // Each frame of B in flight from its detection to its FC token when the FC
  // failed or announced nothing, else to its last payload row
  for (const sync::FrameTiming &f : heard) {
    const FrameFields *fields = nullptr;
    long token_cycle = -1;
    for (size_t t = tokens_before; t < follower.tokens.size(); ++t) {
      if (follower.tokens[t].fields.frame_id == f.frame_id) {
        fields = &follower.tokens[t].fields;
        token_cycle = follower.tokens[t].cycle;
      }
    }
    if (!fields) bench.fail(what + ": no frame token at B for frame " + std::to_string(f.frame_id));
    const bool payload_rows = !fields->fc_fail && fields->sym_count > 0;
    if (payload_rows) {
      bench.run_until([&] { return heartbeat(bench) || follower.payload_blocks - rows_before >= pbs; }, kRecordWait);
    }
    const long from = follower.tick_cycle(f.detect);
    const long to = payload_rows ? follower.last_payload_row : token_cycle;
    std::fprintf(stderr, "  %s: frame %d in flight at B from cycle %ld to %ld, FC %s\n", what.c_str(), f.frame_id,
                 from, to, fields->fc_fail ? "failed" : "passed");
    bench.check(swap.cycle < from || swap.cycle > to,
                what + ": the mask swapped while B's frame " + std::to_string(f.frame_id) + " was in flight");
  }
  bench.check(follower.swaps.size() == swaps_before + 1,
              what + ": " + std::to_string(follower.swaps.size() - swaps_before) + " mask swaps at B for one commit");

  // FC records and PB records from the models
  for (const sync::FrameTiming &f : heard) {
    const std::string name = what + ", B's frame " + std::to_string(f.frame_id);
    if (!bench.run_until([&] {
          return heartbeat(bench) ||
                 std::find(follower.fc_done.begin(), follower.fc_done.end(), f.frame_id) != follower.fc_done.end();
        }, kRecordWait)) {
      bench.fail(name + ": no FC done token at B");
    }
    const CarrierMask &in_force = swap.sample <= f.detect ? mask : before_mask;
    const rx::MapInfo info{kMapSlot, payload_loading(link.setup[kStationB].map, in_force).total,
                           int(used_carriers(in_force).size())};
    rx::BackEnd back;
    const rx::BackEnd::FcOutcome outcome =
        back.fc_done(f.frame_id, follower.fc_streams[f.frame_id], info, link.setup[kStationB].iteration_limit);
    const RxRecord fc = next_record(bench, kStationB, name + " FC record");
    bench.check(fc.words == outcome.record, name + ": FC record " + words_text(fc.words) + ", the models give " +
                                                words_text(outcome.record));
    std::fprintf(stderr, "  %s: FC record %s\n", name.c_str(), words_text(fc.words).c_str());
    if (outcome.info.fc_fail || outcome.info.refused) continue;
    bench.check(fc.words == fc_record(model.fc, true),
                name + ": FC record " + words_text(fc.words) + " differs from the FC that A sent");
    bench.run_until([&] { return heartbeat(bench) || follower.pb_verdicts(kStationB).size() >= verdicts_before + pbs; },
                    kRecordWait);
    Link receiver = link;
    receiver.setup[kStationB].mask = in_force;
    const std::vector<rx::BackEnd::Record> expected =
        model_records(bench, follower, verdicts_before, receiver, model, pbs, true, name);
    check_packets(bench, frame, expected, name);
  }
  bench.run(20000);
  bench.check(bench.rx[kStationB].records.empty() && bench.rx[kStationB].packets.empty(),
              what + ": B wrote records that no frame of its synchronizer model explains");
  expect_tx_status(bench, kStationA, tag_of(frame), TxResultCode::sent, false, 0, what);
}

// A sends on a mask with the 30 MHz band's upper part notched while B holds
// the reset mask, and B commits A's mask at one moment of A's frame: in the
// preamble before detection (`offset` samples in), in the FC symbol or in
// the payload. B then commits the same mask again at the same moment of the
// next frame, which B receives on the mask it holds.
void mask_swap_near_frame(Bench &bench, const BenchConfig &config, SwapFollower &follower, Moment moment, long offset,
                          int pbs) {
  Link link = start_link(bench, config, uniform_map(ToneCode::qpsk, CodeRate::half, 756));
  follower.map = link.setup[kStationB].map;
  follower.tables(kStationB, follower.map, CarrierMask{});
  follower.rx_cfg(kStationB, link.setup[kStationB].iteration_limit, link.setup[kStationB].early_stop);
  const CarrierMask mask = upper_notched();
  stage_mask(bench, kStationA, mask);
  bench.commit(kStationA, 1u << 8);
  link.setup[kStationA].mask = mask;

  const long latency = idle_commit_latency(bench, follower, CarrierMask{});
  std::fprintf(stderr, "  idle mask commit at B: mask_swap %ld cycles after the write\n", latency);
  frame_with_commit(bench, follower, link, mask, moment, offset, latency, 0xA1, pbs, "frame 1, B on the reset mask");
  frame_with_commit(bench, follower, link, mask, moment, offset, latency, 0xA2, pbs, "frame 2, B on A's mask");
  check_drained(bench);
}

}  // namespace

int error_test(int argc, char **argv, const std::string &name, const BenchConfig &base) {
  BenchConfig config = base;
  if (name == "top_errors_impulse_records") {
    // Bursts only where the sequence places them, ringing through a window
    config.channel.impulses.enabled = true;
    config.channel.impulses.bursts_per_cycle = 0;
    config.channel.impulses.burst_length = 4096;
    config.channel.impulses.decay = 4000.0;
    config.channel.impulses.amplitude = 30.0 * payload_rms(config);
  } else if (name == "top_errors_mask_swap") {
    config.channel.latency = kSwapChannelLatency;
  }
  Bench bench(argc, argv, name.c_str(), config);
  std::unique_ptr<RecordTap> tap;
  SwapFollower *follower = nullptr;
  if (name == "top_errors_mask_swap") {
    follower = new SwapFollower(bench);
    tap.reset(follower);
  } else if (name == "top_errors_impulse_records" || name == "top_errors_commit_in_flight") {
    tap.reset(new RecordTap(bench, plusarg(argc, argv, "sync_model", 0) != 0));
  }
  try {
    bench.run(8);
    if (name == "top_errors_backpressure") {
      backpressure(bench, config, int(plusarg(argc, argv, "pbs", 8)));
    } else if (name == "top_errors_refused") {
      refused(bench, config, int(plusarg(argc, argv, "pbs", 20)));
    } else if (name == "top_errors_lost_round") {
      lost_round(bench, config, int(plusarg(argc, argv, "pbs", 8)), plusarg(argc, argv, "eifs", 200000));
    } else if (name == "top_errors_rejected") {
      rejected(bench, config);
    } else if (name == "top_errors_stalls") {
      stalls(bench, config, plusarg(argc, argv, "stall", 600), int(plusarg(argc, argv, "first", 0)),
             int(plusarg(argc, argv, "count", 15)));
    } else if (name == "top_errors_impulse_records") {
      impulse_records(bench, config, *tap, int(plusarg(argc, argv, "pbs", 8)), int(plusarg(argc, argv, "hit", 1)),
                      int(plusarg(argc, argv, "hits", 2)), plusarg(argc, argv, "stall", 0) != 0);
    } else if (name == "top_errors_commit_in_flight") {
      commit_in_flight(bench, config, *tap, int(plusarg(argc, argv, "pbs", 8)), plusarg(argc, argv, "mask", 0) != 0);
    } else if (name == "top_errors_mask_swap") {
      mask_swap_near_frame(bench, config, *follower, Moment(plusarg(argc, argv, "moment", 0)),
                           plusarg(argc, argv, "offset", 0), int(plusarg(argc, argv, "pbs", 2)));
    } else {
      bench.fail("no test named " + name);
    }
  } catch (const Failure &) {
  }
  if (tap) tap->report();
  return bench.finish();
}

}  // namespace nks::modes
