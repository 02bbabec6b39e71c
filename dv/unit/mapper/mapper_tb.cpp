#include <algorithm>
#include <array>
#include <climits>
#include <deque>
#include <string>
#include <vector>

#include "Vnks_mapper_tb_top.h"
#include "nks_model.h"
#include "nks_tb.h"

namespace {

using nks::Band;
using nks::Bits;
using nks::CarrierMask;
using nks::Cint;
using nks::FrameType;
using nks::Loading;
using nks::Robo;
using nks::ToneMap;

constexpr int kSlots = 17;
constexpr int kBins = 4096;
constexpr int kSymFc = 1;
constexpr int kSymPayload = 2;
constexpr int kSymSound = 3;

struct Frame {
  int id = 0;
  FrameType type = FrameType::data;
  Robo robo = Robo::off;
  int slot = 0;
  int gi = 556;
  int fc_gi = 756;
  int pb_count = 1;
  int sym_count = 1;
  bool discard = false;
  ToneMap map;
  CarrierMask mask;
  Bits fc_item;
  Bits payload_item;
  size_t starve_at = SIZE_MAX;  // payload bits sent before the stream stalls
  int late_strobes = 0;         // deadline strobes sent at the stall
  bool tail = false;            // the rest of the frame's deadlines follow, and its late bits come only
                                // after its last symbol has left, as after the PPDU's last sample
};

struct Beat {
  uint8_t data = 0;
  uint8_t count = 0;
  bool last = false;
  bool is_fc = false;
  int frame_id = 0;
  size_t end_bit = 0;  // item bits up to the end of this beat
  int frame_index = 0;
};

struct ExpectedSymbol {
  std::vector<Cint> points;  // 4096 bins
  int frame_id;
  int kind;
  int sym_idx;
  int slot;
  int robo;
  int band;
  int gi;
  bool last;
};

struct ExpectedStatus {
  int frame_id;
  bool underrun;
  bool reserved;
  int frame_index;
};

// Cycles from the deadline strobe that makes a frame late to its status
// (modulation chapter, "Underrun")
constexpr uint64_t kUnderrunStatusDelay = 2;

// -----------------------------------------------------------------------------
// EXPECTED VALUES FROM THE REFERENCE MODEL
// -----------------------------------------------------------------------------
Loading payload_loading_of(const Frame &frame) {
  if (frame.type == FrameType::sound) return nks::sound_loading(frame.mask);
  if (frame.robo != Robo::off) return nks::qpsk_loading(frame.mask);
  return nks::payload_loading(frame.map, frame.mask);
}

std::vector<Cint> full_symbol(const std::vector<Cint> &carriers) {
  std::vector<Cint> bins(kBins);
  std::copy(carriers.begin(), carriers.end(), bins.begin());
  return bins;
}

// The first used carrier that a stall at `starve_at` payload bits leaves unfed.
nks::Underrun underrun_point(const Frame &frame, const Loading &loading) {
  nks::Underrun point;
  if (frame.starve_at == SIZE_MAX) return point;
  size_t position = 0;
  for (int s = 0; s < frame.sym_count; ++s) {
    for (size_t c = 0; c < loading.carrier.size(); ++c) {
      if (loading.bits[c] == 0) continue;
      if (position + loading.bits[c] > frame.starve_at) return nks::Underrun{1 + s, int(c)};
      position += loading.bits[c];
    }
  }
  return point;
}

// The status's reserved-code flag: a used carrier of a payload symbol with ROBO
// off holds a reserved code. In underrun it covers only the carriers placed
// before the underrun point.
bool expected_reserved(const Frame &frame) {
  if (frame.robo != Robo::off || frame.type == FrameType::sound || frame.sym_count == 0) return false;
  const Loading loading = payload_loading_of(frame);
  const nks::Underrun point = underrun_point(frame, loading);
  if (point.symbol == 0) return false;
  const size_t placed = point.symbol == 1 ? size_t(point.carrier) : loading.carrier.size();
  bool reserved = false;
  for (size_t c = 0; c < placed; ++c) reserved = reserved || nks::is_reserved(frame.map.code[loading.carrier[c]]);
  return reserved;
}

std::vector<ExpectedSymbol> expected_symbols(const Frame &frame) {
  std::vector<ExpectedSymbol> out;
  if (frame.discard) return out;
  const Loading loading = payload_loading_of(frame);
  const Bits payload = frame.type == FrameType::sound ? Bits{} : frame.payload_item;
  const auto bins = nks::map_frame(frame.fc_item, payload, nks::qpsk_loading(frame.mask), loading,
                                   frame.sym_count, underrun_point(frame, loading));
  for (int s = 0; s <= frame.sym_count; ++s) {
    ExpectedSymbol sym{full_symbol(bins.at(s)),
                       frame.id,
                       s == 0 ? kSymFc : frame.type == FrameType::sound ? kSymSound : kSymPayload,
                       s == 0 ? 0 : s - 1,
                       frame.slot,
                       int(frame.robo),
                       int(frame.mask.band),
                       s == 0 ? frame.fc_gi : frame.gi,
                       s == frame.sym_count};
    out.push_back(sym);
  }
  return out;
}

// -----------------------------------------------------------------------------
// STIMULUS
// -----------------------------------------------------------------------------
template <class Rng>
Bits random_bits(Rng &rng, size_t count) {
  Bits bits(count);
  for (auto &bit : bits) bit = rng() & 1;
  return bits;
}

void append_beats(std::deque<Beat> &beats, const Bits &item, bool is_fc, int frame_id, int frame_index) {
  for (size_t i = 0; i < item.size(); i += 4) {
    Beat beat;
    beat.count = uint8_t(std::min<size_t>(4, item.size() - i));
    for (int b = 0; b < beat.count; ++b) beat.data |= uint8_t(item[i + b] << b);
    beat.last = i + 4 >= item.size();
    beat.is_fc = is_fc;
    beat.frame_id = frame_id;
    beat.end_bit = i + beat.count;
    beat.frame_index = frame_index;
    beats.push_back(beat);
  }
}

class MapperBench {
 public:
  MapperBench(int argc, char **argv) : bench_(argc, argv, 20000000), dut_(bench_.dut()) {
    mode_ = "random";
    for (int i = 1; i < argc; ++i) {
      const std::string arg = argv[i];
      if (arg.rfind("+mode=", 0) == 0) mode_ = arg.substr(6);
      if (arg == "+idle_data=1") idle_data_ = true;
    }
  }

