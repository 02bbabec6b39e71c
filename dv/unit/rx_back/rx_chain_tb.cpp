#include <deque>
#include <string>
#include <vector>

#include "Vnks_rx_chain_tb_top.h"
#include "nks_model.h"
#include "nks_tb.h"

using nks::Bits;
using nks::CodeRate;
using nks::PbSize;
using nks::Robo;

namespace {

using Bench = nks::Bench<Vnks_rx_chain_tb_top>;

constexpr int kSymFc = 1;
constexpr int kSymPayload = 2;
constexpr uint32_t kStrongWeight = 0xF0;  // SNR 4,096: noiseless LLRs saturate or nearly
constexpr uint32_t kRoboWeight = 0x40;    // SNR 2: four or five QPSK copies stay below full scale

struct InBeat {
  int32_t i = 0;
  int32_t q = 0;
  int code = 0;
  bool last = false;
  int kind = kSymPayload;
  bool sym_last = false;
  int frame_id = 0;
};

struct Expected {
  uint32_t data = 0;
  uint32_t mask = 0xFFFFFFFF;
  bool user = false;
  bool last = false;
};

// Noiseless equalized point of a carrier of `width` bits, 2,048 per rail for unity power.
void ideal_point(uint32_t bits, int width, int32_t &i, int32_t &q) {
  nks::Levels levels = nks::rail_levels(bits, width);
  int64_t scale = nks::scale_a(width);
  i = int32_t(nks::round_shift(levels.i * scale, 10));
  q = int32_t(nks::round_shift(levels.q * scale, 10));
}

class ChainTest {
 public:
  ChainTest(int argc, char **argv) : bench_(argc, argv, 40'000'000) { strong_ = bench_.plusarg("strong", 0) != 0; }

  void run() {
    bench_.dut().iter_limit = 8;
    bench_.reset();
    int frames = int(bench_.plusarg("frames", 6));
    for (int n = 0; n < frames; ++n) run_frame(n);
    bench_.pass("pbs=" + std::to_string(pbs_));
  }

 private:
  Bench bench_;
  std::deque<InBeat> input_;
  std::deque<Expected> rxpb_;
  std::deque<Expected> rxfc_;
  bool holding_ = false;
  int pbs_ = 0;
  int bits_per_symbol_ = 0;
  int used_ = 0;
  int query_delay_ = -1;
  bool frame_done_ = false;
  int wrong_words_ = 0;
  bool strong_ = false;  // full-scale weights in ROBO frames too
  uint32_t weight_ = kStrongWeight;
  std::string format_;

  void run_frame(int n) {
    int frame_id = (n * 41 + 7) & 255;
    used_ = int(bench_.uniform(128, 400));
    Robo robo = bench_.chance(0.3) ? Robo(bench_.uniform(1, 3)) : Robo::off;
    PbSize size = robo == Robo::off ? (bench_.chance(0.7) ? PbSize::small : PbSize::large) : nks::robo_pb_size(robo);
    CodeRate rate = robo == Robo::off ? CodeRate(bench_.uniform(0, 2)) : CodeRate::half;
    int pb_count = int(bench_.uniform(1, 3));
    weight_ = robo == Robo::off || strong_ ? kStrongWeight : kRoboWeight;
    format_ = "size " + std::to_string(int(size)) + " rate " + std::to_string(int(rate)) + " ROBO " +
              std::to_string(int(robo)) + " U " + std::to_string(used_);

    std::vector<int> codes(used_);
    bits_per_symbol_ = 0;
    for (int k = 0; k < used_; ++k) {
      codes[k] = robo == Robo::off ? int(bench_.uniform(0, 8)) : 2;
      bits_per_symbol_ += nks::code_bits(uint8_t(codes[k]));
    }

    std::vector<Bits> pbs;
    for (int p = 0; p < pb_count; ++p) {
      Bits host((size == PbSize::small ? 132 : 516) * 8);
      for (auto &b : host) b = uint8_t(bench_.uniform(0, 1));
      pbs.push_back(host);
    }
    Bits payload = nks::payload_item(pbs, size, rate, robo, used_);
    int symbols = nks::symbol_count(pb_count, nks::pb_coded_bits(size, rate, robo), bits_per_symbol_);

    nks::FcFields fields;
    fields.type = nks::FrameType::data;
    fields.pb_size = size;
    fields.rate = rate;
    fields.robo = robo;
    fields.pb_count = pb_count;
    fields.symbols = symbols;
    fields.gi = 556;
    fields.frame_id = int(bench_.uniform(0, 255));
    fields.host = uint32_t(bench_.uniform(0, 0xFFFFFFFFull));
    Bits block = nks::fc_block(fields);
    Bits fc = nks::fc_item(block, used_);

    // FC symbol
    for (int k = 0; k < used_; ++k) {
      InBeat beat;
      ideal_point(uint32_t(fc[2 * k]) | uint32_t(fc[2 * k + 1]) << 1, 2, beat.i, beat.q);
      beat.last = k + 1 == used_;
      beat.kind = kSymFc;
      beat.frame_id = frame_id;
      input_.push_back(beat);
    }

    // Payload symbols, the rest of the last one as zero bits
    size_t position = 0;
    for (int s = 0; s < symbols; ++s) {
      for (int k = 0; k < used_; ++k) {
        InBeat beat;
        int width = nks::code_bits(uint8_t(codes[k]));
        uint32_t bits = 0;
        for (int b = 0; b < width; ++b, ++position) {
          if (position < payload.size()) bits |= uint32_t(payload[position]) << b;
        }
        if (width > 0) ideal_point(bits, width, beat.i, beat.q);
        beat.code = codes[k];
        beat.last = k + 1 == used_;
        beat.sym_last = s + 1 == symbols;
        beat.frame_id = frame_id;
        input_.push_back(beat);
      }
    }

    // FC record, then each PB's body and a passing status
    rxfc_.push_back({1u | 1u << 4 | 1u << 5, 0xFFFFFFFF, false, false});
    for (int w = 0; w < 4; ++w) {
      uint32_t word = 0;
      for (int b = 0; b < 32 && 32 * w + b < 104; ++b) word |= uint32_t(block[32 * w + b]) << b;
      rxfc_.push_back({word, 0xFFFFFFFF, false, w == 3});
    }
    for (int p = 0; p < pb_count; ++p) {
      for (size_t w = 0; w < pbs[p].size() / 32; ++w) {
        uint32_t word = 0;
        for (int b = 0; b < 32; ++b) word |= uint32_t(pbs[p][32 * w + b]) << b;
        rxpb_.push_back({word, 0xFFFFFFFF, false, false});
      }
      uint32_t status = uint32_t(fields.frame_id) | uint32_t(p) << 8;  // the FC's frame ID
      rxpb_.push_back({status, 0x7FFF, true, true});
    }

    frame_done_ = false;
    int n_cycles = 0;
    while (!input_.empty() || !rxpb_.empty() || !rxfc_.empty() || !frame_done_) {
      step();
      bench_.check(++n_cycles < 2'000'000, "frame " + std::to_string(frame_id) + " did not complete: " +
                                               std::to_string(input_.size()) + " carriers, " +
                                               std::to_string(rxpb_.size()) + " PB beats, " +
                                               std::to_string(rxfc_.size()) + " FC beats left");
    }
    pbs_ += pb_count;
  }

