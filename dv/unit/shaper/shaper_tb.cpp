#include <algorithm>
#include <array>
#include <cmath>
#include <deque>
#include <string>
#include <vector>

#include "Vnks_shaper_tb_top.h"
#include "nks_model.h"
#include "nks_tb.h"

namespace {

using nks::Cint;
using nks::FftBlock;

constexpr int kBins = 4096;
constexpr int kTransmitExponent = -7;

struct Symbol {
  FftBlock block;  // IFFT output, natural order
  int gi = 556;
  bool last = false;
  int frame_id = 0;
  int job = 0;
};

// Commit requests of the mask tests, placed relative to a job's command
enum class CommitAt { none, before_command, in_preamble, with_symbol_queued };

struct Job {
  bool prs = false;
  int frame_id = 0;
  std::vector<Symbol> symbols;  // FC symbol first
  uint64_t gap = 0;             // idle cycles before the command
  int late = -1;                // symbol whose input stalls past its start
  CommitAt commit = CommitAt::none;
  nks::CarrierMask mask;        // the mask of that commit
};

// -----------------------------------------------------------------------------
// EXPECTED VALUES FROM THE REFERENCE MODEL
// -----------------------------------------------------------------------------
std::vector<int32_t> expected_dac(const Job &job, const std::vector<int32_t> &period) {
  if (job.prs) return nks::shape_prs(period);
  std::vector<nks::ShapedSymbol> shaped;
  for (const Symbol &symbol : job.symbols) shaped.push_back({nks::body_levels(symbol.block), symbol.gi});
  return nks::shape_ppdu(shaped, period, job.late);
}

// Samples whose computation starts with a deadline strobe: S - 2560 of every
// symbol up to a late one, whose strobe still comes.
std::vector<int64_t> expected_deadlines(const Job &job) {
  std::vector<int64_t> samples;
  if (job.prs) return samples;
  int64_t start = nks::kPreambleLength;
  for (size_t s = 0; s < job.symbols.size(); ++s) {
    samples.push_back(start - 2560);
    if (int(s) == job.late) break;
    start += kBins + job.symbols[s].gi;
  }
  return samples;
}

// Cycles from the end of reset to preamble_ready, and from a build request to
// period_built, as the symbol chapter gives them
constexpr uint64_t kReadyCycles = 4614;
constexpr uint64_t kBuildCycles = 4615;

class ShaperBench {
 public:
  ShaperBench(int argc, char **argv) : bench_(argc, argv, 40000000), dut_(bench_.dut()) {
    for (int i = 1; i < argc; ++i) {
      const std::string arg = argv[i];
      if (arg.rfind("+mode=", 0) == 0) mode_ = arg.substr(6);
    }
  }

  void run() {
    if (mode_ != "ppdu" && mode_ != "reset" && mode_ != "mask" && mode_ != "late") bench_.fail("unknown mode " + mode_);
    clear_inputs();
    bench_.reset();
    after_reset();
    const int jobs = mode_ == "reset" ? 6 : mode_ == "mask" ? 12 : 9;
    for (int i = 0; i < jobs; ++i) jobs_.push_back(random_job(i));
    if (mode_ == "reset") reset_job_ = bench_.chance(0.5) ? 1 : 3;
    simulate();
    bench_.check(samples_checked_ > 0, "no sample was checked");
    if (mode_ == "reset") bench_.check(reset_done_, "reset was not applied");
    if (mode_ == "mask") {
      bench_.check(swaps_ >= 3, "fewer than three mask swaps");
      for (int at = 1; at <= 3; ++at)
        bench_.check(placements_done_[at] > 0, "no commit requested at placement " + std::to_string(at));
    }
    if (mode_ == "late") bench_.check(cuts_ > 0, "no PPDU was cut");
    bench_.pass("mode=" + mode_ + " jobs=" + std::to_string(jobs_done_) + " samples=" +
                std::to_string(samples_checked_) + " builds=" + std::to_string(builds_checked_) +
                " swaps=" + std::to_string(swaps_) + " cuts=" + std::to_string(cuts_));
  }

