#include <algorithm>
#include <array>
#include <climits>
#include <deque>
#include <string>
#include <vector>

#include "Vnks_tx_chain_tb_top.h"
#include "nks_model.h"
#include "nks_tb.h"

namespace {

using nks::Band;
using nks::Bits;
using nks::CarrierMask;
using nks::CodeRate;
using nks::FrameType;
using nks::Loading;
using nks::PbSize;
using nks::Robo;
using nks::ToneMap;

constexpr int kSlots = 17;

struct Case {
  nks::TxFrame frame;
  nks::TxResult result;
  size_t starve_at = SIZE_MAX;  // payload bits sent before the stream stalls until the PPDU ends
  uint64_t gap = 0;
};

struct Beat {
  uint8_t data = 0;
  uint8_t count = 0;
  bool last = false;
  bool is_fc = false;
  size_t end_bit = 0;
};

std::deque<Beat> beats_of(const Bits &item, bool is_fc) {
  std::deque<Beat> beats;
  for (size_t i = 0; i < item.size(); i += 4) {
    Beat beat;
    beat.count = uint8_t(std::min<size_t>(4, item.size() - i));
    for (int b = 0; b < beat.count; ++b) beat.data |= uint8_t(item[i + b] << b);
    beat.last = i + 4 >= item.size();
    beat.is_fc = is_fc;
    beat.end_bit = i + beat.count;
    beats.push_back(beat);
  }
  return beats;
}

// The first used carrier that a stall at `starve_at` payload bits leaves unfed.
nks::Underrun underrun_point(size_t starve_at, const Loading &loading, int symbols) {
  size_t position = 0;
  for (int s = 0; s < symbols; ++s) {
    for (size_t c = 0; c < loading.carrier.size(); ++c) {
      if (loading.bits[c] == 0) continue;
      if (position + loading.bits[c] > starve_at) return nks::Underrun{1 + s, int(c)};
      position += loading.bits[c];
    }
  }
  return nks::Underrun{};
}

class ChainBench {
 public:
  ChainBench(int argc, char **argv) : bench_(argc, argv, 60000000), dut_(bench_.dut()) {
    for (int i = 1; i < argc; ++i) {
      const std::string arg = argv[i];
      if (arg.rfind("+mode=", 0) == 0) mode_ = arg.substr(6);
    }
  }

  void run() {
    // Beats offered per cycle; 0.55 is about the coded rate of the transmit bit path at rate 8/9
    bit_rate_ = double(bench_.plusarg("bitrate", 90)) / 100.0;
    clear_inputs();
    bench_.reset();
    if (mode_ == "random") {
      for (int i = 0; i < 6; ++i) cases_.push_back(random_case(i));
    } else if (mode_ == "top") {
      cases_.push_back(top_case(0));
      cases_.push_back(top_case(1));
    } else if (mode_ == "underrun") {
      cases_.push_back(underrun_case(0));
      cases_.push_back(random_case(1));
      cases_.push_back(underrun_case(2));
    } else {
      bench_.fail("unknown mode " + mode_);
    }
    for (const Case &c : cases_) {
      bench_.check(!c.result.dac.empty(), "model produced no samples");
    }
    simulate();
    bench_.check(frames_checked_ == cases_.size(), "not every PPDU was checked");
    bench_.pass("mode=" + mode_ + " frames=" + std::to_string(cases_.size()) +
                " samples=" + std::to_string(samples_checked_));
  }

 private:
  // ---------------------------------------------------------------------------
  // FRAMES
  // ---------------------------------------------------------------------------
  Bits random_bits(size_t count) {
    Bits bits(count);
    for (auto &bit : bits) bit = uint8_t(bench_.rng()() & 1);
    return bits;
  }

  std::vector<Bits> random_pbs(PbSize size, int count) {
    std::vector<Bits> pbs;
    for (int i = 0; i < count; ++i) pbs.push_back(random_bits(size == PbSize::small ? 132 * 8 : 516 * 8));
    return pbs;
  }