  void run() {
    idle_inputs();
    bench_.reset();
    if (mode_ == "random") {
      for (int i = 0; i < 12; ++i) frames_.push_back(random_frame(i));
    } else if (mode_ == "corner") {
      corner_frames();
    } else if (mode_ == "underrun") {
      underrun_frames(false);
    } else if (mode_ == "underrun_tail") {
      underrun_frames(true);
    } else if (mode_ == "reset") {
      for (int i = 0; i < 6; ++i) frames_.push_back(random_frame(i));
      reset_at_ = bench_.uniform(5000, 20000);
    } else {
      bench_.fail("unknown mode " + mode_);
    }
    simulate();
    bench_.check(symbols_checked_ > 0, "no symbol was checked");
    if (mode_ != "reset") bench_.check(takes_ == symbols_checked_, "one bank claim a symbol");
    if (mode_ == "underrun" || mode_ == "underrun_tail") {
      bench_.check(underrun_statuses_ == 3, std::to_string(underrun_statuses_) + " underrun statuses, 3 expected");
    }
    if (mode_ == "underrun_tail") bench_.check(tails_ == 3, std::to_string(tails_) + " late tails, 3 expected");
    bench_.pass("mode=" + mode_ + " frames=" + std::to_string(frames_done_) +
                " symbols=" + std::to_string(symbols_checked_) + " underruns=" + std::to_string(underrun_statuses_) +
                " with_reserved=" + std::to_string(reserved_underruns_) + " tails=" + std::to_string(tails_));
  }