 private:
  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  FftBlock random_block() {
    FftBlock block;
    block.x.resize(kBins);
    block.sat.assign(kBins, 0);
    const double pick = double(bench_.uniform(0, 99));
    block.exponent = pick < 70 ? kTransmitExponent : int(bench_.uniform(0, 1)) ? -16 : int(bench_.uniform(-13, 0));
    const double sigma = std::array<double, 3>{4000.0, 1200.0, 9000.0}[bench_.uniform(0, 2)];
    std::normal_distribution<double> normal(0.0, sigma);
    for (Cint &value : block.x) {
      const double re = std::clamp(std::round(normal(bench_.rng())), -32768.0, 32767.0);
      const double im = std::clamp(std::round(normal(bench_.rng())), -32768.0, 32767.0);
      value = {int32_t(re), int32_t(im)};
    }
    if (bench_.chance(0.3)) block.x[bench_.uniform(0, kBins - 1)].re = bench_.chance(0.5) ? 32767 : -32768;
    // Full-scale constant bodies drive the overlap sums past the DAC range both ways
    if (pick < 8) {
      const int32_t level = pick < 4 ? -32768 : 32767;
      block.exponent = kTransmitExponent;
      for (Cint &value : block.x) value.re = level;
    }
    return block;
  }

  int random_gi() {
    switch (bench_.uniform(0, 4)) {
      case 0: return 556;
      case 1: return 756;
      case 2: return 4712;
      default: return int(bench_.uniform(556, 4712));
    }
  }

  // Notches of random width anywhere in the band, single SYNCP carriers, and
  // now and then every SYNCP carrier but a few.
  nks::CarrierMask random_mask() {
    nks::CarrierMask mask;
    mask.band = bench_.chance(0.5) ? nks::Band::mhz50 : nks::Band::mhz30;
    const int kind = int(bench_.uniform(0, 9));
    if (kind == 0) {
      for (int m = nks::kFirstSyncpM; m <= nks::kLastSyncpM; ++m) mask.notched[8 * m] = !bench_.chance(0.05);
      return mask;
    }
    const int notches = int(bench_.uniform(1, 6));
    for (int n = 0; n < notches; ++n) {
      const int first = int(bench_.uniform(74, 1228));
      const int width = int(bench_.uniform(1, 120));
      for (int k = first; k < std::min(first + width, nks::kCarriers); ++k) mask.notched[k] = 1;
    }
    for (int m = nks::kFirstSyncpM; m <= nks::kLastSyncpM; ++m) {
      if (bench_.chance(0.05)) mask.notched[8 * m] = 1;
    }
    return mask;
  }

  Job random_job(int index) {
    Job job;
    job.frame_id = (index * 29 + 3) & 0xff;
    job.gap = bench_.uniform(0, 3000);
    job.prs = index % 4 == 2;
    if (mode_ == "mask") {
      job.commit = CommitAt(1 + index % 3);
      job.mask = random_mask();
    }
    if (job.prs) return job;
    const int payload = int(bench_.uniform(0, 3));
    const int fc_gi = bench_.chance(0.6) ? 756 : random_gi();
    const int gi = random_gi();
    for (int s = 0; s <= payload; ++s) {
      Symbol symbol;
      symbol.block = random_block();
      symbol.gi = s == 0 ? fc_gi : gi;
      symbol.last = s == payload;
      symbol.frame_id = job.frame_id;
      symbol.job = index;
      job.symbols.push_back(symbol);
    }
    if (mode_ == "late" && index % 2 == 1) job.late = int(bench_.uniform(0, payload));
    return job;
  }

  // ---------------------------------------------------------------------------
  // PERIOD AND COMMITS
  // ---------------------------------------------------------------------------
  void after_reset() {
    active_copy_ = 0;
    active_mask_ = nks::CarrierMask{};
    active_period_ = nks::syncp_table();
    commit_pending_ = false;
    build_requested_ = false;
    reset_build_done_ = false;
    released_at_ = bench_.cycle();
    for (auto &copy : copies_) copy.assign(nks::kShortSymbol, 0x7fffffff);
    dut_.period_build = 0;
    dut_.mask_swap = 0;
    bench_.check(!dut_.preamble_ready, "preamble_ready high at the end of reset");
  }

