#include <algorithm>
#include <deque>
#include <string>
#include <vector>

#include "Vnks_demapper_tb_top.h"
#include "nks_model_rx.h"
#include "nks_tb.h"

using nks::CodeRate;
using nks::PbSize;
using nks::Robo;
using namespace nks::rx;

namespace {

constexpr int kSymFc = 1;
constexpr int kSymPayload = 2;
constexpr int kSymSound = 3;
constexpr int kSingleCarrier = -2;  // tone map with one loaded carrier

// RTL encodings of the token fields
int rtl_size(PbSize size) { return size == PbSize::fc ? 0 : size == PbSize::small ? 1 : 2; }

struct InBeat {
  Carrier carrier;
  bool last = false;  // last carrier of the symbol
  int frame_id = 0;
  int kind = kSymPayload;
  bool sym_last = false;
  bool erased = false;
};

struct ExpectedRow {
  int frame_id = 0;
  int pb_size = 0;
  int rate = 0;
  int robo = 0;
  int iter_limit = 0;
  RowBeat beat;
};

struct Frame {
  int frame_id = 0;
  int used = 128;
  FrameFormat format;
  int iter_limit = 4;
  bool fc_fail = false;
  bool refused = false;
  bool fc_erased = false;
  bool sound = false;
  std::vector<Carrier> fc;
  std::vector<std::vector<Carrier>> payload;
  std::vector<bool> erased;
};

using Bench = nks::Bench<Vnks_demapper_tb_top>;

class DemapperTest {
 public:
  DemapperTest(int argc, char **argv) : bench_(argc, argv, 20'000'000) {
    for (int n = 1; n < argc; ++n) {
      std::string arg = argv[n];
      if (arg.rfind("+mode=", 0) == 0) mode_ = arg.substr(6);
    }
  }

  void run() {
    const std::string &mode = mode_;
    ready_probability_ = bench_.plusarg("stall", 1) ? 0.7 : 1.0;
    valid_probability_ = bench_.plusarg("stall", 1) ? 0.8 : 1.0;
    fc_iter_limit_ = int(bench_.uniform(1, 16));

    bench_.reset();
    idle(3);

    if (mode == "rate") {
      run_rate();
    } else if (mode == "orphan") {
      run_orphans(int(bench_.plusarg("frames", 8)));
    } else if (mode == "reset") {
      run_reset();
    } else if (mode == "short") {
      run_short(int(bench_.plusarg("frames", 12)));
    } else if (mode == "codes") {
      for (int code = 1; code <= 8; ++code) {
        Frame frame = make_frame(next_id(), 300, Robo::off, int(bench_.uniform(1, 2)), code);
        run_frame(frame);
      }
      // A tone map with a single loaded carrier
      Frame single = make_frame(next_id(), 128, Robo::off, 1, kSingleCarrier);
      run_frame(single);
    } else {
      int frames = int(bench_.plusarg("frames", 12));
      for (int n = 0; n < frames; ++n) {
        Robo robo = Robo::off;
        if (mode == "robo") {
          robo = Robo(1 + n % 3);
        } else if (bench_.chance(0.25)) {
          robo = Robo(bench_.uniform(1, 3));
        }
        // ROBO runs alternate few and many carriers; MINI-ROBO above 1,088
        // used carriers skips the rotation steps that do not fit the block.
        int used = mode == "robo" && (n / 3) % 2 == 1 ? int(bench_.uniform(1089, 1974))
                                                       : int(bench_.uniform(128, 420));
        Frame frame = make_frame(next_id(), used, robo, int(bench_.uniform(1, 3)), -1);
        run_frame(frame);
      }
    }
    bench_.pass("rows=" + std::to_string(rows_checked_) + " frames=" + std::to_string(frames_done_) +
                " restarts=" + std::to_string(restarts_) + " orphans=" + std::to_string(orphans_));
  }

 private:
  Bench bench_;
  std::string mode_ = "random";
  double ready_probability_ = 0.7;
  double valid_probability_ = 0.8;
  int fc_iter_limit_ = 4;
  int frame_counter_ = 0;
  std::deque<ExpectedRow> expected_;
  std::deque<int> expected_done_;
  uint64_t rows_checked_ = 0;
  int frames_done_ = 0;
  int restarts_ = 0;  // ROBO tokens sent during another frame's search
  int orphans_ = 0;  // frames whose payload came without frame information