 private:
  // ---------------------------------------------------------------------------
  // FRAMES
  // ---------------------------------------------------------------------------
  CarrierMask random_mask() {
    CarrierMask mask;
    mask.band = bench_.chance(0.5) ? Band::mhz50 : Band::mhz30;
    const int notches = int(bench_.uniform(0, 6));
    for (int n = 0; n < notches; ++n) {
      const int start = int(bench_.uniform(60, 1200));
      const int width = int(bench_.uniform(1, 60));
      for (int k = start; k < std::min(start + width, nks::kCarriers); ++k) mask.notched[k] = 1;
    }
    if (bench_.chance(0.3)) {
      for (int k = 0; k < nks::kCarriers; ++k)
        if (bench_.chance(0.1)) mask.notched[k] = 1;
    }
    return mask;
  }

  ToneMap random_map(bool reserved) {
    ToneMap map;
    const int top = int(bench_.uniform(1, 8));
    for (int k = 0; k < nks::kCarriers; ++k) {
      map.code[k] = uint8_t(bench_.uniform(0, top));
      if (reserved && bench_.chance(0.01)) map.code[k] = uint8_t(bench_.uniform(9, 15));
    }
    return map;
  }

  int total_bits(const Frame &frame) { return payload_loading_of(frame).total; }

  void size_payload(Frame &frame, bool exact_multiple_of_four = true) {
    const int per_symbol = total_bits(frame);
    if (frame.type == FrameType::sound || frame.pb_count == 0) {
      frame.payload_item.clear();
      return;
    }
    const size_t low = size_t(frame.sym_count - 1) * per_symbol + 1;
    const size_t high = size_t(frame.sym_count) * per_symbol + (bench_.chance(0.2) ? 37 : 0);
    size_t length = bench_.uniform(low, high);
    if (exact_multiple_of_four) length = (length + 3) & ~size_t(3);
    frame.payload_item = random_bits(bench_.rng(), length);
  }

  Frame random_frame(int index) {
    Frame frame;
    frame.id = int((index * 37 + 5) & 0xff);
    frame.slot = index % kSlots;
    frame.mask = random_mask();
    frame.map = random_map(bench_.chance(0.3));
    frame.gi = int(bench_.uniform(556, 4712));
    frame.fc_gi = bench_.chance(0.5) ? 756 : int(bench_.uniform(556, 4712));
    const int pick = int(bench_.uniform(0, 19));
    if (pick < 2) {
      frame.type = FrameType::sound;
      frame.pb_count = 0;
      frame.sym_count = int(bench_.uniform(1, 2));
    } else if (pick < 4) {
      frame.type = FrameType::sack;
      frame.pb_count = 0;
      frame.sym_count = 0;
    } else if (pick < 5) {
      frame.discard = true;
      frame.pb_count = int(bench_.uniform(1, 3));
      frame.sym_count = 2;
    } else {
      frame.type = bench_.chance(0.1) ? FrameType::beacon : FrameType::data;
      if (bench_.chance(0.25)) frame.robo = Robo(bench_.uniform(1, 3));
      frame.pb_count = int(bench_.uniform(1, 4));
      frame.sym_count = int(bench_.uniform(1, 3));
    }
    if (total_bits(frame) == 0 && frame.robo == Robo::off && frame.type != FrameType::sound) frame.map.code[600] = 2;
    const int used = int(nks::used_carriers(frame.mask).size());
    if (!frame.discard) frame.fc_item = random_bits(bench_.rng(), 2 * size_t(used));
    if (!frame.discard) size_payload(frame);
    return frame;
  }

  void refresh_fc(Frame &frame) {
    frame.fc_item = random_bits(bench_.rng(), 2 * nks::used_carriers(frame.mask).size());
  }