  CarrierMask random_mask() {
    CarrierMask mask;
    mask.band = bench_.chance(0.5) ? Band::mhz50 : Band::mhz30;
    const int notches = int(bench_.uniform(0, 5));
    for (int n = 0; n < notches; ++n) {
      const int start = int(bench_.uniform(74, 1150));
      const int width = int(bench_.uniform(2, 50));
      for (int k = start; k < std::min(start + width, nks::kCarriers); ++k) mask.notched[k] = 1;
    }
    return mask;
  }

  Case finish(nks::TxFrame frame, uint64_t gap) {
    Case c;
    c.frame = std::move(frame);
    c.result = nks::transmit(c.frame);
    c.gap = gap;
    return c;
  }

  Case random_case(int index) {
    nks::TxFrame frame;
    frame.fc.frame_id = (index * 53 + 11) & 0xff;
    frame.fc.tone_map = int(bench_.uniform(0, 15));
    frame.mask = random_mask();
    frame.robo_gi = bench_.chance(0.5) ? 756 : int(bench_.uniform(556, 4712));
    frame.map.gi = bench_.chance(0.5) ? 556 : int(bench_.uniform(556, 4712));
    frame.map.rate = CodeRate(bench_.uniform(0, 2));
    const int top = int(bench_.uniform(2, 8));
    for (int k = 0; k < nks::kCarriers; ++k) frame.map.code[k] = uint8_t(bench_.uniform(1, top));
    const int pick = int(bench_.uniform(0, 9));
    if (pick == 0) {
      frame.fc.type = FrameType::sound;
      frame.fc.symbols = int(bench_.uniform(1, 2));
    } else if (pick == 1) {
      frame.fc.type = FrameType::sack;
    } else {
      frame.fc.type = FrameType::data;
      frame.pb_size = bench_.chance(0.5) ? PbSize::small : PbSize::large;
      if (pick == 2) {
        frame.robo = Robo(bench_.uniform(1, 3));
        frame.pb_size = nks::robo_pb_size(frame.robo);
      }
      frame.pbs = random_pbs(frame.pb_size, int(bench_.uniform(1, 2)));
    }
    return finish(frame, bench_.uniform(0, 5000));
  }

  // All 1,974 carriers at 4096-QAM, rate 8/9, GI 556, 520-octet PBs
  Case top_case(int index) {
    nks::TxFrame frame;
    frame.fc.type = FrameType::data;
    frame.fc.frame_id = 200 + index;
    frame.fc.tone_map = 3;
    frame.mask.band = Band::mhz50;
    frame.map.gi = 556;
    frame.map.rate = CodeRate::r8_9;
    for (int k = 0; k < nks::kCarriers; ++k) frame.map.code[k] = 8;
    frame.pb_size = PbSize::large;
    frame.pbs = random_pbs(PbSize::large, 16);
    return finish(frame, 100);
  }

  // A stall in the second payload symbol that outlasts its deadline
  Case underrun_case(int index) {
    nks::TxFrame frame;
    frame.fc.type = FrameType::data;
    frame.fc.frame_id = 100 + index;
    frame.fc.tone_map = 5;
    frame.mask = random_mask();
    frame.map.gi = index == 0 ? 556 : 4712;
    frame.map.rate = CodeRate::half;
    for (int k = 0; k < nks::kCarriers; ++k) frame.map.code[k] = uint8_t(bench_.chance(0.9) ? 2 : 0);
    frame.pb_size = PbSize::large;
    frame.pbs = random_pbs(PbSize::large, 2);
    const Loading loading = nks::payload_loading(frame.map, frame.mask);
    Case probe = finish(frame, 0);
    const int symbols = probe.result.fc.symbols;
    bench_.check(symbols >= 3, "underrun case needs three payload symbols");
    const size_t starve_at = (size_t(loading.total) + bench_.uniform(0, size_t(loading.total) - 1)) & ~size_t(3);
    frame.underrun = underrun_point(starve_at, loading, symbols);
    Case c = finish(frame, 200);
    c.starve_at = starve_at;
    return c;
  }