  int next_id() { return (frame_counter_++ * 37 + 5) & 255; }

  // STIMULUS

  Carrier random_carrier(int code) {
    Carrier c;
    int range = bench_.chance(0.05) ? 8191 : 5600;
    c.i = int32_t(bench_.uniform(0, 2 * range)) - range;
    c.q = int32_t(bench_.uniform(0, 2 * range)) - range;
    c.weight = bench_.chance(0.03) ? 0 : uint32_t(bench_.uniform(0x10, 0xCF));
    c.code = uint8_t(code);
    return c;
  }

  int coded_bits(const FrameFormat &format) {
    PbSize size = block_size(format);
    CodeRate rate = block_rate(format);
    int info = size == PbSize::small ? 1088 : 4160;
    int parity = rate == CodeRate::half ? info : rate == CodeRate::r16_21 ? info * 5 / 16 : info / 8;
    int copies = format.robo == Robo::mini ? 5 : format.robo == Robo::standard ? 4
                 : format.robo == Robo::high_speed ? 2 : 1;
    return (info + parity) * copies;
  }

  // One frame. A negative code draws a random tone map.
  Frame make_frame(int frame_id, int used, Robo robo, int pb_count, int code) {
    Frame frame;
    frame.frame_id = frame_id;
    frame.used = used;
    frame.format.robo = robo;
    frame.format.pb_size = bench_.chance(0.7) ? PbSize::small : PbSize::large;
    frame.format.rate = CodeRate(bench_.uniform(0, 2));
    frame.format.pb_count = pb_count;
    if (code == kSingleCarrier) {
      frame.format.pb_size = PbSize::small;
      frame.format.rate = CodeRate::r8_9;
    }
    frame.format.used_carriers = used;
    frame.iter_limit = int(bench_.uniform(1, 16));
    frame.fc_erased = bench_.chance(0.05);
    frame.fc_fail = bench_.chance(0.05);
    frame.refused = !frame.fc_fail && bench_.chance(0.05);
    for (int i = 0; i < used; ++i) frame.fc.push_back(random_carrier(0));
    frame.sound = code == -1 && robo == Robo::off && !frame.fc_fail && bench_.chance(0.05);
    if (frame.sound) {
      frame.refused = false;
      frame.format.pb_count = 0;
    }

    std::vector<int> map(used);
    int bits_per_symbol = 0;
    int loaded = int(bench_.uniform(0, used - 1));
    for (int i = 0; i < used; ++i) {
      int c = code;
      if (code == kSingleCarrier) {
        c = i == loaded ? int(bench_.uniform(5, 8)) : 0;
      } else if (c < 0) {
        int draw = int(bench_.uniform(0, 19));
        c = draw < 9 ? draw : draw < 17 ? int(bench_.uniform(4, 8)) : int(bench_.uniform(9, 15));
      }
      map[i] = c;
      bits_per_symbol += int(nks_bits(c));
    }
    if (robo != Robo::off) bits_per_symbol = 2 * used;
    if (bits_per_symbol == 0) {
      map[0] = 2;
      bits_per_symbol = 2;
    }

    // Usually enough symbols, sometimes one spare, sometimes too few.
    int needed = coded_bits(frame.format) * pb_count;
    int symbols = (needed + bits_per_symbol - 1) / bits_per_symbol;
    if (bench_.chance(0.2)) symbols += 1;
    if (bench_.chance(0.15)) symbols = std::max(1, symbols - int(bench_.uniform(1, 2)));
    symbols = std::min(symbols, 800);
    for (int s = 0; s < symbols; ++s) {
      std::vector<Carrier> carriers;
      for (int i = 0; i < used; ++i) carriers.push_back(random_carrier(map[i]));
      frame.payload.push_back(carriers);
      frame.erased.push_back(bench_.chance(0.08));
    }
    return frame;
  }

  static unsigned nks_bits(int code) {
    static const unsigned bits[16] = {0, 1, 2, 3, 4, 6, 8, 10, 12, 0, 0, 0, 0, 0, 0, 0};
    return bits[code & 15];
  }

  // EXPECTED VALUES (reference model)

  void expect_frame(const Frame &frame) {
    std::vector<int32_t> fc_llrs = demap_symbol(frame.fc, true, frame.fc_erased);
    for (const RowBeat &beat : fc_rows(fc_llrs)) {
      ExpectedRow row;
      row.frame_id = frame.frame_id;
      row.pb_size = 0;
      row.iter_limit = fc_iter_limit_;
      row.beat = beat;
      expected_.push_back(row);
    }
  }

