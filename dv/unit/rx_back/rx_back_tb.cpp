#include <algorithm>
#include <deque>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vnks_rx_back_tb_top.h"
#include "nks_model.h"
#include "nks_model_rx.h"
#include "nks_tb.h"

using nks::Bits;
using namespace nks::rx;

namespace {

using Bench = nks::Bench<Vnks_rx_back_tb_top>;

constexpr size_t kRecordQueueWords = 16;

// One block as the decoder delivers it: its streams, then its done token.
struct Block {
  bool is_fc = false;
  int frame_id = 0;
  int pb_idx = 0;
  int pb_size = 1;  // RTL encoding: 0 FC, 1 136 octets, 2 520 octets
  bool short_pb = false;
  std::vector<Bits> streams;
  int iterations = 1;
  int mean_llr = 0;
};

struct Verdict {
  bool pass = false;
  uint64_t deadline = 0;
};

struct Beat {
  uint32_t data = 0;
  bool user = false;
  bool last = false;
};

class RxBackTest {
 public:
  RxBackTest(int argc, char **argv) : bench_(argc, argv, 30'000'000) {
    for (int n = 1; n < argc; ++n) {
      std::string arg = argv[n];
      if (arg.rfind("+mode=", 0) == 0) mode_ = arg.substr(6);
    }
  }

  void run() {
    model_ = std::make_unique<BackEnd>();
    iter_limit_ = int(bench_.uniform(1, 16));
    bench_.dut().rx_iter_limit = iter_limit_;
    bench_.reset();

    if (mode_ == "stall") {
      host_pattern_ = HostPattern::bursts;
      for (int n = 0; n < 40; ++n) {
        run_frame(frame_plan(int(bench_.uniform(4, 12))));
        idle(int(bench_.uniform(0, 5000)));
      }
    } else if (mode_ == "missed") {
      host_pattern_ = HostPattern::closed;
      for (int n = 0; n < 4; ++n) run_frame(frame_plan(12));
      host_pattern_ = HostPattern::random;
      for (int n = 0; n < 3; ++n) run_frame(frame_plan(int(bench_.uniform(1, 6))));
    } else if (mode_ == "fc_queue") {
      // The host leaves the RX FC stream alone until records no longer fit
      fc_host_closed_ = true;
      for (int n = 0; n < 6; ++n) run_frame(frame_plan(-1));
      fc_host_closed_ = false;
      for (int n = 0; n < 4; ++n) run_frame(frame_plan(-1));
    } else if (mode_ == "fc_held") {
      // PB packets are taken while the FC stream is held until the queue is
      // full, then one frame of each kind meets the full queue.
      host_pattern_ = HostPattern::open;
      fc_host_closed_ = true;
      int n = 0;
      while (rxfc_expected_.size() < kRecordQueueWords) {
        run_frame(held_plan(FrameKind(bench_.uniform(0, 2))));
        bench_.check(++n < 40, "the FC queue did not fill");
      }
      std::vector<FrameKind> kinds = {FrameKind::data, FrameKind::fc_failed, FrameKind::other_station};
      std::shuffle(kinds.begin(), kinds.end(), bench_.rng());
      for (FrameKind kind : kinds) run_frame(held_plan(kind));
      idle(int(bench_.uniform(0, 2000)));
      fc_host_closed_ = false;
      for (int k = 0; k < 4; ++k) run_frame(held_plan(FrameKind(bench_.uniform(0, 2))));
    } else if (mode_ == "latency") {
      // 520-octet PBs no closer than one decoder iteration apart (about 600
      // cycles), with the host taking every beat
      host_pattern_ = HostPattern::open;
      for (int n = 0; n < 6; ++n) {
        FramePlan plan = frame_plan(int(bench_.uniform(4, 8)));
        plan.pb_size = 2;
        plan.fc = with_pb_size(plan.fc, 2);
        run_frame(plan, 0, true);
      }
    } else if (mode_ == "reset") {
      for (int round = 0; round < 3; ++round) {
        run_frame(frame_plan(int(bench_.uniform(2, 6))), int(bench_.uniform(20, 2000)));
        reset_mid_frame();
        run_frame(frame_plan(int(bench_.uniform(1, 5))));
      }
    } else {
      for (int n = 0; n < int(bench_.plusarg("frames", 20)); ++n) run_frame(frame_plan(-1));
    }
    finish();
    bench_.pass("pbs=" + std::to_string(records_) + " dropped=" + std::to_string(dropped_) +
                " missed=" + std::to_string(missed_) + " fc_failed=" + std::to_string(fc_failed_) +
                " no_record_room=" + std::to_string(no_room_pass_ + no_room_fail_));
  }