  void corner_frames() {
    // A single loaded carrier at 4096-QAM, over three symbols with a padded end
    Frame single = random_frame(0);
    single.type = FrameType::data;
    single.robo = Robo::off;
    single.discard = false;
    single.map = ToneMap{};
    single.map.code[777] = 8;
    single.mask = CarrierMask{};
    single.pb_count = 1;
    single.sym_count = 3;
    refresh_fc(single);
    single.payload_item = random_bits(bench_.rng(), 28);
    frames_.push_back(single);

    // ROBO copies from the model's bit path, wrapping across notched carriers
    for (Robo robo : {Robo::mini, Robo::standard, Robo::high_speed}) {
      Frame frame = random_frame(int(frames_.size()));
      frame.type = FrameType::data;
      frame.robo = robo;
      frame.discard = false;
      frame.mask = CarrierMask{};
      frame.mask.band = robo == Robo::standard ? Band::mhz50 : Band::mhz30;
      for (int k = 300; k < 420; ++k) frame.mask.notched[k] = 1;
      for (int k = 700; k < 1100; k += 3) frame.mask.notched[k] = 1;
      const int used = int(nks::used_carriers(frame.mask).size());
      const nks::PbSize size = nks::robo_pb_size(robo);
      const int host_octets = size == nks::PbSize::small ? 132 : 516;
      frame.pb_count = 1;
      std::vector<Bits> pbs{random_bits(bench_.rng(), size_t(host_octets) * 8)};
      frame.payload_item = nks::payload_item(pbs, size, nks::CodeRate::half, robo, used);
      frame.sym_count = nks::symbol_count(1, nks::pb_coded_bits(size, nks::CodeRate::half, robo), 2 * used);
      refresh_fc(frame);
      frames_.push_back(frame);
    }

    // Padded last symbols: an item ending inside a 12-bit carrier, one ending a
    // whole symbol early, and one with an odd length
    for (int variant = 0; variant < 3; ++variant) {
      Frame frame = random_frame(int(frames_.size()));
      frame.type = FrameType::data;
      frame.robo = Robo::off;
      frame.discard = false;
      frame.map = ToneMap{};
      for (int k = 0; k < nks::kCarriers; ++k) frame.map.code[k] = uint8_t(k % 9);
      frame.pb_count = 2;
      frame.sym_count = 2;
      const int per_symbol = total_bits(frame);
      if (variant == 0) frame.payload_item = random_bits(bench_.rng(), size_t(per_symbol) + 400 + 8);
      if (variant == 1) frame.payload_item = random_bits(bench_.rng(), size_t(per_symbol) / 2 & ~size_t(3));
      if (variant == 2) frame.payload_item = random_bits(bench_.rng(), size_t(per_symbol) + 1001);
      if (variant == 1) frame.sym_count = 3;
      refresh_fc(frame);
      frames_.push_back(frame);
    }

    // Reserved codes load no bits and raise the flag
    Frame reserved = random_frame(int(frames_.size()));
    reserved.type = FrameType::data;
    reserved.robo = Robo::off;
    reserved.discard = false;
    reserved.pb_count = 1;
    reserved.sym_count = 2;
    reserved.map = random_map(true);
    for (int k = 74; k < 1229; k += 97) reserved.map.code[k] = 12;
    reserved.mask = CarrierMask{};
    refresh_fc(reserved);
    size_payload(reserved);
    frames_.push_back(reserved);

    // A discarded frame between two others produces nothing
    Frame discarded = random_frame(int(frames_.size()));
    discarded.discard = true;
    frames_.push_back(discarded);
    frames_.push_back(random_frame(int(frames_.size())));
  }

  // Stalls on carrier boundaries, so the bits taken at the deadline are exactly
  // those sent. With `tail` the late bits come only after the frame's last
  // symbol, and the maps hold reserved codes: the first frame is the case of a
  // 16-QAM map on every carrier of the 30 MHz band with one payload symbol.
  void underrun_frames(bool tail) {
    for (int variant = 0; variant < 3; ++variant) {
      Frame frame = random_frame(variant);
      frame.type = FrameType::data;
      frame.discard = false;
      frame.robo = variant == 1 ? Robo::standard : Robo::off;
      frame.map = ToneMap{};
      const int code = variant == 2 ? 8 : 2;
      for (int k = 0; k < nks::kCarriers; ++k) frame.map.code[k] = uint8_t(bench_.chance(0.8) ? code : 0);
      frame.pb_count = 3;
      frame.sym_count = 3;
      if (tail && variant == 0) {
        frame.map.code.fill(4);
        frame.mask = CarrierMask{};
        frame.gi = 1000;
        frame.pb_count = 2;
        frame.sym_count = 1;
      }
      if (tail && variant == 2) {
        for (int k = 74; k < 1229; k += 41) frame.map.code[k] = uint8_t(bench_.uniform(9, 15));
      }
      frame.tail = tail;
      refresh_fc(frame);
      size_payload(frame);
      const int per_symbol = total_bits(frame);
      const size_t unit = variant == 2 ? 12 : 4;
      if (tail && variant == 0) {
        frame.starve_at = (frame.payload_item.size() / 2 / unit) * unit;
      } else {
        frame.starve_at = (bench_.uniform(size_t(per_symbol) / 2, size_t(per_symbol) * 3 / 2) / unit) * unit;
      }
      frame.late_strobes = int(frame.starve_at / per_symbol) + 2;
      bench_.check(underrun_point(frame, payload_loading_of(frame)).symbol + 1 == frame.late_strobes,
                   "the stall is not in the symbol of the last strobe sent at it");
      frames_.push_back(frame);
      frames_.push_back(random_frame(variant + 10));
    }
  }

