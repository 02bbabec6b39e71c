#include <cstdint>
#include <deque>
#include <string>

#include "Vnks_top_rx_flight.h"
#include "nks_tb.h"

// Frames in flight from random preamble blocks, frame-info tokens, drops,
// late tokens and frame ends, with resets between frames. rx_in_flight is
// checked in every cycle against the rules of the top chapter: a frame opens
// with its preamble block and closes at its token when the FC failed or it
// has no payload, at its drop, or at its frame end, and a token after its
// frame's drop closes nothing. Some frames after a reset reuse the ID of a
// frame dropped before it, or ID 0, and fail their FC, so they close at their
// token only if the reset forgot the drop.
namespace {

struct Frame {
  uint32_t id = 0;
  bool payload = false;  // the token came and announced payload
};

class FlightBench {
 public:
  FlightBench(int argc, char** argv) : bench_(argc, argv, 4000000), dut_(bench_.dut()) {
    frames_ = int(bench_.plusarg("frames", 4000));
  }

  void run() {
    idle();
    bench_.reset();
    next_id_ = uint32_t(bench_.uniform(0, 255));
    while (started_ < frames_) {
      if (since_reset_ > 200 || (since_reset_ > 20 && bench_.chance(0.002))) reset();
      step();
    }
    while (!open_.empty()) step();
    bench_.check(closes_at_info_ > 0 && drops_ > 0 && late_tokens_ > 0 && ends_ > 0 && stale_drops_ > 0,
                 "a kind of close was never made");
    bench_.pass("frames=" + std::to_string(started_) + " resets=" + std::to_string(resets_) +
                " late_tokens=" + std::to_string(late_tokens_) + " stale_drops=" + std::to_string(stale_drops_));
  }

 private:
  void idle() {
    dut_.frame_start = 0;
    dut_.frame_valid = 0;
    dut_.frame_id = 0;
    dut_.frame_sym_count = 0;
    dut_.frame_fc_fail = 0;
    dut_.frame_done = 0;
    dut_.frame_drop = 0;
    dut_.frame_drop_id = 0;
  }

  // The drop is forgotten, and the next frame may reuse the dropped ID
  void reset() {
    idle();
    bench_.reset(unsigned(bench_.uniform(1, 4)));
    open_.clear();
    late_id_ = -1;
    reuse_due_ = false;
    if (dropped_id_ >= 0) {
      next_id_ = bench_.chance(0.5) ? 0 : uint32_t(dropped_id_);
      reuse_due_ = true;
    } else {
      next_id_ = uint32_t(bench_.uniform(0, 255));
    }
    dropped_id_ = -1;
    since_reset_ = 0;
    resets_++;
  }

  bool fc_pending() const { return !open_.empty() && !open_.back().payload; }

  void step() {
    idle();
    dut_.frame_id = uint32_t(bench_.uniform(0, 255));
    dut_.frame_drop_id = uint32_t(bench_.uniform(0, 255));
    const bool was_open = !open_.empty();
    std::deque<Frame> next = open_;

    // Frame end of the oldest frame with payload
    if (!next.empty() && next.front().payload && bench_.chance(0.04)) {
      dut_.frame_done = 1;
      next.pop_front();
      ends_++;
    }

    // Token or drop of the frame whose FC is on its way, or a late token
    if (fc_pending() && bench_.chance(0.05)) {
      Frame& frame = next.back();
      const bool reused = reuse_due_ && frame.id == next_reuse_id_;
      if (!reused && bench_.chance(0.15)) {
        dut_.frame_drop = 1;
        dut_.frame_drop_id = frame.id;
        dropped_id_ = int(frame.id);
        late_id_ = bench_.chance(0.6) ? int(frame.id) : -1;
        next.pop_back();
        drops_++;
      } else {
        token(frame.id, reused);
        if (dut_.frame_fc_fail || dut_.frame_sym_count == 0) {
          next.pop_back();
          closes_at_info_++;
        } else {
          frame.payload = true;
        }
        if (reused) {
          reuse_due_ = false;
          stale_drops_++;
        }
      }
    } else if (late_id_ >= 0 && bench_.chance(0.01)) {
      token(uint32_t(late_id_), false);
      late_id_ = -1;
      dropped_id_ = -1;
      late_tokens_++;
    }

    // Preamble block of the next frame, while no FC is on its way
    if (!fc_pending() && open_.size() < 2 && started_ < frames_ && bench_.chance(0.02)) {
      dut_.frame_start = 1;
      if (reuse_due_) next_reuse_id_ = next_id_;
      next.push_back({next_id_, false});
      next_id_ = (next_id_ + 1) & 0xff;
      if (late_id_ >= 0 && next_id_ == uint32_t(late_id_)) late_id_ = -1;
      started_++;
      since_reset_++;
    }

    dut_.eval();
    const bool expected = dut_.frame_start || was_open;
    bench_.check(dut_.rx_in_flight == expected, std::string("rx_in_flight ") + (expected ? "low" : "high") +
                                                    " with " + std::to_string(open_.size()) + " frames open");
    bench_.tick();
    open_ = next;
  }

  // A reused frame fails its FC, so only a forgotten drop can keep it open
  void token(uint32_t id, bool reused) {
    dut_.frame_valid = 1;
    dut_.frame_id = id;
    dut_.frame_fc_fail = reused || bench_.chance(0.25);
    dut_.frame_sym_count = bench_.chance(0.1) ? 0 : uint32_t(bench_.uniform(1, 4095));
  }

  nks::Bench<Vnks_top_rx_flight> bench_;
  Vnks_top_rx_flight& dut_;
  std::deque<Frame> open_;
  int frames_ = 0;
  int started_ = 0;
  int since_reset_ = 0;
  uint32_t next_id_ = 0;
  uint32_t next_reuse_id_ = 0;
  bool reuse_due_ = false;
  int dropped_id_ = -1;
  int late_id_ = -1;
  int resets_ = 0;
  int closes_at_info_ = 0;
  int drops_ = 0;
  int late_tokens_ = 0;
  int ends_ = 0;
  int stale_drops_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  FlightBench bench(argc, argv);
  bench.run();
  return 0;
}