 private:
  enum class HostPattern { random, bursts, closed, open };
  enum class FrameKind { data, fc_failed, other_station };

  Bench bench_;
  std::string mode_ = "random";
  std::unique_ptr<BackEnd> model_;
  int iter_limit_ = 4;
  int frame_counter_ = 0;
  HostPattern host_pattern_ = HostPattern::random;
  bool host_open_ = true;
  int status_seen_ = -1;
  uint64_t status_hold_until_ = 0;
  uint64_t host_switch_ = 0;

  std::deque<Verdict> verdicts_;
  std::deque<Beat> rxpb_expected_;
  std::deque<Beat> rxfc_expected_;
  std::deque<uint32_t> sack_expected_;
  std::deque<BackEnd::FcOutcome> frames_expected_;
  std::deque<nks::Bits> reenc_expected_;
  std::deque<int> reenc_ids_;
  std::deque<int> reenc_used_;

  int records_ = 0;
  std::deque<uint64_t> done_cycles_;
  uint64_t worst_latency_ = 0;
  int dropped_ = 0;
  int missed_ = 0;
  int fc_failed_ = 0;
  int expected_dropped_ = 0;
  int expected_missed_ = 0;
  int expected_fc_failed_ = 0;
  int no_room_pass_ = 0;
  int no_room_fail_ = 0;
  bool fc_host_closed_ = false;

  // What the host sees: FCs sent, FC records and PB status beats taken
  int fcs_sent_ = 0;
  int host_missed_ = 0;
  int host_records_ = 0;
  int host_records_missed_ = 0;
  std::vector<uint32_t> host_record_;
  std::set<int> admitted_tags_;
  std::vector<int> status_tags_;

  // The back end's latest frame-info token
  int token_frame_id_ = -1;
  bool token_admitted_ = false;
  int token_type_ = 0;

  // STIMULUS

  struct FramePlan {
    int frame_id = 0;
    Bits fc;  // decoded FC block, 128 bits
    bool fc_good = true;
    MapInfo map;
    int pb_size = 1;
    int pb_count = 0;
    int short_count = 0;
  };

  Bits random_bits(size_t count) {
    Bits bits(count);
    for (auto &b : bits) b = uint8_t(bench_.uniform(0, 1));
    return bits;
  }

  Bits good_pb(int pb_size) {
    Bits host = random_bits(pb_size == 1 ? 132 * 8 : 516 * 8);
    return nks::scramble(nks::crc32_append(host));
  }

  Bits bad_copy(Bits bits) {
    int flips = int(bench_.uniform(1, 6));
    for (int n = 0; n < flips; ++n) bits[bench_.uniform(0, bits.size() - 1)] ^= 1;
    return bits;
  }

