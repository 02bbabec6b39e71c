#include <algorithm>
#include <cmath>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "Vnks_turbo_dec_tb_top.h"
#include "nks_model.h"
#include "nks_model_rx.h"
#include "nks_tb.h"

using nks::Bits;
using nks::CodeRate;
using nks::PbSize;
using namespace nks::rx;

namespace {

constexpr int kLlrWidth = 6;  // demapper output before combining
constexpr int kLlrMax = (1 << (kLlrWidth - 1)) - 1;

// RTL encodings of the token fields
int rtl_size(PbSize size) { return size == PbSize::fc ? 0 : size == PbSize::small ? 1 : 2; }
int rtl_rate(CodeRate rate) { return int(rate); }

// CHECKSUM VERDICT

// The back end's check, written from the coding chapter: bit-serial CRC with the
// register at all ones, complemented and appended highest-order bit first, over
// the descrambled bits of a PB or the raw bits of the FC.
Bits descramble_bits(const Bits &in) {
  Bits out(in.size());
  int r[11];
  for (int i = 1; i <= 10; ++i) r[i] = 1;
  for (size_t k = 0; k < in.size(); ++k) {
    int f = r[10] ^ r[3];
    out[k] = uint8_t(in[k] ^ f);
    for (int i = 10; i >= 2; --i) r[i] = r[i - 1];
    r[1] = f;
  }
  return out;
}

bool checksum_ok(const Bits &bits, int width, uint32_t poly) {
  int data = int(bits.size()) - width;
  uint32_t mask = width == 32 ? 0xffffffffu : ((1u << width) - 1);
  uint32_t reg = mask;
  for (int k = 0; k < data; ++k) {
    uint32_t feedback = ((reg >> (width - 1)) & 1) ^ bits[k];
    reg = (reg << 1) & mask;
    if (feedback) reg ^= poly & mask;
  }
  reg = ~reg & mask;
  for (int m = 0; m < width; ++m) {
    if (bits[data + m] != ((reg >> (width - 1 - m)) & 1)) return false;
  }
  return true;
}

bool verdict_of(const Bits &decisions, bool is_fc) {
  if (is_fc) return checksum_ok(decisions, 24, 0x800063);
  return checksum_ok(descramble_bits(decisions), 32, 0x04c11db7);
}

// BLOCKS

struct Block {
  int frame_id = 0;
  int pb_idx = 0;
  bool is_fc = false;
  bool pb_last = false;
  bool short_pb = false;
  PbSize size = PbSize::small;
  CodeRate rate = CodeRate::half;
  int limit = 4;
  bool noiseless = false;
  bool cut_allowed = false;  // backlog cap or deadline may end it early
  Bits info;                 // encoder input, K bits
  std::vector<RowBeat> beats;
  DecodeResult expected;

  int epoch = 0;
  std::vector<Bits> streams;
  bool done = false;
  int iterations = 0;
  uint64_t done_cycle = 0;
};

struct Channel {
  double snr_db = 3.0;  // Es/N0 per coded bit, BPSK
  double scale = 4.0;   // LLR quantization step per unit of 2y/sigma^2
  int copies = 1;
  bool noiseless = false;
  double amplitude = 12.0;   // noiseless LLR magnitude of one copy
  bool random_llrs = false;  // pure noise, the block never decodes
};

using Bench = nks::Bench<Vnks_turbo_dec_tb_top>;

class TurboDecTest {
 public:
  TurboDecTest(int argc, char **argv) : bench_(argc, argv, 60'000'000) {
    for (int n = 1; n < argc; ++n) {
      std::string arg = argv[n];
      if (arg.rfind("+mode=", 0) == 0) mode_ = arg.substr(6);
    }
    config_.metric_width = int(bench_.dut().metric_width);
    gaps_ = bench_.plusarg("gaps", 1) != 0;
    early_stop_ = bench_.plusarg("early_stop", 1) != 0;
    clean_ = bench_.plusarg("clean", 0) != 0;
  }

  void run();

 private:
  // STIMULUS

