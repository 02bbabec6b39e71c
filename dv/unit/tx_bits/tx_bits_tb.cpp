#include <algorithm>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "Vnks_tx_bits_tb_top.h"
#include "nks_model.h"
#include "nks_tb.h"

namespace {

using Bench = nks::Bench<Vnks_tx_bits_tb_top>;

constexpr int kFrameSack = 1;
constexpr int kFrameSound = 2;
constexpr int kPb136 = 1;
constexpr int kPb520 = 2;

// STIMULUS

struct Frame {
  int id = 0;
  int type = 0;
  int pb_size = kPb136;
  int rate = 0;
  int robo = 0;
  int used_carriers = 917;
  int pb_count = 1;
  bool discard = false;
  nks::Bits fc_fields;                         // 104 bits
  std::vector<std::vector<uint32_t>> pb_words;  // words as sent, tlast on the last
  std::vector<nks::Bits> pb_bodies;            // host bits after the length rule
  int length_errors = 0;
};

struct Beat {
  uint8_t data;
  uint8_t count;
  bool last;
  int frame_id;
  bool is_fc;
};

struct Reencode {
  nks::Bits block;  // 128 bits
  int used_carriers;
  int frame_id;
};

bool frame_has_pbs(const Frame &frame) {
  return frame.pb_count > 0 && frame.type != kFrameSack && frame.type != kFrameSound;
}

int host_octets(const Frame &frame) {
  const int size = frame.robo == 1 ? kPb136 : frame.robo >= 2 ? kPb520 : frame.pb_size;
  return size == kPb520 ? 516 : 132;
}

nks::Bits random_bits(Bench &bench, size_t count) {
  nks::Bits bits(count);
  for (auto &bit : bits) bit = uint8_t(bench.uniform(0, 1));
  return bits;
}

uint32_t word_of(const nks::Bits &bits, size_t word) {
  uint32_t value = 0;
  for (int k = 0; k < 32; ++k) {
    const size_t index = word * 32 + k;
    if (index < bits.size() && bits[index]) value |= 1u << k;
  }
  return value;
}

// A PB body of `sent` words. The unit pads a short body with zero octets and
// drops words past the expected length.
void add_pb(Bench &bench, Frame &frame, int sent_words) {
  const int octets = host_octets(frame);
  const int expected_words = (octets + 3) / 4;
  const nks::Bits sent_bits = random_bits(bench, size_t(sent_words) * 32);
  std::vector<uint32_t> words;
  for (int w = 0; w < sent_words; ++w) words.push_back(word_of(sent_bits, w));
  nks::Bits body(size_t(octets) * 8, 0);
  for (size_t k = 0; k < body.size() && k < sent_bits.size(); ++k) body[k] = sent_bits[k];
  frame.pb_words.push_back(words);
  frame.pb_bodies.push_back(body);
  if (sent_words != expected_words) ++frame.length_errors;
}

Frame random_frame(Bench &bench, int id, int pb_size, int rate, int robo, bool length_errors) {
  Frame frame;
  frame.id = id & 0xff;
  frame.type = bench.chance(0.1) ? kFrameSound : bench.chance(0.05) ? kFrameSack : 0;
  frame.pb_size = pb_size;
  frame.rate = rate;
  frame.robo = robo;
  frame.used_carriers = int(bench.uniform(128, 1974));
  frame.pb_count = int(bench.uniform(1, robo ? 2 : 3));
  frame.discard = bench.chance(0.1);
  frame.fc_fields = random_bits(bench, 104);
  if (frame.type == kFrameSack || frame.type == kFrameSound) {
    // These frames carry no bodies, whatever the count says.
    frame.pb_count = frame.type == kFrameSound ? int(bench.uniform(1, 4)) : 0;
    return frame;
  }
  const int expected_words = (host_octets(frame) + 3) / 4;
  for (int p = 0; p < frame.pb_count; ++p) {
    int words = expected_words;
    if (length_errors && bench.chance(0.4)) {
      words = bench.chance(0.5) ? int(bench.uniform(1, expected_words - 1))
                                : int(bench.uniform(expected_words + 1, expected_words + 6));
    }
    add_pb(bench, frame, words);
  }
  return frame;
}

Frame data_frame(Bench &bench, int id, int pb_size, int rate, int robo, int pbs) {
  Frame frame = random_frame(bench, id, pb_size, rate, robo, false);
  frame.type = 0;
  frame.discard = false;
  frame.pb_count = pbs;
  frame.pb_words.clear();
  frame.pb_bodies.clear();
  frame.length_errors = 0;
  for (int p = 0; p < pbs; ++p) add_pb(bench, frame, (host_octets(frame) + 3) / 4);
  return frame;
}

// EXPECTED STREAMS

// Every expected beat comes from the reference model library.

void append_item(std::deque<Beat> &queue, const nks::Bits &item, int frame_id, bool is_fc) {
  for (const nks::BitsBeat &beat : nks::to_beats(item)) {
    queue.push_back(Beat{beat.data, beat.count, beat.last, frame_id, is_fc});
  }
}

void expect_frame(std::deque<Beat> &queue, const Frame &frame) {
  if (frame.discard) return;
  append_item(queue, nks::fc_item(nks::crc24_append(frame.fc_fields), frame.used_carriers),
              frame.id, true);
  if (!frame_has_pbs(frame)) return;
  const nks::PbSize size = frame.pb_size == kPb520 ? nks::PbSize::large : nks::PbSize::small;
  append_item(queue,
              nks::payload_item(frame.pb_bodies, size, nks::CodeRate(frame.rate),
                                nks::Robo(frame.robo), frame.used_carriers),
              frame.id, false);
}

// MODEL INVARIANTS

// Every channel interleaver and turbo interleaver is a permutation, and the
// model's tail-biting encoder ends where it starts.
void check_model_invariants(Bench &bench) {
  const nks::PbSize sizes[] = {nks::PbSize::small, nks::PbSize::large};
  const nks::CodeRate rates[] = {nks::CodeRate::half, nks::CodeRate::r16_21, nks::CodeRate::r8_9};
  auto is_permutation = [](std::vector<uint32_t> map) {
    std::sort(map.begin(), map.end());
    for (size_t k = 0; k < map.size(); ++k) {
      if (map[k] != k) return false;
    }
    return true;
  };
  bench.check(is_permutation(nks::channel_interleaver_map(nks::PbSize::fc, nks::CodeRate::half)),
              "FC channel interleaver is not a permutation");
  for (nks::PbSize size : sizes) {
    for (nks::CodeRate rate : rates) {
      const auto map = nks::channel_interleaver_map(size, rate);
      bench.check(int(map.size()) == nks::geometry(size, rate).coded_bits,
                  "channel interleaver length differs from the coded block");
      bench.check(is_permutation(map), "channel interleaver is not a permutation");
    }
  }
  for (int symbols : {64, 544, 2080}) {
    bench.check(is_permutation(nks::turbo_interleaver(symbols)), "turbo interleaver is not a permutation");
    const nks::Bits block = random_bits(bench, size_t(symbols) * 2);
    const nks::TurboCode code = nks::turbo_encode(block);
    bench.check(code.end1 == code.circulation1 && code.end2 == code.circulation2,
                "model encoder does not end in its circulation state");
  }
}

// DRIVER

class Harness {
 public:
  explicit Harness(Bench &bench) : bench_(bench), dut_(bench.dut()) { idle_inputs(); }