  // A negative count draws the frame's shape at random.
  FramePlan frame_plan(int pb_count) {
    FramePlan plan;
    plan.frame_id = (frame_counter_++ * 29 + 3) & 255;
    Bits fields(104, 0);
    int type = 0;
    int robo = 0;
    if (pb_count < 0) {
      int draw = int(bench_.uniform(0, 19));
      type = draw < 15 ? 0 : draw < 17 ? 3 : draw < 18 ? 1 : 2;
      robo = bench_.chance(0.25) ? int(bench_.uniform(1, 3)) : 0;
      pb_count = (type == 0 || type == 3) ? int(bench_.uniform(1, 8)) : 0;
    }
    plan.pb_size = robo == 1 ? 1 : robo > 1 ? 2 : int(bench_.uniform(1, 2));
    int rate = robo ? 0 : int(bench_.uniform(0, 2));
    bool bad = (type == 0 || type == 3) && bench_.chance(0.04);
    if (bad) rate = 3;
    nks::set_bits_field(fields, 0, 2, type);
    nks::set_bits_field(fields, 2, 2, plan.pb_size);
    nks::set_bits_field(fields, 4, 2, rate);
    nks::set_bits_field(fields, 6, 2, robo);
    nks::set_bits_field(fields, 8, 4, bench_.uniform(0, 15));
    nks::set_bits_field(fields, 12, 6, pb_count);
    nks::set_bits_field(fields, 18, 12, bench_.uniform(1, 4095));
    nks::set_bits_field(fields, 30, 13, bench_.uniform(556, 4712));
    nks::set_bits_field(fields, 43, 2, bench_.uniform(0, 3));
    nks::set_bits_field(fields, 45, 3, bench_.uniform(0, 7));
    nks::set_bits_field(fields, 48, 32, bench_.uniform(0, 0xFFFFFFFFull));
    nks::set_bits_field(fields, 80, 24, bench_.uniform(0, 0xFFFFFFull));
    plan.fc = nks::crc24_append(fields);
    plan.fc_good = mode_ == "missed" || mode_ == "stall" || !bench_.chance(0.06);
    plan.map.slot = int(bench_.uniform(0, 16));
    plan.map.bits_per_sym = int(bench_.uniform(1, 23688));
    plan.map.used_carriers = int(bench_.uniform(128, 1974));
    plan.pb_count = pb_count;
    plan.short_count = bench_.chance(0.15) ? int(bench_.uniform(1, std::max(1, pb_count))) : 0;
    return plan;
  }

  static Bits with_pb_size(const Bits &fc, int pb_size) {
    Bits fields(fc.begin(), fc.begin() + 104);
    nks::set_bits_field(fields, 2, 2, pb_size);
    nks::set_bits_field(fields, 6, 2, 0);
    return nks::crc24_append(fields);
  }

  // Data frames of 1 to 3 PBs with a good FC, FCs that fail, and SACKs for
  // another station. The FC frame ID field is the frame's own ID, so that a
  // status beat names exactly one FC record.
  FramePlan held_plan(FrameKind kind) {
    FramePlan plan = frame_plan(int(bench_.uniform(1, 3)));
    Bits fields(plan.fc.begin(), plan.fc.begin() + 104);
    nks::set_bits_field(fields, 4, 2, bench_.uniform(0, 2));
    nks::set_bits_field(fields, 48, 8, plan.frame_id);
    if (kind == FrameKind::other_station) {
      nks::set_bits_field(fields, 0, 2, 1);
      nks::set_bits_field(fields, 12, 6, 0);
      plan.pb_count = 0;
      plan.short_count = 0;
    }
    plan.fc = nks::crc24_append(fields);
    plan.fc_good = kind != FrameKind::fc_failed;
    return plan;
  }

  std::vector<Block> pb_blocks(const FramePlan &plan) {
    std::vector<Block> blocks;
    for (int k = 0; k < plan.pb_count; ++k) {
      Block block;
      block.frame_id = plan.frame_id;
      block.pb_idx = k;
      block.pb_size = plan.pb_size;
      block.short_pb = k >= plan.pb_count - plan.short_count;
      block.mean_llr = int(bench_.uniform(0, 255));
      if (!block.short_pb) {
        int streams = int(bench_.uniform(1, 3));
        Bits good = good_pb(plan.pb_size);
        bool passes = bench_.chance(0.8);
        for (int s = 0; s < streams; ++s) {
          bool last = s + 1 == streams;
          block.streams.push_back(last && passes ? good : bad_copy(good));
        }
        block.iterations = streams;
      }
      blocks.push_back(block);
    }
    return blocks;
  }

  // HOST SIDE

