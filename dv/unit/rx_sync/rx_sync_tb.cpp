// Receive synchronizer and FFT: PPDUs from the transmit model through the channel and AFE
// models, checked against the receive chapter's decisions and against the true timing.

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "Vnks_rx_sync_tb_top.h"
#include "afe_model.h"
#include "channel_model.h"
#include "nks_model.h"
#include "nks_model_sync.h"
#include "nks_sync_interp_table.h"
#include "mode_plan.h"
#include "nks_tb.h"

namespace {

using Dut = Vnks_rx_sync_tb_top;

// SYM_* codes of the symbol token
constexpr int kKindPreamble = 0;
constexpr int kKindFc = 1;
constexpr int kKindPayload = 2;
constexpr int kKindSound = 3;
constexpr int kKindProbe = 4;

// Constants of the receive chapter
constexpr int kAgcBlock = 512;
constexpr int kAgcSettle = 16;
constexpr int kAgcTarget = 50;
constexpr int kAgcHold = 528;
constexpr long long kDetectFloor = 65536;
constexpr int kProbeFloor = 16;  // least usable second differences
constexpr long long kDetectRatio = 32;
constexpr int kPeakSpan = 512;
constexpr int kPeakLead = 8;
constexpr int kBoundaryPeriods = 10;
constexpr int kTimingOffset = 4895;
constexpr long long kImpulseThreshold = 3LL << 23;
constexpr int kInfoLimit = 10240;
constexpr int kFrameTail = 4591;
constexpr int kUntaperedGi = 744;  // least GI whose window misses both ramps
constexpr int kOffsetBits = 13;    // signed sample_offset
constexpr int kTailHold = 2048;
constexpr int kResumeDelay = 8;    // samples from a failing sample to the next search
constexpr int kMaxSymbols = 4095;  // payload symbols of the longest frame

// Sign of each correlation reference sample, +1 for zero. It is the SYNCP's
// after reset, and a scenario that writes a new reference before its first
// PPDU sets it for the whole run.
std::vector<int> &reference_sign() {
  static std::vector<int> sign = [] {
    std::vector<int> out;
    for (int32_t v : nks::syncp_table()) out.push_back(v < 0 ? -1 : 1);
    return out;
  }();
  return sign;
}

// Kept SYNCP carriers for the probe, 1 for carrier 8m at m - 10. All are kept
// after reset, and a scenario that swaps in a mask before its first slot sets
// them for the whole run.
std::vector<int> &probe_keep() {
  static std::vector<int> keep(144, 1);
  return keep;
}

// D, the AGC target offset on syncp_level, for AGC blocks that end at or after
// sample target_from() of the epoch. It is 0 after reset, and a scenario that
// swaps in a level sets both from its swap.
int &target_offset() {
  static int offset = 0;
  return offset;
}

long &target_from() {
  static long from = 0;
  return from;
}

// A write on the period port or a mask_swap, before the sample `sample`. A swap
// takes the kept SYNCP carriers on syncp_keep and D on syncp_level in its cycle.
struct PeriodOp {
  long sample = 0;
  bool swap = false;
  bool active = false;
  int addr = 0;
  int value = 0;
  std::vector<int> keep;
  int level = 0;
};

// One block as it entered the FFT
struct Block {
  int kind = 0;
  int frame_id = 0;
  int sym_idx = 0;
  int gi = 0;
  bool last = false;
  bool erased = false;
  int offset = 0;
  int exponent = 0;
  std::vector<int> re;
  std::vector<int> im;
  long start_sample = 0;  // samples written when its first sample was taken
  long end_cycle = 0;     // cycle of its last sample
  long start_cycle = 0;
};

// Frame information the harness returns for each FC block, in order
struct InfoPlan {
  bool fc_fail = false;
  int sym_count = 0;
  int gi = 556;
  bool sound = true;
  bool withhold = false;  // the token never comes
  long after_sample = -1;  // if set, the token comes `after_cycles` cycles after this sample's afe_tick
  int after_cycles = 2;
};

// ---------------------------------------------------------------------------
// RECEIVE CHAPTER MODEL
// ---------------------------------------------------------------------------
int level_of(long long power) {
  if (power < 2) return 0;
  int b = 63 - __builtin_clzll(static_cast<unsigned long long>(power));
  return 2 * b + int((power >> (b - 1)) & 1);
}

// Both rails shifted right by one amount so that the larger magnitude fits 5 bits
void normalize(long long &a, long long &b) {
  const long long magnitude = std::max(a < 0 ? -a : a, b < 0 ? -b : b);
  int length = 0;
  while ((magnitude >> length) != 0) ++length;
  const int shift = std::max(0, length - 5);
  a >>= shift;  // arithmetic, rounds down
  b >>= shift;
}

int syncp_phase(int m) {
  const int k = 8 * m;
  return (((k - 80) * (k - 80) + 1152) / 2304) % 8;
}

// Agreeing carriers of the reference-phase probe for a probe block, of the
// usable ones, whose three SYNCP carriers are kept
int probe_agree(const std::vector<int> &re, int *usable_out = nullptr) {
  nks::FftBlock in;
  in.x.resize(4096);
  in.sat.assign(4096, 0);
  for (int t = 0; t < 4096; ++t) in.x[t] = nks::Cint{re[t], 0};
  in.exponent = -4;
  const nks::FftBlock out = nks::fft(in);
  std::vector<long long> yr(154, 0), yi(154, 0), ar(154, 0), ai(154, 0);
  for (int m = 10; m <= 153; ++m) {
    yr[m] = out.x[8 * m].re;
    yi[m] = out.x[8 * m].im;
    normalize(yr[m], yi[m]);
  }
  for (int m = 11; m <= 153; ++m) {
    ar[m] = yr[m] * yr[m - 1] + yi[m] * yi[m - 1];
    ai[m] = yi[m] * yr[m - 1] - yr[m] * yi[m - 1];
  }
  int agree = 0;
  int usable = 0;
  const std::vector<int> &keep = probe_keep();
  for (int m = 12; m <= 153; ++m) {
    if (!keep[size_t(m - 10)] || !keep[size_t(m - 11)] || !keep[size_t(m - 12)]) continue;
    ++usable;
    const long long br = ar[m] * ar[m - 1] + ai[m] * ai[m - 1];
    const long long bi = ai[m] * ar[m - 1] - ar[m] * ai[m - 1];
    const int turn = ((syncp_phase(m) - 2 * syncp_phase(m - 1) + syncp_phase(m - 2)) % 8 + 8) % 8;
    const long long turned[8] = {br, br + bi, bi, bi - br, -br, -br - bi, -bi, br - bi};
    if (turned[turn] > 0) ++agree;
  }
  if (usable_out) *usable_out = usable;
  return agree;
}

// The probe passes on at least 3/4 of the usable carriers, and on (2U + 16) / 3
// of them below 64, with at least kProbeFloor usable
bool probe_pass(const std::vector<int> &re) {
  int usable = 0;
  const int agree = probe_agree(re, &usable);
  return usable >= kProbeFloor && 4 * agree >= 3 * usable && 3 * agree >= 2 * usable + 16;
}

// INTERPOLATION
// The chapter's interpolation, with the position carried from sample to sample
// as the unit does, and every phase's taps expanded from the table.
struct PhaseTaps {
  int re[8];
  int im[8];
};

const std::vector<PhaseTaps> &phase_taps() {
  static const std::vector<PhaseTaps> taps = [] {
    std::vector<PhaseTaps> out(256);
    for (int p = 0; p < 256; ++p) {
      for (int n = 0; n < 8; ++n) {
        if (p <= 128) {
          out[size_t(p)].re[n] = nks::sync::kInterpCoef[p][n][0];
          out[size_t(p)].im[n] = nks::sync::kInterpCoef[p][n][1];
        } else {
          // c[p][n] = conj(c[256 - p][1 - n]) over tap offsets -3 to 4
          out[size_t(p)].re[n] = nks::sync::kInterpCoef[256 - p][7 - n][0];
          out[size_t(p)].im[n] = -nks::sync::kInterpCoef[256 - p][7 - n][1];
        }
      }
    }
    return out;
  }();
  return taps;
}

int rail(long long sum) {
  const long long v = (sum + 2048) >> 12;
  return int(std::min(32767LL, std::max(-32768LL, v)));
}

// value(k) is the input at offset k from the block sample's whole position
template <typename Value>
void interp_sample(long long position, const Value &value, int &re, int &im) {
  const int whole = int(position >> 24);
  const PhaseTaps &c = phase_taps()[size_t((position >> 16) & 255)];
  long long sum_re = 0;
  long long sum_im = 0;
  for (int n = 0; n < 8; ++n) {
    const long long v = value(whole + n - 3);
    sum_re += v * c.re[n];
    sum_im += v * c.im[n];
  }
  re = rail(sum_re);
  im = rail(sum_im);
}

// DE-TAPER
// Below GI 744 a window sample on a ramp of its symbol is scaled by the
// reciprocal of its window value, round(2^30 / W), here formed from the
// transmit model's window and not from the unit's table.
void detaper(int gi, std::vector<int> &re, std::vector<int> &im) {
  static const std::vector<int32_t> w = nks::window_table();
  if (gi >= kUntaperedGi) return;
  const int start = (gi + 248) / 2;
  const int extended = 4096 + gi + 248;
  for (int t = 0; t < 4096; ++t) {
    const int e = start + t;
    const int k = e < 496 ? e : e >= extended - 496 ? extended - 1 - e : -1;
    if (k < 0) continue;
    const long long factor = ((1LL << 31) + w[size_t(k)]) / (2LL * w[size_t(k)]);
    for (int *v : {&re[size_t(t)], &im[size_t(t)]}) {
      const long long scaled = (*v * factor + (1LL << 14)) >> 15;
      *v = int(std::min(32767LL, std::max(-32768LL, scaled)));
    }
  }
}

struct ModelFrame {
  long nd = -1;
  long nc = -1;
  long frame_start = 0;
  int periods = 0;
  int q = 0;
  long frame_last = -1;
  bool probe_pass = false;
};

struct ModelRun {
  std::vector<Block> blocks;
  std::vector<int> gain;  // in force at each tick
  std::vector<ModelFrame> frames;
  std::vector<ModelFrame> probes;  // detections of a failed probe or a PRS
  std::vector<ModelFrame> lost;    // frames lost because every averaged period held an impulse
  std::vector<ModelFrame> failed;  // detections outside a PRS slot that found no boundary
  long exact_until = 0;   // samples the model covers exactly
  std::string stop_reason;
};

// Runs the receive chapter over the samples of one reset epoch. After a failed probe
// or a PRS, search starts again `restart` samples after the detection, the figure the
// reference model comparison read from the unit. A frame that fails returns to search
// kResumeDelay samples after the sample that decided. The model stops on a failed FC.
ModelRun run_model(const std::vector<int> &x, int fc_gi, const std::vector<InfoPlan> &plans,
                   const std::vector<uint8_t> &prs_slot, long restart) {
  ModelRun run;
  const long total = long(x.size());
  run.gain.assign(total, 32);
  std::vector<uint8_t> mark(total, 0);
  long long short_power = 0;
  for (long n = 0; n < total; ++n) {
    short_power += 1LL * x[n] * x[n];
    if (n >= 16) short_power -= 1LL * x[n - 16] * x[n - 16];
    mark[n] = short_power >= kImpulseThreshold;
  }
  std::vector<uint8_t> blank(total, 0);

  int gain = 32;
  // A new gain is in force from the tick of sample `from` on
  auto set_gain_from = [&](long from, int value) {
    for (long k = std::max(0L, from); k < total; ++k) run.gain[k] = value;
  };

  long n0 = 0;
  int frame_id = 0;
  size_t plan_index = 0;
  while (n0 < total) {
    // SEARCH
    long ng = n0 - kAgcSettle;
    bool changed = false;
    long long block_power = 0;
    int block_count = 0;
    long skip_until = n0;
    long long e2 = 0;
    long long xc = 0;                 // X, the two-period cross-correlation
    std::vector<long long> period;    // P from n0 on
    auto y = [&](long k) -> long long {
      if (k < n0 || k < 0) return 0;
      return blank[k] ? 0 : x[k];
    };
    long frozen_from = -1;
    long align_at = -1;  // nd + 3, where a block starts again after detection
    // Returns true when the block ending at n kept the gain
    auto agc_sample = [&](long n) -> bool {
      if (n < skip_until) return false;
      if (n == align_at) {
        block_power = 0;
        block_count = 0;
      }
      if (prs_slot.size() > size_t(n) && prs_slot[n]) return false;  // paused in priority slots
      block_power += 1LL * x[n] * x[n];
      ++block_count;
      bool kept = false;
      if (block_count == kAgcBlock) {
        const int d = kAgcTarget - (n >= target_from() ? target_offset() : 0) - level_of(block_power);
        // After detection the gain only comes down, in single steps
        const bool aligned = align_at >= 0 && n >= align_at;
        kept = d >= -1 && (d <= 1 || aligned);
        if (!kept) {
          const int step = d < -4 && !aligned ? 3 * d : (3 * d) >> 1;
          gain = std::min(63, std::max(0, gain + step));
          set_gain_from(n + 2, gain);
          ng = n;
          changed = true;
          skip_until = n + 1 + kAgcSettle;
        }
        block_power = 0;
        block_count = 0;
      }
      return kept;
    };
    auto corr_sample = [&](long n) {
      const long long a = y(n), cc = y(n - 1024);
      e2 += a * a - cc * cc;
      long long p = 0;
      for (int k = 0; k < 512; ++k) p += reference_sign()[k] * y(n - 511 + k);
      period.push_back(p);
      xc = p + (period.size() > 512 ? period[period.size() - 513] : 0);
    };
    auto strong = [&]() { return xc * xc >= kDetectRatio * e2 && e2 >= kDetectFloor; };
    long nd = -1;
    for (long n = n0; n < total; ++n) {
      agc_sample(n);
      corr_sample(n);
      const bool hold = !changed || ng <= n - kAgcHold;
      if (n >= n0 + 1535 && xc > 0 && strong() && hold) {
        nd = n;
        break;
      }
    }
    if (nd < 0) {
      run.exact_until = total;
      run.stop_reason = "end of samples in search";
      return run;
    }
    // Blocks that end at nd + 1 and nd + 2 never freeze the gain
    align_at = nd + 3;
    if (nd + 1 < total) agc_sample(nd + 1);
    if (nd + 2 < total) agc_sample(nd + 2);

    ModelFrame frame;
    frame.nd = nd;
    const bool prs = prs_slot.size() > size_t(nd) && prs_slot[nd];

    // Probe block over the period after detection, with its blank bits, built once
    // sample nd + 512 is in
    Block probe;
    probe.kind = kKindProbe;
    probe.frame_id = frame_id;
    probe.gi = fc_gi;
    probe.exponent = -4;
    probe.start_sample = nd;
    // Only a PRS is probed
    bool probe_only = false;
    long resume = total;
    frame.probe_pass = !prs;
    auto build_probe = [&]() {
      probe.re.resize(4096);
      for (int t = 0; t < 4096; ++t) probe.re[t] = int(y(nd + 1 + (t % 512))) * 16;
      frame.probe_pass = probe_pass(probe.re);
      run.blocks.push_back(probe);
      probe_only = prs || !frame.probe_pass;
      resume = probe_only ? std::min(total, nd + restart) : total;
    };

    // Boundary, from nd + 1, until the next search after a probe that only decides
    long nc = -1;
    long reached = nd + 1;
    {
      long peak = nd;
      long long peak_value = xc;
      bool peak_done = false;
      int weak = 0;
      for (long n = nd + 1; n < resume; ++n) {
        reached = n;
        // The AGC runs on until a block that ends at nd + 3 or later keeps the gain.
        if (frozen_from < 0 && n >= nd + 3 && agc_sample(n)) {
          frozen_from = n + 1;
          for (long k = frozen_from; k < total; ++k) blank[k] = mark[k];
        }
        corr_sample(n);
        if (prs && n == nd + 512) build_probe();
        // One period from nd, and on until the peak is PEAK_LEAD samples behind
        if (!peak_done) {
          if (xc > peak_value) {
            peak = n;
            peak_value = xc;
          }
          peak_done = n >= nd + kPeakSpan - 1 && n >= peak + kPeakLead;
          continue;
        }
        if ((n - peak) % 512 != 0) continue;
        if (strong() && xc < 0) {
          nc = n;
          break;
        }
        weak = strong() ? 0 : weak + 1;
        if (weak == 2 || n - peak == 512L * kBoundaryPeriods) break;
      }
    }
    if (prs && probe.re.empty()) {
      if (nd + 512 >= total) {
        run.exact_until = total;
        run.stop_reason = "end of samples before the probe";
        return run;
      }
      build_probe();
    }
    frame.nc = nc;
    // A failed frame: the AGC runs on until n0, as after detection
    auto resume_after = [&](long decided) {
      const long resume_at = std::min(total, decided + kResumeDelay);
      for (long n = reached + 1; n < resume_at; ++n) {
        if (frozen_from < 0 && n >= nd + 3 && agc_sample(n)) frozen_from = n + 1;
      }
      n0 = resume_at;
      for (long k = n0; k < total; ++k) blank[k] = 0;
    };
    if (probe_only) {
      for (long n = reached + 1; n < resume; ++n) {
        if (frozen_from < 0 && n >= nd + 3 && agc_sample(n)) frozen_from = n + 1;
      }
      run.probes.push_back(frame);
      n0 = resume;
      for (long k = n0; k < total; ++k) blank[k] = 0;
      continue;
    }
    if (nc < 0 && reached + 1 >= total) {
      run.exact_until = total;
      run.stop_reason = "end of samples in the boundary search";
      return run;
    }
    if (nc < 0 || frozen_from < 0) {
      run.failed.push_back(frame);
      resume_after(reached);
      continue;
    }

    // Frame timing and averaging
    const long F = nc - kTimingOffset;
    int log2m;
    if (ng + kAgcSettle <= F + 1536) log2m = 2;
    else if (ng + kAgcSettle <= F + 2560) log2m = 1;
    else if (ng + kAgcSettle <= F + 3072) log2m = 0;
    else {
      run.failed.push_back(frame);
      resume_after(nc);
      continue;
    }
    const int M = 1 << log2m;
    const long S = F + 3584 - 512L * M;
    frame.frame_start = F;
    frame.periods = M;
    // Periods touching a 64-sample block with an impulse mark are left out
    std::vector<bool> kept(size_t(M), true);
    int kept_count = 0;
    for (int p = 0; p < M; ++p) {
      for (long b = (S + 512L * p) / 64; b <= (S + 512L * p + 511) / 64; ++b) {
        for (long k = b * 64; k < b * 64 + 64; ++k) kept[size_t(p)] = kept[size_t(p)] && !mark[k];
      }
      kept_count += kept[size_t(p)] ? 1 : 0;
    }
    if (kept_count == 0) {
      run.lost.push_back(frame);
      resume_after(nc);
      continue;
    }
    auto xs = [&](int i, int p) -> long long { return x[S + 512L * p + i]; };
    std::vector<long long> avg(512);
    for (int i = 0; i < 512; ++i) {
      long long sum = 0;
      for (int p = 0; p < M; ++p) sum += kept[size_t(p)] ? xs(i, p) : 0;
      avg[i] = sum;
    }
    long long num = 0, den = 0;
    for (int i = 1; i <= 510; ++i) {
      for (int p = 1; p < M; ++p) {
        if (!kept[size_t(p)] || !kept[size_t(p - 1)]) continue;
        const long long g = xs(i + 1, p - 1) - xs(i - 1, p - 1);
        num += (xs(i, p) - xs(i, p - 1)) * g;
        den += g * g;
      }
    }
    int q = 0;
    if (M > 1 && den != 0) {
      const long long den_scaled = den + (den >> 2) + (den >> 3) + (den >> 5);
      const unsigned __int128 mag = static_cast<unsigned __int128>(num < 0 ? -num : num) << 16;
      unsigned __int128 quotient = mag / static_cast<unsigned __int128>(den_scaled);
      if (quotient > 3355) quotient = 0;
      q = num < 0 ? int(quotient) : -int(quotient);
    }
    frame.q = q;
    const int id = frame_id;
    frame_id = (frame_id + 1) & 0xff;

    Block pre;
    pre.kind = kKindPreamble;
    pre.frame_id = id;
    pre.gi = fc_gi;
    pre.exponent = -4;
    pre.re.resize(4096);
    pre.im.resize(4096);
    // The mean of the kept periods in bits 15:4, 16 / K rounded to 2^-12,
    // interpolated around the period's sample 256
    const long long reciprocal[4] = {65536, 32768, 21845, 16384};
    std::vector<long long> mean(512);
    for (int i = 0; i < 512; ++i) mean[size_t(i)] = (avg[i] * reciprocal[kept_count - 1] + 2048) >> 12;
    long long position = 0;
    for (int t = 0; t < 4096; ++t) {
      const int j = (t + fc_gi + 264) % 512;
      if (t == 0 || j == 0) {
        position = 1LL * q * (j - 256) + 32768;
      } else {
        position += q;
      }
      interp_sample(position, [&](int k) { return mean[size_t((j + k + 1024) % 512)]; }, pre.re[t], pre.im[t]);
    }
    run.blocks.push_back(pre);

    // Windows
    // Below GI 744 the window moves later by half the missing guard, which the
    // token's sample_offset carries on top of the slip.
    auto shift_of = [](int gi) { return gi < kUntaperedGi ? (kUntaperedGi - gi) / 2 : 0; };
    auto offset_of = [&](long long drift, int gi) {
      const long long limit = 1LL << (kOffsetBits - 1);
      const long long whole = ((drift + (1LL << 23)) >> 24) + shift_of(gi);
      return int(std::min(limit - 1, std::max(-limit, whole)));
    };
    auto window_block = [&](long start, int kind, int sym_idx, int gi, bool last, int offset) {
      Block b;
      b.kind = kind;
      b.frame_id = id;
      b.sym_idx = sym_idx;
      b.gi = gi;
      b.last = last;
      b.offset = offset;
      b.exponent = -4;
      b.re.resize(4096);
      b.im.resize(4096);
      // The read range reaches 8 samples either side of the window
      bool erased = false;
      for (long k = ((start - 8) / 64) * 64; k <= ((start + 4103) / 64) * 64 + 63 && k < total; ++k) {
        if (mark[k]) erased = true;
      }
      b.erased = erased;
      long long position = 1LL * q * (shift_of(gi) - 2048) + 32768;
      for (int t = 0; t < 4096; ++t, position += q) {
        interp_sample(position, [&](int k) { return start + t + k < total ? 16LL * x[start + t + k] : 0LL; },
                      b.re[t], b.im[t]);
      }
      detaper(gi, b.re, b.im);
      return b;
    };
    const long w_fc = F + 4872 + fc_gi;
    long long drift = 1LL * q * (4872 + fc_gi);
    int offset = offset_of(drift, fc_gi);
    long start = w_fc + offset;
    run.blocks.push_back(window_block(start, kKindFc, 0, fc_gi, false, offset));
    long frame_last = start - shift_of(fc_gi) + kFrameTail;
    if (plan_index >= plans.size()) {
      run.frames.push_back(frame);
      run.exact_until = start + 4096;
      run.stop_reason = "no frame information planned";
      return run;
    }
    const InfoPlan plan = plans[plan_index++];
    if (plan.withhold) {
      // No frame information: search restarts after the sample W_fc + INFO_LIMIT
      run.frames.push_back(frame);
      n0 = w_fc + kInfoLimit + 1;
      for (long k = n0; k < total; ++k) blank[k] = 0;
      continue;
    }
    if (plan.fc_fail) {
      run.frames.push_back(frame);
      run.exact_until = start + 4096;
      run.stop_reason = "FC failed";
      return run;
    }
    long w = w_fc;
    for (int i = 0; i < plan.sym_count; ++i) {
      w += 4096 + plan.gi;
      drift += 1LL * q * (4096 + plan.gi);
      offset = offset_of(drift, plan.gi);
      start = w + offset;
      run.blocks.push_back(window_block(start, plan.sound ? kKindSound : kKindPayload, i, plan.gi,
                                        i == plan.sym_count - 1, offset));
      frame_last = start - shift_of(plan.gi) + kFrameTail;
    }
    frame.frame_last = frame_last;
    run.frames.push_back(frame);
    n0 = frame_last + 1 + kTailHold;
    for (long k = n0; k < total; ++k) blank[k] = 0;
  }
  run.exact_until = total;
  run.stop_reason = "end of samples";
  return run;
}

// ---------------------------------------------------------------------------
// STIMULUS
// ---------------------------------------------------------------------------
struct Burst {
  long start;  // receiver sample
  int length;
  double amplitude;
};

struct Scenario {
  std::vector<double> tx;             // transmitted analog samples
  std::vector<long> ppdu_starts;      // transmitter sample of each PPDU's first sample
  std::vector<InfoPlan> plans;
  std::vector<Burst> bursts;
  std::vector<std::pair<long, long>> prs_slots;  // receiver samples [start, end)
  nks::top::ChannelConfig channel;
  int fc_gi = 756;
  long reset_at = -1;  // receiver sample at which rst_n is pulsed
  size_t plans_after_reset = 0;
  std::vector<PeriodOp> period_program;  // driven one a cycle from cycle 40 after reset
  bool program_after_reset = false;      // in the epoch after reset_at instead of the first
  long samples = 0;
};

std::vector<double> ppdu_samples(int symbols, int gi, int fc_gi, double level,
                                 const nks::CarrierMask &mask = nks::CarrierMask{}, bool masked_preamble = false) {
  nks::TxFrame frame;
  frame.fc.type = nks::FrameType::sound;
  frame.fc.symbols = symbols;
  frame.map.gi = gi;
  frame.robo_gi = fc_gi;
  frame.mask = mask;
  frame.mask.band = nks::Band::mhz30;
  if (masked_preamble) frame.preamble_mask = frame.mask;
  const nks::TxResult result = nks::transmit(frame);
  std::vector<double> out(result.dac.size());
  for (size_t i = 0; i < out.size(); ++i) out[i] = level * result.dac[i] / 2048.0;
  return out;
}

// A data frame of four 136-octet PBs on a 4096-QAM rate-8/9 map over every
// carrier of the band, random host bits, and its payload symbol count.
std::vector<double> data_ppdu_samples(std::mt19937_64 &rng, int gi, int fc_gi, double level, int &symbols,
                                      const nks::CarrierMask &mask = nks::CarrierMask{},
                                      bool masked_preamble = false) {
  nks::TxFrame frame;
  frame.fc.type = nks::FrameType::data;
  frame.pb_size = nks::PbSize::small;
  frame.map.rate = nks::CodeRate::r8_9;
  frame.map.gi = gi;
  frame.map.code.fill(uint8_t(nks::ToneCode::qam4096));
  frame.robo_gi = fc_gi;
  frame.mask = mask;
  frame.mask.band = nks::Band::mhz30;
  if (masked_preamble) frame.preamble_mask = frame.mask;
  const int octets = nks::geometry(nks::PbSize::small, nks::CodeRate::r8_9).host_octets;
  for (int p = 0; p < 4; ++p) {
    std::vector<uint8_t> bytes(static_cast<size_t>(octets));
    for (auto &byte : bytes) byte = uint8_t(rng() >> 56);
    frame.pbs.push_back(nks::bits_from_octets(bytes));
  }
  const nks::TxResult result = nks::transmit(frame);
  symbols = result.fc.symbols;
  std::vector<double> out(result.dac.size());
  for (size_t i = 0; i < out.size(); ++i) out[i] = level * result.dac[i] / 2048.0;
  return out;
}

void append(std::vector<double> &to, const std::vector<double> &what) { to.insert(to.end(), what.begin(), what.end()); }

// ---------------------------------------------------------------------------
// HARNESS
// ---------------------------------------------------------------------------
struct Epoch {
  std::vector<int> x;
  std::vector<int> gain;
  std::vector<uint8_t> prs;
  std::vector<Block> blocks;
  std::vector<long> frame_end_samples;
  std::vector<long> frame_end_cycles;
  std::vector<PeriodOp> period_ops;
  std::vector<long> drop_samples;  // frame_drop, the last sample written
  std::vector<long> drop_cycles;
  std::vector<int> drop_ids;
  std::vector<long> bank_take_cycles;  // one for each FC and payload block, in order
  std::vector<long> searches;          // first sample of every search
  std::vector<long> prs_detect_samples;
  std::vector<std::pair<long, long>> busy;  // cs_busy intervals in samples
  std::vector<long> tick_cycle;             // cycle of each sample's afe_tick
  std::vector<long> prs_detect_cycles;
  std::vector<long> busy_rise_cycles;
  std::vector<long> busy_fall_cycles;
  std::vector<int> sco;
  long first_rx = 0;  // receiver sample of the epoch's sample 0
  // Frame information: samples whose afe_tick came before the token, and the token
  struct Info {
    long samples_before = 0;
    long cycle = 0;
    int frame_id = 0;
    InfoPlan plan;
  };
  std::vector<Info> infos;
};

class Harness {
 public:
  Harness(int argc, char **argv) : bench_(argc, argv, 40000000) {}