  void queue_frame(const Frame &frame) {
    frames_.push_back(frame);
    if (!frame.discard) {
      nks::Bits padded = frame.fc_fields;
      // The top three octets of the fourth word are ignored, so send noise there.
      padded.resize(128);
      for (size_t k = 104; k < 128; ++k) padded[k] = uint8_t(bench_.uniform(0, 1));
      for (int w = 0; w < 4; ++w) fc_words_.push_back({word_of(padded, w), w == 3});
    }
    if (frame_has_pbs(frame)) {
      for (const auto &words : frame.pb_words) {
        for (size_t w = 0; w < words.size(); ++w) {
          pb_words_.push_back({words[w], w + 1 == words.size()});
        }
      }
    }
    expect_frame(expected_, frame);
    length_errors_expected_ += frame.length_errors;
  }

  void queue_reencode(const Reencode &request) {
    reencodes_.push_back(request);
    append_item(expected_reencode_, nks::fc_item(request.block, request.used_carriers),
                request.frame_id, true);
  }

  void set_rates(double input_rate, double output_rate) {
    input_rate_ = input_rate;
    output_rate_ = output_rate;
  }

  // Long stalls: now and then an input or output stops for up to `cycles`.
  void set_long_stalls(uint64_t cycles) { long_stall_ = cycles; }