  bool host_ready() {
    switch (host_pattern_) {
      case HostPattern::closed:
        return false;
      case HostPattern::open:
        return true;
      case HostPattern::bursts:
        // Sometimes hold a status beat after its body, so the record keeps
        // its body slot while later PBs arrive.
        if (!rxpb_expected_.empty() && rxpb_expected_.front().user && status_seen_ != records_) {
          status_seen_ = records_;
          status_hold_until_ = bench_.chance(0.25) ? bench_.cycle() + bench_.uniform(100, 3000) : 0;
        }
        if (bench_.cycle() < status_hold_until_) return false;
        if (bench_.cycle() >= host_switch_) {
          host_open_ = !host_open_;
          host_switch_ = bench_.cycle() + (host_open_ ? bench_.uniform(50, 400) : bench_.uniform(300, 6000));
        }
        return host_open_ && bench_.chance(0.9);
      default:
        return bench_.chance(0.7);
    }
  }

  // ONE CLOCK
  //
  // Model calls follow the RTL's order inside a cycle: an admission decision
  // sees the host's handshakes of earlier cycles only, and a stream's slot
  // sees a slot freed by a status beat taken in the same cycle.

  struct Drive {
    bool hd = false;
    uint32_t word = 0;
    bool last = false;
    bool first = false;
    const Block *block = nullptr;
    int half_iter = 1;
    bool done = false;
    bool map_answer = false;
    const FramePlan *plan = nullptr;
  };

  bool decide_pending_ = false;
  const FramePlan *decide_plan_ = nullptr;

  void step(const Drive &drive) {
    auto &d = bench_.dut();
    d.hd_valid = drive.hd;
    d.hd_data = drive.word;
    d.hd_last = drive.last;
    if (drive.block) {
      d.hd_frame_id = drive.block->frame_id;
      d.hd_pb_idx = drive.block->pb_idx;
      d.hd_is_fc = drive.block->is_fc;
      d.hd_pb_size = drive.block->pb_size;
      d.hd_half_iter = drive.half_iter;
      d.done_frame_id = drive.block->frame_id;
      d.done_pb_idx = drive.block->pb_idx;
      d.done_is_fc = drive.block->is_fc;
      d.done_pb_size = drive.block->pb_size;
      d.done_fail = drive.block->short_pb;
      d.done_iterations = drive.block->iterations;
      d.done_mean_llr = drive.block->mean_llr;
    }
    d.done_valid = drive.done;
    d.mr_valid = drive.map_answer;
    if (drive.plan) {
      d.mr_slot = drive.plan->map.slot;
      d.mr_bits_per_sym = drive.plan->map.bits_per_sym;
      d.mr_used_carriers = drive.plan->map.used_carriers;
    }
    d.rxpb_tready = host_ready();
    d.rxfc_tready = !fc_host_closed_ && bench_.chance(0.6);
    d.reenc_ready = bench_.chance(0.5);
    d.eval();

    // Admission decided in this cycle, or a failed FC reported
    if (decide_pending_) {
      decide_pending_ = false;
      fc_decision(*decide_plan_);
    }
    if (drive.done && drive.block->is_fc && !stream_passes(drive.block->streams.back(), true)) {
      expect_fc(fc_outcome(drive.block->frame_id, drive.block->streams.back(), drive.plan->map));
    }

    check_outputs();

    if (drive.hd && drive.first && !drive.block->is_fc) {
      const Bits &bits = drive.block->streams[drive.half_iter - 1];
      bool pass = model_->pb_stream(drive.block->frame_id, drive.block->pb_idx, bits);
      pending_verdict_ = pass;
    }
    if (drive.hd && drive.first && drive.block->is_fc) {
      pending_verdict_ = stream_passes(drive.block->streams[drive.half_iter - 1], true);
    }
    if (drive.hd && drive.last) verdicts_.push_back({pending_verdict_, bench_.cycle() + 16});
    if (drive.done && !drive.block->is_fc) pb_done(*drive.block);
    if (drive.done && drive.block->is_fc) ++fcs_sent_;
    if (drive.map_answer) {
      decide_pending_ = true;
      decide_plan_ = drive.plan;
    }

    bench_.tick();
  }