  // ---------------------------------------------------------------------------
  // SIMULATION
  // ---------------------------------------------------------------------------
  void idle_inputs() {
    dut_.frame_valid = 0;
    dut_.bits_valid = 0;
    dut_.tm_rsp_valid = 0;
    dut_.nm_rsp_valid = 0;
    dut_.sym_deadline = 0;
    dut_.bank_ready = 0;
    dut_.out_ready = 0;
  }

  void load_frame_inputs(const Frame &frame) {
    dut_.frame_id = frame.id;
    dut_.frame_type = uint8_t(frame.type);
    dut_.frame_robo = uint8_t(frame.robo);
    dut_.frame_band = uint8_t(frame.mask.band);
    dut_.frame_map_slot = frame.slot;
    dut_.frame_gi = frame.gi;
    dut_.frame_fc_gi = frame.fc_gi;
    dut_.frame_pb_count = frame.pb_count;
    dut_.frame_sym_count = frame.sym_count;
    dut_.frame_discard = frame.discard;
  }

  void queue_frame_outputs(int index) {
    const Frame &frame = frames_[index];
    for (auto &sym : expected_symbols(frame)) expected_.push_back(std::move(sym));
    if (frame.discard) return;
    statuses_.push_back({frame.id, frame.starve_at != SIZE_MAX, expected_reserved(frame), index});
  }

  // The bit path offers a frame's items as soon as its token is out.
  void queue_frame_beats(int index) {
    const Frame &frame = frames_[index];
    if (frame.discard) return;
    append_beats(beats_, frame.fc_item, true, frame.id, index);
    if (frame.pb_count > 0) append_beats(beats_, frame.payload_item, false, frame.id, index);
  }