  bool done() const {
    return frames_.empty() && fc_words_.empty() && pb_words_.empty() && expected_.empty() &&
           reencodes_.empty() && expected_reencode_.empty();
  }

  // One clock cycle: drive, sample the handshakes, clock, then account.
  void step() {
    drive();
    dut_.eval();
    const bool frame_fire = dut_.frame_valid && dut_.frame_ready;
    const bool fc_fire = dut_.fc_tvalid && dut_.fc_tready;
    const bool pb_fire = dut_.pb_tvalid && dut_.pb_tready;
    const bool reenc_req_fire = dut_.reenc_req_valid && dut_.reenc_req_ready;
    const bool bits_fire = dut_.bits_valid && dut_.bits_ready;
    const bool reenc_fire = dut_.reenc_valid && dut_.reenc_ready;
    if (bits_fire) check_beat(expected_, dut_.bits_data, dut_.bits_count, dut_.bits_last,
                              dut_.bits_frame_id, dut_.bits_is_fc, "mapper stream");
    if (reenc_fire) check_beat(expected_reencode_, dut_.reenc_data, dut_.reenc_count, dut_.reenc_last,
                               dut_.reenc_beat_frame_id, dut_.reenc_is_fc, "re-encode stream");
    if (bits_fire) {
      ++beats_out_;
      if (dut_.bits_last && !dut_.bits_is_fc) last_payload_cycle_ = bench_.cycle();
    }
    if (dut_.pb_len_error) ++length_errors_seen_;
    bench_.tick();
    if (frame_fire) {
      frames_.pop_front();
      frame_presented_ = false;
      if (first_frame_cycle_ == 0) first_frame_cycle_ = bench_.cycle();
    }
    if (fc_fire) {
      fc_words_.pop_front();
      fc_presented_ = false;
    }
    if (pb_fire) {
      pb_words_.pop_front();
      pb_presented_ = false;
    }
    if (reenc_req_fire) {
      reencodes_.pop_front();
      reenc_presented_ = false;
    }
  }

  void run_until_done(uint64_t limit) {
    const uint64_t stop = bench_.cycle() + limit;
    while (!done()) {
      step();
      if (bench_.cycle() > stop) bench_.fail("streams did not complete, " +
                                             std::to_string(expected_.size()) + " beats outstanding");
    }
    for (int k = 0; k < 8; ++k) step();
    bench_.check(dut_.idle, "unit not idle after the last item");
  }

  // Drops everything in flight, as a reset of the whole block does.
  void forget() {
    frames_.clear();
    fc_words_.clear();
    pb_words_.clear();
    expected_.clear();
    reencodes_.clear();
    expected_reencode_.clear();
    frame_presented_ = fc_presented_ = pb_presented_ = reenc_presented_ = false;
    idle_inputs();
  }

  void check_length_errors() {
    bench_.check(length_errors_seen_ == length_errors_expected_,
                 "PB length errors: saw " + std::to_string(length_errors_seen_) + ", expected " +
                     std::to_string(length_errors_expected_));
  }

  void idle_inputs() {
    dut_.frame_valid = 0;
    dut_.fc_tvalid = 0;
    dut_.pb_tvalid = 0;
    dut_.reenc_req_valid = 0;
    dut_.bits_ready = 0;
    dut_.reenc_ready = 0;
  }