  void set_mask_staged(const nks::CarrierMask &mask) {
    for (int w = 0; w < nks::kCarriers / 8 / 32; ++w) {
      uint32_t word = 0;
      for (int b = 0; b < 32; ++b) word |= uint32_t(mask.notched[8 * (32 * w + b)] & 1) << b;
      dut_.mask_staged[w] = word;
    }
  }

  void request_build(const Job &job, uint64_t n) {
    bench_.check(!commit_pending_, "a commit request while one is pending");
    staged_mask_ = job.mask;
    set_mask_staged(job.mask);
    dut_.period_build = 1;
    commit_pending_ = true;
    build_requested_ = true;
    requested_at_ = n;
    requested_after_ready_ = reset_build_done_;
    copies_[1 - active_copy_].assign(nks::kShortSymbol, 0x7fffffff);
    ++placements_done_[int(job.commit)];
  }

  // Writes to the synchronizer's port, and the ends of both kinds of build
  void watch_period(uint64_t n) {
    if (dut_.period_wr_valid) {
      const int copy = dut_.period_wr_active ? active_copy_ : 1 - active_copy_;
      bench_.check(dut_.period_wr_active == !reset_build_done_, "period write to the wrong copy");
      copies_[copy].at(dut_.period_wr_addr) = int16_t(dut_.period_wr_sample);
    }
    if (!reset_build_done_) {
      if (!dut_.preamble_ready) bench_.check(!dut_.cmd_ready, "cmd_ready before the reset build");
      if (dut_.preamble_ready) {
        reset_build_done_ = true;
        bench_.check(n - released_at_ == kReadyCycles,
                     "preamble_ready after " + std::to_string(n - released_at_) + " cycles");
        const std::vector<int32_t> model = nks::syncp_table();
        for (int i = 0; i < nks::kShortSymbol; ++i)
          if (copies_[active_copy_][i] != model[i])
            bench_.fail("reset build sample " + std::to_string(i) + " is " + std::to_string(copies_[active_copy_][i]) +
                        ", model " + std::to_string(model[i]));
        ++builds_checked_;
      }
    } else {
      bench_.check(dut_.preamble_ready, "preamble_ready fell");
    }
    if (build_requested_ && dut_.period_built && n > requested_at_) {
      build_requested_ = false;
      // A request during the reset build waits for it
      const uint64_t latency = n - requested_at_;
      if (requested_after_ready_)
        bench_.check(latency == kBuildCycles, "period_built after " + std::to_string(latency) + " cycles");
      else
        bench_.check(latency > kBuildCycles && latency <= kReadyCycles + kBuildCycles,
                     "period_built after " + std::to_string(latency) + " cycles, requested during the reset build");
      const std::vector<int32_t> model = nks::syncp_period(staged_mask_);
      for (int i = 0; i < nks::kShortSymbol; ++i)
        if (copies_[1 - active_copy_][i] != model[i])
          bench_.fail("shadow build sample " + std::to_string(i) + " is " +
                      std::to_string(copies_[1 - active_copy_][i]) + ", model " + std::to_string(model[i]));
      ++builds_checked_;
    }
    if (build_requested_ && n > requested_at_) bench_.check(!dut_.period_built, "period_built high during a build");
  }

  // The commit takes effect in the first cycle with its build done, no job
  // open and the shaper idle.
  void try_swap(bool job_open) {
    dut_.mask_swap = 0;
    if (!commit_pending_ || build_requested_ || job_open || !dut_.shaper_idle || !bench_.chance(0.5)) return;
    dut_.mask_swap = 1;
    commit_pending_ = false;
    active_copy_ = 1 - active_copy_;
    active_mask_ = staged_mask_;
    active_period_ = nks::syncp_period(active_mask_);
    ++swaps_;
  }

