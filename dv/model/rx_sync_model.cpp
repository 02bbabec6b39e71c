#include <algorithm>
#include <array>
#include <cmath>
#include <cstdlib>
#include <string>

#include "nks_model_sync.h"
#include "nks_sync_detaper_table.h"
#include "nks_sync_interp_table.h"
#include "tx_internal.h"

namespace nks::sync {

namespace {

constexpr int kBufferDepth = 8192;
constexpr int kAgcBlock = 512;
constexpr int kAgcSettle = 16;
constexpr int kAgcTarget = 50;
constexpr int kAgcHold = 528;
constexpr int kAgcAlign = 3;  // samples from nd to the first block after detection
constexpr int64_t kDetectFloor = 65536;
constexpr int kProbeFloor = 16;  // least usable probe carriers
constexpr int64_t kDetectRatio = 32;
constexpr int kPeakSpan = 512;
constexpr int kPeakLead = 8;  // samples by which the search passes its peak
constexpr int kBoundaryPeriods = 10;
constexpr int kWeakLimit = 2;
constexpr int kBusyDelay = 4;  // samples from nd to the first with carrier sense
// 16 / K in units of 2^-12 for K kept periods
constexpr int64_t kReciprocal[4] = {65536, 32768, 21845, 16384};
constexpr int kTimingOffset = 4895;
constexpr int64_t kImpulseThreshold = int64_t(3) << 23;
constexpr int kImpulseBlock = 64;
constexpr int kInfoLimit = 10240;
constexpr int kTailHold = 2048;
constexpr int kResumeDelay = 8;

int sign(int64_t v) { return v > 0 ? 1 : v < 0 ? -1 : 0; }

// The window's sample_offset: the slip of drift D plus the window shift of its guard interval.
int window_offset(int64_t drift, int gi) {
  return int(saturate(((drift + (int64_t(1) << 23)) >> 24) + window_shift(gi), kSampleOffsetBits));
}

}  // namespace

// HELPERS

int window_shift(int gi) { return gi < 744 ? (744 - gi) / 2 : 0; }

int agc_level(int64_t power) {
  if (power < 2) return 0;
  int b = 62;
  while (!((power >> b) & 1)) --b;
  return 2 * b + int((power >> (b - 1)) & 1);
}

SyncpKeep syncp_keep(const CarrierMask &mask) {
  SyncpKeep keep;
  for (int m = kFirstSyncpM; m <= kLastSyncpM; ++m) keep[size_t(m - kFirstSyncpM)] = syncp_carrier_kept(mask, m);
  return keep;
}

int syncp_kept(const SyncpKeep &keep) {
  int count = 0;
  for (uint8_t kept : keep) count += kept ? 1 : 0;
  return count;
}

int probe_usable(const SyncpKeep &keep) {
  int count = 0;
  for (int m = 12; m <= 153; ++m) count += keep[size_t(m - 10)] && keep[size_t(m - 11)] && keep[size_t(m - 12)] ? 1 : 0;
  return count;
}

int syncp_level(const CarrierMask &mask) {
  constexpr int kLevelMax = 15;  // SYNCP_LEVEL_W bits
  const int used = int(used_carriers(mask).size());
  const int kept = syncp_kept(syncp_keep(mask));
  return std::min(kLevelMax, std::max(0, agc_level(used) - agc_level(8 * kept) - 1));
}

ProbeCount probe_agreeing(const std::vector<Cint> &bins, const SyncpKeep &keep) {
  std::array<Cint, 154> y{};
  for (int m = 10; m <= 153; ++m) {
    const Cint v = bins[8 * m];
    const int64_t largest = std::max(std::llabs(v.re), std::llabs(v.im));
    int length = 0;
    while (length < 63 && (largest >> length) != 0) ++length;
    const int shift = std::max(0, length - 5);
    y[m] = {v.re >> shift, v.im >> shift};
  }
  auto times_conj = [](Cint p, Cint q) {
    return Cint{p.re * q.re + p.im * q.im, p.im * q.re - p.re * q.im};
  };
  auto kept = [&](int m) { return keep[size_t(m - 10)] != 0; };
  std::array<Cint, 154> a{};
  ProbeCount count;
  for (int m = 11; m <= 153; ++m) {
    a[m] = times_conj(y[m], y[m - 1]);
    if (m < 12) continue;
    // Only a product of three kept carriers counts
    if (!kept(m) || !kept(m - 1) || !kept(m - 2)) continue;
    ++count.usable;
    const Cint b = times_conj(a[m], a[m - 1]);
    const int t = (reference_phase(8 * m) - 2 * reference_phase(8 * m - 8) + reference_phase(8 * m - 16) + 16) & 7;
    const int64_t r = b.re;
    const int64_t i = b.im;
    const int64_t turned[8] = {r, r + i, i, i - r, -r, -r - i, -i, r - i};
    count.agreeing += turned[t] > 0 ? 1 : 0;
  }
  return count;
}

bool probe_passes(const ProbeCount &count) {
  const int g = count.agreeing;
  const int u = count.usable;
  return u >= kProbeFloor && 4 * g >= 3 * u && 3 * g >= 2 * u + 16;
}

int clock_offset(const std::vector<int32_t> &x, long s0, int periods, unsigned keep) {
  if (periods < 2) return 0;
  auto at = [&](int i, int p) { return int64_t(x[s0 + 512 * p + i]); };
  int64_t num = 0;
  int64_t den = 0;
  for (int p = 1; p < periods; ++p) {
    if (!((keep >> p) & 1) || !((keep >> (p - 1)) & 1)) continue;
    for (int i = 1; i <= 510; ++i) {
      const int64_t g = at(i + 1, p - 1) - at(i - 1, p - 1);
      num += (at(i, p) - at(i, p - 1)) * g;
      den += g * g;
    }
  }
  if (den == 0) return 0;
  const int64_t scaled = den + (den >> 2) + (den >> 3) + (den >> 5);
  int64_t magnitude = (std::llabs(num) << 16) / scaled;
  // Beyond 200 ppm the estimate comes from an interferer
  if (magnitude > 3355) return 0;
  return int(-sign(num) * magnitude);
}

InterpPosition interp_position(int q, int distance) {
  const int64_t advance = int64_t(q) * distance;
  const int64_t position = (advance + (int64_t(1) << 15)) >> 16;
  return {int(position >> 8), int(position & 255)};
}

// The read range covers the taps of every q and shift, whole parts -5 to 4.
long window_first(long start) { return start - 8; }

long window_last(long start) { return start + kFftSize - 1 + 8; }

void interpolate_taps(int phase, const int64_t (&taps)[kInterpTaps], int32_t &re, int32_t &im) {
  // Phase p is phase 256 - p with the taps reversed and conjugated.
  const bool mirrored = phase >= kInterpStored;
  const int row = mirrored ? kInterpPhases - phase : phase;
  int64_t sum_re = 0;
  int64_t sum_im = 0;
  for (int i = 0; i < kInterpTaps; ++i) {
    const int16_t *c = kInterpCoef[row][mirrored ? kInterpTaps - 1 - i : i];
    sum_re += taps[i] * c[0];
    sum_im += taps[i] * (mirrored ? -c[1] : c[1]);
  }
  re = int32_t(saturate((sum_re + (int64_t(1) << (kInterpScaleBits - 1))) >> kInterpScaleBits, 16));
  im = int32_t(saturate((sum_im + (int64_t(1) << (kInterpScaleBits - 1))) >> kInterpScaleBits, 16));
}

void interpolate_window(const std::vector<int32_t> &x, long start, int q, int shift, std::vector<int32_t> &re,
                        std::vector<int32_t> &im) {
  re.assign(kFftSize, 0);
  im.assign(kFftSize, 0);
  for (int t = 0; t < kFftSize; ++t) {
    const InterpPosition at = interp_position(q, t - 2048 + shift);
    int64_t taps[kInterpTaps];
    for (int i = 0; i < kInterpTaps; ++i) taps[i] = int64_t(x.at(size_t(start + t + at.whole + kInterpFirstTap + i))) * 16;
    interpolate_taps(at.phase, taps, re[size_t(t)], im[size_t(t)]);
  }
}

void interpolate_window_exact(const std::vector<int32_t> &x, long start, int q, int shift, int reach,
                              std::vector<int32_t> &re, std::vector<int32_t> &im) {
  constexpr double kBeta = 7.0;
  auto bessel_i0 = [](double v) {
    double sum = 1.0;
    double term = 1.0;
    for (int k = 1; k < 60; ++k) {
      term *= (v / (2.0 * k)) * (v / (2.0 * k));
      sum += term;
    }
    return sum;
  };
  const double norm = bessel_i0(kBeta);
  re.assign(kFftSize, 0);
  im.assign(kFftSize, 0);
  for (int t = 0; t < kFftSize; ++t) {
    const double position = double(start + t) + double(t - 2048 + shift) * double(q) / 16777216.0;
    const long base = long(std::floor(position));
    const double fraction = position - double(base);
    double sum = 0;
    for (int k = -reach + 1; k <= reach; ++k) {
      const double offset = double(k) - fraction;
      const double sinc = std::fabs(offset) < 1e-12 ? 1.0 : std::sin(M_PI * offset) / (M_PI * offset);
      const double r = offset / reach;
      const double window = std::fabs(r) >= 1.0 ? 0.0 : bessel_i0(kBeta * std::sqrt(1.0 - r * r)) / norm;
      sum += sinc * window * double(x.at(size_t(base + k)));
    }
    re[size_t(t)] = int32_t(saturate(std::llround(16.0 * sum), 16));
  }
}

void detaper_window(int gi, std::vector<int32_t> &re, std::vector<int32_t> &im) {
  if (gi >= 744) return;
  if (gi < 556) model_fail("sync", "guard interval below 556");
  const int start = (gi + kRampTail) / 2;
  const int extended = kFftSize + gi + kRampTail;
  for (int t = 0; t < kFftSize; ++t) {
    const int e = start + t;
    const int ramp = e < kRolloff ? e : e >= extended - kRolloff ? extended - 1 - e : -1;
    if (ramp < 0) continue;
    const int64_t factor = kDetaperFactor[ramp - kDetaperFirst];
    const int64_t half = int64_t(1) << (kDetaperScaleBits - 1);
    re[size_t(t)] = int32_t(saturate((re[size_t(t)] * factor + half) >> kDetaperScaleBits, 16));
    im[size_t(t)] = int32_t(saturate((im[size_t(t)] * factor + half) >> kDetaperScaleBits, 16));
  }
}

void interpolate_period(const std::vector<int32_t> &period, int rotation, int q, std::vector<int32_t> &re,
                        std::vector<int32_t> &im) {
  re.assign(kFftSize, 0);
  im.assign(kFftSize, 0);
  for (int t = 0; t < kFftSize; ++t) {
    const int j = (t + rotation) % 512;
    const InterpPosition at = interp_position(q, j - 256);
    int64_t taps[kInterpTaps];
    for (int i = 0; i < kInterpTaps; ++i) taps[i] = period[size_t((j + at.whole + kInterpFirstTap + i + 1024) % 512)];
    interpolate_taps(at.phase, taps, re[size_t(t)], im[size_t(t)]);
  }
}

// UNIT MODEL

Synchronizer::Synchronizer(const SyncConfig &config) : config_(config) { reset(); }

void Synchronizer::reset() {
  gains.clear();
  detections.clear();
  blocks.clear();
  frames.clear();
  prs_detects.clear();
  ends.clear();
  drops.clear();
  busy_spans.clear();
  failures.clear();
  searches.clear();
  x_.clear();
  blank_.clear();
  impulse_block_.clear();
  short_power_ = 0;
  gain_ = 32;
  frame_id_ = 0;
  busy_ = false;
  const std::vector<int32_t> r = syncp_table();
  for (int k = 0; k < 512; ++k) reference_[k] = r[k] < 0 ? -1 : 1;
  shadow_ = reference_;
  probe_keep_ = all_syncp_kept();
  level_ = 0;
  start_search(0);
}

void Synchronizer::period_write(bool active, int addr, int value) {
  std::array<int, 512> &copy = active ? reference_ : shadow_;
  copy[addr & 511] = value < 0 ? -1 : 1;
}

void Synchronizer::mask_swap() {
  std::swap(reference_, shadow_);
  probe_keep_ = staged_keep_;
  level_ = staged_level_;
}

void Synchronizer::set_staged_mask(const CarrierMask &mask) { staged_keep_ = syncp_keep(mask); }

int Synchronizer::gain_at(long n) const {
  int value = 32;
  for (const GainStep &step : gains) {
    if (step.sample <= n) value = step.gain;
  }
  return value;
}

void Synchronizer::start_search(long n0) {
  state_ = State::search;
  searches.push_back(n0);
  n0_ = n0;
  agc_start_ = n0;
  agc_power_ = 0;
  agc_count_ = 0;
  ng_ = n0 - kAgcSettle;
  frozen_ = false;
  e2_ = 0;
  x_corr_ = 0;
  period_.clear();
}

int Synchronizer::y(long k) const {
  if (k < n0_ || k < 0 || blank_[k]) return 0;
  return x_[k];
}

void Synchronizer::sample(int x, bool prs_slot) {
  if (x < -2048 || x > 2047) model_fail("sync", "ADC samples are 12 bits");
  const long n = long(x_.size());
  x_.push_back(x);
  if (state_ == State::leaving && n == resume_) {
    drop_busy(n);
    start_search(n);
  }

  // IMPULSE MARKS
  short_power_ += int64_t(x) * x;
  if (n >= 16) short_power_ -= int64_t(x_[n - 16]) * x_[n - 16];
  const bool mark = frozen_ && short_power_ >= kImpulseThreshold;
  blank_.push_back(mark ? 1 : 0);
  // The block flags take every mark, frozen gain or not.
  if (impulse_block_.size() <= size_t(n / kImpulseBlock)) impulse_block_.push_back(0);
  impulse_block_[n / kImpulseBlock] |= short_power_ >= kImpulseThreshold ? 1 : 0;

  switch (state_) {
    case State::search:
      run_agc(n, prs_slot);
      run_correlator(n);
      detect(n, prs_slot);
      break;
    case State::detected:
      if (prs_ && n == nd_ + 512) {
        Detection &last = detections.back();
        const ProbeCount count = probe(nd_, n);
        last.agreeing = count.agreeing;
        last.usable = count.usable;
        last.passed = probe_passed_ = probe_passes(count);
      }
      if (!frozen_) run_agc(n, prs_slot);
      if (!boundary_found_ && !boundary_failed_) {
        run_correlator(n);
        boundary(n);
      }
      decide(n);
      break;
    case State::leaving:
      if (!frozen_) run_agc(n, prs_slot);
      break;
    case State::frame:
      frame_step(n);
      break;
  }
}

void Synchronizer::run_agc(long n, bool prs_slot) {
  // After detection the block in progress is dropped, unless a gain change is settling
  const bool detected = state_ == State::detected || state_ == State::leaving;
  const bool after_align = detected && n >= nd_ + kAgcAlign;
  if (detected && n == nd_ + kAgcAlign && n >= agc_start_) {
    agc_start_ = n;
    agc_power_ = 0;
    agc_count_ = 0;
  }
  if (n < agc_start_ || prs_slot) return;
  agc_power_ += int64_t(x_[n]) * x_[n];
  if (++agc_count_ < kAgcBlock) return;

  const int d = kAgcTarget - level_ - agc_level(agc_power_);
  agc_power_ = 0;
  agc_count_ = 0;
  // After detection the gain only comes down
  if (d >= -1 && (d <= 1 || after_align)) {
    agc_start_ = n + 1;
    if (after_align) {
      frozen_ = true;
      frozen_at_ = n;
    }
    return;
  }
  const int step = d < -4 && !after_align ? 3 * d : (3 * d) >> 1;
  gain_ = std::min(63, std::max(0, gain_ + step));
  gains.push_back({n + 2, gain_});
  ng_ = n;
  agc_start_ = n + kAgcSettle + 1;
}

void Synchronizer::run_correlator(long n) {
  const int64_t y0 = y(n);
  const int64_t y2 = y(n - 1024);
  e2_ += y0 * y0 - y2 * y2;
  int64_t p = 0;
  for (int k = 0; k < 512; ++k) p += int64_t(y(n - 511 + k)) * reference_[k];
  period_.push_back(p);
  const size_t count = period_.size();
  x_corr_ = p + (count > 512 ? period_[count - 513] : 0);
}

bool Synchronizer::strong() const { return x_corr_ * x_corr_ >= kDetectRatio * e2_ && e2_ >= kDetectFloor; }

int64_t Synchronizer::correlation(long m) const {
  const long i = m - n0_;
  if (i < 0 || size_t(i) >= period_.size()) model_fail("sync", "X asked for outside the search");
  return period_[size_t(i)] + (i >= 512 ? period_[size_t(i - 512)] : 0);
}

void Synchronizer::detect(long n, bool prs_slot) {
  if (!preamble_ready_) return;
  if (x_corr_ <= 0 || !strong() || ng_ > n - kAgcHold || n < n0_ + 1535) return;
  state_ = State::detected;
  nd_ = n;
  prs_ = prs_slot;
  fc_gi_ = config_.fc_gi;

  peak_ = n;
  peak_value_ = x_corr_;
  peak_done_ = false;
  weak_ = 0;
  boundary_found_ = false;
  boundary_failed_ = false;
  // Only a PRS is probed. A preamble raises carrier sense at once.
  probe_known_ = !prs_slot;
  probe_passed_ = !prs_slot;
  detections.push_back({n, prs_slot, 0, 0, !prs_slot});
  if (!prs_slot) {
    busy_ = true;
    busy_spans.push_back({n + kBusyDelay, -1});
  }
}

ProbeCount Synchronizer::probe(long nd, long n) {
  FftInput block;
  block.token.kind = chest::SymKind::prs;
  block.token.frame_id = frame_id_;
  block.token.gi = fc_gi_;
  block.ready = n;
  block.re.resize(kFftSize);
  block.im.assign(kFftSize, 0);
  FftBlock in{std::vector<Cint>(kFftSize), std::vector<uint8_t>(kFftSize), -4};
  for (int t = 0; t < kFftSize; ++t) {
    block.re[t] = y(nd + 1 + (t % 512)) * 16;
    in.x[t] = {block.re[t], 0};
  }
  blocks.push_back(block);

  return probe_agreeing(fft(in).x, probe_keep_);
}

void Synchronizer::boundary(long n) {
  // The period phase is the largest X from nd, the earlier on a tie. The
  // search takes the period from nd and goes on until it has passed its peak
  // by PEAK_LEAD samples.
  if (!peak_done_) {
    if (x_corr_ > peak_value_) {
      peak_ = n;
      peak_value_ = x_corr_;
    }
    peak_done_ = n >= nd_ + kPeakSpan - 1 && n >= peak_ + kPeakLead;
    return;
  }
  if ((n - peak_) % 512 != 0) return;
  if (strong() && x_corr_ < 0) {
    nc_ = n;
    boundary_found_ = true;
    boundary_frozen_ = frozen_;
    return;
  }
  weak_ = strong() ? 0 : weak_ + 1;
  if (weak_ >= kWeakLimit || n - peak_ >= 512L * kBoundaryPeriods) boundary_failed_ = true;
}

// The AGC runs on until n0, and carrier sense stays up until then.
void Synchronizer::fail(long n, FailCause cause) {
  state_ = State::leaving;
  resume_ = n + kResumeDelay;
  failures.push_back({n, resume_, cause});
}

void Synchronizer::drop_busy(long n) {
  if (busy_ && !busy_spans.empty() && busy_spans.back().to < 0) busy_spans.back().to = n;
  busy_ = false;
}

void Synchronizer::decide(long n) {
  if (!probe_known_) {
    if (n < nd_ + config_.probe_samples - 1) return;
    probe_known_ = true;
    if (prs_) {
      if (probe_passed_) prs_detects.push_back(nd_);
      start_search(n + 1);
      return;
    }
    if (!probe_passed_) {
      start_search(n + 1);
      return;
    }
    busy_ = true;
    busy_spans.push_back({n + 1, -1});
  }
  if (boundary_failed_) {
    fail(n, FailCause::boundary);
    return;
  }
  if (boundary_found_) {
    if (!boundary_frozen_) {
      fail(n, FailCause::gain);
      return;
    }
    establish(n);
  }
}

void Synchronizer::establish(long n) {
  const long f = nc_ - kTimingOffset;
  int periods;
  if (ng_ + kAgcSettle <= f + 1536) {
    periods = 4;
  } else if (ng_ + kAgcSettle <= f + 2560) {
    periods = 2;
  } else if (ng_ + kAgcSettle <= f + 3072) {
    periods = 1;
  } else {
    fail(n, FailCause::gain);
    return;
  }
  const long s0 = f + 3584 - 512 * periods;
  if (s0 < 0 || s0 <= n - kBufferDepth) model_fail("sync", "averaged periods no longer held");

  // A period with an impulse mark in any 64-sample block it touches is left out.
  unsigned keep = 0;
  int kept = 0;
  for (int p = 0; p < periods; ++p) {
    bool hit = false;
    for (long b = (s0 + 512 * p) / kImpulseBlock; b <= (s0 + 512 * p + 511) / kImpulseBlock; ++b) {
      hit |= impulse_block_[b] != 0;
    }
    if (!hit) {
      keep |= 1u << p;
      ++kept;
    }
  }
  if (kept == 0) {
    fail(n, FailCause::impulse);
    return;
  }

  current_id_ = frame_id_;
  frame_id_ = (frame_id_ + 1) & 0xff;
  f_ = f;
  q_ = clock_offset(x_, s0, periods, keep);
  frames.push_back({current_id_, nd_, peak_, nc_, f, periods, int(keep), q_, frozen_at_});

  FftInput block;
  block.token.frame_id = current_id_;
  block.token.kind = chest::SymKind::preamble;
  block.token.gi = fc_gi_;
  block.ready = n;
  const int64_t reciprocal = kReciprocal[kept - 1];
  std::vector<int32_t> mean(512);
  for (int i = 0; i < 512; ++i) {
    int64_t sum = 0;
    for (int p = 0; p < periods; ++p) sum += ((keep >> p) & 1) ? x_[s0 + 512 * p + i] : 0;
    mean[size_t(i)] = int32_t((sum * reciprocal + 2048) >> 12);
  }
  interpolate_period(mean, fc_gi_ + 264, config_.interpolate ? q_ : 0, block.re, block.im);
  blocks.push_back(block);

  state_ = State::frame;
  wait_ = Wait::preamble_done;
  fc_sent_ = false;
  info_seen_ = false;
  drift_ = int64_t(q_) * (4872 + fc_gi_);
  fc_offset_ = window_offset(drift_, fc_gi_);
  info_deadline_ = f + 5120 + fc_gi_ - 248 + kInfoLimit;
  next_symbol_ = 0;
  sym_count_ = 0;
}

FftInput Synchronizer::window(long start, const chest::SymToken &token, long n) const {
  const int q = config_.interpolate ? q_ : 0;
  const long first = window_first(start);
  const long last = window_last(start);
  if (first <= n - kBufferDepth || first < 0) model_fail("sync", "window overwritten before its read");
  FftInput block;
  block.token = token;
  block.start = start;
  block.ready = n;
  if (config_.exact_reach > 0) {
    interpolate_window_exact(x_, start, q, window_shift(token.gi), config_.exact_reach, block.re, block.im);
  } else {
    interpolate_window(x_, start, q, window_shift(token.gi), block.re, block.im);
  }
  if (config_.detaper) detaper_window(token.gi, block.re, block.im);
  bool erased = false;
  for (long b = first / kImpulseBlock; b <= last / kImpulseBlock; ++b) erased |= impulse_block_[b] != 0;
  block.token.erased = erased;
  return block;
}

bool Synchronizer::window_complete(long start, long n) const {
  const long last = window_last(start) + config_.exact_reach;
  return n >= last && n >= (last / kImpulseBlock) * kImpulseBlock + kImpulseBlock - 1;
}

void Synchronizer::frame_step(long n) {
  auto complete = [&](long start) { return window_complete(start, n); };

  if (!fc_sent_) {
    const long start = f_ + 5120 + fc_gi_ - 248 + fc_offset_;
    if (!complete(start)) return;
    chest::SymToken token;
    token.frame_id = current_id_;
    token.kind = chest::SymKind::fc;
    token.gi = fc_gi_;
    token.sample_offset = fc_offset_;
    blocks.push_back(window(start, token, n));
    fc_sent_ = true;
    wait_ = Wait::info;
    last_slip_ = fc_offset_ - window_shift(fc_gi_);
  }

  if (wait_ == Wait::info) {
    if (!info_seen_) {
      if (n >= info_deadline_) {
        drops.push_back({current_id_, n});
        drop_busy(n + 1);
        start_search(n + 1);
      }
      return;
    }
    wait_ = Wait::payload;
  }

  if (wait_ == Wait::payload) {
    while (next_symbol_ < sym_count_) {
      const int64_t drift = drift_ + int64_t(q_) * (4096 + gi_);
      const int offset = window_offset(drift, gi_);
      const long start = f_ + 5120 + 4096 + fc_gi_ + long(next_symbol_) * (4096 + gi_) + gi_ - 248 + offset;
      if (!complete(start)) return;
      chest::SymToken token;
      token.frame_id = current_id_;
      token.kind = frame_type_ == int(FrameType::sound) ? chest::SymKind::sound : chest::SymKind::payload;
      token.sym_idx = next_symbol_;
      token.map_slot = map_slot_;
      token.robo = robo_;
      token.band = band_;
      token.gi = gi_;
      token.last = next_symbol_ == sym_count_ - 1;
      token.sample_offset = offset;
      blocks.push_back(window(start, token, n));
      drift_ = drift;
      last_slip_ = offset - window_shift(gi_);
      ++next_symbol_;
    }
    last_sample_ = f_ + 5120 + (4096 + fc_gi_) + long(sym_count_) * (4096 + gi_) + 247 + last_slip_;
    ends.push_back({current_id_, last_sample_});
    wait_ = Wait::tail;
  }

  if (wait_ == Wait::tail) {
    if (busy_ && n >= last_sample_) drop_busy(std::max(n, last_sample_) + 1);
    if (n >= last_sample_ + kTailHold) start_search(n + 1);
  }
}

void Synchronizer::frame_info(int frame_id, int frame_type, bool fc_fail, int sym_count, int gi,
                              int map_slot, Robo robo, Band band, long resume) {
  if (state_ != State::frame || info_seen_ || (frame_id & 0xff) != current_id_) return;
  if (fc_sent_ && wait_ != Wait::info) return;
  const long n0 = std::max(resume, next_sample());
  // Carrier sense stays up until n0, as after a failure.
  auto leave = [&]() {
    if (n0 == next_sample()) {
      drop_busy(n0);
      start_search(n0);
    } else {
      state_ = State::leaving;
      resume_ = n0;
    }
  };
  if (fc_fail) {
    leave();
    return;
  }
  // A SACK whose info comes after the tail hold ends the frame at once and
  // restarts the search as a failed FC does.
  const long last = f_ + 5120 + (4096 + fc_gi_) + 247 + last_slip_;
  if (fc_sent_ && sym_count == 0 && n0 > last + kTailHold) {
    ends.push_back({current_id_, last});
    leave();
    return;
  }
  info_seen_ = true;
  frame_type_ = frame_type;
  sym_count_ = sym_count;
  gi_ = gi;
  map_slot_ = map_slot;
  robo_ = robo;
  band_ = band;
}

}  // namespace nks::sync
