#include <algorithm>
#include <array>
#include <climits>
#include <cmath>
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

// Notch depth bounds of the symbol chapter
constexpr double kNotchBoundDb = -50.0;
constexpr double kNotchMarginDb = 3.0;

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
    } else if (mode_ == "notch") {
      for (int i = 0; i < 4; ++i) cases_.push_back(notch_case(i));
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
    std::string depths;
    if (mode_ == "notch") {
      char text[160];
      std::snprintf(text, sizeof text, " notch depth preamble %.1f dB payload %.1f dB", worst_preamble_db_,
                    worst_payload_db_);
      depths = text;
    }
    bench_.pass("mode=" + mode_ + " frames=" + std::to_string(cases_.size()) +
                " samples=" + std::to_string(samples_checked_) + " commits=" + std::to_string(commits_) + depths);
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

  // Every frame is preceded by a commit of its mask, so its preamble is built
  // from that mask.
  Case finish(nks::TxFrame frame, uint64_t gap) {
    frame.preamble_mask = frame.mask;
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

  // Wide notches across the SYNCP carriers, QPSK to 256-QAM, and guard
  // intervals that leave a body window untapered
  Case notch_case(int index) {
    nks::TxFrame frame;
    frame.fc.type = FrameType::data;
    frame.fc.frame_id = 60 + index;
    frame.fc.tone_map = index;
    frame.mask.band = index % 2 ? Band::mhz50 : Band::mhz30;
    const int notches = int(bench_.uniform(2, 5));
    for (int n = 0; n < notches; ++n) {
      const int first = int(bench_.uniform(80, 1150));
      const int width = int(bench_.uniform(17, 120));
      for (int k = first; k < std::min(first + width, nks::kCarriers); ++k) frame.mask.notched[k] = 1;
    }
    frame.robo_gi = 756;
    frame.map.gi = int(bench_.uniform(744, 1500));
    frame.map.rate = CodeRate::half;
    for (int k = 0; k < nks::kCarriers; ++k) frame.map.code[k] = uint8_t(bench_.uniform(2, 5));
    frame.pb_size = PbSize::large;
    frame.pbs = random_pbs(PbSize::large, 2);
    return finish(frame, bench_.uniform(0, 2000));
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
    dut_.period_build = 0;
    dut_.mask_swap = 0;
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

  // ---------------------------------------------------------------------------
  // NOTCH DEPTH
  // ---------------------------------------------------------------------------
  // Power of the strongest notched carrier against the mean power of the used
  // carriers, in dB, from a DFT over an untapered stretch of the DAC samples.
  // The preamble is read over six SYNCP periods (samples 512 to 3,583), whose
  // average is one 512-sample period with the SYNCP carriers at bins m. A
  // symbol is read through its receiver's window, 4,096 samples from G - 248
  // after its extended start, which needs G of 744 or more.
  static double depth_db(const std::vector<double> &power, const std::vector<int> &used,
                         const std::vector<int> &notched) {
    double mean = 0.0, worst = 0.0;
    for (int k : used) mean += power[k];
    mean /= double(used.size());
    for (int k : notched) worst = std::max(worst, power[k]);
    return 10.0 * std::log10(std::max(worst, 1e-30) / mean);
  }

  static std::vector<double> dft_power(const std::vector<double> &x, int first_bin, int last_bin) {
    const int size = int(x.size());
    std::vector<double> power(last_bin + 1, 0.0);
    for (int k = first_bin; k <= last_bin; ++k) {
      double re = 0.0, im = 0.0;
      for (int n = 0; n < size; ++n) {
        const double angle = -2.0 * M_PI * double((int64_t(k) * n) % size) / size;
        re += x[n] * std::cos(angle);
        im += x[n] * std::sin(angle);
      }
      power[k] = re * re + im * im;
    }
    return power;
  }

  void check_notch_depth(const Case &c) {
    const CarrierMask &mask = c.frame.mask;
    const std::vector<int32_t> &dac = c.result.dac;

    std::vector<double> period(nks::kShortSymbol, 0.0);
    for (int n = 512; n < 3584; ++n) period[n % nks::kShortSymbol] += dac[n] / 6.0;
    const std::vector<double> syncp = dft_power(period, nks::kFirstSyncpM, nks::kLastSyncpM);
    std::vector<int> kept, notched;
    for (int m = nks::kFirstSyncpM; m <= nks::kLastSyncpM; ++m) (nks::syncp_carrier_kept(mask, m) ? kept : notched).push_back(m);
    bench_.check(!notched.empty() && !kept.empty(), "notch case without notched and kept SYNCP carriers");
    const double preamble_db = depth_db(syncp, kept, notched);

    const int last = mask.band == Band::mhz50 ? nks::kLastCarrier50 : nks::kLastCarrier30;
    std::vector<int> used, notched_band;
    for (int k = nks::kFirstCarrier; k <= last; ++k) (nks::carrier_used(mask, k) ? used : notched_band).push_back(k);
    double payload_db = -1e9;
    long start = nks::kPreambleLength;
    for (const nks::ShapedSymbol &symbol : c.result.symbols) {
      if (symbol.gi >= 744) {
        const long window = start + symbol.gi - nks::kRampTail;
        const std::vector<double> body(dac.begin() + window, dac.begin() + window + 4096);
        payload_db = std::max(payload_db, depth_db(dft_power(body, 0, last), used, notched_band));
      }
      start += 4096 + symbol.gi;
    }
    bench_.check(payload_db > -1e9, "notch case without an untapered symbol");
    worst_preamble_db_ = std::max(worst_preamble_db_, preamble_db);
    worst_payload_db_ = std::max(worst_payload_db_, payload_db);
    bench_.check(preamble_db <= kNotchBoundDb, "preamble notch only " + std::to_string(preamble_db) + " dB deep");
    bench_.check(preamble_db <= payload_db + kNotchMarginDb,
                 "preamble notch " + std::to_string(preamble_db) + " dB against the payload's " +
                     std::to_string(payload_db) + " dB");
  }

  // ---------------------------------------------------------------------------
  // COMMITS
  // ---------------------------------------------------------------------------
  void idle_cycle(uint64_t phase) {
    dut_.afe_tick = bench_.cycle() % 4 == phase;
    dut_.eval();
    bench_.tick();
  }

  // The host's side of a mask commit: the build request, then the swap once
  // the period is built and the shaper is idle.
  void commit_mask(const CarrierMask &mask, uint64_t phase) {
    for (int w = 0; w < nks::kCarriers / 8 / 32; ++w) {
      uint32_t word = 0;
      for (int b = 0; b < 32; ++b) word |= uint32_t(mask.notched[8 * (32 * w + b)] & 1) << b;
      dut_.mask_staged[w] = word;
    }
    dut_.period_build = 1;
    idle_cycle(phase);
    dut_.period_build = 0;
    while (!(dut_.period_built && dut_.shaper_idle)) idle_cycle(phase);
    dut_.mask_swap = 1;
    idle_cycle(phase);
    dut_.mask_swap = 0;
    ++commits_;
  }

  void simulate() {
    const uint64_t phase = bench_.uniform(0, 3);
    bool tm_pending = false, nm_pending = false;
    int tm_slot = 0, tm_group = 0, nm_group = 0;
    bool was_active = false;
    bool beat_offered = false;

    for (size_t index = 0; index < cases_.size(); ++index) {
      const Case &c = cases_[index];
      commit_mask(c.frame.mask, phase);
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
            if (mode_ == "notch") check_notch_depth(c);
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
  int commits_ = 0;
  double worst_preamble_db_ = -1e9;
  double worst_payload_db_ = -1e9;
};

}  // namespace

int main(int argc, char **argv) {
  ChainBench bench(argc, argv);
  bench.run();
  return 0;
}