  // ---------------------------------------------------------------------------
  // SIMULATION
  // ---------------------------------------------------------------------------
  void clear_inputs() {
    dut_.frame_valid = 0;
    dut_.bits_valid = 0;
    dut_.tm_rsp_valid = 0;
    dut_.nm_rsp_valid = 0;
    dut_.cmd_valid = 0;
    dut_.afe_tick = 0;
  }

  void offer(const Case &c) {
    const nks::FcFields &fc = c.result.fc;
    dut_.frame_id = fc.frame_id;
    dut_.frame_type = uint8_t(fc.type);
    dut_.frame_robo = uint8_t(fc.robo);
    dut_.frame_band = uint8_t(c.frame.mask.band);
    dut_.frame_map_slot = fc.tone_map;
    dut_.frame_gi = fc.gi;
    dut_.frame_fc_gi = c.frame.robo_gi;
    dut_.frame_pb_count = fc.pb_count;
    dut_.frame_sym_count = fc.symbols;
    dut_.frame_valid = 1;
    dut_.cmd_valid = 1;
    dut_.cmd_frame_id = fc.frame_id;
    beats_ = beats_of(c.result.fc_item, true);
    if (fc.pb_count > 0) {
      auto payload = beats_of(c.result.payload_item, false);
      beats_.insert(beats_.end(), payload.begin(), payload.end());
    }
    expected_ = &c.result.dac;
    body_index_ = 0;
    map_symbol_ = 0;
    map_bin_ = 0;
    next_sample_ = 0;
    status_seen_ = false;
    ppdu_over_ = false;
  }