  void expect_payload(const Frame &frame) {
    expected_done_.push_back(frame.frame_id);
    if (frame.fc_fail || frame.refused || frame.sound) return;
    std::vector<int32_t> stream;
    bool qpsk = frame.format.robo != Robo::off;
    for (size_t s = 0; s < frame.payload.size(); ++s) {
      std::vector<int32_t> llrs = demap_symbol(frame.payload[s], qpsk, frame.erased[s]);
      stream.insert(stream.end(), llrs.begin(), llrs.end());
    }
    for (const RowBeat &beat : payload_rows(stream, frame.format)) {
      ExpectedRow row;
      row.frame_id = frame.frame_id;
      row.pb_size = rtl_size(block_size(frame.format));
      row.rate = int(block_rate(frame.format));
      row.robo = int(frame.format.robo);
      row.iter_limit = frame.iter_limit;
      row.beat = beat;
      expected_.push_back(row);
    }
  }

  // CYCLE LOOP

  std::deque<InBeat> input_;
  bool holding_ = false;
  bool force_valid_ = false;  // offer a beat in the next cycle

  void queue_symbol(const Frame &frame, const std::vector<Carrier> &carriers, int kind, bool sym_last,
                    bool erased) {
    for (size_t i = 0; i < carriers.size(); ++i) {
      InBeat beat;
      beat.carrier = carriers[i];
      beat.last = i + 1 == carriers.size();
      beat.frame_id = frame.frame_id;
      beat.kind = kind;
      beat.sym_last = sym_last;
      beat.erased = erased;
      input_.push_back(beat);
    }
  }

  // The synchronizer's end of a frame, for one cycle
  void pulse_frame_end(int frame_id) {
    auto &d = bench_.dut();
    d.frame_end = 1;
    d.frame_end_id = frame_id;
    step(ready_probability_, valid_probability_);
    d.frame_end = 0;
  }

  void drive_frame_info(const Frame &frame, bool on) {
    auto &d = bench_.dut();
    d.frame_valid = on;
    d.frame_id = frame.frame_id;
    d.frame_pb_size = rtl_size(frame.format.pb_size);
    d.frame_rate = int(frame.format.rate);
    d.frame_robo = int(frame.format.robo);
    d.frame_pb_count = frame.fc_fail || frame.sound ? 0 : frame.format.pb_count;
    d.frame_used_carriers = frame.used;
    d.frame_iter_limit = frame.iter_limit;
    d.frame_fc_fail = frame.fc_fail;
    d.frame_refused = frame.refused;
  }

  // One clock: drive, sample the handshakes, advance.
  void step(double ready_probability, double valid_probability) {
    auto &d = bench_.dut();
    d.fc_iter_limit = fc_iter_limit_;
    if (!holding_ && !input_.empty() && (force_valid_ || bench_.chance(valid_probability))) holding_ = true;
    force_valid_ = false;
    d.in_valid = holding_;
    if (holding_) {
      const InBeat &b = input_.front();
      d.in_point_i = b.carrier.i & 0x3FFF;
      d.in_point_q = b.carrier.q & 0x3FFF;
      d.in_weight = b.carrier.weight;
      d.in_code = b.carrier.code;
      d.in_last = b.last;
      d.in_frame_id = b.frame_id;
      d.in_kind = b.kind;
      d.in_sym_last = b.sym_last;
      d.in_erased = b.erased;
    }
    d.row_ready = bench_.chance(ready_probability);
    d.eval();

    bool in_fire = d.in_valid && d.in_ready;
    bool row_fire = d.row_valid && d.row_ready;
    if (row_fire) check_row();
    if (d.frame_done) {
      bench_.check(!expected_done_.empty(), "unexpected frame_done");
      bench_.check(int(d.frame_done_id) == expected_done_.front(), "frame_done for the wrong frame");
      bench_.check(expected_.empty(), "frame_done before all rows of the frame");
      expected_done_.pop_front();
      ++frames_done_;
    }
    bench_.tick();
    if (in_fire) {
      input_.pop_front();
      holding_ = false;
    }
  }