  bool pending_verdict_ = false;

  void check_outputs() {
    auto &d = bench_.dut();
    if (d.verdict_valid) {
      bench_.check(!verdicts_.empty(), "verdict with no stream");
      bench_.check(bool(d.verdict_pass) == verdicts_.front().pass, "verdict differs from the model");
      verdicts_.pop_front();
    }
    if (!verdicts_.empty()) bench_.check(bench_.cycle() <= verdicts_.front().deadline, "verdict later than 16 cycles");

    if (d.rxpb_tvalid && d.rxpb_tready) {
      bench_.check(!rxpb_expected_.empty(), "RX PB beat with none expected");
      Beat e = rxpb_expected_.front();
      rxpb_expected_.pop_front();
      bench_.check(d.rxpb_tdata == e.data, "RX PB data " + hex(d.rxpb_tdata) + ", model " + hex(e.data));
      bench_.check(bool(d.rxpb_tuser) == e.user, "RX PB tuser");
      bench_.check(bool(d.rxpb_tlast) == e.last, "RX PB tlast");
      if (e.user) {
        status_tags_.push_back(int(d.rxpb_tdata & 0xFF));
        model_->host_took();
        ++records_;
        bench_.check(!done_cycles_.empty(), "status beat without a done token");
        worst_latency_ = std::max(worst_latency_, bench_.cycle() - done_cycles_.front());
        done_cycles_.pop_front();
      }
    }
    if (d.rxfc_tvalid && d.rxfc_tready) {
      bench_.check(!rxfc_expected_.empty(), "RX FC beat with none expected");
      Beat e = rxfc_expected_.front();
      rxfc_expected_.pop_front();
      bench_.check(d.rxfc_tdata == e.data, "RX FC data " + hex(d.rxfc_tdata) + ", model " + hex(e.data));
      bench_.check(bool(d.rxfc_tlast) == e.last, "RX FC tlast");
      bench_.check(!d.rxfc_tuser, "RX FC tuser");
      host_record_.push_back(d.rxfc_tdata);
      if (d.rxfc_tlast) host_fc_record();
    }
    if (d.sack_valid) {
      bench_.check(!sack_expected_.empty(), "SACK result with none expected");
      uint32_t word = uint32_t(d.sack_frame_id) | uint32_t(d.sack_pb_idx) << 8 | uint32_t(d.sack_result) << 13 |
                      uint32_t(d.sack_iterations) << 15 | uint32_t(d.sack_mean_llr) << 20;
      bench_.check(word == sack_expected_.front(), "SACK result " + hex(word) + ", model " + hex(sack_expected_.front()));
      sack_expected_.pop_front();
    }
    if (d.frame_valid) check_frame_token();
    if (d.reenc_valid && d.reenc_ready) {
      bench_.check(!reenc_expected_.empty(), "re-encode request with none expected");
      const Bits &block = reenc_expected_.front();
      for (int k = 0; k < 128; ++k) {
        bool bit = (d.reenc_block[k / 32] >> (k % 32)) & 1;
        bench_.check(bit == bool(block[k]), "re-encode block bit " + std::to_string(k));
      }
      bench_.check(int(d.reenc_frame_id) == reenc_ids_.front(), "re-encode frame ID");
      bench_.check(int(d.reenc_used_carriers) == reenc_used_.front(), "re-encode used carriers");
      reenc_expected_.pop_front();
      reenc_ids_.pop_front();
      reenc_used_.pop_front();
    }
    missed_ += d.missed;
    host_missed_ += d.missed;
    dropped_ += d.dropped;
    fc_failed_ += d.fc_failed;
  }