  // ---------------------------------------------------------------------------
  // SIMULATION
  // ---------------------------------------------------------------------------
  void clear_inputs() {
    dut_.cmd_valid = 0;
    dut_.in_valid = 0;
    dut_.bank_take = 0;
    dut_.afe_tick = 0;
    dut_.period_build = 0;
    dut_.mask_swap = 0;
  }

  // While a commit is pending no new job is opened, as no frame is sized.
  bool may_open(int job) const { return !commit_pending_ || job <= open_job_; }

  // The mapper and FFT: a claimed symbol streams out in bit-reversed order a
  // while later, one sample a cycle with occasional gaps. A late symbol
  // waits until the shaper has cut its PPDU.
  void drive_source(uint64_t n) {
    dut_.bank_take = 0;
    dut_.in_valid = 0;
    dut_.in_last = 0;
    if (next_claim_ < symbol_order_.size() && dut_.bank_ready && bench_.chance(0.05) &&
        may_open(symbol_order_[next_claim_]->job)) {
      const Symbol &symbol = *symbol_order_[next_claim_];
      const Job &job = jobs_[symbol.job];
      dut_.bank_take = 1;
      const bool stalled = job.late >= 0 && &symbol == &job.symbols[job.late];
      claims_.push_back({next_claim_++, n + bench_.uniform(10, 3000), stalled});
      if (symbol.job > open_job_) {
        open_job_ = symbol.job;
        if (job.commit == CommitAt::with_symbol_queued && !commit_pending_) request_build(job, n);
      }
    }
    if (streaming_ < 0 && !claims_.empty() && claims_.front().ready_at <= n && !claims_.front().stalled) {
      streaming_ = int(claims_.front().symbol);
      claims_.pop_front();
      stream_pos_ = 0;
    }
    if (streaming_ < 0 && rx_block_pos_ < 0 && bench_.chance(0.0002)) rx_block_pos_ = 0;

    if (streaming_ >= 0) {
      if (bench_.chance(0.05)) return;
      const Symbol &symbol = *symbol_order_[streaming_];
      const uint32_t bin = nks::bit_reverse(uint32_t(stream_pos_), 12);
      dut_.in_valid = 1;
      dut_.in_re = int16_t(symbol.block.x[bin].re);
      dut_.in_bin = bin;
      dut_.in_last = stream_pos_ == kBins - 1;
      dut_.in_inverse = 1;
      dut_.in_exponent = uint8_t(symbol.block.exponent & 0x1f);
      dut_.in_frame_id = symbol.frame_id;
      dut_.in_gi = symbol.gi;
      dut_.in_sym_last = symbol.last;
      if (++stream_pos_ == kBins) streaming_ = -1;
    } else if (rx_block_pos_ >= 0) {
      // A receive block on the shared FFT output, which the shaper must ignore
      dut_.in_valid = 1;
      dut_.in_re = int16_t(bench_.uniform(0, 65535));
      dut_.in_bin = nks::bit_reverse(uint32_t(rx_block_pos_), 12);
      dut_.in_last = rx_block_pos_ == kBins - 1;
      dut_.in_inverse = 0;
      dut_.in_exponent = 7;
      if (++rx_block_pos_ == kBins) rx_block_pos_ = -1;
    }
  }

  void start_job(size_t index) {
    expected_ = expected_dac(jobs_[index], active_period_);
    frame_id_ = jobs_[index].frame_id;
    deadlines_ = expected_deadlines(jobs_[index]);
    next_sample_ = 0;
    deadline_index_ = 0;
    ticks_since_command_ = 0;
    cut_seen_ = false;
    if (jobs_[index].commit == CommitAt::in_preamble) {
      const uint64_t span = jobs_[index].prs ? nks::kPrsLength : nks::kPreambleLength;
      preamble_request_at_ = bench_.cycle() + 4 * bench_.uniform(0, span);
    } else {
      preamble_request_at_ = 0;
    }
  }