  Block make_block(int frame_id, int pb_idx, PbSize size, CodeRate rate, int limit,
                   const Channel &channel, bool is_fc = false) {
    Block block;
    block.frame_id = frame_id;
    block.pb_idx = pb_idx;
    block.is_fc = is_fc;
    block.size = is_fc ? PbSize::fc : size;
    block.rate = is_fc ? CodeRate::half : rate;
    block.limit = limit;
    block.noiseless = channel.noiseless;
    const nks::BlockGeometry g = nks::geometry(block.size, block.rate);

    Bits host(8 * g.host_octets);
    for (auto &bit : host) bit = uint8_t(bench_.uniform(0, 1));
    block.info = is_fc ? nks::crc24_append(host) : nks::scramble(nks::crc32_append(host));
    nks::TurboCode code = nks::turbo_encode(block.info);
    Bits parity = nks::puncture(code, block.rate);

    std::normal_distribution<double> noise(0.0, 1.0);
    double sigma = std::sqrt(0.5 / std::pow(10.0, channel.snr_db / 10.0));
    auto llr_of = [&](int bit) {
      double y = bit ? -1.0 : 1.0;
      double value;
      if (channel.random_llrs) {
        value = double(bench_.uniform(0, 2 * kLlrMax)) - kLlrMax;
      } else if (channel.noiseless) {
        value = y * channel.amplitude;
      } else {
        double received = y + sigma * noise(bench_.rng());
        value = std::round(channel.scale * 2.0 * received / (sigma * sigma) / 4.0);
      }
      return int32_t(std::clamp(value, double(-kLlrMax), double(kLlrMax)));
    };

    for (int copy = 0; copy < channel.copies; ++copy) {
      std::vector<RowBeat> rows;
      for (int r = 0; r < g.info_rows; ++r) {
        RowBeat beat;
        beat.row = r;
        for (int c = 0; c < 4; ++c) beat.llr[c] = llr_of(block.info[c * g.info_rows + r]);
        rows.push_back(beat);
      }
      for (int r = 0; r < g.parity_rows; ++r) {
        RowBeat beat;
        beat.parity = true;
        beat.row = r;
        for (int c = 0; c < 4; ++c) beat.llr[c] = llr_of(parity[c * g.parity_rows + r]);
        rows.push_back(beat);
      }
      std::shuffle(rows.begin(), rows.end(), bench_.rng());
      // Info rows r and r + Ri/2 fill the two halves of one buffer word, so
      // the random mode sends some back to back to exercise the forwarding of
      // a shared word.
      for (size_t i = 0; mode_ == "random" && i + 1 < rows.size(); ++i) {
        if (rows[i].parity || !bench_.chance(0.1)) continue;
        int partner = (rows[i].row + g.info_rows / 2) % g.info_rows;
        for (size_t j = i + 1; j < rows.size(); ++j) {
          if (!rows[j].parity && rows[j].row == partner) {
            std::swap(rows[i + 1], rows[j]);
            break;
          }
        }
      }
      for (RowBeat &beat : rows) {
        beat.accumulate = copy > 0;
        block.beats.push_back(beat);
        // A row written again at once exercises the accumulate forwarding.
        if (copy > 0 && bench_.chance(0.05)) {
          RowBeat again = beat;
          for (int c = 0; c < 4; ++c) again.llr[c] = llr_of(0) - llr_of(0);
          block.beats.push_back(again);
        }
      }
    }
    finish_block(block);
    return block;
  }

  Block make_short(int frame_id, int pb_idx, PbSize size, CodeRate rate, int rows_before) {
    Block block;
    block.frame_id = frame_id;
    block.pb_idx = pb_idx;
    block.size = size;
    block.rate = rate;
    block.short_pb = true;
    const nks::BlockGeometry g = nks::geometry(size, rate);
    for (int n = 0; n < rows_before; ++n) {
      RowBeat beat;
      beat.row = int(bench_.uniform(0, g.info_rows - 1));
      for (int c = 0; c < 4; ++c) beat.llr[c] = int32_t(bench_.uniform(0, 62)) - 31;
      block.beats.push_back(beat);
    }
    RowBeat fail;
    fail.fail = true;
    block.beats.push_back(fail);
    finish_block(block);
    return block;
  }