  nks::Bench<Dut> &bench() { return bench_; }

  void run(Scenario &scenario) {
    Dut &dut = bench_.dut();
    nks::top::Channel channel(scenario.channel);
    nks::top::AfeConfig afe_config;
    afe_config.seed = bench_.seed();
    nks::top::Afe afe(afe_config);
    dut.fc_gi = scenario.fc_gi;
    dut.afe_tick = 0;
    dut.adc_data = 0;
    dut.info_valid = 0;
    dut.fft_gnt = 0;
    dut.prs_slot = 0;
    dut.period_wr_valid = 0;
    dut.period_wr_active = 0;
    dut.period_wr_addr = 0;
    dut.period_wr_sample = 0;
    dut.mask_swap = 0;
    dut.preamble_ready = 1;
    dut.bank_ready = 1;
    bench_.reset();
    std::deque<long> bank_release;  // cycles at which claimed banks come free
    epochs_.emplace_back();

    // Every probe block waits the same number of cycles for its grant, so the unit's
    // return to search after a probe is the same number of samples after every detection.
    const long probe_grant_delay = long(bench_.uniform(0, 300));
    long rx = 0;  // receiver sample
    long tx_index = 0;
    bool block_open = false;
    Block current;
    long info_due = -1;
    long grant_due = -1;
    bool busy_prev = false;
    long busy_from = 0;
    bool in_reset = false;
    long reset_release = -1;

    while (rx < scenario.samples) {
      const bool tick = afe.clock();
      Epoch &epoch = epochs_.back();
      dut.afe_tick = 0;
      dut.info_valid = 0;
      if (tick) {
        const double transmitted = tx_index < long(scenario.tx.size()) ? scenario.tx[tx_index] : 0.0;
        ++tx_index;
        double analog = channel.step(transmitted);
        for (const Burst &burst : scenario.bursts) {
          if (rx >= burst.start && rx < burst.start + burst.length) {
            const double phase = double(rx - burst.start);
            analog += burst.amplitude * std::cos(0.7 * phase) * (((rx * 2654435761u) >> 7) & 1 ? 1 : -1);
          }
        }
        bool slot = false;
        for (auto &range : scenario.prs_slots) slot = slot || (rx >= range.first && rx < range.second);
        dut.prs_slot = slot;
        const int code = afe.adc(analog, dut.afe_gain, true);
        dut.adc_data = code & 0xfff;
        if (rx == scenario.reset_at) {
          dut.rst_n = 0;
          in_reset = true;
          reset_release = bench_.cycle() + 37;
        }
        if (!in_reset) {
          dut.afe_tick = 1;
          epoch.x.push_back(code);
          epoch.tick_cycle.push_back(long(bench_.cycle()));
          epoch.gain.push_back(dut.afe_gain);
          epoch.prs.push_back(slot);
        }
        ++rx;
      }
      if (in_reset && long(bench_.cycle()) >= reset_release) {
        dut.rst_n = 1;
        in_reset = false;
        epochs_.emplace_back();
        epochs_.back().first_rx = rx;
        plan_index_ = scenario.plans_after_reset;
        block_open = false;
        pending_takes_ = 0;
        bank_release.clear();
        info_due = -1;
        grant_due = -1;
        busy_prev = false;
      }
      Epoch &now = epochs_.back();

      // Reference writes and the swap. syncp_keep and syncp_level change in every
      // other cycle, as the staged mask may, and hold the swap's values in its cycle.
      dut.period_wr_valid = 0;
      dut.mask_swap = 0;
      for (int w = 0; w < 5; ++w) {
        keep_noise_ = keep_noise_ * 6364136223846793005ull + 1442695040888963407ull;
        dut.syncp_keep[w] = w < 4 ? uint32_t(keep_noise_ >> 32) : uint32_t(keep_noise_ >> 48) & 0xffffu;
      }
      dut.syncp_level = uint8_t(keep_noise_ >> 60);
      const size_t program_epoch = scenario.program_after_reset ? 2 : 1;
      if (epochs_.size() == program_epoch && long(bench_.cycle()) >= 40 && program_index_ < scenario.period_program.size() &&
          !in_reset && (scenario.period_program[program_index_].sample <= 0 ||
                        long(now.x.size()) >= scenario.period_program[program_index_].sample)) {
        PeriodOp op = scenario.period_program[program_index_++];
        // The op reaches every sample written in or after its cycle, and a write
        // comes two cycles after its tick.
        const bool written_later = !now.tick_cycle.empty() && now.tick_cycle.back() >= long(bench_.cycle()) - 2;
        op.sample = long(now.x.size()) - (written_later ? 1 : 0);
        if (op.swap) {
          for (int w = 0; w < 5; ++w) dut.syncp_keep[w] = 0;
          for (int m = 0; m < 144; ++m) {
            if (op.keep.empty() || op.keep[size_t(m)]) dut.syncp_keep[m / 32] |= 1u << (m % 32);
          }
          dut.syncp_level = uint8_t(op.level);
        }
        dut.mask_swap = op.swap;
        dut.period_wr_valid = !op.swap;
        dut.period_wr_active = op.active;
        dut.period_wr_addr = op.addr;
        dut.period_wr_sample = uint16_t(op.value);
        now.period_ops.push_back(op);
      }

      // Frame information after each FC block
      if (info_due >= 0 && long(bench_.cycle()) >= info_due) {
        info_due = -1;
        if (plan_index_ < scenario.plans.size()) {
          const InfoPlan &plan = scenario.plans[plan_index_++];
          dut.info_valid = !plan.withhold;
          if (!plan.withhold) {
            now_info_.samples_before = long(epochs_.back().x.size()) - (tick && !in_reset ? 1 : 0);
            now_info_.cycle = long(bench_.cycle());
            now_info_.frame_id = info_frame_id_;
            now_info_.plan = plan;
            epochs_.back().infos.push_back(now_info_);
          }
          dut.info_frame_id = info_frame_id_;
          dut.info_fc_fail = plan.fc_fail;
          dut.info_sym_count = plan.sym_count;
          dut.info_gi = plan.gi;
          dut.info_sound = plan.sound;
        }
      }

      // Two estimator banks, each held for a while after it is claimed
      while (!bank_release.empty() && long(bench_.cycle()) >= bank_release.front()) bank_release.pop_front();
      dut.bank_ready = bank_release.size() < 2;

      // The FFT is granted a little while after each request
      if (dut.fft_req && !dut.fft_gnt) {
        if (grant_due < 0) {
          // Outside carrier sense the request is a probe's
          const long delay = dut.cs_busy ? long(bench_.uniform(0, 300)) : probe_grant_delay;
          grant_due = long(bench_.cycle()) + delay;
        }
        if (long(bench_.cycle()) >= grant_due) dut.fft_gnt = 1;
      }
      if (!dut.fft_req) {
        dut.fft_gnt = 0;
        grant_due = -1;
      }

      dut.eval();
      if (!in_reset) {
        if (dut.bank_take) {
          now.bank_take_cycles.push_back(long(bench_.cycle()));
          bench_.check(bank_release.size() < 2, "bank claimed while none was ready");
          bank_release.push_back(long(bench_.cycle()) + long(bench_.uniform(2000, bench_.plusarg("bank_hold", 30000))));
          std::sort(bank_release.begin(), bank_release.end());
          pending_takes_++;
        }
        if (dut.fft_take && !block_open && (dut.tok_kind == kKindFc || dut.tok_kind == kKindPayload ||
                                            dut.tok_kind == kKindSound)) {
          bench_.check(pending_takes_ > 0, "a symbol block started without a bank claim");
          pending_takes_--;
        }
        if (dut.fft_take) {
          if (!block_open) {
            current = Block{};
            current.kind = dut.tok_kind;
            current.frame_id = dut.tok_frame_id;
            current.sym_idx = dut.tok_sym_idx;
            current.gi = dut.tok_gi;
            current.last = dut.tok_last;
            current.erased = dut.tok_erased;
            current.offset = int(static_cast<int16_t>(dut.tok_sample_offset << (16 - kOffsetBits)) >> (16 - kOffsetBits));
            current.exponent = static_cast<int8_t>(dut.tok_exponent << 3) >> 3;
            current.start_sample = long(now.x.size());
            current.start_cycle = long(bench_.cycle());
            block_open = true;
          }
          current.re.push_back(static_cast<int16_t>(dut.fft_re));
          current.im.push_back(static_cast<int16_t>(dut.fft_im));
          if (dut.fft_last) {
            bench_.check(current.re.size() == 4096, "block of " + std::to_string(current.re.size()) + " samples");
            if (current.kind == kKindFc) {
              info_due = long(bench_.cycle()) + long(bench_.uniform(4000, 12000));
              info_frame_id_ = current.frame_id;
              // A planned sample puts the token at a cycle counted from its tick, ticks
              // coming every fourth cycle
              if (plan_index_ < scenario.plans.size() && scenario.plans[plan_index_].after_sample >= 0) {
                const InfoPlan &plan = scenario.plans[plan_index_];
                info_due = now.tick_cycle.back() + 4 * (plan.after_sample - long(now.x.size()) + 1) +
                           plan.after_cycles;
                bench_.check(info_due > long(bench_.cycle()), "the planned token falls before the FC block's end");
              }
            }
            current.end_cycle = long(bench_.cycle());
            now.blocks.push_back(current);
            block_open = false;
          }
        }
        // frame_end comes with the afe_tick that follows the frame's last sample, or
        // later when frame information came late (compare_with_reference)
        if (dut.frame_end) {
          now.frame_end_samples.push_back(long(now.x.size()) - 2);
          now.frame_end_cycles.push_back(long(bench_.cycle()));
        }
        if (dut.search_first) now.searches.push_back(long(now.x.size()) - 1);
        if (dut.frame_drop) {
          now.drop_samples.push_back(long(now.x.size()) - 1);
          now.drop_cycles.push_back(long(bench_.cycle()));
          now.drop_ids.push_back(int(dut.frame_drop_id));
        }
        if (dut.prs_detect) {
          now.prs_detect_samples.push_back(long(now.x.size()) - 1);
          now.prs_detect_cycles.push_back(long(bench_.cycle()));
        }
        if (dut.sco_valid) now.sco.push_back(static_cast<int16_t>(dut.sco_q));
        if (dut.cs_busy && !busy_prev) {
          busy_from = long(now.x.size());
          now.busy_rise_cycles.push_back(long(bench_.cycle()));
        }
        if (!dut.cs_busy && busy_prev) {
          now.busy.push_back({busy_from, long(now.x.size())});
          now.busy_fall_cycles.push_back(long(bench_.cycle()));
        }
        busy_prev = dut.cs_busy;
      } else {
        bench_.check(!dut.fft_req && !dut.cs_busy && !dut.frame_end && !dut.prs_detect && !dut.sco_valid,
                     "output active during reset");
      }
      bench_.tick();
    }
    if (busy_prev) epochs_.back().busy.push_back({busy_from, long(epochs_.back().x.size())});
  }

