#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "nks_model.h"

using nks::Bits;
using nks::CodeRate;
using nks::PbSize;
using nks::Robo;

namespace {

constexpr int kSymFc = 1;
constexpr int kSymPayload = 2;
constexpr uint32_t kStrongWeight = 0xF0;
constexpr uint32_t kRoboWeight = 0x40;
constexpr uint64_t kWatchdogCycles = 40'000'000;
constexpr int kFrameCycles = 2'000'000;

// Results of gls_rx_drive and gls_rx_observe
constexpr int kContinue = 0;
constexpr int kFailed = 1;
constexpr int kFinished = 2;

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

void ideal_point(uint32_t bits, int width, int32_t &i, int32_t &q) {
  nks::Levels levels = nks::rail_levels(bits, width);
  int64_t scale = nks::scale_a(width);
  i = int32_t(nks::round_shift(levels.i * scale, 10));
  q = int32_t(nks::round_shift(levels.q * scale, 10));
}

// The frames, the random handshakes and the checks follow rx_chain_tb.cpp
// call for call, so a seed gives the stimulus and the cycle count of that
// test's run.
class Chain {
 public:
  void start(uint64_t seed, int frames, bool strong) {
    seed_ = seed;
    rng_.seed(seed);
    frames_ = frames;
    strong_ = strong;
  }

  // Inputs of the next cycle, from the outputs before they change
  int drive(bool mq_valid, int &in_valid, int &point_i, int &point_q, int &weight, int &code, int &in_last, int &kind,
            int &sym_last, int &frame_id, int &mr_valid, int &mr_bits, int &mr_used, int &rxpb_tready,
            int &rxfc_tready) {
    if (failed_) return kFailed;
    if (input_.empty() && rxpb_.empty() && rxfc_.empty() && frame_done_) {
      if (frame_ > 0) pbs_ += pb_count_;
      if (frame_ == frames_) return kFinished;
      new_frame(frame_++);
      frame_cycles_ = 0;
    }

    if (!holding_ && !input_.empty() && chance(0.9)) holding_ = true;
    in_valid = holding_;
    if (holding_) {
      const InBeat &b = input_.front();
      point_i = b.i & 0x3FFF;
      point_q = b.q & 0x3FFF;
      weight = int(weight_);
      code = b.code;
      in_last = b.last;
      kind = b.kind;
      sym_last = b.sym_last;
      frame_id = b.frame_id;
    }

    mr_valid = 0;
    if (mq_valid && query_delay_ < 0) query_delay_ = int(uniform(0, 4));
    if (query_delay_ == 0) {
      mr_valid = 1;
      mr_bits = bits_per_symbol_;
      mr_used = used_;
    }
    if (query_delay_ >= 0) --query_delay_;

    rxpb_ready_ = chance(0.8);
    rxfc_ready_ = chance(0.8);
    rxpb_tready = rxpb_ready_;
    rxfc_tready = rxfc_ready_;
    return kContinue;
  }

  // Outputs after the inputs settled, then the rising edge
  int observe(bool in_ready, bool rxpb_tvalid, uint32_t rxpb_tdata, bool rxpb_tuser, bool rxpb_tlast, bool rxfc_tvalid,
              uint32_t rxfc_tdata, bool rxfc_tlast, bool frame_done) {
    if (failed_) return kFailed;
    bool in_fire = holding_ && in_ready;

    if (rxpb_tvalid && rxpb_ready_) {
      if (!check(!rxpb_.empty(), "RX PB beat with none expected")) return kFailed;
      Expected e = rxpb_.front();
      rxpb_.pop_front();
      if (!check(rxpb_tuser == e.user && rxpb_tlast == e.last, "RX PB framing")) return kFailed;
      if (!e.user) {
        if (rxpb_tdata != e.data) ++wrong_words_;
      } else {
        uint32_t word = rxpb_tdata;
        std::string what = "frame " + std::to_string(word & 255) + " PB " + std::to_string((word >> 8) & 31) + " (" +
                           format_ + "): result " + std::to_string((word >> 13) & 3) + " after " +
                           std::to_string((word >> 15) & 31) + " iterations, " + std::to_string(wrong_words_) +
                           " body words wrong";
        if (!check((word & e.mask) == (e.data & e.mask) && wrong_words_ == 0, what)) return kFailed;
        wrong_words_ = 0;
      }
    }
    if (rxfc_tvalid && rxfc_ready_) {
      if (!check(!rxfc_.empty(), "RX FC beat with none expected")) return kFailed;
      Expected e = rxfc_.front();
      rxfc_.pop_front();
      if (!check(rxfc_tdata == e.data,
                 "RX FC word " + std::to_string(rxfc_tdata) + ", sent " + std::to_string(e.data))) {
        return kFailed;
      }
      if (!check(rxfc_tlast == e.last, "RX FC framing")) return kFailed;
    }
    if (frame_done) frame_done_ = true;

    ++cycle_;
    if (!check(cycle_ <= kWatchdogCycles, "watchdog expired at cycle " + std::to_string(cycle_))) return kFailed;
    if (in_fire) {
      input_.pop_front();
      holding_ = false;
    }
    if (!check(++frame_cycles_ < kFrameCycles, "frame " + std::to_string(frame_id_) + " did not complete: " +
                                                   std::to_string(input_.size()) + " carriers, " +
                                                   std::to_string(rxpb_.size()) + " PB beats, " +
                                                   std::to_string(rxfc_.size()) + " FC beats left")) {
      return kFailed;
    }
    return kContinue;
  }

