#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "nks_model.h"
#include "nks_model_chest.h"

namespace nks::sync {

// Kept SYNCP carriers, entry m - 10 for carrier 8m, 1 for kept
using SyncpKeep = std::array<uint8_t, 144>;

inline SyncpKeep all_syncp_kept() {
  SyncpKeep keep;
  keep.fill(1);
  return keep;
}

SyncpKeep syncp_keep(const CarrierMask &mask);
// K, the kept SYNCP carriers, and U, the m of 12 to 153 whose SYNCP carriers
// m, m - 1 and m - 2 are all kept
int syncp_kept(const SyncpKeep &keep);
int probe_usable(const SyncpKeep &keep);
// D, the AGC target offset of the mask's preamble (syncp_level)
int syncp_level(const CarrierMask &mask);

struct ProbeCount {
  int agreeing = 0;
  int usable = 0;
};

// CONFIGURATION

struct SyncConfig {
  int fc_gi = 756;  // ROBO_GI
  // Samples from detection to the first sample of the next search when the
  // probe decides (failed probe or PRS). The unit's figure depends on the
  // FFT's timing, so the testbench sets it from the unit.
  int probe_samples = 2612;
  // False reads every window as whole samples without interpolation, as a
  // receiver without the interpolator would, for comparison in the model chain.
  bool interpolate = true;
  // False leaves the ramps in the windows below GI 744, for comparison in the model chain.
  bool detaper = true;
  // Above 0, the payload and FC windows are read at the interpolator's exact
  // positions through a real Kaiser-windowed sinc of this reach in doubles,
  // for comparison in the model chain. Each window then waits for that many
  // more samples. Not a receiver that the unit implements.
  int exact_reach = 0;
};

// OUTPUTS

// afe_gain takes `gain` from the afe_tick of `sample` (the block's last + 2).
struct GainStep {
  long sample = 0;
  int gain = 0;
};

struct Detection {
  long sample = 0;      // nd
  bool prs = false;     // prs_slot at the tick of nd
  int agreeing = 0;     // usable probe carriers that agree
  int usable = 0;       // probe carriers whose three SYNCP carriers are kept
  bool passed = false;
};

// One block into the FFT, E_in = -4. fft_im is 0 but in an interpolated window.
struct FftInput {
  chest::SymToken token;
  long start = -1;       // W + sample_offset of a window, -1 for the probe and preamble blocks
  long ready = 0;        // the sample after which the block can be read at the earliest
  std::vector<int32_t> re;
  std::vector<int32_t> im;
  int exponent = -4;
};

struct FrameTiming {
  int frame_id = 0;
  long detect = 0;       // nd
  long peak = 0;         // np
  long boundary = 0;     // nc
  long start = 0;        // F
  int periods = 0;       // M
  int keep = 0;          // bit p set for an averaged period without an impulse
  int sco_q = 0;
  long frozen = 0;       // last sample of the block that froze the gain
};

struct FrameEnd {
  int frame_id = 0;
  long last_sample = 0;  // frame_end in the tick after it, or later
};

// A frame given up after its detection. Search starts again with sample n0.
enum class FailCause { boundary, gain, impulse };

struct Failure {
  long sample = 0;       // the aligned sample or nc that decided
  long n0 = 0;
  FailCause cause = FailCause::boundary;
};

// Carrier sense from the sample whose tick follows the probe's decision.
struct BusySpan {
  long from = 0;
  long to = -1;          // first sample without carrier sense, -1 while busy
};

// SAMPLE-BY-SAMPLE MODEL

class Synchronizer {
 public:
  explicit Synchronizer(const SyncConfig &config = SyncConfig{});

  // rst_n: sample numbering starts again at 0 and the logs below are cleared.
  void reset();

  // The ADC sample of the next afe_tick, and prs_slot at that tick.
  void sample(int x, bool prs_slot = false);

  // frame_valid after the last sample given and before the next.
  // The period port: a sample of the active (1) or shadow (0) reference, and
  // mask_swap. preamble_ready gates detection.
  void period_write(bool active, int addr, int value);
  void mask_swap();
  // The staged mask's SYNCP carriers (the unit's syncp_keep) and its D
  // (syncp_level, from syncp_level(mask)), which mask_swap makes the probe's
  // kept set and the AGC's target offset.
  void set_staged_mask(const CarrierMask &mask);
  void set_staged_level(int level) { staged_level_ = level; }
  int level() const { return level_; }
  void set_preamble_ready(bool ready) { preamble_ready_ = ready; }
  // ROBO_GI, taken at each detection.
  void set_fc_gi(int gi) { config_.fc_gi = gi; }

  // `resume`, when not -1, is the first sample whose afe_tick comes in or after
  // the cycle after the token, where a failed FC or a late SACK restarts the
  // search. It defaults to the next sample.
  void frame_info(int frame_id, int frame_type, bool fc_fail, int sym_count, int gi,
                  int map_slot, Robo robo, Band band, long resume = -1);

  long next_sample() const { return long(x_.size()); }
  int gain() const { return gain_; }
  // afe_gain at the tick of sample n (n at most next_sample()).
  int gain_at(long n) const;
  bool busy() const { return state_ != State::search && busy_; }

  std::vector<GainStep> gains;
  std::vector<Detection> detections;
  std::vector<FftInput> blocks;   // probe, preamble, FC and payload blocks in order
  std::vector<FrameTiming> frames;
  std::vector<long> prs_detects;  // nd of each PRS whose probe passed
  std::vector<FrameEnd> ends;
  std::vector<FrameEnd> drops;    // frames given up without frame information, at that sample
  std::vector<BusySpan> busy_spans;
  std::vector<Failure> failures;
  std::vector<long> searches;     // n0 of every search