  // A record with the admitted bit names the frame whose PBs may follow.
  void host_fc_record() {
    uint32_t head = host_record_.front();
    bench_.check((head & 0xF) == 1, "RX FC record kind " + std::to_string(head & 0xF));
    bench_.check(host_record_.size() == ((head >> 4) & 1 ? 5u : 1u), "RX FC record length");
    ++host_records_;
    if ((head >> 6) & 1) ++host_records_missed_;
    if ((head >> 5) & 1) admitted_tags_.insert(int((host_record_[2] >> 16) & 0xFF));
    host_record_.clear();
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof(text), "%08x", value);
    return text;
  }

  void check_frame_token() {
    auto &d = bench_.dut();
    bench_.check(!frames_expected_.empty(), "frame token with none expected");
    const FrameInfo &e = frames_expected_.front().info;
    std::string where = "frame token of " + std::to_string(e.frame_id) + ": ";
    bench_.check(int(d.frame_id) == e.frame_id, where + "frame ID");
    bench_.check(bool(d.frame_fc_fail) == e.fc_fail, where + "fc_fail");
    bench_.check(bool(d.frame_refused) == e.refused, where + "refused");
    token_frame_id_ = int(d.frame_id);
    token_admitted_ = !d.frame_fc_fail && !d.frame_refused;
    token_type_ = int(d.frame_type);
    if (!e.fc_fail) {
      bench_.check(int(d.frame_type) == e.frame_type, where + "type");
      bench_.check(int(d.frame_pb_size) == int(e.pb_size), where + "PB size");
      bench_.check(int(d.frame_rate) == int(e.rate), where + "rate");
      bench_.check(int(d.frame_robo) == int(e.robo), where + "ROBO");
      bench_.check(int(d.frame_band) == e.band, where + "band");
      bench_.check(int(d.frame_map_slot) == e.map_slot, where + "map slot");
      bench_.check(int(d.frame_gi) == e.gi, where + "GI");
      bench_.check(int(d.frame_pb_count) == e.pb_count, where + "PB count");
      bench_.check(int(d.frame_sym_count) == e.sym_count, where + "symbol count");
      bench_.check(int(d.frame_bits_per_sym) == e.bits_per_sym, where + "bits per symbol");
      bench_.check(int(d.frame_used_carriers) == e.used_carriers, where + "used carriers");
      bench_.check(int(d.frame_iter_limit) == e.iter_limit, where + "iteration limit");
      bench_.check(bool(d.frame_resp_req) == e.resp_req, where + "response");
    }
    frames_expected_.pop_front();
  }

  // MODEL EVENTS

  // The model has no record queue. A frame whose record would not fit in the
  // queue's 16 words is refused and missed, without a record, and leaves the
  // model's admission state as it was.
  BackEnd::FcOutcome fc_outcome(int frame_id, const Bits &decisions, const MapInfo &map) {
    BackEnd trial = *model_;
    BackEnd::FcOutcome outcome = trial.fc_done(frame_id, decisions, map, iter_limit_);
    if (rxfc_expected_.size() + outcome.record.size() <= kRecordQueueWords) {
      *model_ = std::move(trial);
      return outcome;
    }
    outcome.record.clear();
    outcome.missed = true;
    if (outcome.info.fc_fail) {
      ++no_room_fail_;
    } else {
      outcome.info.refused = true;
      ++no_room_pass_;
    }
    return outcome;
  }

  void fc_decision(const FramePlan &plan) {
    BackEnd::FcOutcome outcome = fc_outcome(plan.frame_id, fc_output_, plan.map);
    expect_fc(outcome);
    if (!outcome.info.fc_fail) {
      reenc_expected_.push_back(fc_output_);
      reenc_ids_.push_back(plan.frame_id);
      reenc_used_.push_back(plan.map.used_carriers);
    }
  }

  void expect_fc(const BackEnd::FcOutcome &outcome) {
    for (size_t k = 0; k < outcome.record.size(); ++k) {
      rxfc_expected_.push_back({outcome.record[k], false, k + 1 == outcome.record.size()});
    }
    if (outcome.missed) ++expected_missed_;
    if (outcome.info.fc_fail) ++expected_fc_failed_;
    frames_expected_.push_back(outcome);
    last_outcome_ = outcome;
  }