  std::vector<Epoch> &epochs() { return epochs_; }

 private:
  nks::Bench<Dut> bench_;
  std::vector<Epoch> epochs_;
  size_t plan_index_ = 0;
  size_t program_index_ = 0;
  uint64_t keep_noise_ = 0x2545f4914f6cdd1dull;  // drives syncp_keep outside swaps
  int info_frame_id_ = 0;
  int pending_takes_ = 0;
  Epoch::Info now_info_;
};

// ---------------------------------------------------------------------------
// CHECKS
// ---------------------------------------------------------------------------
std::string describe(const Block &b) {
  char text[160];
  std::snprintf(text, sizeof text, "kind %d frame %d sym %d gi %d last %d erased %d offset %d", b.kind, b.frame_id,
                b.sym_idx, b.gi, b.last, b.erased, b.offset);
  return text;
}

// Blocks, gains and frame ends of an epoch against the model, up to where the model is exact
void compare_with_model(nks::Bench<Dut> &bench, const Epoch &epoch, const ModelRun &model, size_t &blocks_checked) {
  const long limit = std::min<long>(model.exact_until, long(epoch.gain.size()));
  for (long n = 0; n < limit; ++n) {
    if (epoch.gain[n] != model.gain[n]) {
      bench.fail("afe_gain " + std::to_string(epoch.gain[n]) + " at sample " + std::to_string(n) + ", model " +
                 std::to_string(model.gain[n]));
    }
  }
  for (size_t i = 0; i < model.blocks.size(); ++i) {
    const Block &want = model.blocks[i];
    // A probe of the last 2,048 samples may still be in the unit when the run ends
    if (i >= epoch.blocks.size() && want.kind == kKindProbe && want.start_sample > long(epoch.x.size()) - 2048) break;
    bench.check(i < epoch.blocks.size(), "missing block " + std::to_string(i) + ": " + describe(want));
    const Block &got = epoch.blocks[i];
    bench.check(got.kind == want.kind && got.frame_id == want.frame_id && got.sym_idx == want.sym_idx &&
                    got.gi == want.gi && got.last == want.last && got.erased == want.erased &&
                    got.offset == want.offset && got.exponent == want.exponent,
                "block " + std::to_string(i) + " token " + describe(got) + ", model " + describe(want));
    for (int t = 0; t < 4096; ++t) {
      const int want_im = want.im.empty() ? 0 : want.im[t];
      if (got.re[t] != want.re[t] || got.im[t] != want_im) {
        bench.fail("block " + std::to_string(i) + " (" + describe(want) + ") sample " + std::to_string(t) + " is " +
                   std::to_string(got.re[t]) + " " + std::to_string(got.im[t]) + ", chapter " +
                   std::to_string(want.re[t]) + " " + std::to_string(want_im));
      }
    }
    ++blocks_checked;
  }
  size_t ends = 0;
  for (const ModelFrame &frame : model.frames) {
    if (frame.frame_last < 0) continue;
    bench.check(ends < epoch.frame_end_samples.size(), "missing frame_end");
    bench.check(epoch.frame_end_samples[ends] == frame.frame_last,
                "frame_end at sample " + std::to_string(epoch.frame_end_samples[ends]) + ", model " +
                    std::to_string(frame.frame_last));
    ++ends;
  }
}

// AGC never moves while carrier sense is up
void check_frozen(nks::Bench<Dut> &bench, const Epoch &epoch, const ModelRun &model) {
  // Carrier sense rises at detection, while the AGC may still settle. From the
  // boundary on the gain is frozen until carrier sense drops.
  for (const ModelFrame &frame : model.frames) {
    if (frame.nc < 0) continue;
    for (const auto &range : epoch.busy) {
      if (frame.nc < range.first || frame.nc >= range.second) continue;
      for (long n = frame.nc + 1; n < range.second && n < long(epoch.gain.size()); ++n) {
        bench.check(epoch.gain[n] == epoch.gain[frame.nc], "afe_gain moved at sample " + std::to_string(n) +
                                                               " after the boundary, with carrier sense up");
      }
    }
  }
}


// ---------------------------------------------------------------------------
// REFERENCE MODEL
// ---------------------------------------------------------------------------
int kind_code(nks::chest::SymKind kind) {
  switch (kind) {
    case nks::chest::SymKind::preamble: return kKindPreamble;
    case nks::chest::SymKind::fc: return kKindFc;
    case nks::chest::SymKind::payload: return kKindPayload;
    case nks::chest::SymKind::sound: return kKindSound;
    default: return kKindProbe;
  }
}

// First sample whose afe_tick comes in or after `cycle`
long sample_from_cycle(const Epoch &epoch, long cycle) {
  return long(std::lower_bound(epoch.tick_cycle.begin(), epoch.tick_cycle.end(), cycle) - epoch.tick_cycle.begin());
}

// The unit's detection sample for each probe block, the last of the 512 samples that
// the block repeats, looked for among the samples written just before the block began
std::vector<long> probe_detections(nks::Bench<Dut> &bench, const Epoch &epoch) {
  std::vector<long> found;
  for (const Block &b : epoch.blocks) {
    if (b.kind != kKindProbe) continue;
    long nd = -1;
    for (long k = b.start_sample - 1; k >= 511 && k >= b.start_sample - 256 && nd < 0; --k) {
      bool same = true;
      // A sample blanked for an impulse reads 0
      for (int t = 0; t < 512 && same; ++t) same = b.re[t] == epoch.x[k - 511 + t] * 16 || b.re[t] == 0;
      if (same) nd = k - 512;  // the probe takes the period after detection
    }
    bench.check(nd >= 0, "probe block started after sample " + std::to_string(b.start_sample) +
                             " repeats none of the 512-sample spans that end in the 256 samples before it");
    found.push_back(nd);
  }
  return found;
}

// The reference model over the first `until` samples of an epoch. A token goes in
// before the first sample not yet written in its cycle, a sample being written two
// cycles after its afe_tick. A failed FC or a SACK also gives the first sample whose
// afe_tick comes in or after the cycle after the token, where search may restart.
nks::sync::Synchronizer run_reference(const Epoch &epoch, int fc_gi, long probe_samples, long until) {
  nks::sync::SyncConfig config;
  config.fc_gi = fc_gi;
  config.probe_samples = int(probe_samples);
  nks::sync::Synchronizer model(config);
  size_t info = 0;
  size_t op = 0;
  for (long n = 0; n < until; ++n) {
    for (; op < epoch.period_ops.size() && epoch.period_ops[op].sample <= n; ++op) {
      const PeriodOp &w = epoch.period_ops[op];
      if (w.swap) {
        nks::CarrierMask staged;
        for (int m = 0; m < 144 && !w.keep.empty(); ++m) staged.notched[size_t(8 * (m + 10))] = w.keep[size_t(m)] ? 0 : 1;
        model.set_staged_mask(staged);
        model.set_staged_level(w.level);
        model.mask_swap();
      } else {
        model.period_write(w.active, w.addr, w.value);
      }
    }
    while (info < epoch.infos.size()) {
      const InfoPlan &plan = epoch.infos[info].plan;
      const long due = sample_from_cycle(epoch, epoch.infos[info].cycle - 2);
      if (due > n) break;
      const long resume =
          plan.fc_fail || plan.sym_count == 0 ? sample_from_cycle(epoch, epoch.infos[info].cycle + 1) : -1;
      model.frame_info(epoch.infos[info].frame_id, plan.sound ? 2 : 0, plan.fc_fail, plan.sym_count, plan.gi, 3,
                       nks::Robo::off, nks::Band::mhz30, resume);
      ++info;
    }
    model.sample(epoch.x[n], epoch.prs[n] != 0);
  }
  return model;
}

// The model matches the unit's detections and gains before sample `until`
bool agrees_before(const nks::sync::Synchronizer &model, const Epoch &epoch, const std::vector<long> &detections,
                   long until) {
  size_t seen = 0;
  for (const nks::sync::Detection &d : model.detections) {
    if (d.sample >= until) break;
    if (seen >= detections.size() || detections[seen] != d.sample) return false;
    ++seen;
  }
  for (long n = 0; n < until; ++n) {
    if (model.gain_at(n) != epoch.gain[n]) return false;
  }
  return true;
}

// Samples from a detection to the first sample of the next search when the probe
// decides. The chapter counts them from the cycle in which the unit decides, which no
// port shows for a failed probe. Where the decision reaches a port, the unit returns
// to search with the first sample whose afe_tick comes in or after the cycle in which
// prs_detect pulses or cs_busy rises, and that figure must be the same for every
// detection of the run. A run of failed probes only takes the latest figure that puts
// the model's second detection and every gain before it where the unit's are. Every
// later restart is then checked with that figure.
long restart_samples(nks::Bench<Dut> &bench, const Epoch &epoch, const std::vector<long> &detections, int fc_gi,
                     std::string &how) {
  std::vector<long> probe_cycles;
  for (const Block &b : epoch.blocks) {
    if (b.kind == kKindProbe) probe_cycles.push_back(b.start_cycle);
  }
  // Only a PRS is probed, and its report is the only decision a port shows
  std::vector<long> decisions = epoch.prs_detect_cycles;
  long samples = -1;
  for (long decision : decisions) {
    const long probe =
        long(std::lower_bound(probe_cycles.begin(), probe_cycles.end(), decision) - probe_cycles.begin()) - 1;
    bench.check(probe >= 0, "a decision at cycle " + std::to_string(decision) + " before any probe block");
    const long restart = sample_from_cycle(epoch, decision) - detections[probe];
    bench.check(samples < 0 || samples == restart, "the unit decides " + std::to_string(restart) +
                                                       " samples after one detection and " + std::to_string(samples) +
                                                       " after another");
    samples = restart;
  }
  if (samples >= 0) {
    how = "port";
    return samples;
  }
  // A failed probe shows its decision only as the start of the next search
  for (long first : epoch.searches) {
    if (!detections.empty() && first > detections[0]) {
      how = "search";
      return first - detections[0];
    }
  }
  // Nothing to follow: at most one probe, whose decision no port shows
  if (detections.size() < 2) {
    how = "none";
    return 2612;
  }

  const long latest = detections[1] - 1535 - detections[0];
  for (long candidate = latest; candidate > 0 && candidate > latest - 1024; --candidate) {
    const nks::sync::Synchronizer model = run_reference(epoch, fc_gi, candidate, detections[1] + 1);
    if (agrees_before(model, epoch, detections, detections[1] + 1)) {
      how = "fit";
      return candidate;
    }
  }
  bench.fail("reference model: no return to search within 1,024 samples of the latest possible one puts the "
             "second detection at sample " + std::to_string(detections[1]));
}

// Runs the reference model over the samples the unit received, with its return to
// search after each probe set from the unit, and compares every gain, detection,
// block, estimate, PRS report, carrier-sense span and frame end of the epoch.
size_t compare_with_reference(nks::Bench<Dut> &bench, const Epoch &epoch, int fc_gi, long bank_hold, long &restart,
                              std::string &detail) {
  const std::vector<long> detections = probe_detections(bench, epoch);
  std::string how;
  restart = restart_samples(bench, epoch, detections, fc_gi, how);
  detail += " restart=" + std::to_string(restart) + "/" + how;
  const long total = long(epoch.x.size());
  const nks::sync::Synchronizer model = run_reference(epoch, fc_gi, restart, total);
  auto prefix = [](const std::string &what) { return "reference model: " + what; };
  std::vector<long> unit_from;
  std::vector<long> unit_to;
  for (size_t i = 0; i < epoch.busy_rise_cycles.size(); ++i) {
    unit_from.push_back(sample_from_cycle(epoch, epoch.busy_rise_cycles[i]));
    unit_to.push_back(i < epoch.busy_fall_cycles.size() ? sample_from_cycle(epoch, epoch.busy_fall_cycles[i]) : -1);
  }

  if (bench.plusarg("verbose", 0)) {
    for (size_t i = 0; i < std::max(detections.size(), model.detections.size()); ++i)
      std::printf("detection %zu unit %ld model %ld agree %d\n", i, i < detections.size() ? detections[i] : -1L,
                  i < model.detections.size() ? model.detections[i].sample : -1L,
                  i < model.detections.size() ? model.detections[i].agreeing : -1);
    for (size_t i = 0; i < std::max(unit_from.size(), model.busy_spans.size()); ++i)
      std::printf("carrier sense unit %ld..%ld model %ld..%ld\n", i < unit_from.size() ? unit_from[i] : -1L,
                  i < unit_to.size() ? unit_to[i] : -1L, i < model.busy_spans.size() ? model.busy_spans[i].from : -1L,
                  i < model.busy_spans.size() ? model.busy_spans[i].to : -1L);
  }

  if (bench.plusarg("verbose", 0)) {
    for (long n = 1; n < total; ++n)
      if (model.gain_at(n) != model.gain_at(n - 1) || epoch.gain[n] != epoch.gain[n - 1])
        std::printf("gain at %ld unit %d model %d\n", n, epoch.gain[n], model.gain_at(n));
    for (const Epoch::Info &info : epoch.infos)
      std::printf("info before sample %ld cycle %ld fail %d\n", info.samples_before, info.cycle, info.plan.fc_fail);
  }

  // Every return to search, failures included, is decided by the chapter, so the
  // model follows the unit to the end of the run.
  const long horizon = total;
  for (const nks::sync::Failure &f : model.failures) {
    const char *causes[] = {"boundary", "gain", "impulse"};
    detail += std::string(" failed_") + causes[int(f.cause)] + "=" + std::to_string(f.sample);
  }

  // A block that the model issues near the end of the run may still be waiting for the
  // FFT or a bank when the run stops, so it need not be there.
  const long last_cycle = epoch.tick_cycle.back();
  auto may_be_pending = [&](const nks::sync::FftInput &block) {
    const long wait = block.token.kind == nks::chest::SymKind::prs ? 5000 : bank_hold + 5000;
    return epoch.tick_cycle[std::min(block.ready, total - 1)] + wait > last_cycle;
  };
  size_t model_blocks = 0;
  while (model_blocks < model.blocks.size() && model.blocks[model_blocks].ready < horizon) ++model_blocks;
  if (horizon == total) {
    while (model_blocks > epoch.blocks.size() && may_be_pending(model.blocks[model_blocks - 1])) --model_blocks;
  }
  size_t model_detections = 0;
  size_t probes = 0;
  for (size_t i = 0; i < model_blocks; ++i) probes += model.blocks[i].token.kind == nks::chest::SymKind::prs;
  while (model_detections < model.detections.size() && model_detections < probes) ++model_detections;
  size_t unit_detections = 0;
  while (unit_detections < detections.size() && detections[unit_detections] < horizon) ++unit_detections;

  // GAIN AT EVERY TICK
  for (long n = 0; n < horizon; ++n) {
    if (model.gain_at(n) != epoch.gain[n]) {
      bench.fail(prefix("afe_gain " + std::to_string(epoch.gain[n]) + " at sample " + std::to_string(n) + ", model " +
                        std::to_string(model.gain_at(n))));
    }
  }

  // DETECTIONS
  for (size_t i = 0; i < model_detections || i < unit_detections; ++i) {
    if (i >= unit_detections) {
      bench.fail(prefix("detection at sample " + std::to_string(model.detections[i].sample) +
                        " without a probe block from the unit"));
    }
    if (i >= model_detections) {
      bench.fail(prefix("the unit's probe of sample " + std::to_string(detections[i]) +
                        " has no detection in the model"));
    }
    bench.check(model.detections[i].sample == detections[i],
                prefix("probe " + std::to_string(i) + " of sample " + std::to_string(detections[i]) + ", model " +
                       std::to_string(model.detections[i].sample)));
  }

  // BLOCKS
  bench.check(horizon < total ? epoch.blocks.size() >= model_blocks : epoch.blocks.size() == model_blocks,
              prefix(std::to_string(model_blocks) + " blocks, unit " + std::to_string(epoch.blocks.size())));
  size_t checked = 0;
  size_t preambles = 0;
  for (size_t i = 0; i < model_blocks; ++i) {
    const nks::sync::FftInput &want = model.blocks[i];
    const Block &got = epoch.blocks[i];
    Block expected;
    expected.kind = kind_code(want.token.kind);
    expected.frame_id = want.token.frame_id & 0xff;
    expected.sym_idx = want.token.sym_idx;
    expected.gi = want.token.gi;
    expected.last = want.token.last;
    expected.erased = want.token.erased;
    expected.offset = want.token.sample_offset;
    bench.check(got.kind == expected.kind && got.frame_id == expected.frame_id && got.sym_idx == expected.sym_idx &&
                    got.gi == expected.gi && got.last == expected.last && got.erased == expected.erased &&
                    got.offset == expected.offset && got.exponent == want.exponent,
                prefix("block " + std::to_string(i) + " token " + describe(got) + ", model " + describe(expected)));
    bench.check(want.re.size() == 4096, prefix("block of " + std::to_string(want.re.size())));
    for (int t = 0; t < 4096; ++t) {
      if (got.re[t] != want.re[t] || got.im[t] != want.im[t]) {
        bench.fail(prefix("block " + std::to_string(i) + " (" + describe(expected) + ") sample " + std::to_string(t) +
                          " is " + std::to_string(got.re[t]) + " " + std::to_string(got.im[t]) + ", model " +
                          std::to_string(want.re[t]) + " " + std::to_string(want.im[t])));
      }
    }
    preambles += expected.kind == kKindPreamble;
    ++checked;
  }

  // ESTIMATES, PRS REPORTS AND FRAME ENDS
  bench.check(epoch.sco.size() >= preambles, prefix(std::to_string(epoch.sco.size()) + " estimates for " +
                                                    std::to_string(preambles) + " preamble blocks"));
  for (size_t f = 0; f < preambles; ++f) {
    bench.check(model.frames[f].sco_q == epoch.sco[f], prefix("sco_q " + std::to_string(epoch.sco[f]) + ", model " +
                                                              std::to_string(model.frames[f].sco_q)));
  }
  size_t model_prs = 0;
  while (model_prs < model.prs_detects.size() && model.prs_detects[model_prs] + restart <= horizon) ++model_prs;
  size_t unit_prs = 0;
  while (unit_prs < epoch.prs_detect_cycles.size() &&
         sample_from_cycle(epoch, epoch.prs_detect_cycles[unit_prs]) <= horizon) {
    ++unit_prs;
  }
  bench.check(model_prs == unit_prs,
              prefix(std::to_string(model_prs) + " PRS reports, unit " + std::to_string(unit_prs)));
  for (size_t i = 0; i < model_prs; ++i) {
    const long from = sample_from_cycle(epoch, epoch.prs_detect_cycles[i]);
    bench.check(from == model.prs_detects[i] + restart,
                prefix("PRS reported before sample " + std::to_string(from) + ", model after detection at " +
                       std::to_string(model.prs_detects[i])));
  }
  // Frame ends come with the tick after the frame's last sample, or after a late token:
  // a SACK's in its second cycle, a data frame's in the cycle after its last bank claim
  auto info_of = [&](int frame_id) -> const Epoch::Info * {
    const Epoch::Info *found = nullptr;
    for (const Epoch::Info &info : epoch.infos) {
      if (info.frame_id == (frame_id & 0xff)) found = &info;
    }
    return found;
  };
  auto last_claim = [&](int frame_id) -> long {
    size_t claim = 0;
    for (const Block &b : epoch.blocks) {
      if (b.kind != kKindFc && b.kind != kKindPayload && b.kind != kKindSound) continue;
      if (b.frame_id == (frame_id & 0xff) && b.last && claim < epoch.bank_take_cycles.size()) {
        return epoch.bank_take_cycles[claim];
      }
      ++claim;
    }
    return -1;
  };
  auto end_cycle = [&](const nks::sync::FrameEnd &end) -> long {
    if (end.last_sample + 1 >= total) return -1;
    long cycle = epoch.tick_cycle[size_t(end.last_sample + 1)];
    const Epoch::Info *info = info_of(end.frame_id);
    bench.check(info != nullptr, prefix("frame " + std::to_string(end.frame_id) + " ends without frame information"));
    const long trigger = info->plan.sym_count == 0 ? info->cycle + 2 : last_claim(end.frame_id) + 1;
    bench.check(info->plan.sym_count == 0 || trigger > 0,
                prefix("frame " + std::to_string(end.frame_id) + " ends without its last window"));
    return std::max(cycle, trigger);
  };
  size_t model_ends = 0;
  while (model_ends < model.ends.size() && end_cycle(model.ends[model_ends]) >= 0) ++model_ends;
  bench.check(epoch.frame_end_cycles.size() >= model_ends &&
                  (epoch.frame_end_cycles.size() == model_ends ||
                   (epoch.frame_end_cycles.size() + 1 == model.ends.size() && model_ends == model.ends.size() - 1)),
              prefix(std::to_string(model.ends.size()) + " frame ends, unit " +
                     std::to_string(epoch.frame_end_cycles.size())));
  for (size_t f = 0; f < model_ends; ++f) {
    const long want = end_cycle(model.ends[f]);
    bench.check(epoch.frame_end_cycles[f] == want,
                prefix("frame_end at cycle " + std::to_string(epoch.frame_end_cycles[f]) + ", model " +
                       std::to_string(want) + " (frame last " + std::to_string(model.ends[f].last_sample) + ")"));
  }

  // Frames given up for late frame information, with the tick after W_fc + INFO_LIMIT
  size_t model_drops = 0;
  while (model_drops < model.drops.size() && model.drops[model_drops].last_sample + 1 < total) ++model_drops;
  bench.check(epoch.drop_ids.size() == model_drops || epoch.drop_ids.size() == model.drops.size(),
              prefix(std::to_string(model.drops.size()) + " frames dropped, unit " +
                     std::to_string(epoch.drop_ids.size())));
  for (size_t f = 0; f < model_drops; ++f) {
    const long want = epoch.tick_cycle[size_t(model.drops[f].last_sample + 1)];
    bench.check(epoch.drop_ids[f] == (model.drops[f].frame_id & 0xff) && epoch.drop_cycles[f] == want,
                prefix("frame " + std::to_string(epoch.drop_ids[f]) + " dropped at cycle " +
                       std::to_string(epoch.drop_cycles[f]) + ", model frame " +
                       std::to_string(model.drops[f].frame_id) + " at the tick after sample " +
                       std::to_string(model.drops[f].last_sample)));
  }

  // SEARCHES
  size_t model_searches = 0;
  while (model_searches < model.searches.size() && model.searches[model_searches] < total) ++model_searches;
  bench.check(epoch.searches.size() == model_searches, prefix(std::to_string(epoch.searches.size()) +
                                                              " searches, model " + std::to_string(model_searches)));
  for (size_t i = 0; i < model_searches; ++i) {
    bench.check(epoch.searches[i] == model.searches[i], prefix("search " + std::to_string(i) + " from sample " +
                                                               std::to_string(epoch.searches[i]) + ", model " +
                                                               std::to_string(model.searches[i])));
  }

  // CARRIER SENSE
  // Carrier sense falls at the tick of n0 after a failure or a drop, with frame_end
  // at a frame's end, and in the second cycle after a failed FC's token.
  size_t model_spans = 0;
  while (model_spans < model.busy_spans.size() && model.busy_spans[model_spans].from < total) ++model_spans;
  bench.check(unit_from.size() == model_spans, prefix("carrier sense rose " + std::to_string(unit_from.size()) +
                                                      " times, model " + std::to_string(model_spans)));
  size_t ends_seen = 0;
  for (size_t i = 0; i < model_spans; ++i) {
    const nks::sync::BusySpan &span = model.busy_spans[i];
    bench.check(unit_from[i] == span.from, prefix("carrier sense from sample " + std::to_string(unit_from[i]) +
                                                  ", model " + std::to_string(span.from)));
    const nks::sync::FrameTiming *frame = nullptr;
    for (const nks::sync::FrameTiming &f : model.frames) {
      if (f.detect + 4 == span.from) frame = &f;
    }
    bool ended = false;
    for (const nks::sync::FrameEnd &end : model.ends) ended |= frame != nullptr && end.frame_id == frame->frame_id;
    const Epoch::Info *info = frame != nullptr ? info_of(frame->frame_id) : nullptr;
    const bool fc_failed = info != nullptr && info->plan.fc_fail;
    const long fall = i < epoch.busy_fall_cycles.size() ? epoch.busy_fall_cycles[i] : -1;
    if (ended && ends_seen < model_ends) {
      bench.check(fall == epoch.frame_end_cycles[ends_seen],
                  prefix("carrier sense falls at cycle " + std::to_string(fall) + ", frame_end at " +
                         std::to_string(epoch.frame_end_cycles[ends_seen])));
    } else if (fc_failed) {
      bench.check(fall == info->cycle + 2, prefix("carrier sense falls at cycle " + std::to_string(fall) +
                                                  " after a failed FC's token at " + std::to_string(info->cycle)));
    } else if (!ended) {
      bench.check(unit_to[i] == span.to, prefix("carrier sense until sample " + std::to_string(unit_to[i]) +
                                                ", model " + std::to_string(span.to)));
    }
    ends_seen += ended ? 1 : 0;
  }
  return checked;
}

}  // namespace