  void simulate() {
    size_t next_frame = 0;
    bool frame_offered = false;
    bool beat_offered = false;
    bool tm_pending = false, nm_pending = false;
    int tm_slot = 0, tm_group = 0, nm_group = 0;
    int out_quiet = 0;
    double out_rate = 0.7, bits_rate = 0.8;
    bool stalled = false;
    bool frame_taken = false, beat_taken = false;
    size_t bin = 0;

    while (true) {
      const uint64_t n = bench_.cycle();
      if (n % 3000 == 0) {
        out_rate = std::array<double, 4>{1.0, 0.7, 0.3, 0.9}[bench_.uniform(0, 3)];
        bits_rate = std::array<double, 4>{1.0, 0.8, 0.4, 0.95}[bench_.uniform(0, 3)];
      }

      // Reset in the middle of a frame, then a token offered in the first cycle after it
      if (reset_at_ != 0 && n == reset_at_) {
        dut_.rst_n = 0;
        idle_inputs();
        dut_.eval();
        bench_.check(!dut_.frame_ready && !dut_.bits_ready && !dut_.out_valid && !dut_.status_valid,
                     "ready or valid high during reset");
        for (int i = 0; i < 3; ++i) bench_.tick();
        dut_.rst_n = 1;
        expected_.clear();
        statuses_.clear();
        beats_.clear();
        releases_.clear();
        credits_ = 2;
        drain_due_ = false;
        awaiting_take_ = false;
        frame_offered = beat_offered = tm_pending = nm_pending = false;
        reset_at_ = 0;
        bin = 0;
        resets_++;
      }

      // Host memory answers the previous cycle's reads
      dut_.tm_rsp_valid = tm_pending;
      dut_.nm_rsp_valid = nm_pending;
      if (tm_pending) dut_.tm_rsp_codes = tone_word(tm_slot, tm_group);
      if (nm_pending) dut_.nm_rsp_mask = mask_word(nm_group);

      // A response's data is defined only with its valid, so other cycles may carry any value
      if (idle_data_ && !tm_pending) dut_.tm_rsp_codes = uint32_t(bench_.uniform(0, 0xffffffffu));
      if (idle_data_ && !nm_pending) dut_.nm_rsp_mask = uint8_t(bench_.uniform(0, 0xff));

      // Frame tokens, one at a time
      if (!frame_offered && next_frame < frames_.size()) {
        load_frame_inputs(frames_[next_frame]);
        dut_.frame_valid = 1;
        frame_offered = true;
        queue_frame_beats(int(next_frame));
      }

      // Coded bits, with gaps and the underrun stall
      stalled = false;
      if (!beat_offered && !beats_.empty()) {
        const Beat &beat = beats_.front();
        const Frame &owner = frames_[beat.frame_index];
        stalled = !beat.is_fc && owner.starve_at != SIZE_MAX && !owner_resumed_[beat.frame_index] &&
                  beat.end_bit > owner.starve_at;
        if (!stalled && bench_.chance(bits_rate)) {
          dut_.bits_valid = 1;
          dut_.bits_data = beat.data;
          dut_.bits_count = beat.count;
          dut_.bits_last = beat.last;
          dut_.bits_is_fc = beat.is_fc;
          dut_.bits_frame_id = beat.frame_id;
          beat_offered = true;
        }
      }
      dut_.out_ready = bench_.chance(out_rate);
      dut_.sym_deadline = 0;

      // Shaper banks: two credits, each returned a while after its symbol left
      while (!releases_.empty() && releases_.front() <= n) {
        releases_.pop_front();
        ++credits_;
      }
      dut_.bank_ready = credits_ > 0 && bench_.chance(0.9);

      // Underrun: once the mapper has emptied its pipeline, send the deadline strobes up to
      // the one of the stalled symbol, which makes it late. Without a tail the bits come
      // back then. With one, the frame's later strobes follow 4,000 cycles apart, and the
      // bits come back 2,000 cycles after the bank claim of its last symbol.
      if (stalled && out_quiet > 64 && strobes_left_ == 0 && !strobes_started_[beats_.front().frame_index]) {
        const Frame &owner = frames_[beats_.front().frame_index];
        strobe_owner_ = beats_.front().frame_index;
        strobes_started_[strobe_owner_] = true;
        strobes_left_ = owner.late_strobes;
        extra_left_ = owner.tail ? owner.sym_count + 1 - owner.late_strobes : 0;
        strobes_sent_ = 0;
        late_strobe_ = underrun_point(owner, payload_loading_of(owner)).symbol + 1;
      }
      bool strobe = false;
      if (strobes_left_ > 0 && n % 2 == 0) {
        strobe = true;
        if (--strobes_left_ == 0) {
          if (frames_[strobe_owner_].tail) {
            tail_wait_ = true;
            tail_resume_ = 0;
            next_extra_ = n + 4000;
          } else {
            owner_resumed_[strobe_owner_] = true;
          }
        }
      } else if (strobes_left_ == 0 && extra_left_ > 0 && n >= next_extra_) {
        strobe = true;
        --extra_left_;
        next_extra_ = n + 4000;
      }
      if (tail_wait_ && extra_left_ == 0 && expected_.empty() && !awaiting_take_) {
        if (tail_resume_ == 0) tail_resume_ = n + 2000;
        if (n >= tail_resume_) {
          bench_.check(status_seen_[strobe_owner_], "frame " + std::to_string(frames_[strobe_owner_].id) +
                                                        ": no status before its late bits");
          owner_resumed_[strobe_owner_] = true;
          tail_wait_ = false;
          ++tails_;
        }
      }
      if (strobe) {
        dut_.sym_deadline = 1;
        dut_.deadline_frame_id = frames_[strobe_owner_].id;
        if (++strobes_sent_ == late_strobe_) status_due_[strobe_owner_] = n + kUnderrunStatusDelay;
      } else if (bench_.chance(0.001)) {
        // Strobes of another frame's PPDU are ignored
        dut_.sym_deadline = 1;
        dut_.deadline_frame_id = 0xee;
      }

      dut_.eval();

      // Observe this cycle
      tm_pending = dut_.tm_req_valid;
      nm_pending = dut_.nm_req_valid;
      tm_slot = dut_.tm_req_slot;
      tm_group = dut_.tm_req_group;
      nm_group = dut_.nm_req_group;

      if (dut_.frame_valid && dut_.frame_ready) {
        const Frame &taken = frames_[next_frame];
        maps_[taken.slot] = taken.map;
        mask_ = taken.mask;
        queue_frame_outputs(int(next_frame));
        frame_taken = true;
        frame_offered = false;
        ++next_frame;
        if (taken.discard) ++frames_done_;
      }

      if (beat_offered && dut_.bits_ready) {
        beats_.pop_front();
        beat_offered = false;
        beat_taken = true;
      }

      // Quiet only counts while no symbol waits for its bank, so the mapper is then held by its bits
      if (dut_.out_valid || awaiting_take_ || drain_due_) {
        out_quiet = 0;
      } else {
        ++out_quiet;
      }
      // A bank is claimed after a symbol's last bin, and the drain follows in the next cycle
      bench_.check(bool(dut_.fft_drain) == drain_due_, "FFT drain not exactly one cycle after the bank claim");
      bench_.check(!(dut_.out_valid && (awaiting_take_ || drain_due_)), "next symbol offered before the drain");
      drain_due_ = false;
      if (dut_.bank_take) {
        bench_.check(awaiting_take_, "bank claimed with no symbol finished");
        bench_.check(dut_.bank_ready && credits_ > 0, "bank claimed without a credit");
        --credits_;
        ++takes_;
        awaiting_take_ = false;
        drain_due_ = true;
        releases_.push_back(n + bench_.uniform(1, 3000));
      }
      if (dut_.out_valid && dut_.out_ready) {
        if (dut_.out_last) awaiting_take_ = true;
        check_point(bin);
      }

      if (dut_.status_valid) check_status(n);
      if (!statuses_.empty() && statuses_.front().underrun) {
        const uint64_t due = status_due_[statuses_.front().frame_index];
        bench_.check(due == 0 || n <= due, "frame " + std::to_string(statuses_.front().frame_id) +
                                               ": no underrun status " + std::to_string(kUnderrunStatusDelay) +
                                               " cycles after the strobe that made it late");
      }

      bench_.tick();
      if (frame_taken) dut_.frame_valid = 0;
      if (beat_taken) dut_.bits_valid = 0;
      frame_taken = beat_taken = false;

      if (next_frame == frames_.size() && expected_.empty() && statuses_.empty() && beats_.empty() &&
          !beat_offered && !awaiting_take_)
        break;
    }
    if (mode_ == "reset") bench_.check(resets_ == 1, "reset was not applied");
  }