  // A job is open from its first claim or its command until its symbols have
  // all left the source.
  bool job_open(size_t next_job, bool active, bool command_offered) const {
    if (active || command_offered || streaming_ >= 0 || !claims_.empty()) return true;
    return open_job_ >= int(next_job) && next_job < jobs_.size();
  }

  void simulate() {
    for (auto &job : jobs_)
      for (auto &symbol : job.symbols) symbol_order_.push_back(&symbol);

    size_t next_job = 0;
    uint64_t idle_until = jobs_.empty() ? 0 : jobs_[0].gap;
    bool active = false;
    bool command_offered = false;
    bool was_active = false;
    bool before_requested = false;
    const uint64_t phase = bench_.uniform(0, 3);

    while (next_job < jobs_.size() || active || commit_pending_) {
      const uint64_t n = bench_.cycle();
      const bool tick = n % 4 == phase;
      dut_.period_build = 0;

      // Reset in the middle of a PPDU, then a command offered in the first cycle after it
      if (mode_ == "reset" && active && int(next_job) - 1 == reset_job_ && next_sample_ > 3000 && !reset_done_) {
        do_reset(n);
        active = false;
        was_active = false;
        idle_until = n;
        command_offered = false;
      }

      // Commit requests before a command and inside a preamble or PRS
      if (!active && !command_offered && next_job < jobs_.size() && !before_requested &&
          jobs_[next_job].commit == CommitAt::before_command && !commit_pending_ && open_job_ < int(next_job)) {
        request_build(jobs_[next_job], n);
        before_requested = true;
      }
      if (active && preamble_request_at_ != 0 && n >= preamble_request_at_) {
        if (!commit_pending_) request_build(jobs_[next_job - 1], n);
        preamble_request_at_ = 0;
      }

      // Commands
      if (!active && !command_offered && next_job < jobs_.size() && n >= idle_until && may_open(int(next_job))) {
        dut_.cmd_valid = 1;
        dut_.cmd_prs = jobs_[next_job].prs;
        dut_.cmd_frame_id = jobs_[next_job].frame_id;
        command_offered = true;
        open_job_ = std::max(open_job_, int(next_job));
      }

      // A symbol claimed in an earlier cycle keeps the shaper busy
      const bool queued = !claims_.empty() || streaming_ >= 0;
      drive_source(n);
      try_swap(job_open(next_job, active, command_offered));
      dut_.afe_tick = tick;
      dut_.eval();
      if (active || command_offered || queued) bench_.check(!dut_.shaper_idle, "shaper_idle with a job playing or queued");

      bool command_taken = false;
      if (dut_.cmd_valid && dut_.cmd_ready) {
        command_taken = true;
        start_job(next_job);
        ++next_job;
        active = true;
        before_requested = false;
      }

      bench_.tick();
      if (command_taken) {
        dut_.cmd_valid = 0;
        command_offered = false;
      }
      watch_period(n + 1);

      // Outputs registered at this edge
      if (tick && active && !command_taken) ++ticks_since_command_;
      if (dut_.sym_deadline) check_deadline();
      if (dut_.late_cut) {
        bench_.check(active && jobs_[next_job - 1].late >= 0 && !cut_seen_, "unexpected late_cut");
        cut_seen_ = true;
        ++cuts_;
        for (Claim &claim : claims_)
          if (symbol_order_[claim.symbol]->job == int(next_job) - 1) claim.stalled = false;
      }
      if (tick) {
        if (dut_.tx_active) {
          bench_.check(active, "tx_active without a command");
          bench_.check(next_sample_ < expected_.size(), "more samples than the PPDU has");
          const int32_t got = int16_t(dut_.dac_data << 4) >> 4;
          if (got != expected_[next_sample_])
            bench_.fail("job " + std::to_string(next_job - 1) + " sample " + std::to_string(next_sample_) +
                        ": DAC " + std::to_string(got) + " expected " + std::to_string(expected_[next_sample_]));
          ++next_sample_;
          ++samples_checked_;
        } else {
          bench_.check(dut_.dac_data == 0, "DAC not zero while idle");
          if (was_active) {
            bench_.check(next_sample_ == expected_.size(), "PPDU ended early");
            bench_.check(deadline_index_ == deadlines_.size(), "deadline strobes missing");
            bench_.check(dut_.done, "done not strobed at the end");
            bench_.check(cut_seen_ == (jobs_[next_job - 1].late >= 0), "late_cut missing");
            active = false;
            ++jobs_done_;
            if (next_job < jobs_.size()) idle_until = n + jobs_[next_job].gap;
          }
        }
        was_active = dut_.tx_active;
      } else {
        bench_.check(!dut_.done, "done outside a tick");
      }
    }
  }