  void check_row() {
    auto &d = bench_.dut();
    bench_.check(!expected_.empty(), "row beat with none expected");
    ExpectedRow e = expected_.front();
    expected_.pop_front();
    const RowBeat &b = e.beat;
    std::string where = "frame " + std::to_string(e.frame_id) + " pb " + std::to_string(b.pb_idx) +
                        " row " + std::to_string(b.row) + (b.parity ? "p" : "i");
    bench_.check(int(d.row_frame_id) == e.frame_id, where + ": frame ID");
    bench_.check(int(d.row_pb_idx) == b.pb_idx, where + ": pb_idx " + std::to_string(d.row_pb_idx));
    bench_.check(bool(d.row_is_fc) == b.is_fc, where + ": is_fc");
    bench_.check(bool(d.row_fail) == b.fail, where + ": fail");
    bench_.check(bool(d.row_last) == b.last, where + ": last");
    bench_.check(bool(d.row_pb_last) == b.pb_last, where + ": pb last");
    bench_.check(int(d.row_iter_limit) == e.iter_limit, where + ": iteration limit");
    bench_.check(int(d.row_pb_size) == e.pb_size, where + ": pb size");
    bench_.check(int(d.row_rate) == e.rate, where + ": rate");
    bench_.check(int(d.row_robo) == e.robo, where + ": robo");
    if (!b.fail) {
      bench_.check(bool(d.row_parity) == b.parity, where + ": kind");
      bench_.check(int(d.row_index) == b.row, where + ": row index " + std::to_string(d.row_index));
      bench_.check(bool(d.row_accumulate) == b.accumulate, where + ": accumulate");
      for (int c = 0; c < 4; ++c) {
        int value = int(int8_t(uint8_t(d.row_data >> (8 * c))));
        bench_.check(value == b.llr[c], where + ": column " + std::to_string(c) + " is " +
                                            std::to_string(value) + ", model " + std::to_string(b.llr[c]));
      }
    }
    ++rows_checked_;
  }

  void idle(int cycles) {
    for (int n = 0; n < cycles; ++n) step(1.0, 0.0);
  }

  void drain(int limit) {
    int n = 0;
    while ((!input_.empty() || !expected_.empty() || !expected_done_.empty()) && n < limit) {
      step(ready_probability_, valid_probability_);
      ++n;
    }
    bench_.check(n < limit, "frame did not drain: " + std::to_string(input_.size()) + " beats, " + std::to_string(expected_.size()) + " rows, " + std::to_string(expected_done_.size()) + " ends left");
  }

  // FRAMES

  void run_frame(const Frame &frame) {
    // FC symbol, then its rows
    expect_frame(frame);
    queue_symbol(frame, frame.fc, kSymFc, false, frame.fc_erased);
    int n = 0;
    while (!expected_.empty() || !input_.empty()) {
      step(ready_probability_, valid_probability_);
      bench_.check(++n < 100000, "FC rows did not arrive");
    }

    // Payload offered before its frame information
    expect_payload(frame);
    int kind = frame.sound ? kSymSound : kSymPayload;
    for (size_t s = 0; s < frame.payload.size(); ++s) {
      queue_symbol(frame, frame.payload[s], kind, s + 1 == frame.payload.size(), frame.erased[s]);
    }
    int delay = int(bench_.uniform(0, 40));
    for (int c = 0; c < delay; ++c) step(ready_probability_, valid_probability_);

    // In ROBO runs a token of another ROBO frame, whose payload never comes,
    // often arrives first, so the real token lands in the middle of its search.
    if (mode_ == "robo" && frame.format.robo != Robo::off && bench_.chance(0.5)) {
      Frame other = frame;
      other.frame_id = (frame.frame_id + 128) & 255;
      other.format.robo = Robo(1 + int(frame.format.robo) % 3);
      other.used = int(bench_.uniform(128, 1974));
      other.fc_fail = false;
      other.refused = false;
      drive_frame_info(other, true);
      step(ready_probability_, valid_probability_);
      drive_frame_info(other, false);
      int wait = int(bench_.uniform(1, 900));
      for (int c = 0; c < wait; ++c) step(ready_probability_, valid_probability_);
      ++restarts_;
    }
    drive_frame_info(frame, true);
    step(ready_probability_, valid_probability_);
    drive_frame_info(frame, false);

    // As at the top level, the synchronizer ends the frame after its
    // information, while its payload is still on the way.
    if (mode_ == "orphan") {
      int wait = int(bench_.uniform(0, 3000));
      for (int c = 0; c < wait; ++c) step(ready_probability_, valid_probability_);
      pulse_frame_end(frame.frame_id);
    }
    drain(50'000'000);
  }