  uint64_t first_frame_cycle() const { return first_frame_cycle_; }
  uint64_t last_payload_cycle() const { return last_payload_cycle_; }
  uint64_t beats_out() const { return beats_out_; }
  int length_errors_expected() const { return length_errors_expected_; }

 private:
  struct Word {
    uint32_t data;
    bool last;
  };

  // A source decides once to offer an item and then holds it until taken.
  bool offer(bool &presented, bool available, uint64_t &stall) {
    if (!available) return false;
    if (!presented && stall > 0) {
      --stall;
      return false;
    }
    if (!presented) {
      presented = bench_.chance(input_rate_);
      if (long_stall_ > 0 && !presented && bench_.chance(0.002)) stall = bench_.uniform(1, long_stall_);
    }
    return presented;
  }

  bool accept(uint64_t &stall) {
    if (stall > 0) {
      --stall;
      return false;
    }
    if (long_stall_ > 0 && bench_.chance(0.0005)) stall = bench_.uniform(1, long_stall_);
    return bench_.chance(output_rate_);
  }

  void drive() {
    dut_.frame_valid = offer(frame_presented_, !frames_.empty(), stall_[0]);
    if (dut_.frame_valid) {
      const Frame &frame = frames_.front();
      dut_.frame_id = frame.id;
      dut_.frame_type = frame.type;
      dut_.pb_size = frame.pb_size;
      dut_.rate = frame.rate;
      dut_.robo = frame.robo;
      dut_.used_carriers = frame.used_carriers;
      dut_.pb_count = frame.pb_count;
      dut_.discard = frame.discard;
    }
    dut_.fc_tvalid = offer(fc_presented_, !fc_words_.empty(), stall_[1]);
    if (dut_.fc_tvalid) {
      dut_.fc_tdata = fc_words_.front().data;
      dut_.fc_tlast = fc_words_.front().last;
    }
    dut_.pb_tvalid = offer(pb_presented_, !pb_words_.empty(), stall_[2]);
    if (dut_.pb_tvalid) {
      dut_.pb_tdata = pb_words_.front().data;
      dut_.pb_tlast = pb_words_.front().last;
    }
    dut_.reenc_req_valid = offer(reenc_presented_, !reencodes_.empty(), stall_[3]);
    if (dut_.reenc_req_valid) {
      const Reencode &request = reencodes_.front();
      for (int w = 0; w < 4; ++w) dut_.reenc_block[w] = word_of(request.block, w);
      dut_.reenc_used_carriers = request.used_carriers;
      dut_.reenc_frame_id = request.frame_id;
    }
    dut_.bits_ready = accept(stall_[4]);
    dut_.reenc_ready = accept(stall_[5]);
  }

  void check_beat(std::deque<Beat> &queue, uint8_t data, uint8_t count, bool last, int frame_id,
                  bool is_fc, const char *stream) {
    const std::string where = std::string(stream) + " beat " + std::to_string(checked_[is_fc]++) +
                              (is_fc ? " (FC)" : " (payload)") + " at cycle " + std::to_string(bench_.cycle());
    bench_.check(!queue.empty(), "unexpected " + where);
    const Beat want = queue.front();
    queue.pop_front();
    const uint8_t mask = uint8_t((1u << count) - 1u);
    bench_.check(count == want.count, "count differs on " + where);
    bench_.check((data & mask) == (want.data & mask),
                 "data " + std::to_string(data & mask) + " expected " + std::to_string(want.data & mask) +
                     " on " + where);
    bench_.check(last == want.last, "last differs on " + where);
    bench_.check(frame_id == want.frame_id, "frame ID differs on " + where);
    bench_.check(is_fc == want.is_fc, "FC flag differs on " + where);
  }