  // A reset cycle counts as the harness's tick does
  void reset_cycle() { ++cycle_; }

  uint64_t cycle() const { return cycle_; }
  int pbs() const { return pbs_; }

 private:
  std::mt19937_64 rng_;
  uint64_t seed_ = 1;
  uint64_t cycle_ = 0;
  int frames_ = 0;
  int frame_ = 0;
  int frame_id_ = 0;
  int frame_cycles_ = 0;
  bool strong_ = false;
  bool failed_ = false;
  std::deque<InBeat> input_;
  std::deque<Expected> rxpb_;
  std::deque<Expected> rxfc_;
  bool holding_ = false;
  bool rxpb_ready_ = false;
  bool rxfc_ready_ = false;
  int pbs_ = 0;
  int pb_count_ = 0;
  int bits_per_symbol_ = 0;
  int used_ = 0;
  int query_delay_ = -1;
  bool frame_done_ = true;
  int wrong_words_ = 0;
  uint32_t weight_ = kStrongWeight;
  std::string format_;

  bool chance(double probability) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability; }
  uint64_t uniform(uint64_t low, uint64_t high) { return std::uniform_int_distribution<uint64_t>(low, high)(rng_); }

  bool check(bool condition, const std::string &reason) {
    if (!condition && !failed_) {
      failed_ = true;
      std::printf("FAIL gls_rx_chain: %s (seed %llu, cycle %llu)\n", reason.c_str(),
                  static_cast<unsigned long long>(seed_), static_cast<unsigned long long>(cycle_));
      std::fflush(stdout);
    }
    return condition;
  }

  void new_frame(int n) {
    int frame_id = (n * 41 + 7) & 255;
    frame_id_ = frame_id;
    used_ = int(uniform(128, 400));
    Robo robo = chance(0.3) ? Robo(uniform(1, 3)) : Robo::off;
    PbSize size = robo == Robo::off ? (chance(0.7) ? PbSize::small : PbSize::large) : nks::robo_pb_size(robo);
    CodeRate rate = robo == Robo::off ? CodeRate(uniform(0, 2)) : CodeRate::half;
    int pb_count = int(uniform(1, 3));
    pb_count_ = pb_count;
    weight_ = robo == Robo::off || strong_ ? kStrongWeight : kRoboWeight;
    format_ = "size " + std::to_string(int(size)) + " rate " + std::to_string(int(rate)) + " ROBO " +
              std::to_string(int(robo)) + " U " + std::to_string(used_);

    std::vector<int> codes(used_);
    bits_per_symbol_ = 0;
    for (int k = 0; k < used_; ++k) {
      codes[k] = robo == Robo::off ? int(uniform(0, 8)) : 2;
      bits_per_symbol_ += nks::code_bits(uint8_t(codes[k]));
    }

    std::vector<Bits> pbs;
    for (int p = 0; p < pb_count; ++p) {
      Bits host((size == PbSize::small ? 132 : 516) * 8);
      for (auto &b : host) b = uint8_t(uniform(0, 1));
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
    fields.frame_id = int(uniform(0, 255));
    fields.host = uint32_t(uniform(0, 0xFFFFFFFFull));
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
      uint32_t status = uint32_t(fields.frame_id) | uint32_t(p) << 8;
      rxpb_.push_back({status, 0x7FFF, true, true});
    }
    frame_done_ = false;
  }
};

Chain chain;

}  // namespace

extern "C" {

void gls_rx_start(int seed, int frames, int strong) { chain.start(uint64_t(seed), frames, strong != 0); }

int gls_rx_drive(int mq_valid, int *in_valid, int *point_i, int *point_q, int *weight, int *code, int *in_last,
                 int *kind, int *sym_last, int *frame_id, int *mr_valid, int *mr_bits, int *mr_used, int *rxpb_tready,
                 int *rxfc_tready) {
  return chain.drive(mq_valid != 0, *in_valid, *point_i, *point_q, *weight, *code, *in_last, *kind, *sym_last,
                     *frame_id, *mr_valid, *mr_bits, *mr_used, *rxpb_tready, *rxfc_tready);
}

int gls_rx_observe(int in_ready, int rxpb_tvalid, int rxpb_tdata, int rxpb_tuser, int rxpb_tlast, int rxfc_tvalid,
                   int rxfc_tdata, int rxfc_tlast, int frame_done) {
  return chain.observe(in_ready != 0, rxpb_tvalid != 0, uint32_t(rxpb_tdata), rxpb_tuser != 0, rxpb_tlast != 0,
                       rxfc_tvalid != 0, uint32_t(rxfc_tdata), rxfc_tlast != 0, frame_done != 0);
}

void gls_rx_reset_cycle() { chain.reset_cycle(); }

void gls_rx_counts(int *cycles, int *pbs) {
  *cycles = int(chain.cycle());
  *pbs = chain.pbs();
}

}