  void finish_block(Block &block) {
    for (RowBeat &beat : block.beats) {
      beat.pb_idx = block.pb_idx;
      beat.is_fc = block.is_fc;
      beat.pb_last = block.pb_last;
      beat.last = false;
    }
    block.beats.back().last = true;
    if (block.short_pb) return;
    InputBuffer buffer(block.size, block.rate, config_);
    for (const RowBeat &beat : block.beats) buffer.write(beat);
    bool is_fc = block.is_fc;
    block.expected = turbo_decode(
        buffer.llrs(), block.limit, [is_fc](const Bits &bits) { return verdict_of(bits, is_fc); },
        config_, nullptr, early_stop_ || is_fc);
  }

  void queue(Block block) {
    int key = int(blocks_.size());
    block.epoch = epoch_;
    blocks_.push_back(std::move(block));
    for (const RowBeat &beat : blocks_[key].beats) beats_.push_back({key, beat});
  }

  // Blocks wait here until fewer than max_outstanding_ blocks are open. With at
  // most two open the demapper never waits on a full decoder, so the backlog cap
  // cannot apply and every iteration count must match the model.
  void feed() {
    while (!pending_.empty() && open_blocks() < max_outstanding_) {
      queue(std::move(pending_.front()));
      pending_.pop_front();
    }
  }

  int open_blocks() const {
    int open = 0;
    for (const Block &block : blocks_) {
      if (block.epoch == epoch_ && !block.done) ++open;
    }
    return open;
  }

  // CYCLE LOOP

  void drive_rows() {
    auto &dut = bench_.dut();
    if (!dut.row_valid) {
      if (beats_.empty() || (gaps_ && bench_.chance(0.1)) || hold_rows_) return;
      const auto &[key, beat] = beats_.front();
      const Block &block = blocks_[key];
      uint32_t data = 0;
      for (int c = 0; c < 4; ++c) data |= uint32_t(beat.llr[c] & 0xff) << (8 * c);
      dut.row_valid = 1;
      dut.row_data = data;
      dut.row_last = beat.last;
      dut.row_frame_id = block.frame_id;
      dut.row_pb_idx = block.pb_idx;
      dut.row_is_fc = block.is_fc;
      dut.row_pb_size = rtl_size(block.size);
      dut.row_rate = rtl_rate(block.rate);
      dut.row_iter_limit = block.limit;
      dut.row_pb_last = block.pb_last;
      dut.row_fail = beat.fail;
      dut.row_parity = beat.parity;
      dut.row_index = beat.row;
      dut.row_accumulate = beat.accumulate;
    }
  }

  void step() {
    auto &dut = bench_.dut();
    feed();
    drive_rows();
    dut.verdict_valid = 0;
    dut.verdict_pass = 0;
    if (!verdicts_.empty() && verdicts_.front().first == bench_.cycle()) {
      dut.verdict_valid = 1;
      dut.verdict_pass = verdicts_.front().second;
      verdicts_.pop_front();
    }
    dut.eval();
    bool taken = dut.row_valid && dut.row_ready;
    if (dut.row_valid && !dut.row_ready) ++stalled_cycles_;
    bench_.tick();
    dut.frame_end = 0;
    if (taken) {
      beats_.pop_front();
      dut.row_valid = 0;
    }
    observe();
  }