  void pb_done(const Block &block) {
    BackEnd::Record record =
        model_->pb_done(block.frame_id, block.pb_idx, block.short_pb, block.iterations, block.mean_llr);
    for (uint32_t word : record.body) rxpb_expected_.push_back({word, false, false});
    rxpb_expected_.push_back({record.status, true, true});
    sack_expected_.push_back((record.status & ~0xFFu) | uint32_t(block.frame_id & 0xFF));
    done_cycles_.push_back(bench_.cycle());
    if (((record.status >> 13) & 3) == 2) ++expected_dropped_;
  }

  // DECODER SIDE

  Bits fc_output_;
  BackEnd::FcOutcome last_outcome_;

  Drive idle_drive() { return Drive{}; }

  void idle(int cycles) {
    for (int n = 0; n < cycles; ++n) step(idle_drive());
  }

  // Streams of one block, each answered by a verdict, then the done token.
  void run_block(const Block &block, const FramePlan *plan) {
    for (size_t s = 0; s < block.streams.size(); ++s) {
      const Bits &bits = block.streams[s];
      int words = int(bits.size() / 32);
      for (int w = 0; w < words; ++w) {
        if (bench_.chance(0.05)) step(idle_drive());
        Drive drive;
        drive.hd = true;
        drive.block = &block;
        drive.half_iter = int(s) + 1;
        drive.first = w == 0;
        drive.last = w + 1 == words;
        for (int k = 0; k < 32; ++k) drive.word |= uint32_t(bits[32 * w + k] & 1) << k;
        step(drive);
      }
      // The decoder waits for the verdict before it goes on.
      int n = 0;
      while (!verdicts_.empty()) {
        step(idle_drive());
        bench_.check(++n < 40, "no verdict");
      }
      idle(int(bench_.uniform(0, 20)));
    }
    if (block.is_fc) fc_output_ = block.streams.back();
    Drive done;
    done.block = &block;
    done.done = true;
    done.plan = plan;
    step(done);

    if (block.is_fc) {
      if (!stream_passes(block.streams.back(), true)) return;
      // Map query, answered after a few cycles
      int n = 0;
      while (!bench_.dut().mq_valid) {
        step(idle_drive());
        bench_.check(++n < 20, "no map query");
      }
      idle(int(bench_.uniform(0, 6)));
      Drive answer;
      answer.map_answer = true;
      answer.plan = plan;
      step(answer);
      step(idle_drive());
    }
  }

  // A frame's FC and PBs. A positive cut stops driving after that many cycles.
  void run_frame(const FramePlan &plan, int cut = 0, bool long_pbs = false) {
    Block fc;
    fc.is_fc = true;
    fc.frame_id = plan.frame_id;
    fc.pb_size = 0;
    int streams = int(bench_.uniform(1, 3));
    for (int s = 0; s < streams; ++s) {
      bool last = s + 1 == streams;
      fc.streams.push_back(last && plan.fc_good ? plan.fc : bad_copy(plan.fc));
    }
    fc.iterations = streams;
    uint64_t start = bench_.cycle();
    run_block(fc, &plan);
    idle(3);

    // PBs follow the back end's token, as the demapper does.
    bench_.check(token_frame_id_ == plan.frame_id, "no frame token for frame " + std::to_string(plan.frame_id));
    bool carries = token_type_ == 0 || token_type_ == 3;
    if (!token_admitted_ || !carries) return;
    std::vector<Block> blocks = pb_blocks(plan);
    if (long_pbs) {
      for (Block &block : blocks) block.short_pb = false;
    }
    for (const Block &block : blocks) {
      if (cut > 0 && bench_.cycle() - start > uint64_t(cut)) return;
      run_block(block, &plan);
      idle(long_pbs ? 600 : int(bench_.uniform(0, 30)));
    }
  }