// ---------------------------------------------------------------------------
// LATE DETECTION
// ---------------------------------------------------------------------------
constexpr double kBoundaryLevel = 1.0;  // SYNCP 1.5 to 3 dB below the AGC target at gain 32
constexpr long kResetSamples = 10;    // samples that a reset of 37 cycles takes out
constexpr long kFirstDetection = 1535;

struct BoundaryPlan {
  long epoch_start = -1;  // receiver sample that becomes sample 0 after the reset
  long peak = -1;         // np in the search's numbering
  long boundary = -1;     // nc
};

// The reset point at which search begins so that the reference model detects at the
// first sample it may, 1,535 samples into the search, with the boundary `periods`
// aligned samples after the peak. With two, the aligned sample between them covers the
// crossfade of the SYNCP and SYNCM segments. Each candidate runs the channel, the ADC
// and the reference model in a loop, as the unit will see them after the reset.
BoundaryPlan plan_boundary(nks::Bench<Dut> &bench, const Scenario &s) {
  nks::top::Channel channel(s.channel);
  std::vector<double> analog;
  for (long n = 0; n < s.samples; ++n) analog.push_back(channel.step(n < long(s.tx.size()) ? s.tx[n] : 0.0));
  nks::sync::SyncConfig config;
  config.fc_gi = s.fc_gi;
  const long periods = long(bench.plusarg("periods", 2));
  const long expected = s.channel.latency + s.ppdu_starts[0] + 4863 - 512 * periods;
  for (long start = expected - kFirstDetection - 8; start < expected - kFirstDetection + 8; ++start) {
    nks::top::AfeConfig afe_config;
    afe_config.seed = bench.seed();
    nks::top::Afe afe(afe_config);
    nks::sync::Synchronizer model(config);
    for (long n = 0; n <= kFirstDetection + 512 * (periods + 1) + 2700; ++n) {
      model.sample(afe.adc(analog[start + n], model.gain_at(n), true));
    }
    if (model.detections.empty() || model.detections[0].sample != kFirstDetection || model.frames.empty()) continue;
    const nks::sync::FrameTiming &frame = model.frames[0];
    if (frame.boundary == frame.peak + 512 * periods) return BoundaryPlan{start, frame.peak, frame.boundary};
  }
  bench.fail("no reset point puts the boundary " + std::to_string(periods) +
             " periods after a detection at the first sample of the search");
}