  void observe() {
    auto &dut = bench_.dut();
    if (dut.hd_valid) {
      stream_words_.push_back(dut.hd_data);
      if (dut.hd_last) {
        Block &block = find(dut.hd_frame_id, dut.hd_pb_idx, dut.hd_is_fc, "stream");
        Bits bits = nks::bits_from_words(stream_words_, int(stream_words_.size()) * 4);
        stream_words_.clear();
        bench_.check(!block.done, "stream after the done token of " + name(block));
        bench_.check(int(dut.hd_iteration) == int(block.streams.size()) + 1,
                     "stream of " + name(block) + " has iteration " +
                         std::to_string(dut.hd_iteration) + ", expected " +
                         std::to_string(block.streams.size() + 1));
        bench_.check(bits.size() == block.info.size() || block.info.empty(),
                     "stream length of " + name(block));
        block.streams.push_back(bits);
        bool pass = verdict_of(bits, block.is_fc);
        uint64_t delay = bench_.uniform(1, 16);
        verdicts_.push_back({bench_.cycle() + delay, pass});
      }
    }
    if (dut.done_valid) {
      Block &block = find(dut.done_frame_id, dut.done_pb_idx, dut.done_is_fc, "done token");
      bench_.check(!block.done, "second done token for " + name(block));
      bench_.check(stream_words_.empty(), "done token inside a stream of " + name(block));
      block.done = true;
      block.done_cycle = bench_.cycle();
      block.iterations = int(dut.done_iterations);
      check_block(block, dut.done_fail, int(dut.done_mean_llr));
      done_order_.push_back(int(&block - blocks_.data()));
    }
  }

  Block &find(int frame_id, int pb_idx, bool is_fc, const char *what) {
    for (Block &block : blocks_) {
      if (block.frame_id == frame_id && block.pb_idx == pb_idx && block.is_fc == is_fc && !block.done &&
          block.epoch == epoch_) {
        return block;
      }
    }
    bench_.fail(std::string(what) + " for an unknown block, frame " + std::to_string(frame_id) +
                " PB " + std::to_string(pb_idx));
  }

  std::string order() const {
    std::string text;
    for (int key : done_order_) text += " " + name(blocks_[key]);
    return text;
  }

  std::string name(const Block &block) const {
    return std::string(block.is_fc ? "FC" : "PB") + " " + std::to_string(block.frame_id) + "/" +
           std::to_string(block.pb_idx);
  }

  // RESULT CHECK

  void check_block(const Block &block, bool fail_flag, int mean) {
    const std::string who = name(block);
    if (block.short_pb) {
      bench_.check(fail_flag, who + ": short block token without fail");
      bench_.check(block.iterations == 0 && mean == 0 && block.streams.empty(),
                   who + ": short block was decoded");
      ++short_blocks_;
      return;
    }
    bench_.check(!fail_flag, who + ": fail flag on a complete block");
    const DecodeResult &expected = block.expected;
    int floor = std::min(4, block.limit);
    bool cut = block.iterations < expected.iterations && block.cut_allowed &&
               block.iterations >= floor;
    bench_.check(block.iterations == expected.iterations || cut,
                 who + ": " + std::to_string(block.iterations) + " iterations, model " +
                     std::to_string(expected.iterations) + " (limit " + std::to_string(block.limit) + ")");
    if (cut) {
      ++cut_blocks_;
      bench_.check(block.done_cycle >= earliest_cut_, who + ": ended early before the deadline");
    }
    bench_.check(int(block.streams.size()) == block.iterations,
                 who + ": " + std::to_string(block.streams.size()) + " streams for " +
                     std::to_string(block.iterations) + " iterations");
    for (int n = 0; n < block.iterations; ++n) {
      if (block.streams[n] != expected.streams[n]) {
        int first = 0;
        while (block.streams[n][first] == expected.streams[n][first]) ++first;
        bench_.fail(who + ": decisions of iteration " + std::to_string(n + 1) +
                    " differ from the model from bit " + std::to_string(first));
      }
    }
    bench_.check(mean == expected.mean_llr, who + ": mean LLR " + std::to_string(mean) + ", model " +
                                                std::to_string(expected.mean_llr));
    if (block.noiseless) {
      bench_.check(block.streams.back() == block.info, who + ": noiseless block not decoded exactly");
      bench_.check(verdict_of(block.streams.back(), block.is_fc), who + ": noiseless block fails its checksum");
    }
    if (verdict_of(block.streams.back(), block.is_fc)) ++passed_blocks_;
    total_iterations_ += block.iterations;
    checked_blocks_++;
  }

  void run_until_done(uint64_t limit_cycles) {
    uint64_t end = bench_.cycle() + limit_cycles;
    while (bench_.cycle() < end) {
      step();
      if (pending_.empty() && beats_.empty() && all_done() && verdicts_.empty()) return;
    }
    bench_.fail("blocks still open after " + std::to_string(limit_cycles) + " cycles");
  }