  void step() {
    auto &d = bench_.dut();
    if (!holding_ && !input_.empty() && bench_.chance(0.9)) holding_ = true;
    d.in_valid = holding_;
    if (holding_) {
      const InBeat &b = input_.front();
      d.in_point_i = b.i & 0x3FFF;
      d.in_point_q = b.q & 0x3FFF;
      d.in_weight = weight_;
      d.in_code = b.code;
      d.in_last = b.last;
      d.in_kind = b.kind;
      d.in_sym_last = b.sym_last;
      d.in_frame_id = b.frame_id;
    }

    // Map query, answered a few cycles later
    d.mr_valid = 0;
    if (d.mq_valid && query_delay_ < 0) query_delay_ = int(bench_.uniform(0, 4));
    if (query_delay_ == 0) {
      d.mr_valid = 1;
      d.mr_bits_per_sym = bits_per_symbol_;
      d.mr_used_carriers = used_;
    }
    if (query_delay_ >= 0) --query_delay_;

    d.rxpb_tready = bench_.chance(0.8);
    d.rxfc_tready = bench_.chance(0.8);
    d.eval();

    bool in_fire = d.in_valid && d.in_ready;
    // A packet is judged at its status beat, so a failed PB is reported as such.
    if (d.rxpb_tvalid && d.rxpb_tready) {
      bench_.check(!rxpb_.empty(), "RX PB beat with none expected");
      Expected e = rxpb_.front();
      rxpb_.pop_front();
      bench_.check(bool(d.rxpb_tuser) == e.user && bool(d.rxpb_tlast) == e.last, "RX PB framing");
      if (!e.user) {
        if (d.rxpb_tdata != e.data) ++wrong_words_;
      } else {
        uint32_t word = d.rxpb_tdata;
        std::string what = "frame " + std::to_string(word & 255) + " PB " + std::to_string((word >> 8) & 31) +
                           " (" + format_ + "): result " + std::to_string((word >> 13) & 3) + " after " +
                           std::to_string((word >> 15) & 31) + " iterations, " + std::to_string(wrong_words_) +
                           " body words wrong";
        bench_.check((word & e.mask) == (e.data & e.mask) && wrong_words_ == 0, what);
        wrong_words_ = 0;
      }
    }
    if (d.rxfc_tvalid && d.rxfc_tready) {
      bench_.check(!rxfc_.empty(), "RX FC beat with none expected");
      Expected e = rxfc_.front();
      rxfc_.pop_front();
      bench_.check(d.rxfc_tdata == e.data, "RX FC word " + std::to_string(d.rxfc_tdata) + ", sent " +
                                               std::to_string(e.data));
      bench_.check(bool(d.rxfc_tlast) == e.last, "RX FC framing");
    }
    if (d.frame_done) frame_done_ = true;
    bench_.tick();
    if (in_fire) {
      input_.pop_front();
      holding_ = false;
    }
  }
};

}  // namespace

int main(int argc, char **argv) {
  ChainTest test(argc, argv);
  test.run();
  return 0;
}