// ---------------------------------------------------------------------------
// LATE FRAME INFORMATION AND LOST FRAMES
// ---------------------------------------------------------------------------
// Two PPDUs 24,000 samples apart. The first is a SACK or a data frame whose frame
// information comes at a planned sample, or a frame lost under a rising level or
// bursts in its averaged periods. The second must be received.
constexpr long kSecondPpdu = 24000;
constexpr long kBurstGuard = 16;  // samples from the frozen gain to a burst

bool late_or_lost(const std::string &name) {
  return name == "sack_late" || name == "data_late" || name == "unsettled" || name == "impulse_lost";
}

void build_late_or_lost(nks::Bench<Dut> &bench, Scenario &s, const std::string &name, double level,
                        const std::vector<double> &idle_lead) {
  append(s.tx, idle_lead);
  s.ppdu_starts.push_back(long(s.tx.size()));
  const int gi1 = int(bench.uniform(556, 1200));
  std::vector<double> first = ppdu_samples(1, gi1, s.fc_gi, level);
  // A SACK, and a frame that never reaches its FC, end after the FC symbol
  if (name != "data_late") first.resize(size_t(5120 + s.fc_gi + 4096 + 248));
  append(s.tx, first);
  if (name == "sack_late") s.plans.push_back(InfoPlan{false, 0, 556, false});
  if (name == "data_late") s.plans.push_back(InfoPlan{false, 1, gi1, true});
  s.tx.resize(size_t(s.ppdu_starts[0] + kSecondPpdu), 0.0);
  const int gi2 = int(bench.uniform(556, 4712));
  s.ppdu_starts.push_back(long(s.tx.size()));
  append(s.tx, ppdu_samples(1, gi2, s.fc_gi, level));
  s.plans.push_back(InfoPlan{false, 1, gi2, true});
  append(s.tx, std::vector<double>(3000, 0.0));
}

// The reference model over the samples that the unit will take, the channel and the
// converter run as the harness runs them with the model's gain
nks::sync::Synchronizer plan_model(nks::Bench<Dut> &bench, const Scenario &s, const std::vector<double> &tx) {
  nks::sync::SyncConfig config;
  config.fc_gi = s.fc_gi;
  nks::sync::Synchronizer model(config);
  nks::top::Channel channel(s.channel);
  nks::top::AfeConfig afe_config;
  afe_config.seed = bench.seed();
  nks::top::Afe afe(afe_config);
  for (long rx = 0; rx < s.samples; ++rx) {
    double analog = channel.step(rx < long(tx.size()) ? tx[size_t(rx)] : 0.0);
    for (const Burst &burst : s.bursts) {
      if (rx >= burst.start && rx < burst.start + burst.length) {
        const double phase = double(rx - burst.start);
        analog += burst.amplitude * std::cos(0.7 * phase) * (((rx * 2654435761u) >> 7) & 1 ? 1 : -1);
      }
    }
    model.sample(afe.adc(analog, model.gain_at(rx), true));
  }
  return model;
}

// The first frame fails for `cause`, and the second is established after it
bool lost_then_received(const nks::sync::Synchronizer &model, nks::sync::FailCause cause, bool verbose) {
  if (verbose) {
    std::printf("plan: detections");
    for (const auto &d : model.detections) std::printf(" %ld", d.sample);
    std::printf(" failures");
    for (const auto &f : model.failures) std::printf(" %ld/%d", f.sample, int(f.cause));
    std::printf(" frames");
    for (const auto &f : model.frames) std::printf(" nd%ld M%d keep%d", f.detect, f.periods, f.keep);
    std::printf(" gains");
    for (const auto &g : model.gains) std::printf(" %ld:%d", g.sample, g.gain);
    std::printf("\n");
  }
  return !model.failures.empty() && model.failures[0].cause == cause && model.frames.size() == 1 &&
         model.frames[0].detect > model.failures[0].n0;
}

// Frame information after the tick of the sample under test, less one (+late=0), the
// sample itself (+late=1) or the next (+late=2),
// or the first frame's loss, found with the reference model before the run
std::string plan_late_or_lost(nks::Bench<Dut> &bench, Scenario &s, const std::string &name, double level) {
  const long latency = s.channel.latency;
  if (name == "sack_late" || name == "data_late") {
    const nks::sync::Synchronizer model = plan_model(bench, s, s.tx);
    bench.check(!model.frames.empty() && model.frames[0].detect < latency + s.ppdu_starts[0] + 5000,
                "the model finds no first frame");
    const nks::sync::FrameTiming &frame = model.frames[0];
    const long long drift = 1LL * frame.sco_q * (4872 + s.fc_gi);
    const long slip = long((drift + (1LL << 23)) >> 24);
    const long w_fc = frame.start + 4872 + s.fc_gi;
    const long last = w_fc + slip + kFrameTail;
    // The SACK's tail hold ends at T; a data frame's ends after its deadline, which
    // is then the sample under test
    const long at = name == "sack_late" ? last + kTailHold : w_fc + kInfoLimit;
    if (name == "data_late") {
      bench.check(w_fc + 4096 + s.plans[0].gi + kFrameTail + kTailHold > at,
                  "the data frame's tail hold ends before its deadline");
    }
    InfoPlan &plan = s.plans[0];
    plan.after_sample = at - 1 + long(bench.plusarg("late", 1));
    plan.after_cycles = int(bench.plusarg("info_cycle", 2));
    return " at=" + std::to_string(at) + " token_after=" + std::to_string(plan.after_sample) + "+" +
           std::to_string(plan.after_cycles) + "c";
  }

  // Where detection comes early in a preamble that the gain does not yet fit, the AGC
  // settles late and the frame fails by the weak rule instead, so the PPDUs are also
  // moved later by up to 480 samples.
  const std::vector<double> tx0 = s.tx;
  const std::vector<long> starts0 = s.ppdu_starts;
  std::string extra;  // a placement after which the model establishes a frame before the second PPDU
  Scenario extra_scenario;
  const long samples0 = s.samples;
  for (long delay : {0L, 160L, 320L, 480L}) {
    s.tx.assign(size_t(delay), 0.0);
    append(s.tx, tx0);
    s.ppdu_starts = starts0;
    for (long &start : s.ppdu_starts) start += delay;
    s.samples = samples0 + delay;
    const long at = latency + s.ppdu_starts[0];
    std::string found;
    if (name == "unsettled") {
      // The level rises steadily from just after detection, so that no AGC block keeps
      // the gain by the boundary
      const nks::sync::Synchronizer clean = plan_model(bench, s, s.tx);
      if (clean.detections.empty()) continue;
      const long nd = clean.detections[0].sample;
      for (double rise_db : {5.0, 4.0, 3.5, 6.0}) {
        for (long from : {1L, 64L, 192L, 320L}) {
          std::vector<double> tx = s.tx;
          const long first = nd + from - latency;
          for (long i = std::max(0L, first); i < s.ppdu_starts[1]; ++i) {
            const double blocks = double(std::min(i - first, 6000L)) / 512.0;
            tx[size_t(i)] *= std::pow(10.0, rise_db * blocks / 20.0);
          }
          const nks::sync::Synchronizer model = plan_model(bench, s, tx);
          if (model.detections.empty() || model.detections[0].sample != nd) continue;
          if (!lost_then_received(model, nks::sync::FailCause::gain, bench.plusarg("verbose", 0))) continue;
          s.tx = tx;
          return " delay=" + std::to_string(delay) + " rise=" + std::to_string(rise_db) + "dB from=nd+" +
                 std::to_string(from);
        }
      }
      continue;
    }
    // One burst 30 dB above the signal in each averaged SYNCP period, after the gain is
    // frozen. A burst before that is measured by the AGC, which then lowers the gain and
    // can leave it unfrozen at the boundary, so the frame would fail for the gain instead.
    const nks::sync::Synchronizer clean = plan_model(bench, s, s.tx);
    if (clean.detections.empty() || clean.frames.empty() || !clean.failures.empty()) continue;
    const nks::sync::FrameTiming &frame = clean.frames[0];
    if (frame.detect != clean.detections[0].sample || frame.detect >= latency + s.ppdu_starts[1]) continue;
    const long s0 = frame.start + 3584 - 512L * frame.periods;
    std::vector<Burst> bursts;
    for (int p = 0; p < frame.periods; ++p) {
      const long first = std::max(s0 + 512 * p, frame.frozen + 1 + kBurstGuard);
      const long last = s0 + 512 * p + 511;
      const long room = last - first + 1;
      if (room < 64) break;
      const int length = int(std::min(200L, room - 16));
      bursts.push_back(Burst{first + (room - length) / 2, length, 0.0});
    }
    if (int(bursts.size()) != frame.periods) continue;
    const double above_30db = level * 0.19 * 1.41 * 31.6;
    for (double scale : {1.0, 0.3}) {
      s.bursts = bursts;
      for (Burst &burst : s.bursts) burst.amplitude = scale * above_30db;
      const nks::sync::Synchronizer model = plan_model(bench, s, s.tx);
      if (model.detections.empty() || model.detections[0].sample != frame.detect) continue;
      const std::string placed = " delay=" + std::to_string(delay) + " burst_scale=" + std::to_string(scale) +
                                 " M=" + std::to_string(frame.periods) +
                                 " frozen=nd+" + std::to_string(frame.frozen - frame.detect) +
                                 " first_burst=frozen+" + std::to_string(s.bursts[0].start - frame.frozen);
      if (lost_then_received(model, nks::sync::FailCause::impulse, bench.plusarg("verbose", 0))) return placed;
      if (!model.failures.empty() && model.failures[0].cause == nks::sync::FailCause::impulse &&
          model.frames.size() > 1 && extra.empty()) {
        extra = placed + " extra_frame_nd=" + std::to_string(model.frames[0].detect);
        extra_scenario = s;
      }
    }
    s.bursts.clear();
  }
  // The loss is there but another frame follows it, so the run goes on and its checks fail
  if (!extra.empty()) {
    s = extra_scenario;
    return extra;
  }
  bench.fail(name == "unsettled" ? "no rising level makes the model lose the first frame for an unsettled gain"
                                 : "no set of bursts makes the model lose the first frame for impulses in every "
                                   "averaged period");
}