  void check_deadline() {
    bench_.check(deadline_index_ < deadlines_.size(), "unexpected deadline strobe");
    bench_.check(dut_.deadline_frame_id == unsigned(frame_id_), "deadline strobe with the wrong frame id");
    // The strobe comes with the tick that starts sample k, the (k+1)-th tick after the command
    const int64_t sample = int64_t(ticks_since_command_) - 1;
    bench_.check(sample == deadlines_[deadline_index_],
                 "deadline strobe at sample " + std::to_string(sample) + ", expected " +
                     std::to_string(deadlines_[deadline_index_]));
    ++deadline_index_;
  }

  void do_reset(uint64_t n) {
    dut_.rst_n = 0;
    clear_inputs();
    dut_.eval();
    bench_.check(!dut_.cmd_ready && !dut_.bank_ready && !dut_.tx_active && dut_.dac_data == 0 &&
                     !dut_.preamble_ready,
                 "outputs not quiet during reset");
    for (int i = 0; i < 3; ++i) bench_.tick();
    dut_.rst_n = 1;
    after_reset();
    // The PPDU on air and every symbol inside the FFT are lost. Symbols of
    // later jobs are produced again from the start.
    claims_.clear();
    streaming_ = -1;
    rx_block_pos_ = -1;
    size_t first_unsent = 0;
    for (size_t j = 0; j < jobs_.size(); ++j) {
      if (int(j) <= reset_job_) first_unsent += jobs_[j].symbols.size();
    }
    next_claim_ = first_unsent;
    open_job_ = reset_job_;
    reset_done_ = true;
    (void)n;
  }

  struct Claim {
    size_t symbol;
    uint64_t ready_at;
    bool stalled;
  };

  nks::Bench<Vnks_shaper_tb_top> bench_;
  Vnks_shaper_tb_top &dut_;
  std::string mode_ = "ppdu";
  std::vector<Job> jobs_;
  std::vector<Symbol *> symbol_order_;
  std::deque<Claim> claims_;
  size_t next_claim_ = 0;
  int open_job_ = -1;
  int streaming_ = -1;
  int stream_pos_ = 0;
  int rx_block_pos_ = -1;
  std::vector<int32_t> expected_;
  std::vector<int64_t> deadlines_;
  size_t next_sample_ = 0;
  size_t deadline_index_ = 0;
  uint64_t ticks_since_command_ = 0;
  int reset_job_ = -1;
  int frame_id_ = 0;
  bool reset_done_ = false;
  int jobs_done_ = 0;
  uint64_t samples_checked_ = 0;

  // Period state as the host and the model see it
  int active_copy_ = 0;
  nks::CarrierMask active_mask_;
  nks::CarrierMask staged_mask_;
  std::vector<int32_t> active_period_;
  std::array<std::vector<int32_t>, 2> copies_;  // as written to the synchronizer's port
  bool commit_pending_ = false;
  bool build_requested_ = false;
  bool reset_build_done_ = false;
  bool requested_after_ready_ = false;
  uint64_t released_at_ = 0;
  uint64_t requested_at_ = 0;
  uint64_t preamble_request_at_ = 0;
  std::array<int, 4> placements_done_{};
  int builds_checked_ = 0;
  int swaps_ = 0;
  int cuts_ = 0;
  bool cut_seen_ = false;
};

}  // namespace

int main(int argc, char **argv) {
  ShaperBench bench(argc, argv);
  bench.run();
  return 0;
}