 private:
  enum class State { search, detected, leaving, frame };
  enum class Wait { preamble_done, info, payload, tail };

  void start_search(long n0);
  void run_agc(long n, bool prs_slot);
  void run_correlator(long n);
  void detect(long n, bool prs_slot);
  void boundary(long n);
  void decide(long n);
  void establish(long n);
  void frame_step(long n);
  void fail(long n, FailCause cause);
  void drop_busy(long n);
  ProbeCount probe(long nd, long n);
  FftInput window(long start, const chest::SymToken &token, long n) const;
  bool window_complete(long start, long n) const;
  int y(long k) const;
  bool strong() const;
  int64_t correlation(long m) const;  // X[m] of the current search

  SyncConfig config_;
  std::vector<int32_t> x_;
  std::vector<uint8_t> blank_;
  std::vector<uint8_t> impulse_block_;
  int64_t short_power_ = 0;

  State state_ = State::search;
  long n0_ = 0;
  int gain_ = 32;
  long agc_start_ = 0;
  int64_t agc_power_ = 0;
  int agc_count_ = 0;
  long ng_ = -16;
  bool frozen_ = false;
  long frozen_at_ = 0;

  std::array<int, 512> reference_{};  // +1 or -1 a sample
  std::array<int, 512> shadow_{};
  SyncpKeep staged_keep_ = all_syncp_kept();
  SyncpKeep probe_keep_ = all_syncp_kept();  // the active kept set
  int staged_level_ = 0;
  int level_ = 0;  // D, subtracted from AGC_TARGET
  bool preamble_ready_ = true;
  int64_t e2_ = 0;
  int64_t x_corr_ = 0;             // X, two periods of the cross-correlation
  std::vector<int64_t> period_;    // P from n0 on

  long nd_ = 0;
  bool prs_ = false;
  int fc_gi_ = 0;
  bool probe_known_ = false;
  bool probe_passed_ = false;
  long peak_ = 0;
  int64_t peak_value_ = 0;
  bool peak_done_ = false;
  int weak_ = 0;  // successive weak aligned samples
  bool boundary_found_ = false;
  bool boundary_failed_ = false;
  bool boundary_frozen_ = false;
  long nc_ = 0;
  long resume_ = 0;  // n0 of the search after a failure
  bool busy_ = false;

  int frame_id_ = 0;
  int current_id_ = 0;
  long f_ = 0;
  int q_ = 0;
  Wait wait_ = Wait::preamble_done;
  bool fc_sent_ = false;
  int64_t drift_ = 0;
  int fc_offset_ = 0;
  long info_deadline_ = 0;
  int sym_count_ = 0;
  int gi_ = 0;
  int frame_type_ = 0;
  int map_slot_ = 0;
  Robo robo_ = Robo::off;
  Band band_ = Band::mhz30;
  int next_symbol_ = 0;
  int last_slip_ = 0;  // sample_offset of the last window less its shift
  long last_sample_ = 0;
  bool info_seen_ = false;
};

// Helpers the testbench can call on their own.
constexpr int kSampleOffsetBits = 13;  // signed sample_offset of a symbol token
// Samples by which a window of guard interval gi starts later than gi - 248
// after the symbol's extended start (symbol chapter).
int window_shift(int gi);
int agc_level(int64_t power);
// Agreeing and usable SYNCP carriers of a probe block's FFT output, natural
// order, and whether they pass (receive chapter).
ProbeCount probe_agreeing(const std::vector<Cint> &bins, const SyncpKeep &keep = all_syncp_kept());
bool probe_passes(const ProbeCount &count);
// q from the M averaged periods starting at s0.
int clock_offset(const std::vector<int32_t> &x, long s0, int periods, unsigned keep = 0xf);

// Interpolation. Sample t of a window is read at position t + i + phase / 256
// from its start, with (i, phase) = interp_position(q, t - 2048 + h) for the
// window shift h, and sample j of the averaged period at j + i + phase / 256
// with interp_position(q, j - 256).
struct InterpPosition {
  int whole = 0;  // i
  int phase = 0;  // 0 to 255
};
InterpPosition interp_position(int q, int distance);
// The first and last buffer samples that a window starting at `start` reads.
long window_first(long start);
long window_last(long start);
// The window at the exact positions through a windowed sinc of the given reach (SyncConfig::exact_reach).
void interpolate_window_exact(const std::vector<int32_t> &x, long start, int q, int shift, int reach,
                              std::vector<int32_t> &re, std::vector<int32_t> &im);

// The 4,096 interpolated samples of a window from the buffer samples x (indexed from 0).
void interpolate_window(const std::vector<int32_t> &x, long start, int q, int shift, std::vector<int32_t> &re,
                        std::vector<int32_t> &im);
// Divides the samples of a window of guard interval gi that lie on its symbol's
// ramps by the window value, in place (receive chapter, "De-taper").
void detaper_window(int gi, std::vector<int32_t> &re, std::vector<int32_t> &im);
// The preamble block from the 512 averaged values (FFT scale), read circularly from `rotation`.
void interpolate_period(const std::vector<int32_t> &period, int rotation, int q, std::vector<int32_t> &re,
                        std::vector<int32_t> &im);

}  // namespace nks::sync