  uint32_t tone_word(int slot, int group) {
    uint32_t word = 0;
    for (int j = 0; j < 8; ++j) word |= uint32_t(maps_[slot].code[8 * group + j] & 0xf) << (4 * j);
    return word;
  }

  uint8_t mask_word(int group) {
    uint8_t word = 0;
    for (int j = 0; j < 8; ++j) word |= uint8_t((mask_.notched[8 * group + j] & 1) << j);
    return word;
  }

  void check_point(size_t &bin) {
    bench_.check(!expected_.empty(), "point with no symbol expected");
    const ExpectedSymbol &sym = expected_.front();
    const std::string where = "frame " + std::to_string(sym.frame_id) + " symbol kind " +
                              std::to_string(sym.kind) + " index " + std::to_string(sym.sym_idx) + " bin " +
                              std::to_string(bin);
    const Cint &want = sym.points[bin];
    const int16_t re = int16_t(dut_.out_re);
    const int16_t im = int16_t(dut_.out_im);
    if (re != want.re || im != want.im)
      bench_.fail(where + ": point (" + std::to_string(re) + ", " + std::to_string(im) + ") expected (" +
                  std::to_string(want.re) + ", " + std::to_string(want.im) + ")");
    bench_.check(dut_.out_frame_id == unsigned(sym.frame_id), where + ": frame id");
    bench_.check(dut_.out_kind == unsigned(sym.kind), where + ": symbol kind");
    bench_.check(dut_.out_sym_idx == unsigned(sym.sym_idx), where + ": symbol index");
    bench_.check(dut_.out_map_slot == unsigned(sym.slot), where + ": map slot");
    bench_.check(dut_.out_robo == unsigned(sym.robo), where + ": ROBO mode");
    bench_.check(dut_.out_band == unsigned(sym.band), where + ": band");
    bench_.check(dut_.out_gi == unsigned(sym.gi), where + ": guard interval");
    bench_.check(dut_.out_sym_last == sym.last, where + ": last symbol flag");
    bench_.check(dut_.out_inverse == 1 && dut_.out_exponent == (-13 & 0x1f), where + ": FFT token");
    bench_.check(bool(dut_.out_last) == (bin == kBins - 1), where + ": last bin flag");
    if (++bin == kBins) {
      bin = 0;
      expected_.pop_front();
      ++symbols_checked_;
    }
  }