  Bench &bench_;
  Vnks_tx_bits_tb_top &dut_;
  std::deque<Frame> frames_;
  std::deque<Word> fc_words_;
  std::deque<Word> pb_words_;
  std::deque<Beat> expected_;
  std::deque<Reencode> reencodes_;
  std::deque<Beat> expected_reencode_;
  bool frame_presented_ = false;
  bool fc_presented_ = false;
  bool pb_presented_ = false;
  bool reenc_presented_ = false;
  double input_rate_ = 1.0;
  double output_rate_ = 1.0;
  uint64_t first_frame_cycle_ = 0;
  uint64_t last_payload_cycle_ = 0;
  uint64_t beats_out_ = 0;
  int length_errors_seen_ = 0;
  int length_errors_expected_ = 0;
  uint64_t checked_[2] = {0, 0};
  uint64_t long_stall_ = 0;
  uint64_t stall_[6] = {0, 0, 0, 0, 0, 0};
};

Reencode random_reencode(Bench &bench, int frame_id) {
  return Reencode{random_bits(bench, 128), int(bench.uniform(128, 1974)), frame_id & 0xff};
}

// TESTS

// Every size, rate and ROBO mode in turn, then random frames, with gaps on
// the inputs, backpressure on the outputs and re-encode requests between.
void test_frames(Bench &bench, Harness &harness, bool length_errors) {
  harness.set_rates(0.7, 0.6);
  harness.set_long_stalls(bench.plusarg("stall", 0));
  int id = int(bench.uniform(0, 255));
  for (int size : {kPb136, kPb520}) {
    for (int rate = 0; rate < 3; ++rate) {
      harness.queue_frame(data_frame(bench, id++, size, rate, 0, int(bench.uniform(1, 2))));
    }
  }
  for (int robo = 1; robo <= 3; ++robo) {
    harness.queue_frame(data_frame(bench, id++, kPb136, 0, robo, robo == 1 ? 2 : 1));
  }
  // Start rows that stress the copier: MINI-ROBO on 128 carriers starts copy 3
  // below copy 2, on 917 every copy starts on row 0, on 1,041 copy 1 starts 26
  // rows before the block ends, and above 1,088 some rotation steps do not fit.
  // ROBO on 1,944 and HS-ROBO on 1,788 carriers give the latest start rows.
  const int corner_robo[][2] = {{1, 128},  {1, 917}, {1, 1041}, {1, 1089}, {1, 1974},
                                {2, 1944}, {2, 129}, {3, 1788}, {3, 128}};
  for (const auto &corner : corner_robo) {
    Frame frame = data_frame(bench, id++, kPb136, 0, corner[0], 1);
    frame.used_carriers = corner[1];
    harness.queue_frame(frame);
  }
  // The largest PB count, sent and then discarded
  harness.queue_frame(data_frame(bench, id++, kPb136, 2, 0, 32));
  Frame discarded = data_frame(bench, id++, kPb136, 1, 0, 32);
  discarded.discard = true;
  harness.queue_frame(discarded);

  const int random_frames = int(bench.plusarg("frames", 12));
  for (int f = 0; f < random_frames; ++f) {
    const int size = bench.chance(0.5) ? kPb520 : kPb136;
    const int robo = bench.chance(0.25) ? int(bench.uniform(1, 3)) : 0;
    harness.queue_frame(random_frame(bench, id++, size, int(bench.uniform(0, 2)), robo, length_errors));
    if (bench.chance(0.4)) harness.queue_reencode(random_reencode(bench, id));
  }
  harness.run_until_done(4000000);
  harness.check_length_errors();
}

// Discard tokens of rejected descriptors asking for 33 PBs up to the
// largest count the 6-bit field holds, each taking exactly that many bodies.
// A one-PB data frame follows each, so a body left behind or taken too many
// shows up in the next frame's payload or stalls the streams.
void test_rejected_counts(Bench &bench, Harness &harness) {
  harness.set_rates(0.9, 0.8);
  harness.set_long_stalls(bench.plusarg("stall", 0));
  constexpr int kMaxPbPerFrame = 32;
  constexpr int kFieldMax = (1 << 6) - 1;
  int id = int(bench.uniform(0, 255));
  for (int count = kMaxPbPerFrame + 1; count <= kFieldMax; ++count) {
    const int size = count % 4 == 0 ? kPb520 : kPb136;
    Frame rejected = data_frame(bench, id++, size, 0, 0, count);
    rejected.discard = true;
    harness.queue_frame(rejected);
    harness.queue_frame(data_frame(bench, id++, kPb136, int(bench.uniform(0, 2)), 0, 1));
  }
  harness.run_until_done(8000000);
  harness.check_length_errors();
}

// Reset in the middle of traffic, checks of the ports during and right after
// reset, then a fresh set of frames that must come out exact.
void test_reset(Bench &bench, Harness &harness) {
  harness.set_rates(0.8, 0.7);
  int id = 0;
  for (int f = 0; f < 4; ++f) {
    harness.queue_frame(random_frame(bench, id++, kPb520, int(bench.uniform(0, 2)), 0, false));
  }
  harness.queue_reencode(random_reencode(bench, 99));
  const uint64_t stop = bench.cycle() + bench.uniform(3000, 12000);
  while (bench.cycle() < stop && !harness.done()) harness.step();

  auto &dut = bench.dut();
  harness.forget();
  dut.rst_n = 0;
  for (int k = 0; k < 3; ++k) {
    // Offer everything during reset; nothing may be taken or offered.
    dut.frame_valid = 1;
    dut.fc_tvalid = 1;
    dut.pb_tvalid = 1;
    dut.reenc_req_valid = 1;
    dut.bits_ready = 1;
    dut.reenc_ready = 1;
    dut.eval();
    bench.check(!dut.frame_ready && !dut.fc_tready && !dut.pb_tready && !dut.reenc_req_ready,
                "a ready output is high in reset");
    bench.check(!dut.bits_valid && !dut.reenc_valid, "a valid output is high in reset");
    bench.tick();
  }
  harness.idle_inputs();
  dut.rst_n = 1;
  dut.eval();
  bench.check(!dut.frame_ready && !dut.fc_tready && !dut.pb_tready && !dut.reenc_req_ready,
              "a ready output is high in the first cycle after reset");
  bench.check(dut.idle, "unit not idle after reset");

  // A frame offered from the first cycle after reset
  harness.set_rates(1.0, 0.7);
  for (int f = 0; f < 3; ++f) {
    harness.queue_frame(data_frame(bench, id++, f == 1 ? kPb136 : kPb520, int(bench.uniform(0, 2)),
                                   f == 2 ? 2 : 0, 2));
  }
  harness.queue_reencode(random_reencode(bench, 7));
  harness.run_until_done(3000000);
}

// Sustained rate: several 520-octet PBs in one frame, inputs never starved
// and the mapper always ready.
void test_rate(Bench &bench, Harness &harness, std::string &detail) {
  harness.set_rates(1.0, 1.0);
  const int pbs = int(bench.plusarg("pbs", 8));
  const int rate = int(bench.plusarg("rate", 0));
  Frame frame = data_frame(bench, 5, kPb520, rate, 0, pbs);
  frame.used_carriers = 1974;
  harness.queue_frame(frame);
  harness.run_until_done(1000000);
  const double cycles = double(harness.last_payload_cycle() - harness.first_frame_cycle());
  const double bits_per_cycle = 4160.0 * pbs / cycles;
  char text[160];
  std::snprintf(text, sizeof text, "info_bits_per_cycle=%.3f pbs=%d rate=%d cycles=%.0f", bits_per_cycle,
                pbs, rate, cycles);
  detail = text;
  std::printf("%s\n", text);
  bench.check(bits_per_cycle >= 1.3, "sustained rate below 1.3 information bits a cycle");
}

}  // namespace

int main(int argc, char **argv) {
  Bench bench(argc, argv, 20000000);
  Harness harness(bench);
  check_model_invariants(bench);
  bench.reset();

  const uint64_t mode = bench.plusarg("mode", 0);
  std::string detail;
  switch (mode) {
    case 0:
      test_frames(bench, harness, false);
      break;
    case 1:
      test_frames(bench, harness, true);
      detail = "length_errors=" + std::to_string(harness.length_errors_expected());
      break;
    case 2:
      test_reset(bench, harness);
      break;
    case 3:
      test_rate(bench, harness, detail);
      break;
    case 4:
      test_rejected_counts(bench, harness);
      break;
    default:
      bench.fail("unknown +mode");
  }
  bench.pass(detail);
}