  bool all_done() const {
    for (const Block &block : blocks_) {
      if (block.epoch == epoch_ && !block.done) return false;
    }
    return true;
  }

  void idle(int cycles) {
    for (int n = 0; n < cycles; ++n) step();
  }

  PbSize random_size() {
    int pick = int(bench_.uniform(0, 2));
    return pick == 0 ? PbSize::fc : pick == 1 ? PbSize::small : PbSize::large;
  }

  CodeRate random_rate() { return CodeRate(bench_.uniform(0, 2)); }

  // Blocks for the rate and cut scenarios: pure noise, which never passes,
  // or with +clean=1 noiseless blocks, which pass at every verdict and so run
  // on only when early stop is off.
  Channel load_channel() const {
    Channel channel;
    channel.random_llrs = !clean_;
    channel.noiseless = clean_;
    return channel;
  }

  Channel channel_for(CodeRate rate) {
    Channel channel;
    channel.snr_db = rate == CodeRate::half ? -1.5 : rate == CodeRate::r16_21 ? 1.0 : 3.0;
    channel.snr_db += double(bench_.uniform(0, 20)) / 10.0;
    channel.copies = int(bench_.uniform(1, 3));
    channel.scale = double(bench_.uniform(2, 6));
    return channel;
  }

  // MODES
  void run_random();
  void run_noiseless();
  void run_saturated();
  void run_limits();
  void run_overlap();
  void run_throughput();
  void run_backlog();
  void run_deadline();
  void run_fc_first();
  void run_reset();
  void run_short();

  Bench bench_;
  std::string mode_ = "random";
  RxConfig config_;
  bool gaps_ = true;
  bool early_stop_ = true;
  bool clean_ = false;
  bool hold_rows_ = false;
  std::vector<Block> blocks_;
  std::deque<Block> pending_;
  int max_outstanding_ = 2;
  uint64_t earliest_cut_ = 0;
  std::deque<std::pair<int, RowBeat>> beats_;
  std::deque<std::pair<uint64_t, bool>> verdicts_;
  std::vector<uint32_t> stream_words_;
  std::vector<int> done_order_;
  uint64_t stalled_cycles_ = 0;
  int epoch_ = 0;
  int cut_blocks_ = 0;
  int passed_blocks_ = 0;
  int checked_blocks_ = 0;
  int short_blocks_ = 0;
  int total_iterations_ = 0;
  std::string detail_;
};

}  // namespace

// SCENARIOS

// Random sizes, rates, limits, copies and noise, FC and short blocks between
// them, compared block by block with the model.
void TurboDecTest::run_random() {
  int count = int(bench_.plusarg("blocks", 16));
  // With flooding the demapper always offers the next block, so the backlog
  // cap may end blocks early and only the cut rules are checked for them.
  bool flood = bench_.plusarg("flood", 0) != 0;
  if (flood) max_outstanding_ = 1000;
  int frame = int(bench_.uniform(0, 200));
  int pb = 0;
  for (int n = 0; n < count; ++n) {
    if (bench_.chance(0.3)) {
      ++frame;
      pb = 0;
    }
    int limit = bench_.chance(0.2) ? 16 : int(bench_.uniform(1, 8));
    if (bench_.chance(0.15)) {
      pending_.push_back(make_block(frame + 1, 0, PbSize::fc, CodeRate::half, limit, channel_for(CodeRate::half), true));
    } else if (bench_.chance(0.08)) {
      pending_.push_back(make_short(frame, pb++, PbSize::small, random_rate(), int(bench_.uniform(0, 40))));
    } else {
      PbSize size = bench_.chance(0.5) ? PbSize::small : PbSize::large;
      CodeRate rate = random_rate();
      pending_.push_back(make_block(frame, pb++, size, rate, limit, channel_for(rate)));
    }
    pending_.back().cut_allowed = flood;
  }
  run_until_done(4'000'000);
}