  void reset_mid_frame() {
    // Reset with the streams open and a stream word offered
    auto &d = bench_.dut();
    d.rst_n = 0;
    int hold = int(bench_.uniform(1, 5));
    for (int c = 0; c < hold; ++c) {
      d.hd_valid = 1;
      d.done_valid = 0;
      d.rxpb_tready = 1;
      d.rxfc_tready = 1;
      d.reenc_ready = 1;
      d.eval();
      bench_.check(!d.rxpb_tvalid && !d.rxfc_tvalid && !d.frame_valid && !d.reenc_valid && !d.verdict_valid &&
                       !d.mq_valid && !d.sack_valid,
                   "an output is valid during reset");
      bench_.tick();
    }
    d.rst_n = 1;
    d.hd_valid = 0;
    d.eval();
    bench_.check(!d.rxpb_tvalid && !d.rxfc_tvalid && !d.frame_valid && !d.reenc_valid && !d.verdict_valid,
                 "outputs valid right after reset");
    model_ = std::make_unique<BackEnd>();
    verdicts_.clear();
    rxpb_expected_.clear();
    rxfc_expected_.clear();
    sack_expected_.clear();
    frames_expected_.clear();
    reenc_expected_.clear();
    reenc_ids_.clear();
    reenc_used_.clear();
    decide_pending_ = false;
    done_cycles_.clear();
    missed_ = expected_missed_;
    dropped_ = expected_dropped_;
    fcs_sent_ = 0;
    host_missed_ = 0;
    host_records_ = 0;
    host_records_missed_ = 0;
    host_record_.clear();
    admitted_tags_.clear();
    status_tags_.clear();
    fc_failed_ = expected_fc_failed_;
  }

  void finish() {
    host_pattern_ = HostPattern::random;
    int n = 0;
    while (!rxpb_expected_.empty() || !rxfc_expected_.empty() || !reenc_expected_.empty()) {
      step(idle_drive());
      bench_.check(++n < 200000, "streams did not drain");
    }
    idle(20);
    bench_.check(sack_expected_.empty(), "SACK results missing");
    bench_.check(frames_expected_.empty(), "frame tokens missing");
    bench_.check(model_->occupancy() == 0, "model still holds records");
    bench_.check(dropped_ == expected_dropped_, "dropped pulses " + std::to_string(dropped_) + ", model " +
                                                    std::to_string(expected_dropped_));
    bench_.check(missed_ == expected_missed_, "missed pulses " + std::to_string(missed_) + ", model " +
                                                  std::to_string(expected_missed_));
    bench_.check(fc_failed_ == expected_fc_failed_, "FC failure pulses");

    // Every FC gives a record or a missed count, and a frame refused for
    // status room is the only one with both.
    bench_.check(host_records_ + host_missed_ - host_records_missed_ == fcs_sent_,
                 std::to_string(fcs_sent_) + " FCs gave " + std::to_string(host_records_) + " records and " +
                     std::to_string(host_missed_) + " missed counts, " + std::to_string(host_records_missed_) +
                     " of them both");
    for (int tag : status_tags_) {
      bench_.check(admitted_tags_.count(tag) == 1,
                   "PB status of FC frame ID " + std::to_string(tag) + " without an admitted FC record");
    }
    if (mode_ == "fc_queue") bench_.check(no_room_pass_ + no_room_fail_ > 0, "the FC queue test refused no frame");
    if (mode_ == "fc_held") {
      bench_.check(no_room_pass_ > 0 && no_room_fail_ > 0, "the held FC stream refused no frame of each kind");
    }
    if (mode_ == "latency") {
      std::printf("rx_back_latency: worst done-to-status %llu cycles\n", static_cast<unsigned long long>(worst_latency_));
      bench_.check(worst_latency_ <= 300, "done-to-status latency " + std::to_string(worst_latency_) + " cycles, budget 300");
    }
    if (mode_ == "stall") bench_.check(expected_dropped_ > 0, "the stall test dropped no body");
    if (mode_ == "missed") bench_.check(expected_missed_ > 0, "the missed-frame test missed no frame");
  }
};

}  // namespace

int main(int argc, char **argv) {
  RxBackTest test(argc, argv);
  test.run();
  return 0;
}