  void simulate() {
    const uint64_t phase = bench_.uniform(0, 3);
    bool tm_pending = false, nm_pending = false;
    int tm_slot = 0, tm_group = 0, nm_group = 0;
    bool was_active = false;
    bool beat_offered = false;

    for (size_t index = 0; index < cases_.size(); ++index) {
      const Case &c = cases_[index];
      const uint64_t start = bench_.cycle() + c.gap;
      bool offered = false;
      bool frame_taken = false, cmd_taken = false;
      ppdu_over_ = false;
      status_seen_ = false;

      while (true) {
        const uint64_t n = bench_.cycle();
        const bool tick = n % 4 == phase;
        if (!offered && n >= start) {
          offer(c);
          offered = true;
        }

        dut_.tm_rsp_valid = tm_pending;
        dut_.nm_rsp_valid = nm_pending;
        if (tm_pending) dut_.tm_rsp_codes = tone_word(tm_slot, tm_group);
        if (nm_pending) dut_.nm_rsp_mask = mask_word(nm_group);

        // Bits at up to one beat a cycle, stalled for an underrun until the PPDU is over
        if (!beat_offered && !beats_.empty()) {
          const Beat &beat = beats_.front();
          const bool stalled = !beat.is_fc && beat.end_bit > c.starve_at && !ppdu_over_;
          if (!stalled && bench_.chance(bit_rate_)) {
            dut_.bits_valid = 1;
            dut_.bits_data = beat.data;
            dut_.bits_count = beat.count;
            dut_.bits_last = beat.last;
            dut_.bits_is_fc = beat.is_fc;
            dut_.bits_frame_id = c.result.fc.frame_id;
            beat_offered = true;
          }
        }
        dut_.afe_tick = tick;
        dut_.eval();

        tm_pending = dut_.tm_req_valid;
        nm_pending = dut_.nm_req_valid;
        tm_slot = dut_.tm_req_slot;
        tm_group = dut_.tm_req_group;
        nm_group = dut_.nm_req_group;
        if (dut_.frame_valid && dut_.frame_ready) {
          maps_[c.result.fc.tone_map] = c.frame.map;
          mask_ = c.frame.mask;
          frame_taken = true;
        }
        if (dut_.cmd_valid && dut_.cmd_ready) cmd_taken = true;
        bool beat_taken = false;
        if (beat_offered && dut_.bits_ready) {
          beats_.pop_front();
          beat_offered = false;
          beat_taken = true;
        }

        bench_.tick();
        if (frame_taken) dut_.frame_valid = 0;
        if (cmd_taken) dut_.cmd_valid = 0;
        if (beat_taken) dut_.bits_valid = 0;

        // Mapper output and IFFT output against the model, so a mismatch is placed
        if (dut_.map_fire) {
          bench_.check(map_symbol_ < c.result.bins.size(), "more mapper symbols than the model has");
          const nks::Cint want = c.result.bins[map_symbol_][map_bin_];
          if (int16_t(dut_.map_out_re) != want.re || int16_t(dut_.map_out_im) != want.im)
            bench_.fail("frame " + std::to_string(index) + " mapper symbol " + std::to_string(map_symbol_) + " bin " +
                        std::to_string(map_bin_) + ": (" + std::to_string(int16_t(dut_.map_out_re)) + ", " +
                        std::to_string(int16_t(dut_.map_out_im)) + ") expected (" + std::to_string(want.re) + ", " +
                        std::to_string(want.im) + ")");
          if (++map_bin_ == 4096) {
            map_bin_ = 0;
            ++map_symbol_;
          }
        }
        if (dut_.fft_out_valid && dut_.fft_out_inverse) {
          bench_.check(body_index_ < c.result.bodies.size(), "more IFFT blocks than symbols");
          const nks::Cint want = c.result.bodies[body_index_].x[dut_.fft_out_bin];
          if (int16_t(dut_.fft_out_re) != want.re || int16_t(dut_.fft_out_im) != want.im)
            bench_.fail("frame " + std::to_string(index) + " IFFT block " + std::to_string(body_index_) + " sample " +
                        std::to_string(dut_.fft_out_bin) + ": (" + std::to_string(int16_t(dut_.fft_out_re)) + ", " +
                        std::to_string(int16_t(dut_.fft_out_im)) + ") expected (" + std::to_string(want.re) + ", " +
                        std::to_string(want.im) + ")");
          if (dut_.fft_out_last) ++body_index_;
        }

        if (dut_.status_valid) {
          bench_.check(dut_.status_frame_id == unsigned(c.result.fc.frame_id), "status frame id");
          bench_.check(bool(dut_.status_underrun) == (c.frame.underrun.symbol >= 0), "status underrun flag");
          bench_.check(!dut_.status_reserved, "reserved-code flag without reserved codes");
          status_seen_ = true;
        }

        if (tick) {
          if (dut_.tx_active) {
            bench_.check(next_sample_ < expected_->size(), "more samples than the PPDU has");
            const int32_t got = int16_t(dut_.dac_data << 4) >> 4;
            if (got != (*expected_)[next_sample_])
              bench_.fail("frame " + std::to_string(index) + " sample " + std::to_string(next_sample_) + ": DAC " +
                          std::to_string(got) + " expected " + std::to_string((*expected_)[next_sample_]));
            ++next_sample_;
            ++samples_checked_;
          } else if (was_active) {
            bench_.check(next_sample_ == expected_->size(), "PPDU ended early");
            ppdu_over_ = true;
            ++frames_checked_;
          }
          was_active = dut_.tx_active;
        }
        if (offered && ppdu_over_ && status_seen_ && beats_.empty() && !beat_offered) break;
      }
    }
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

  nks::Bench<Vnks_tx_chain_tb_top> bench_;
  Vnks_tx_chain_tb_top &dut_;
  std::string mode_ = "random";
  std::vector<Case> cases_;
  std::deque<Beat> beats_;
  std::array<ToneMap, kSlots> maps_{};
  CarrierMask mask_{};
  const std::vector<int32_t> *expected_ = nullptr;
  size_t next_sample_ = 0;
  bool status_seen_ = false;
  bool ppdu_over_ = false;
  uint64_t samples_checked_ = 0;
  size_t frames_checked_ = 0;
  size_t body_index_ = 0;
  size_t map_symbol_ = 0;
  size_t map_bin_ = 0;
  double bit_rate_ = 0.9;
};

}  // namespace

int main(int argc, char **argv) {
  ChainBench bench(argc, argv);
  bench.run();
  return 0;
}