  // Frames of three or four PBs whose payload ends in the first half of its
  // symbols. Every PB that the payload does not complete must come out as a
  // fail record, also while the output is stalled.
  void run_short(int frames) {
    for (int n = 0; n < frames; ++n) {
      Frame frame;
      do {
        frame = make_frame(next_id(), int(bench_.uniform(128, 420)), Robo::off, int(bench_.uniform(3, 4)), -1);
      } while (frame.sound || frame.fc_fail || frame.refused);
      size_t kept = size_t(bench_.uniform(1, std::max<size_t>(1, frame.payload.size() / 2)));
      frame.payload.resize(kept);
      frame.erased.resize(kept);
      run_frame(frame);
    }
  }

  // Payload symbols of a frame whose information never comes, offered before
  // or after the synchronizer ends that frame. They must be held until that
  // end, then taken with no row and no frame_done, and counted once. The
  // good frame after each must come out exact.
  void run_orphans(int rounds) {
    auto &d = bench_.dut();
    for (int round = 0; round < rounds; ++round) {
      Robo robo = bench_.chance(0.3) ? Robo(bench_.uniform(1, 3)) : Robo::off;
      Frame orphan = make_frame(next_id(), int(bench_.uniform(128, 420)), robo, int(bench_.uniform(1, 3)), -1);
      orphan.sound = false;

      // Its FC symbol passed the demapper but was lost further on
      if (bench_.chance(0.5)) {
        expect_frame(orphan);
        queue_symbol(orphan, orphan.fc, kSymFc, false, orphan.fc_erased);
        int n = 0;
        while (!expected_.empty() || !input_.empty()) {
          step(ready_probability_, valid_probability_);
          bench_.check(++n < 100000, "FC rows of the orphan frame did not arrive");
        }
      }

      bool end_first = bench_.chance(0.5);
      if (end_first) pulse_frame_end(orphan.frame_id);
      size_t beats = 0;
      for (size_t s = 0; s < orphan.payload.size(); ++s) {
        queue_symbol(orphan, orphan.payload[s], kSymPayload, s + 1 == orphan.payload.size(), orphan.erased[s]);
        beats += orphan.payload[s].size();
      }
      if (!end_first) {
        // Held, also past the end of another frame
        int wait = int(bench_.uniform(200, 3000));
        for (int c = 0; c < wait; ++c) step(ready_probability_, valid_probability_);
        pulse_frame_end((orphan.frame_id + 1) & 255);
        for (int c = 0; c < 200; ++c) step(ready_probability_, valid_probability_);
        bench_.check(input_.size() == beats, "a payload symbol without frame information was taken " +
                                                 std::string("before its frame ended"));
        bench_.check(int(d.orphan_count) == orphans_, "orphan count moved before the frame ended");
        pulse_frame_end(orphan.frame_id);
      }
      int n = 0;
      while (!input_.empty()) {
        step(ready_probability_, valid_probability_);
        bench_.check(++n < 1000000, "payload of an ended frame without information was not taken");
      }
      ++orphans_;
      idle(20);
      bench_.check(int(d.orphan_count) == orphans_, "orphan count " + std::to_string(d.orphan_count) +
                                                        ", frames dropped " + std::to_string(orphans_));

      // A good frame straight after
      Frame good = make_frame(next_id(), int(bench_.uniform(128, 420)), Robo(bench_.uniform(0, 3)),
                              int(bench_.uniform(1, 3)), -1);
      good.fc_fail = false;
      good.refused = false;
      run_frame(good);
    }
    bench_.check(int(bench_.dut().orphan_count) == orphans_, "final orphan count");
  }