// The first frame's outcome and the second frame against the true timing. Every block,
// gain, search, end, drop and carrier-sense span is already compared with the model.
void check_late_or_lost(nks::Bench<Dut> &bench, const Scenario &s, const Epoch &epoch, const std::string &name,
                        std::string detail) {
  const long restart = 2612;
  const nks::sync::Synchronizer model = run_reference(epoch, s.fc_gi, restart, long(epoch.x.size()));
  int preambles = 0;
  for (const Block &b : epoch.blocks) preambles += b.kind == kKindPreamble;
  if (name == "sack_late" || name == "data_late") {
    bench.check(model.frames.size() == 2 && preambles == 2, "frames received: " + std::to_string(preambles));
    const bool dropped = !model.drops.empty();
    bench.check(epoch.drop_ids.size() == model.drops.size(), "frame_drop pulses");
    bench.check(epoch.frame_end_cycles.size() == (dropped ? 1u : 2u),
                "frame_end pulsed " + std::to_string(epoch.frame_end_cycles.size()) + " times");
    bench.check(epoch.searches.size() == 3, std::to_string(epoch.searches.size()) + " searches, 3 expected");
    detail += std::string(dropped ? " dropped" : " ended") + " n0=" + std::to_string(epoch.searches[1]);
    if (!dropped) {
      const long last = model.ends[0].last_sample;
      detail += " after_last+tail=" + std::to_string(epoch.searches[1] - last - 1 - kTailHold);
    }
  } else {
    bench.check(!model.failures.empty() && model.frames.size() == 1 && preambles == 1,
                "the first frame is not lost, or the second is not the only frame received (failures " +
                    std::to_string(model.failures.size()) + ", frames " + std::to_string(model.frames.size()) +
                    ", preamble blocks " + std::to_string(preambles) + ")");
    // A detection on the lost frame's FC symbol may fail as well
    bench.check(!epoch.busy_fall_cycles.empty() &&
                    sample_from_cycle(epoch, epoch.busy_fall_cycles[0]) == model.failures[0].n0,
                "carrier sense of the lost frame does not end at the tick of the next search");
    bench.check(epoch.searches.size() >= 3 && epoch.searches[1] == model.failures[0].n0,
                "search does not restart where the chapter puts it");
    detail += " decided=" + std::to_string(model.failures[0].sample) + " n0=" + std::to_string(model.failures[0].n0) +
              " failures=" + std::to_string(model.failures.size());
  }
  // The frame received last starts within 24 samples of 32 before its true start
  const double error = double(model.frames.back().start) - double(s.ppdu_starts[1] + s.channel.latency - 32);
  bench.check(std::fabs(error) <= 24.0, "the second frame starts " + std::to_string(error) + " samples off");
  bench.pass(detail + " F_err=" + std::to_string(int(std::lround(error))));
}

// Notch masks for the PRS probe: 0 none, 1 twelve isolated SYNCP carriers,
// 2 every fourth, 3 alternate blocks of four, 4 the lower half of the band,
// The reset point at which search begins so that the reference model, with the
// mask swapped in, detects at the first sample it may on the sidelobe `lag` samples
// from an aligned sample of the SYNCP, takes the peak on the aligned sample and
// establishes the frame on the true timing. The level of the PPDU is tried at
// steps around `level`, because the gain must not move before detection.
BoundaryPlan plan_sidelobe(nks::Bench<Dut> &bench, Scenario &s, const nks::CarrierMask &mask, int lag,
                           double level, int masked_level) {
  const std::vector<double> tx0 = s.tx;
  for (double scale : {1.0, 0.84, 1.19, 0.71, 1.41}) {
    for (size_t n = 0; n < s.tx.size(); ++n) s.tx[n] = tx0[n] * scale;
    nks::top::Channel channel(s.channel);
    std::vector<double> analog;
    for (long n = 0; n < s.samples; ++n) analog.push_back(channel.step(n < long(s.tx.size()) ? s.tx[n] : 0.0));
    const long ppdu = s.channel.latency + s.ppdu_starts[0];
    for (long period : {2L, 3L}) {
      const long target = ppdu + 255 + 512 * period + lag;
      for (long start = target - kFirstDetection - 2; start <= target - kFirstDetection + 2; ++start) {
        nks::top::AfeConfig afe_config;
        afe_config.seed = bench.seed();
        nks::top::Afe afe(afe_config);
        nks::sync::SyncConfig config;
        config.fc_gi = s.fc_gi;
        nks::sync::Synchronizer model(config);
        const std::vector<int32_t> reference = nks::syncp_period(mask);
        for (int k = 0; k < 512; ++k) model.period_write(false, k, reference[size_t(k)]);
        model.set_staged_mask(mask);
        model.set_staged_level(masked_level);
        model.mask_swap();
        for (long n = 0; n <= kFirstDetection + 512 * 10 && start + n < long(analog.size()); ++n) {
          model.sample(afe.adc(analog[size_t(start + n)], model.gain_at(n), true));
        }
        if (model.detections.empty() || model.detections[0].sample != kFirstDetection || model.frames.empty()) continue;
        const nks::sync::FrameTiming &frame = model.frames[0];
        const long to_peak = lag < 0 ? -lag : 512 - lag;
        if (frame.peak - frame.detect != to_peak || std::labs(frame.start + start - (ppdu - 32)) > 24) continue;
        return BoundaryPlan{start, frame.peak, frame.boundary};
      }
    }
  }
  bench.fail("no reset point and level make the model detect on the sidelobe at lag " + std::to_string(lag));
}

// The masked reference written into the shadow copy before the first PPDU and
// swapped in with the mask's kept set and level; the testbench's own copies
// follow. Returns the kept set.
const std::vector<int> &program_mask_swap(Scenario &s, const nks::CarrierMask &mask, int level) {
  const std::vector<int32_t> period = nks::syncp_period(mask);
  std::vector<int> &sign = reference_sign();
  for (int k = 0; k < 512; ++k) {
    sign[size_t(k)] = period[size_t(k)] < 0 ? -1 : 1;
    s.period_program.push_back(PeriodOp{0, false, false, k, period[size_t(k)], {}});
  }
  std::vector<int> &keep = probe_keep();
  for (int m = 10; m <= 153; ++m) keep[size_t(m - 10)] = mask.notched[size_t(8 * m)] ? 0 : 1;
  s.period_program.push_back(PeriodOp{0, true, false, 0, 0, keep, level});
  return keep;
}

// 5 all but five pairs of SYNCP carriers, 6 three random notches of up to 60
// carriers
nks::CarrierMask prs_mask(nks::Bench<Dut> &bench, int kind) {
  nks::CarrierMask mask;
  if (kind == 1) {
    for (int i = 0; i < 12; ++i) mask.notched[size_t(8 * (12 + 12 * i + int(bench.uniform(0, 8))))] = 1;
  } else if (kind == 2) {
    for (int m = 10 + int(bench.uniform(0, 3)); m <= 153; m += 4) mask.notched[size_t(8 * m)] = 1;
  } else if (kind == 3) {
    for (int m = 10; m <= 153; ++m) mask.notched[size_t(8 * m)] = ((m - 10) / 4) % 2;
  } else if (kind == 4) {
    for (int k = 652; k <= nks::kLastCarrier30; ++k) mask.notched[size_t(k)] = 1;
  } else if (kind == 5) {
    for (int m = 10; m <= 153; ++m) mask.notched[size_t(8 * m)] = 1;
    for (int m : {17, 18, 53, 54, 97, 98, 131, 132, 150, 151}) mask.notched[size_t(8 * m)] = 0;
  } else if (kind == 6) {
    for (int notch = 0; notch < 3; ++notch) {
      const int width = 1 + int(bench.uniform(0, 59));
      const int first = nks::kFirstCarrier + int(bench.uniform(0, nks::kLastCarrier30 - nks::kFirstCarrier - width - 1));
      for (int k = first; k < first + width; ++k) mask.notched[size_t(k)] = 1;
    }
  }
  return mask;
}