  // One status a frame, in frame order. A frame in underrun reports it a fixed
  // delay after the deadline strobe that made it late, any other frame after its
  // last symbol.
  void check_status(uint64_t n) {
    bench_.check(!statuses_.empty(), "status with no frame expected");
    const ExpectedStatus want = statuses_.front();
    statuses_.pop_front();
    const std::string where = "status of frame " + std::to_string(want.frame_id);
    bench_.check(dut_.status_frame_id == unsigned(want.frame_id), where + ": frame id");
    bench_.check(bool(dut_.status_underrun) == want.underrun, where + ": underrun flag");
    bench_.check(bool(dut_.status_reserved) == want.reserved, where + ": reserved-code flag");
    if (want.underrun) {
      const uint64_t due = status_due_[want.frame_index];
      bench_.check(due != 0, where + ": underrun status at cycle " + std::to_string(n) + " before the late strobe");
      bench_.check(n == due, where + ": underrun status at cycle " + std::to_string(n) + ", due at " +
                                 std::to_string(due) + ", " + std::to_string(kUnderrunStatusDelay) +
                                 " cycles after the strobe that made the frame late");
      ++underrun_statuses_;
      reserved_underruns_ += want.reserved;
    }
    status_seen_[want.frame_index] = true;
    ++frames_done_;
  }

  nks::Bench<Vnks_mapper_tb_top> bench_;
  Vnks_mapper_tb_top &dut_;
  std::string mode_;
  bool idle_data_ = false;
  std::vector<Frame> frames_;
  std::deque<ExpectedSymbol> expected_;
  std::deque<ExpectedStatus> statuses_;
  std::deque<Beat> beats_;
  std::array<ToneMap, kSlots> maps_{};
  CarrierMask mask_{};
  std::array<bool, 64> owner_resumed_{};
  std::array<bool, 64> strobes_started_{};
  std::array<bool, 64> status_seen_{};
  std::array<uint64_t, 64> status_due_{};  // cycle of the underrun status, 0 before the late strobe
  std::deque<uint64_t> releases_;
  int credits_ = 2;
  int takes_ = 0;
  bool drain_due_ = false;
  bool awaiting_take_ = false;
  int strobes_left_ = 0;
  int strobe_owner_ = 0;
  int strobes_sent_ = 0;  // strobes of the owner so far
  int late_strobe_ = 0;   // the owner's strobe that makes it late, counted from 1
  int extra_left_ = 0;    // the owner's strobes after the stalled symbol's
  uint64_t next_extra_ = 0;
  bool tail_wait_ = false;  // late bits held until after the owner's last symbol
  uint64_t tail_resume_ = 0;
  int tails_ = 0;
  int underrun_statuses_ = 0;
  int reserved_underruns_ = 0;
  uint64_t reset_at_ = 0;
  int resets_ = 0;
  int frames_done_ = 0;
  int symbols_checked_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  MapperBench bench(argc, argv);
  bench.run();
  return 0;
}
