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
};

struct Job {
  bool prs = false;
  int frame_id = 0;
  std::vector<Symbol> symbols;  // FC symbol first
  uint64_t gap = 0;             // idle cycles before the command
};

// -----------------------------------------------------------------------------
// EXPECTED VALUES FROM THE REFERENCE MODEL
// -----------------------------------------------------------------------------
std::vector<int32_t> expected_dac(const Job &job) {
  if (job.prs) return nks::shape_prs();
  std::vector<nks::ShapedSymbol> shaped;
  for (const Symbol &symbol : job.symbols) shaped.push_back({nks::body_levels(symbol.block), symbol.gi});
  return nks::shape_ppdu(shaped);
}

// Samples whose computation starts with a deadline strobe: S - 2560 of every symbol.
std::vector<int64_t> expected_deadlines(const Job &job) {
  std::vector<int64_t> samples;
  if (job.prs) return samples;
  int64_t start = nks::kPreambleLength;
  for (const Symbol &symbol : job.symbols) {
    samples.push_back(start - 2560);
    start += kBins + symbol.gi;
  }
  return samples;
}

class ShaperBench {
 public:
  ShaperBench(int argc, char **argv) : bench_(argc, argv, 40000000), dut_(bench_.dut()) {
    for (int i = 1; i < argc; ++i) {
      const std::string arg = argv[i];
      if (arg.rfind("+mode=", 0) == 0) mode_ = arg.substr(6);
    }
  }

  void run() {
    clear_inputs();
    bench_.reset();
    const int jobs = mode_ == "reset" ? 6 : 9;
    for (int i = 0; i < jobs; ++i) jobs_.push_back(random_job(i));
    if (mode_ == "reset") reset_job_ = bench_.chance(0.5) ? 1 : 3;
    if (mode_ != "ppdu" && mode_ != "reset") bench_.fail("unknown mode " + mode_);
    simulate();
    bench_.check(samples_checked_ > 0, "no sample was checked");
    if (mode_ == "reset") bench_.check(reset_done_, "reset was not applied");
    bench_.pass("mode=" + mode_ + " jobs=" + std::to_string(jobs_done_) + " samples=" +
                std::to_string(samples_checked_));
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

  Job random_job(int index) {
    Job job;
    job.frame_id = (index * 29 + 3) & 0xff;
    job.gap = bench_.uniform(0, 3000);
    job.prs = index % 4 == 2;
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
      job.symbols.push_back(symbol);
    }
    return job;
  }

  // ---------------------------------------------------------------------------
  // SIMULATION
  // ---------------------------------------------------------------------------
  void clear_inputs() {
    dut_.cmd_valid = 0;
    dut_.in_valid = 0;
    dut_.bank_take = 0;
    dut_.afe_tick = 0;
  }

  // The mapper and FFT: a claimed symbol streams out in bit-reversed order a
  // while later, one sample a cycle with occasional gaps.
  void drive_source(uint64_t n) {
    dut_.bank_take = 0;
    dut_.in_valid = 0;
    dut_.in_last = 0;
    if (next_claim_ < symbol_order_.size() && dut_.bank_ready && bench_.chance(0.05)) {
      dut_.bank_take = 1;
      claims_.push_back({next_claim_++, n + bench_.uniform(10, 3000)});
    }
    if (streaming_ < 0 && !claims_.empty() && claims_.front().ready_at <= n) {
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
    expected_ = expected_dac(jobs_[index]);
    frame_id_ = jobs_[index].frame_id;
    deadlines_ = expected_deadlines(jobs_[index]);
    next_sample_ = 0;
    deadline_index_ = 0;
    ticks_since_command_ = 0;
  }

  void simulate() {
    for (auto &job : jobs_)
      for (auto &symbol : job.symbols) symbol_order_.push_back(&symbol);

    size_t next_job = 0;
    uint64_t idle_until = jobs_.empty() ? 0 : jobs_[0].gap;
    bool active = false;
    bool command_offered = false;
    bool was_active = false;
    const uint64_t phase = bench_.uniform(0, 3);

    while (next_job < jobs_.size() || active) {
      const uint64_t n = bench_.cycle();
      const bool tick = n % 4 == phase;

      // Reset in the middle of a PPDU, then a command offered in the first cycle after it
      if (mode_ == "reset" && active && int(next_job) - 1 == reset_job_ && next_sample_ > 3000 && !reset_done_) {
        do_reset(n);
        active = false;
        was_active = false;
        idle_until = n;
        command_offered = false;
      }

      // Commands
      if (!active && !command_offered && next_job < jobs_.size() && n >= idle_until) {
        dut_.cmd_valid = 1;
        dut_.cmd_prs = jobs_[next_job].prs;
        dut_.cmd_frame_id = jobs_[next_job].frame_id;
        command_offered = true;
      }

      drive_source(n);
      dut_.afe_tick = tick;
      dut_.eval();

      bool command_taken = false;
      if (dut_.cmd_valid && dut_.cmd_ready) {
        command_taken = true;
        start_job(next_job);
        ++next_job;
        active = true;
      }

      bench_.tick();
      if (command_taken) {
        dut_.cmd_valid = 0;
        command_offered = false;
      }

      // Outputs registered at this edge
      if (tick && active && !command_taken) ++ticks_since_command_;
      if (dut_.sym_deadline) check_deadline();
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
    bench_.check(!dut_.cmd_ready && !dut_.bank_ready && !dut_.tx_active && dut_.dac_data == 0,
                 "outputs not quiet during reset");
    for (int i = 0; i < 3; ++i) bench_.tick();
    dut_.rst_n = 1;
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
    reset_done_ = true;
    (void)n;
  }

  struct Claim {
    size_t symbol;
    uint64_t ready_at;
  };

  nks::Bench<Vnks_shaper_tb_top> bench_;
  Vnks_shaper_tb_top &dut_;
  std::string mode_ = "ppdu";
  std::vector<Job> jobs_;
  std::vector<Symbol *> symbol_order_;
  std::deque<Claim> claims_;
  size_t next_claim_ = 0;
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
};

}  // namespace

int main(int argc, char **argv) {
  ShaperBench bench(argc, argv);
  bench.run();
  return 0;
}