int main(int argc, char **argv) {
  Harness harness(argc, argv);
  nks::Bench<Dut> &bench = harness.bench();
  const std::string scenario_name = [&]() {
    const uint64_t code = bench.plusarg("scenario", 0);
    const char *names[] = {"frames", "tone", "impulse", "sco",        "prs",     "reset",
                           "fcfail", "late", "toneframes", "boundary", "offgrid", "long", "reference",
                           "sack_late", "data_late", "unsettled", "impulse_lost", "prsmask", "sidelobe"};
    return std::string(code < 19 ? names[code] : "frames");
  }();

  Scenario s;
  s.channel.seed = bench.seed();
  s.fc_gi = int(bench.plusarg("fc_gi", 756));  // ROBO_GI
  const double level_db = double(bench.uniform(0, 30)) - 20.0;  // preamble level against 0 dB gain
  const double level = std::pow(10.0, level_db / 20.0);
  const double snr_db = double(bench.plusarg("snr", 30));
  const double noise = level * 0.19 * std::pow(10.0, -snr_db / 20.0);  // below the SYNCP RMS
  s.channel.noise_rms = noise;
  const long lead = long(bench.uniform(3000, 9000));
  double tone_level_db = -100.0;  // tone under the frames, against the SYNCP's power
  std::vector<double> idle_lead(lead, 0.0);

  // A new reference for a notched mask goes into the shadow copy, the active
  // copy is overwritten with inverted signs, and the swap brings the new one in
  // before the first PPDU. The inverted copy, now the shadow, is written again.
  // Neither inverted copy must reach the correlator.
  // With +mask the notched mask keeps few SYNCP carriers, the PPDUs carry its
  // preamble, and its D goes to syncp_level with the swap: 1 a block of 18 at
  // the low end of the band, 2 at the high end, 3 four runs of six every 36.
  nks::CarrierMask mask;
  const int level_mask = int(bench.plusarg("mask", 0));
  int masked_level = 0;
  if (scenario_name == "reference" && level_mask > 0) {
    std::vector<int> kept;
    for (int i = 0; i < 18 && level_mask < 3; ++i) kept.push_back(level_mask == 1 ? 10 + i : 136 + i);
    for (int r = 0; r < 4 && level_mask == 3; ++r) {
      for (int i = 0; i < 6; ++i) kept.push_back(10 + 36 * r + i);
    }
    for (int m = 10; m <= 153; ++m) mask.notched[size_t(8 * m)] = 1;
    for (int m : kept) mask.notched[size_t(8 * m)] = 0;
    masked_level = nks::sync::syncp_level(mask);
    bench.check(masked_level > 0, "the level mask gives D = 0");
    target_offset() = masked_level;
  } else if (scenario_name == "reference") {
    const int first = int(bench.uniform(100, 900));
    const int width = int(bench.uniform(60, 200));
    for (int k = first; k < first + width; ++k) mask.notched[size_t(k)] = 1;
  }
  if (scenario_name == "reference") {
    const std::vector<int32_t> period = nks::syncp_period(mask);
    std::vector<int> &sign = reference_sign();
    int changed = 0;
    for (int k = 0; k < 512; ++k) {
      const int next = period[size_t(k)] < 0 ? -1 : 1;
      changed += next != sign[size_t(k)];
      sign[size_t(k)] = next;
      s.period_program.push_back(PeriodOp{0, false, false, k, period[size_t(k)]});
    }
    bench.check(changed > 0, "the notched mask leaves the reference as it was");
    for (int k = 0; k < 512; ++k) {
      s.period_program.push_back(PeriodOp{0, false, true, k, period[size_t(k)] < 0 ? 1000 : -1000});
    }
    std::vector<int> keep(144);
    for (int m = 10; m <= 153; ++m) keep[size_t(m - 10)] = mask.notched[size_t(8 * m)] ? 0 : 1;
    probe_keep() = keep;
    s.period_program.push_back(PeriodOp{0, true, false, 0, 0, keep, masked_level});
    for (int k = 0; k < 512; ++k) {
      s.period_program.push_back(PeriodOp{0, false, false, k, period[size_t(k)] < 0 ? 1000 : -1000});
    }
  }

  // A mask swapped in before the first slot, its reference written into the
  // shadow copy first. The slot holds that mask's PRS, noise or a tone.
  const int prs_content = int(bench.plusarg("content", 0));  // 0 PRS, 1 noise, 2 tone
  int mask_usable = 142;
  if (scenario_name == "prsmask") {
    mask = prs_mask(bench, int(bench.plusarg("mask", 0)));
    const std::vector<int> &keep = program_mask_swap(s, mask, 0);
    mask_usable = 0;
    for (int m = 12; m <= 153; ++m) mask_usable += keep[size_t(m - 10)] && keep[size_t(m - 11)] && keep[size_t(m - 12)];
  }

  if (late_or_lost(scenario_name)) {
    build_late_or_lost(bench, s, scenario_name, level, idle_lead);
  } else if (scenario_name == "frames" || scenario_name == "impulse" || scenario_name == "sco" ||
      scenario_name == "reset" || scenario_name == "fcfail" || scenario_name == "late" ||
      scenario_name == "toneframes" || scenario_name == "long" || scenario_name == "reference") {
    // The longest frame has the most payload symbols that sizing accepts (access chapter).
    // +gi sets the payload GI of every frame, and +data=1 makes every frame a data
    // frame of four 136-octet PBs at 4096-QAM rate 8/9 instead of a sound frame.
    const bool clocked = scenario_name == "sco" || scenario_name == "long";
    const int forced_gi = int(bench.plusarg("gi", 0));
    const bool data_frames = bench.plusarg("data", 0) != 0;
    int gi1 = clocked ? 556 : int(bench.uniform(556, 1200));
    if (forced_gi > 0) gi1 = forced_gi;
    int n1 = scenario_name == "long" ? kMaxSymbols : scenario_name == "sco" ? 5 : int(bench.uniform(1, 3));
    append(s.tx, idle_lead);
    s.ppdu_starts.push_back(long(s.tx.size()));
    if (data_frames) {
      append(s.tx, data_ppdu_samples(bench.rng(), gi1, s.fc_gi, level, n1, mask, level_mask > 0));
    } else {
      append(s.tx, ppdu_samples(n1, gi1, s.fc_gi, level, mask, level_mask > 0));
    }
    s.plans.push_back(InfoPlan{false, n1, gi1, !data_frames});
    append(s.tx, std::vector<double>(4000, 0.0));
    if (scenario_name == "frames" || scenario_name == "reset" || scenario_name == "fcfail" ||
        scenario_name == "late" || scenario_name == "toneframes" || scenario_name == "reference") {
      int gi2 = int(bench.uniform(556, 4712));
      if (forced_gi > 0) gi2 = forced_gi;
      int n2 = 1;
      s.ppdu_starts.push_back(long(s.tx.size()));
      if (data_frames) {
        append(s.tx, data_ppdu_samples(bench.rng(), gi2, s.fc_gi, level, n2, mask, level_mask > 0));
      } else {
        append(s.tx, ppdu_samples(1, gi2, s.fc_gi, level, mask, level_mask > 0));
      }
      s.plans.push_back(InfoPlan{false, n2, gi2, !data_frames});
      append(s.tx, std::vector<double>(3000, 0.0));
    }
    if (scenario_name == "sco") {
      const double ppm = bench.chance(0.5) ? 150.0 : -150.0;
      s.channel.clock_offset_ppm = ppm;
      s.channel.latency = 2000;
    }
    if (scenario_name == "long") {
      // The resampler's latency must cover the whole drift, 2,858 samples by the end.
      s.channel.clock_offset_ppm = bench.plusarg("fast", 0) ? -150.0 : 150.0;
      s.channel.latency = 4000;
    }
    if (scenario_name == "frames" && bench.chance(0.5)) {
      s.channel.taps = {nks::top::Tap{0, 1.0}, nks::top::Tap{3, 0.4}, nks::top::Tap{9, -0.2}};
    }
    // A steady tone under the frames, its power against the SYNCP's in dB
    const double tone_db = double(bench.plusarg("tone_db", scenario_name == "toneframes" ? 90 : 0)) - 100.0;
    tone_level_db = tone_db;
    if (tone_db > -100.0) {
      nks::top::Interferer tone;
      tone.frequency_hz = double(bench.plusarg("tone_hz", 9765625));
      tone.amplitude = level * 0.19 * 1.41 * std::pow(10.0, tone_db / 20.0);
      tone.phase = 0.001 * double(bench.uniform(0, 6283));
      s.channel.interferers.push_back(tone);
    }
    // A second tone, on or off the carrier grid
    const double second_db = double(bench.plusarg("second_db", 0)) - 100.0;
    if (second_db > -100.0) {
      nks::top::Interferer tone;
      tone.frequency_hz = double(bench.plusarg("second_hz", 21234567));
      tone.amplitude = level * 0.19 * 1.41 * std::pow(10.0, second_db / 20.0);
      tone.phase = 0.001 * double(bench.uniform(0, 6283));
      s.channel.interferers.push_back(tone);
    }
    if (scenario_name == "fcfail") s.plans[0].fc_fail = true;
    if (scenario_name == "late") s.plans[0].withhold = true;
    if (scenario_name == "reset") {
      s.reset_at = s.channel.latency + s.ppdu_starts[0] + 5120 + 4096 + s.fc_gi + 2000;
      s.plans_after_reset = 1;
    }
  } else if (scenario_name == "tone") {
    nks::top::Interferer tone;
    tone.frequency_hz = 9.765625e6;
    tone.amplitude = level * 0.19 * 1.41;
    s.channel.interferers.push_back(tone);
    append(s.tx, std::vector<double>(60000, 0.0));
  } else if (scenario_name == "offgrid") {
    // A fifth of a SYNCP carrier spacing off the grid: 72 degrees a period, a lag-512
    // correlation of 0.31
    nks::top::Interferer tone;
    tone.frequency_hz = 9.765625e6 + 0.2 * 195312.5;
    tone.amplitude = level * 0.19 * 1.41;
    s.channel.interferers.push_back(tone);
    append(s.tx, std::vector<double>(40000, 0.0));
  } else if (scenario_name == "sidelobe") {
    // The mask of a product run (+run) or alternate blocks of four (+run=0), its
    // reference and D swapped in after a reset that starts the search where the
    // model detects on the sidelobe at +lag. One PPDU with the mask's preamble.
    const int run = int(bench.plusarg("run", 0));
    if (run > 0) {
      const nks::modes::Plan plan = nks::modes::full_plan();
      nks::selftest::Random draw(1000 + uint64_t(run));
      mask = nks::modes::run_mask(draw, plan.runs[size_t(run - 1)].band, plan.runs[size_t(run - 1)].notches);
      bench.check(mask.band == nks::Band::mhz30, "the sidelobe runs use masks of the 30 MHz band");
    } else {
      for (int m = 10; m <= 153; ++m) mask.notched[size_t(8 * m)] = ((m - 10) / 4) % 2;
    }
    masked_level = nks::sync::syncp_level(mask);
    target_offset() = masked_level;
    program_mask_swap(s, mask, masked_level);
    s.program_after_reset = true;
    append(s.tx, std::vector<double>(2000, 0.0));
    s.ppdu_starts.push_back(long(s.tx.size()));
    const int gi = int(bench.uniform(556, 1200));
    append(s.tx, ppdu_samples(1, gi, s.fc_gi, kBoundaryLevel * 1.19, mask, true));
    s.plans.push_back(InfoPlan{false, 1, gi, true});
    append(s.tx, std::vector<double>(6000, 0.0));
    s.channel.noise_rms = 0.0;
    s.plans_after_reset = 0;
  } else if (scenario_name == "boundary") {
    // A preamble whose SYNCM goes on for ten more periods in a silent channel. The
    // reset point is chosen below.
    append(s.tx, std::vector<double>(2000, 0.0));
    s.ppdu_starts.push_back(long(s.tx.size()));
    const std::vector<double> ppdu = ppdu_samples(1, 556, s.fc_gi, kBoundaryLevel);
    s.tx.insert(s.tx.end(), ppdu.begin(), ppdu.begin() + 4864);
    for (int period = 0; period < 10; ++period) s.tx.insert(s.tx.end(), ppdu.begin() + 4352, ppdu.begin() + 4864);
    append(s.tx, std::vector<double>(8000, 0.0));
    s.channel.noise_rms = 0.0;
  } else {
    // Two priority slots, a PRS in the first only
    append(s.tx, idle_lead);
    const std::vector<int32_t> prs = nks::shape_prs(nks::syncp_period(mask));
    for (int32_t v : prs) s.tx.push_back(prs_content == 0 ? level * v / 2048.0 : 0.0);
    append(s.tx, std::vector<double>(3584 - prs.size() + 3584 + 2000, 0.0));
    if (prs_content == 1) {
      s.channel.noise_rms = level * 0.19;
    } else if (prs_content == 2) {
      nks::top::Interferer tone;
      tone.frequency_hz = 195312.5 * (10.0 + double(bench.uniform(0, 14300)) / 100.0);
      tone.amplitude = level * 0.19 * 1.41;
      s.channel.interferers.push_back(tone);
    }
    const long slot0 = s.channel.latency + lead;
    s.prs_slots.push_back({slot0, slot0 + 3584});
    s.prs_slots.push_back({slot0 + 3584, slot0 + 7168});
  }
  const int burst_case = int(bench.plusarg("burst", 0));
  if (scenario_name == "impulse") {
    const long ppdu = s.channel.latency + s.ppdu_starts[0];
    const double above_30db = level * 0.19 * 1.41 * 31.6;
    if (burst_case == 0) {
      // One burst on the SYNCP/SYNCM boundary and one inside payload symbol 0's window
      s.bursts.push_back(Burst{ppdu + 3900, 60, 2.0 * level});
      const int gi = s.plans[0].gi;
      s.bursts.push_back(Burst{ppdu + 5120 + 4096 + s.fc_gi + gi + 1500, 40, 2.0 * level});
    } else if (burst_case == 1) {
      // 200 samples 30 dB above the signal, centred on the middle of the crossfade
      s.bursts.push_back(Burst{ppdu + 3964 - 100, 200, above_30db});
    } else if (burst_case == 2) {
      // The same burst centred in one of the four averaged SYNCP periods
      const long period = long(bench.plusarg("period", 0));
      s.bursts.push_back(Burst{ppdu + 1504 + 512 * period + 256 - 100, 200, above_30db});
    } else {
      // Bursts locked to the mains phase, one inside the preamble
      s.channel.impulses.enabled = true;
      s.channel.impulses.amplitude = above_30db;
      s.channel.impulses.burst_length = 200;
      s.channel.impulses.window_end = s.channel.impulses.window_start + 201.0 / s.channel.impulses.mains_period;
      const long at = ppdu + long(bench.uniform(500, 4500));
      s.channel.mains_phase = s.channel.impulses.window_start - double(at) / s.channel.impulses.mains_period;
    }
  }
  s.samples = long(s.tx.size()) + s.channel.latency + 500;
  BoundaryPlan boundary;
  if (scenario_name == "boundary") {
    boundary = plan_boundary(bench, s);
    s.reset_at = boundary.epoch_start - kResetSamples;
  }
  // With +swap_edge the swap comes at the sample, plus +swap_offset, that ends the
  // first AGC block past sample 600 in a run without it, so that this block is
  // judged against one target or the other by the write of its last sample.
  std::string swap_note;
  if (scenario_name == "reference" && bench.plusarg("swap_edge", 0)) {
    // After a gain step ending block e the next block ends at e + 528, and a kept
    // block is followed by one ending 512 later.
    const nks::sync::Synchronizer plain = plan_model(bench, s, s.tx);
    long end = -kAgcSettle - 1;
    for (const nks::sync::GainStep &step : plain.gains) {
      if (step.sample - 2 >= 600) break;
      end = step.sample - 2;
    }
    long edge = end + kAgcSettle + kAgcBlock;
    while (edge < 600) edge += kAgcBlock;
    bench.check(edge + 2000 < s.channel.latency + s.ppdu_starts[0], "no AGC block ends in the idle medium past sample 600");
    for (PeriodOp &op : s.period_program) {
      if (op.swap) op.sample = edge + long(bench.plusarg("swap_offset", 0));
    }
    swap_note = " block_end=" + std::to_string(edge);
  }
  const int sidelobe_lag = int(bench.plusarg("lag", 1000)) - 1000;
  if (scenario_name == "sidelobe") {
    boundary = plan_sidelobe(bench, s, mask, sidelobe_lag, kBoundaryLevel, masked_level);
    s.reset_at = boundary.epoch_start - kResetSamples;
  }
  std::string planned;
  if (late_or_lost(scenario_name)) planned = plan_late_or_lost(bench, s, scenario_name, level);

  harness.run(s);

  // Model comparison and true-timing checks
  std::vector<Epoch> &epochs = harness.epochs();
  for (const PeriodOp &op : epochs.back().period_ops) {
    if (op.swap) target_from() = op.sample;
  }
  size_t blocks_checked = 0;
  std::string detail;
  const Epoch &epoch = epochs.back();
  long restart = 0;
  const size_t reference_blocks =
      compare_with_reference(bench, epoch, s.fc_gi, long(bench.plusarg("bank_hold", 30000)), restart, detail);
  detail += " ref_blocks=" + std::to_string(reference_blocks);
  if (late_or_lost(scenario_name)) check_late_or_lost(bench, s, epoch, scenario_name, planned + detail);

  if (scenario_name == "offgrid") {
    bench.check(epoch.blocks.empty(), "a tone off the SYNCP grid gave " + std::to_string(epoch.blocks.size()) +
                                          " blocks, first " + (epoch.blocks.empty() ? "" : describe(epoch.blocks[0])));
    bench.check(epoch.busy.empty() && epoch.prs_detect_samples.empty(), "carrier sense or a PRS on an off-grid tone");
    bench.pass("gain=" + std::to_string(epoch.gain.back()) + detail);
  }

  if (scenario_name == "boundary") {
    // The stimulus holds only if the unit's search began where planned and the model
    // detected 1,535 samples later, with the boundary where planned.
    bench.check(epoch.first_rx == boundary.epoch_start, "search began at receiver sample " +
                                                            std::to_string(epoch.first_rx) + ", planned " +
                                                            std::to_string(boundary.epoch_start));
    const nks::sync::Synchronizer model = run_reference(epoch, s.fc_gi, 2612, long(epoch.x.size()));
    bench.check(!model.detections.empty() && model.detections[0].sample == kFirstDetection,
                "the model did not detect at sample 1535 of the search");
    bench.check(!model.frames.empty() && model.frames[0].boundary == boundary.boundary,
                "the model's boundary moved from the planned sample " + std::to_string(boundary.boundary));
    int preambles = 0;
    for (const Block &b : epoch.blocks) preambles += b.kind == kKindPreamble;
    bench.check(preambles == 1, "the frame detected late gave " + std::to_string(preambles) + " preamble blocks");
    bench.pass("boundary=" + std::to_string(boundary.boundary - boundary.peak) + detail);
  }

  if (scenario_name == "sidelobe") {
    // The stimulus holds only if the unit's search began where planned and the model,
    // with the swap where the unit took it, detected on the sidelobe and took the peak
    // on the aligned sample.
    bench.check(epoch.first_rx == boundary.epoch_start, "search began at receiver sample " +
                                                            std::to_string(epoch.first_rx) + ", planned " +
                                                            std::to_string(boundary.epoch_start));
    bench.check(!epoch.period_ops.empty() && epoch.period_ops.back().swap && epoch.period_ops.back().sample < 512,
                "the mask was not swapped in before sample 512 of the search");
    const nks::sync::Synchronizer model = run_reference(epoch, s.fc_gi, 2612, long(epoch.x.size()));
    bench.check(!model.detections.empty() && model.detections[0].sample == kFirstDetection,
                "the model did not detect at sample 1535 of the search");
    bench.check(model.frames.size() == 1 && model.frames[0].peak == boundary.peak &&
                    model.frames[0].boundary == boundary.boundary,
                "the model's peak or boundary moved from the planned samples");
    const double error = double(model.frames[0].start + epoch.first_rx) - double(s.ppdu_starts[0] + s.channel.latency - 32);
    bench.check(std::fabs(error) <= 24.0, "the frame starts " + std::to_string(error) + " samples off");
    int preambles = 0;
    int windows = 0;
    for (const Block &b : epoch.blocks) {
      preambles += b.kind == kKindPreamble;
      windows += b.kind == kKindFc || b.kind == kKindSound;
    }
    bench.check(preambles == 1 && windows == 2, "the frame gave " + std::to_string(preambles) +
                                                     " preamble blocks and " + std::to_string(windows) + " windows");
    bench.pass("lag=" + std::to_string(sidelobe_lag) + " D=" + std::to_string(masked_level) + " nd_to_np=" +
               std::to_string(boundary.peak - kFirstDetection) + " F_err=" + std::to_string(int(std::lround(error))) +
               detail);
  }

  if (scenario_name == "tone") {
    bench.check(epoch.busy.empty(), "carrier sense on a steady tone");
    bench.check(epoch.prs_detect_samples.empty(), "PRS reported on a steady tone");
    bench.check(epoch.blocks.empty(), "a steady tone gave " + std::to_string(epoch.blocks.size()) +
                                          " blocks, first " + (epoch.blocks.empty() ? "" : describe(epoch.blocks[0])));
    const ModelRun model = run_model(epoch.x, s.fc_gi, {}, epoch.prs, restart);
    compare_with_model(bench, epoch, model, blocks_checked);
    bench.check(model.probes.empty() && model.frames.empty(), "the chapter's coding detects the tone");
    bench.pass("gain=" + std::to_string(epoch.gain.back()) + detail);
  }

  if (scenario_name == "prs") {
    const ModelRun model = run_model(epoch.x, s.fc_gi, {}, epoch.prs, restart);
    bench.check(!model.probes.empty() && model.probes[0].probe_pass, "the model finds no PRS");
    compare_with_model(bench, epoch, model, blocks_checked);
    if (bench.plusarg("verbose", 0))
      for (const Block &b : epoch.blocks)
        std::printf("  rtl block %s at %ld agree %d\n", describe(b).c_str(), b.start_sample - s.prs_slots[0].first,
                    probe_agree(b.re));
    std::string reports;
    for (long n : epoch.prs_detect_samples) reports += " " + std::to_string(n - s.prs_slots[0].first);
    bench.check(epoch.prs_detect_samples.size() == 1, "PRS reported at samples" + reports +
                                                          " from the first slot's start");
    const long slot_end = s.prs_slots[0].second;
    if (bench.plusarg("verbose", 0))
      std::printf("slot start %ld, nd %ld, reported %ld\n", s.prs_slots[0].first, model.probes[0].nd,
                  epoch.prs_detect_samples.empty() ? -1L : epoch.prs_detect_samples[0]);
    bench.check(epoch.prs_detect_samples[0] < slot_end, "PRS reported at sample " +
                                                            std::to_string(epoch.prs_detect_samples[0]) +
                                                            ", after its slot ended at " + std::to_string(slot_end));
    bench.check(epoch.busy.empty(), "carrier sense raised for a PRS");
    bench.pass("prs_at=" + std::to_string(epoch.prs_detect_samples[0] - s.prs_slots[0].first) + detail);
  }

  if (scenario_name == "prsmask") {
    const ModelRun model = run_model(epoch.x, s.fc_gi, {}, epoch.prs, restart);
    compare_with_model(bench, epoch, model, blocks_checked);
    const bool expected = prs_content == 0 && mask_usable >= kProbeFloor;
    std::string reports;
    for (long n : epoch.prs_detect_samples) reports += " " + std::to_string(n - s.prs_slots[0].first);
    bench.check(epoch.prs_detect_samples.size() == (expected ? 1u : 0u),
                "PRS reported at samples" + reports + " from the first slot's start, with " +
                    std::to_string(mask_usable) + " usable carriers, content " + std::to_string(prs_content));
    if (expected) {
      bench.check(epoch.prs_detect_samples[0] < s.prs_slots[0].second,
                  "PRS reported at sample " + std::to_string(epoch.prs_detect_samples[0]) +
                      ", after its slot ended at " + std::to_string(s.prs_slots[0].second));
      bench.check(!model.probes.empty() && model.probes[0].probe_pass, "the chapter's coding finds no PRS");
    }
    bench.check(epoch.busy.empty(), "carrier sense raised in a priority slot");
    int probes = 0;
    for (const Block &b : epoch.blocks) probes += b.kind == kKindProbe;
    bench.pass("usable=" + std::to_string(mask_usable) + " probes=" + std::to_string(probes) +
               (expected ? " prs_at=" + std::to_string(epoch.prs_detect_samples[0] - s.prs_slots[0].first) : "") +
               detail);
  }

  if (scenario_name == "toneframes") {
    // Every PPDU gives a preamble and FC block
    const ModelRun model = run_model(epoch.x, s.fc_gi, s.plans, epoch.prs, restart);
    compare_with_model(bench, epoch, model, blocks_checked);
    check_frozen(bench, epoch, model);
    int preambles = 0;
    for (const Block &b : epoch.blocks) preambles += b.kind == kKindPreamble;
    if (bench.plusarg("verbose", 0)) {
      for (const Block &b : epoch.blocks)
        std::printf("  rtl block %s at %ld agree %d\n", describe(b).c_str(), b.start_sample,
                    b.kind == kKindProbe ? probe_agree(b.re) : -1);
      for (const auto &r : epoch.busy) std::printf("  busy %ld..%ld\n", r.first, r.second);
      for (long start : s.ppdu_starts) std::printf("  ppdu rx start %ld\n", start + s.channel.latency);
    }
    bench.check(preambles == int(s.plans.size()), "frames received under a tone " + std::to_string(int(tone_level_db)) +
                                                      " dB against the SYNCP: " +
                                                      std::to_string(preambles) + " of " +
                                                      std::to_string(s.plans.size()));
    bench.pass("frames=" + std::to_string(preambles) + " blocks=" + std::to_string(blocks_checked) + detail);
  }

  if (scenario_name == "fcfail") {
    // The chapter leaves the sample at which search restarts after a failed FC to cycle
    // timing, so the model covers the first frame up to its FC and the second is checked
    // against the true timing and the block sequence.
    const ModelRun model = run_model(epoch.x, s.fc_gi, s.plans, epoch.prs, restart);
    compare_with_model(bench, epoch, model, blocks_checked);
    bench.check(model.stop_reason == "FC failed", "model stopped for " + model.stop_reason);
    std::vector<int> kinds;
    for (const Block &b : epoch.blocks) {
      if (b.frame_id == 0) bench.check(b.kind != kKindSound && b.kind != kKindPayload, "payload read after a failed FC");
      if (b.frame_id == 1 && b.kind != kKindProbe) kinds.push_back(b.kind);
    }
    bench.check(kinds.size() == size_t(2 + s.plans[1].sym_count), "second frame gave " +
                                                                     std::to_string(kinds.size()) + " blocks");
    bench.check(epoch.busy.size() == 2, "carrier sense rose " + std::to_string(epoch.busy.size()) + " times");
    const long ppdu0_end = s.channel.latency + s.ppdu_starts[1] - 4000;
    bench.check(epoch.busy[0].second < ppdu0_end - 2000, "carrier sense held after the failed FC");
    bench.check(epoch.frame_end_samples.size() == 1, "frame_end after a failed FC");
    bench.pass("blocks=" + std::to_string(blocks_checked) + " busy_end=" + std::to_string(epoch.busy[0].second) +
               detail);
  }

  // Frames: the model decides every block, and the true PPDU start bounds the timing
  std::vector<InfoPlan> plans = s.plans;
  if (scenario_name == "reset") plans.erase(plans.begin(), plans.begin() + long(plans.size()) - 1);
  const ModelRun model = run_model(epoch.x, s.fc_gi, plans, epoch.prs, restart);
  if (bench.plusarg("verbose", 0)) {
    std::printf("model stop: %s, exact until %ld, frames %zu, blocks %zu; rtl blocks %zu, busy %zu\n",
                model.stop_reason.c_str(), model.exact_until, model.frames.size(), model.blocks.size(),
                epoch.blocks.size(), epoch.busy.size());
    for (const ModelFrame &f : model.failed) std::printf("  model detection nd %ld found no boundary\n", f.nd);
    for (const ModelFrame &f : model.frames)
      std::printf("  model frame nd %ld nc %ld F %ld M %d q %d last %ld probe %d\n", f.nd, f.nc, f.frame_start,
                  f.periods, f.q, f.frame_last, f.probe_pass);
    for (const Block &b : epoch.blocks)
      std::printf("  rtl block %s at %ld cycles %ld agree %d\n", describe(b).c_str(), b.start_sample, b.end_cycle - b.start_cycle,
                  b.kind == kKindProbe ? probe_agree(b.re) : -1);
    for (const Block &b : model.blocks)
      std::printf("  model block %s agree %d first %d\n", describe(b).c_str(), b.kind == kKindProbe ? probe_agree(b.re) : -1, b.re[0]);
    for (long n = 1; n < long(epoch.gain.size()); ++n)
      if (epoch.gain[n] != epoch.gain[n - 1] || model.gain[n] != model.gain[n - 1])
        std::printf("  gain at %ld: rtl %d model %d\n", n, epoch.gain[n], model.gain[n]);
    for (const auto &r : epoch.busy) std::printf("  busy %ld..%ld\n", r.first, r.second);
    std::printf("  ppdu rx start %ld\n", s.ppdu_starts[0] + s.channel.latency);
  }
  compare_with_model(bench, epoch, model, blocks_checked);
  check_frozen(bench, epoch, model);
  bench.check(!model.frames.empty() || !model.lost.empty(), "no frame detected");
  const size_t first_ppdu = scenario_name == "reset" ? 1 : 0;
  const long epoch_base = epoch.first_rx;
  for (size_t f = 0; f < model.frames.size(); ++f) {
    const ModelFrame &frame = model.frames[f];
    const double ppm = s.channel.clock_offset_ppm * 1e-6;
    const double true_start = (double(s.ppdu_starts[first_ppdu + f] + s.channel.latency)) / (1.0 + ppm);
    // In the reset scenario the sample count restarts, so convert by the samples before the epoch.
    const double expected = true_start - 32.0 - double(epoch_base);
    const double error = double(frame.frame_start) - expected;
    const double tolerance =
        (scenario_name == "impulse" || s.channel.taps.size() > 1 || snr_db < 30.0) ? 40.0 : 24.0;
    if (std::fabs(error) > tolerance) {
      bench.fail("frame " + std::to_string(f) + " starts at " + std::to_string(frame.frame_start) + ", " +
                 std::to_string(error) + " samples from the true start less 32 (tolerance " +
                 std::to_string(tolerance) + ")");
    }
    detail += " F_err" + std::to_string(f) + "=" + std::to_string(int(std::lround(error))) + " M" +
              std::to_string(f) + "=" + std::to_string(frame.periods);
  }
  bench.check(model.frames.size() + model.lost.size() == plans.size(), "frames detected: " + std::to_string(model.frames.size()) +
                                                       " of " + std::to_string(plans.size()));
  bench.check(epoch.sco.size() == model.frames.size(), "one clock-offset estimate per frame");
  for (size_t f = 0; f < model.frames.size(); ++f) {
    bench.check(epoch.sco[f] == model.frames[f].q, "sco_q " + std::to_string(epoch.sco[f]) + ", model " +
                                                       std::to_string(model.frames[f].q));
  }
  if (scenario_name == "impulse" && burst_case == 0) {
    int erased = 0;
    for (const Block &b : epoch.blocks) {
      if (b.kind == kKindSound || b.kind == kKindPayload) {
        bench.check(b.erased == (b.sym_idx == 0), "erasure on payload symbol " + std::to_string(b.sym_idx) +
                                                      " is " + std::to_string(b.erased));
        erased += b.erased;
      }
      if (b.kind == kKindFc) bench.check(!b.erased, "the FC window is marked erased");
    }
    detail += " erased=" + std::to_string(erased);
  }
  if (scenario_name == "impulse" && burst_case > 0 && !model.lost.empty()) {
    // A frame whose averaged periods all hold the burst is lost: carrier sense
    // drops and no block of it reaches the FFT.
    bench.check(model.frames.empty() && epoch.blocks.empty(), "blocks of a frame whose averaged periods all hold the burst");
    bench.check(!epoch.busy.empty() && epoch.busy[0].second < long(epoch.x.size()), "carrier sense held after the loss");
    detail += " lost=1";
  }
  if (scenario_name == "impulse" && burst_case > 0 && model.lost.empty()) {
    // The frame is received, and its preamble block is the mean of the averaged
    // periods that touch no 64-sample block with a burst sample.
    bench.check(model.frames.size() == 1, "frames under the burst: " + std::to_string(model.frames.size()));
    const ModelFrame &frame = model.frames[0];
    const long first = frame.frame_start + 3584 - 512L * frame.periods;
    auto marked = [&](long n) {
      long long power = 0;
      for (long k = std::max(0L, n - 15); k <= n; ++k) power += 1LL * epoch.x[k] * epoch.x[k];
      return power >= kImpulseThreshold;
    };
    std::vector<int> clean;
    for (int p = 0; p < frame.periods; ++p) {
      bool hit = false;
      for (long n = (first + 512L * p) / 64 * 64; n < (first + 512L * p + 511) / 64 * 64 + 64; ++n) hit = hit || marked(n);
      if (!hit) clean.push_back(p);
    }
    const Block *preamble = nullptr;
    for (const Block &b : epoch.blocks) {
      if (b.kind == kKindPreamble && preamble == nullptr) preamble = &b;
    }
    bench.check(preamble != nullptr && !clean.empty(), "no preamble block, or every averaged period hit");
    int worst = 0;
    for (int t = 0; t < 4096; ++t) {
      const long i = (t + s.fc_gi + 264) % 512;
      double sum = 0;
      for (int p : clean) sum += epoch.x[first + 512L * p + i];
      const double expected = 16.0 * sum / double(clean.size());
      worst = std::max(worst, int(std::lround(std::fabs(preamble->re[t] - expected))));
    }
    bench.check(worst <= 1, "the preamble block is " + std::to_string(worst) +
                                " LSBs from the mean of the periods without the burst");
    const int hit_periods = frame.periods - int(clean.size());
    detail += " M=" + std::to_string(frame.periods) + " hit=" + std::to_string(hit_periods);
  }
  if (scenario_name == "reference") {
    bench.check(epoch.period_ops.size() == s.period_program.size(),
                "reference program: " + std::to_string(epoch.period_ops.size()) + " of " +
                    std::to_string(s.period_program.size()) + " port operations before the first PPDU");
    bench.check(model.frames.size() == 2, "frames received with the new reference: " +
                                               std::to_string(model.frames.size()));
    detail += " notched_reference" + swap_note;
    for (const PeriodOp &op : epoch.period_ops) {
      if (op.swap) detail += " swap_sample=" + std::to_string(op.sample);
    }
  }
  if (scenario_name == "late") {
    bench.check(epoch.drop_ids.size() == 1, "frame_drop pulsed " + std::to_string(epoch.drop_ids.size()) +
                                                " times for one frame without information");
    detail += " dropped=" + std::to_string(epoch.drop_ids.size());
  }
  if (scenario_name == "sco") {
    const double q_true = -s.channel.clock_offset_ppm * 1e-6 * 16777216.0;
    const int q = model.frames[0].q;
    const double q_error = double(q) - q_true;
    bench.check(std::fabs(q_error) <= 0.2 * std::fabs(q_true), "clock-offset estimate " + std::to_string(q) +
                                                                  ", true " + std::to_string(q_true));
    // Each window's slip, its sample_offset less the shift of its GI, against the drift
    // of the true clock offset. The estimate's own error bounds the difference.
    int last_slip = 0;
    int last_offset = 0;
    int windows = 0;
    for (const Block &b : epoch.blocks) {
      if (b.kind != kKindFc && b.kind != kKindSound && b.kind != kKindPayload) continue;
      const int shift = b.gi < kUntaperedGi ? (kUntaperedGi - b.gi) / 2 : 0;
      const long distance = b.kind == kKindFc ? 4872L + s.fc_gi
                                              : 4872L + s.fc_gi + long(b.sym_idx + 1) * (4096 + b.gi);
      const double drift = q_true * double(distance) / 16777216.0;
      const double bound = std::fabs(q_error) * double(distance) / 16777216.0 + 1.0;
      const int slip = b.offset - shift;
      bench.check(std::fabs(slip - drift) <= bound, "window " + describe(b) + " slips " + std::to_string(slip) +
                                                        " samples, true drift " + std::to_string(drift));
      last_slip = slip;
      last_offset = b.offset;
      ++windows;
    }
    bench.check(windows == 1 + s.plans[0].sym_count, "windows read: " + std::to_string(windows));
    bench.check(std::abs(last_slip) >= 2, "the frame ends with a slip of " + std::to_string(last_slip) +
                                              ", fewer than two");
    detail += " q=" + std::to_string(q) + " q_true=" + std::to_string(int(q_true)) +
              " last_slip=" + std::to_string(last_slip) + " last_offset=" + std::to_string(last_offset);
  }
  // Cycles from frame_end to the last payload sample entering the FFT, frame by frame
  long tail = -1000000;
  {
    std::vector<long> last_ends;
    for (const Block &b : epoch.blocks)
      if (b.last && (b.kind == kKindSound || b.kind == kKindPayload)) last_ends.push_back(b.end_cycle);
    for (size_t f = 0; f < epoch.frame_end_cycles.size() && f < last_ends.size(); ++f)
      tail = std::max(tail, last_ends[f] - epoch.frame_end_cycles[f]);
  }
  detail += " tail=" + std::to_string(tail);
  bench.pass("blocks=" + std::to_string(blocks_checked) + detail + " model_stop=\"" + model.stop_reason + "\"");
}