// Noiseless blocks of every size and rate come back exact at the first verdict.
void TurboDecTest::run_noiseless() {
  Channel channel;
  channel.noiseless = true;
  int frame = 10;
  for (int round = 0; round < 2; ++round) {
    for (PbSize size : {PbSize::fc, PbSize::small, PbSize::large}) {
      for (CodeRate rate : {CodeRate::half, CodeRate::r16_21, CodeRate::r8_9}) {
        if (size == PbSize::fc && rate != CodeRate::half) continue;
        channel.copies = round + 1;
        pending_.push_back(make_block(frame, 0, size, rate, int(bench_.uniform(1, 16)), channel,
                                      size == PbSize::fc));
        ++frame;
      }
    }
  }
  run_until_done(4'000'000);
  for (const Block &block : blocks_) {
    int expected = early_stop_ || block.is_fc ? 1 : std::clamp(block.limit, 1, 16);
    bench_.check(block.iterations == expected, name(block) + ": noiseless block took " +
                                                   std::to_string(block.iterations) + " iterations, expected " +
                                                   std::to_string(expected));
  }
}

// Five noiseless copies of full-scale demapper LLRs saturate the combined
// values, which gives the widest branch metrics the decoder can see.
void TurboDecTest::run_saturated() {
  Channel channel;
  channel.noiseless = true;
  channel.amplitude = kLlrMax;
  channel.copies = 5;
  int frame = 30;
  for (PbSize size : {PbSize::fc, PbSize::small, PbSize::large}) {
    for (int n = 0; n < 2; ++n) {
      pending_.push_back(make_block(frame++, 0, size, CodeRate::half, 4, channel, size == PbSize::fc));
    }
  }
  run_until_done(4'000'000);
}

// Blocks that never pass run exactly to limits 1, 4 and 16.
void TurboDecTest::run_limits() {
  Channel channel;
  channel.random_llrs = true;
  int frame = 40;
  for (int limit : {1, 4, 16}) {
    for (PbSize size : {PbSize::fc, PbSize::small, PbSize::large}) {
      CodeRate rate = size == PbSize::fc ? CodeRate::half : random_rate();
      pending_.push_back(make_block(frame++, 0, size, rate, limit, channel, size == PbSize::fc));
    }
  }
  // Token limits outside 1 to 16 count as 1 and 16.
  pending_.push_back(make_block(frame++, 0, PbSize::small, CodeRate::r8_9, 0, channel));
  pending_.push_back(make_block(frame++, 0, PbSize::fc, CodeRate::half, 23, channel, true));
  run_until_done(4'000'000);
  for (const Block &block : blocks_) {
    int limit = std::clamp(block.limit, 1, 16);
    bench_.check(block.iterations == limit, name(block) + ": " + std::to_string(block.iterations) +
                                                " iterations for limit " + std::to_string(block.limit));
  }
}