  void run_reset() {
    for (int round = 0; round < 3; ++round) {
      Frame frame = make_frame(next_id(), int(bench_.uniform(128, 400)), Robo(bench_.uniform(0, 3)), 3, -1);
      frame.fc_fail = false;
      frame.refused = false;
      expect_frame(frame);
      queue_symbol(frame, frame.fc, kSymFc, false, frame.fc_erased);
      while (!expected_.empty()) step(ready_probability_, valid_probability_);
      for (size_t s = 0; s < frame.payload.size(); ++s) {
        queue_symbol(frame, frame.payload[s], kSymPayload, s + 1 == frame.payload.size(), frame.erased[s]);
      }
      drive_frame_info(frame, true);
      step(1.0, 1.0);
      drive_frame_info(frame, false);

      // Rows are not checked before the reset, the frame is lost.
      int cut = int(bench_.uniform(10, 3000));
      for (int c = 0; c < cut; ++c) {
        auto &d = bench_.dut();
        if (!holding_ && !input_.empty()) holding_ = true;
        d.in_valid = holding_;
        if (holding_) {
          const InBeat &b = input_.front();
          d.in_point_i = b.carrier.i & 0x3FFF;
          d.in_point_q = b.carrier.q & 0x3FFF;
          d.in_weight = b.carrier.weight;
          d.in_code = b.carrier.code;
          d.in_last = b.last;
          d.in_frame_id = b.frame_id;
          d.in_kind = b.kind;
          d.in_sym_last = b.sym_last;
          d.in_erased = b.erased;
        }
        d.row_ready = bench_.chance(0.7);
        d.eval();
        bool fire = d.in_valid && d.in_ready;
        bench_.tick();
        if (fire) {
          input_.pop_front();
          holding_ = false;
        }
      }
      // Reset with a carrier offered: nothing may be taken or offered
      auto &d = bench_.dut();
      input_.clear();
      holding_ = false;
      d.rst_n = 0;
      int hold = int(bench_.uniform(1, 5));
      for (int c = 0; c < hold; ++c) {
        d.in_valid = 1;
        d.in_kind = kSymSound;
        d.row_ready = 1;
        d.eval();
        bench_.check(!d.in_ready, "in_ready during reset");
        bench_.check(!d.row_valid, "row_valid during reset");
        bench_.check(!d.frame_done, "frame_done during reset");
        bench_.tick();
      }
      d.rst_n = 1;
      d.in_valid = 0;
      d.eval();
      bench_.check(!d.row_valid, "row_valid after reset");
      force_valid_ = true;

      // A clean frame straight after the reset
      Frame clean = make_frame(next_id(), int(bench_.uniform(128, 400)), Robo(bench_.uniform(0, 3)), 2, -1);
      clean.fc_fail = false;
      clean.refused = false;
      run_frame(clean);
    }
  }

  // Full-load symbol rate: 1,974 carriers of 4096-QAM, no stalls.
  void run_rate() {
    Frame frame = make_frame(next_id(), 1974, Robo::off, 5, 8);
    frame.format.pb_size = PbSize::large;
    frame.format.rate = CodeRate::r8_9;
    frame.fc_fail = false;
    frame.refused = false;
    frame.fc_erased = false;
    frame.payload.clear();
    for (int s = 0; s < 2; ++s) {
      std::vector<Carrier> carriers;
      for (int i = 0; i < frame.used; ++i) carriers.push_back(random_carrier(8));
      frame.payload.push_back(carriers);
    }
    frame.erased.assign(2, false);
    ready_probability_ = 1.0;
    valid_probability_ = 1.0;

    expect_frame(frame);
    queue_symbol(frame, frame.fc, kSymFc, false, false);
    while (!expected_.empty()) step(1.0, 1.0);
    expect_payload(frame);
    drive_frame_info(frame, true);
    step(1.0, 1.0);
    drive_frame_info(frame, false);
    idle(100);
    size_t rows_before = rows_checked_;
    for (size_t s = 0; s < frame.payload.size(); ++s) {
      queue_symbol(frame, frame.payload[s], kSymPayload, s + 1 == frame.payload.size(), false);
    }
    uint64_t start = bench_.cycle();
    size_t first_symbol = 0;
    while (input_.size() > frame.used) step(1.0, 1.0);
    first_symbol = size_t(bench_.cycle() - start);
    drain(1'000'000);
    uint64_t rows = rows_checked_ - rows_before;
    std::printf("demapper_rate: first symbol taken in %zu cycles, %llu rows\n", first_symbol,
                static_cast<unsigned long long>(rows));
    bench_.check(first_symbol <= 5922 + 16, "a 4096-QAM symbol took " + std::to_string(first_symbol) +
                                                 " cycles, budget 5,922");
  }
};

}  // namespace

int main(int argc, char **argv) {
  DemapperTest test(argc, argv);
  test.run();
  return 0;
}