// A short block decoded right behind a long block at its limit finishes its
// interleaved half-iteration before its own stream can go out, so the decoder
// waits for the verdict between half-iterations.
void TurboDecTest::run_overlap() {
  Channel channel;
  channel.random_llrs = true;
  for (int n = 0; n < 3; ++n) {
    queue(make_block(130 + n, 0, n == 1 ? PbSize::small : PbSize::large, random_rate(), 1, channel));
    while (!beats_.empty()) step();
    // The FC rows come only once the long block is under decode, so it does
    // not go ahead of it.
    idle(20);
    Channel fc_channel = channel;
    if (n == 2) {
      fc_channel.random_llrs = false;
      fc_channel.snr_db = 6.0;
    }
    queue(make_block(140 + n, 0, PbSize::fc, CodeRate::half, 3, fc_channel, true));
    run_until_done(100'000);
  }
}

// Back-to-back 520-octet PBs at four iterations. The requirement is 1.3 decoded
// bits a cycle.
void TurboDecTest::run_throughput() {
  Channel channel = load_channel();
  gaps_ = false;
  max_outstanding_ = 1000;
  int count = int(bench_.plusarg("blocks", 8));
  for (int n = 0; n < count; ++n) {
    pending_.push_back(make_block(60, n, PbSize::large, CodeRate::r8_9, 4, channel));
  }
  run_until_done(2'000'000);
  for (const Block &block : blocks_) {
    bench_.check(block.iterations == 4, name(block) + ": " + std::to_string(block.iterations) + " iterations, not 4");
  }
  uint64_t first = blocks_.front().done_cycle;
  uint64_t last = blocks_.back().done_cycle;
  double cycles_per_pb = double(last - first) / double(count - 1);
  double rate = 4160.0 / cycles_per_pb;
  char detail[160];
  std::snprintf(detail, sizeof detail, "cycles_per_pb=%.0f bits_per_cycle=%.3f target=1.3", cycles_per_pb, rate);
  detail_ = detail;
  bench_.check(rate >= 1.3, std::string("decoded bits per cycle below 1.3: ") + detail);
}

// The demapper waits with a third PB, so every PB with a full successor ends at
// four iterations instead of sixteen.
void TurboDecTest::run_backlog() {
  Channel channel = load_channel();
  gaps_ = false;
  max_outstanding_ = 1000;
  int count = int(bench_.plusarg("blocks", 6));
  for (int n = 0; n < count; ++n) {
    Block block = make_block(70, n, PbSize::large, random_rate(), 16, channel);
    block.cut_allowed = true;
    pending_.push_back(std::move(block));
  }
  run_until_done(4'000'000);
  for (int n = 0; n + 2 < count; ++n) {
    bench_.check(blocks_[n].iterations == 4, name(blocks_[n]) + ": " + std::to_string(blocks_[n].iterations) +
                                                 " iterations under the backlog cap, expected 4");
  }
  bench_.check(blocks_.back().iterations == 16, "last PB was cut without a backlog");
  detail_ = "cut=" + std::to_string(cut_blocks_);
}

// After the deadline every remaining PB of the frame ends at four iterations,
// while a PB of the next frame runs to its limit.
void TurboDecTest::run_deadline() {
  Channel channel = load_channel();
  auto &dut = bench_.dut();
  dut.frame_end = 1;
  dut.frame_end_id = 90;
  earliest_cut_ = bench_.cycle() + 21'000;
  for (int n = 0; n < 4; ++n) {
    Block block = make_block(90, n, PbSize::large, CodeRate::half, 16, channel);
    block.cut_allowed = true;
    pending_.push_back(std::move(block));
  }
  pending_.push_back(make_block(91, 0, PbSize::large, CodeRate::half, 16, channel));
  run_until_done(4'000'000);
  bench_.check(blocks_[0].iterations == 16, "first PB cut before the deadline");
  bench_.check(blocks_[3].iterations == 4, "PB after the deadline ran " + std::to_string(blocks_[3].iterations) +
                                               " iterations, expected 4");
  bench_.check(blocks_[4].iterations == 16, "PB of the next frame was cut");
  detail_ = "cut=" + std::to_string(cut_blocks_);
}

// An FC block arriving behind a queued payload PB is decoded ahead of it.
void TurboDecTest::run_fc_first() {
  Channel noise;
  noise.random_llrs = true;
  Channel clean;
  clean.snr_db = 6.0;
  gaps_ = false;
  max_outstanding_ = 1000;
  Block first = make_block(100, 0, PbSize::large, CodeRate::half, 16, noise);
  first.cut_allowed = true;
  pending_.push_back(std::move(first));
  pending_.push_back(make_block(100, 1, PbSize::large, CodeRate::r8_9, 4, noise));
  pending_.push_back(make_block(101, 0, PbSize::fc, CodeRate::half, 8, clean, true));
  run_until_done(1'000'000);
  bench_.check(done_order_ == std::vector<int>({0, 2, 1}), "FC block did not overtake the queued PB, order" + order());
  bench_.check(blocks_[0].iterations == 4, "PB ahead of the FC was not cut at four iterations");
}

// Reset in the middle of filling, decoding and streaming, each followed by a
// clean block offered in the first cycle after reset.
void TurboDecTest::run_reset() {
  Channel noise;
  noise.random_llrs = true;
  Channel clean;
  clean.snr_db = 4.0;
  for (int round = 0; round < 4; ++round) {
    pending_.push_back(make_block(110, round, PbSize::large, CodeRate::half, 16, noise));
    pending_.push_back(make_block(111, round, PbSize::small, CodeRate::r16_21, 16, noise));
    int wait = int(bench_.uniform(50, round < 2 ? 3000 : 9000));
    idle(wait);
    auto &dut = bench_.dut();
    dut.row_valid = 0;
    bench_.reset(int(bench_.uniform(1, 5)));
    ++epoch_;
    pending_.clear();
    beats_.clear();
    verdicts_.clear();
    stream_words_.clear();
    Block after = make_block(112, round, round % 2 ? PbSize::fc : PbSize::large, CodeRate::half, 8, clean,
                             round % 2 == 1);
    queue(std::move(after));
    bool saved_gaps = gaps_;
    gaps_ = false;
    step();
    gaps_ = saved_gaps;
    run_until_done(200'000);
  }
}

// PBs that the frame could not fill give a done token without decoding, in order.
void TurboDecTest::run_short() {
  Channel clean;
  clean.snr_db = 4.0;
  max_outstanding_ = 3;
  pending_.push_back(make_block(120, 0, PbSize::small, CodeRate::half, 4, clean));
  pending_.push_back(make_short(120, 1, PbSize::small, CodeRate::half, 30));
  pending_.push_back(make_short(120, 2, PbSize::small, CodeRate::half, 0));
  pending_.push_back(make_block(121, 0, PbSize::fc, CodeRate::half, 4, clean, true));
  pending_.push_back(make_block(121, 0, PbSize::large, CodeRate::r16_21, 4, clean));
  pending_.push_back(make_short(121, 1, PbSize::large, CodeRate::r8_9, 500));
  run_until_done(1'000'000);
  // Payload blocks keep their order, and an FC block overtakes at most one.
  int last_payload = -1;
  for (size_t n = 0; n < done_order_.size(); ++n) {
    int key = done_order_[n];
    if (blocks_[key].is_fc) {
      int overtaken = 0;
      for (size_t later = n + 1; later < done_order_.size(); ++later) {
        if (done_order_[later] < key) ++overtaken;
      }
      bench_.check(overtaken <= 1, "FC block overtook more than one block:" + order());
    } else {
      bench_.check(key > last_payload, "payload done tokens out of arrival order:" + order());
      last_payload = key;
    }
  }
}

void TurboDecTest::run() {
  auto &dut = bench_.dut();
  dut.row_valid = 0;
  dut.frame_end = 0;
  dut.verdict_valid = 0;
  dut.early_stop = early_stop_;
  // Start with reset released so that the first reset is an edge, as in
  // hardware, and the asynchronous reset acts before the first clock.
  dut.rst_n = 1;
  dut.eval();
  bench_.reset();
  idle(3);

  if (mode_ == "random") {
    run_random();
  } else if (mode_ == "noiseless") {
    run_noiseless();
  } else if (mode_ == "saturated") {
    run_saturated();
  } else if (mode_ == "limits") {
    run_limits();
  } else if (mode_ == "overlap") {
    run_overlap();
  } else if (mode_ == "throughput") {
    run_throughput();
  } else if (mode_ == "backlog") {
    run_backlog();
  } else if (mode_ == "deadline") {
    run_deadline();
  } else if (mode_ == "fc_first") {
    run_fc_first();
  } else if (mode_ == "reset") {
    run_reset();
  } else if (mode_ == "short") {
    run_short();
  } else {
    bench_.fail("unknown mode " + mode_);
  }
  bench_.check(checked_blocks_ > 0, "no block was checked");
  bench_.pass("mode=" + mode_ + " early_stop=" + std::to_string(int(early_stop_)) +
              " metric_width=" + std::to_string(config_.metric_width) +
              " blocks=" + std::to_string(checked_blocks_) + " passed=" + std::to_string(passed_blocks_) +
              " short=" + std::to_string(short_blocks_) + " iterations=" + std::to_string(total_iterations_) +
              (detail_.empty() ? "" : " " + detail_));
}

int main(int argc, char **argv) {
  TurboDecTest test(argc, argv);
  test.run();
  return 0;
}
