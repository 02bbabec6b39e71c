#include <algorithm>
#include <cmath>
#include <cstring>
#include <deque>
#include <vector>

#include "Vnks_fft_tb_top.h"
#include "nks_tb.h"
#ifdef NKS_FFT_MODEL
#include "nks_model.h"
#endif

namespace {

constexpr int kPoints = 4096;
constexpr int kLatencyCycles = 4124;  // unbroken stream, input offered to output seen
constexpr int kForwardShifts = 9;
constexpr int kInverseShifts = 6;

enum class Shape { noise, tone, complex_noise, qam, single_bin, saturating };

struct Block {
  int id = 0;
  bool inverse = false;
  int exponent = 0;
  int frame_id = 0;
  int sym_idx = 0;
  int gi = 0;
  Shape shape = Shape::noise;
  std::vector<int32_t> re;
  std::vector<int32_t> im;
  // result
  std::vector<int32_t> out_re;
  std::vector<int32_t> out_im;
  std::vector<uint8_t> out_sat;
  uint64_t first_in_cycle = 0;
  uint64_t first_out_cycle = 0;
  bool timed = false;  // sent unbroken and followed at once by a block or a drain
};

uint32_t bit_reverse12(uint32_t value) {
  uint32_t out = 0;
  for (int k = 0; k < 12; ++k) out |= ((value >> k) & 1u) << (11 - k);
  return out;
}

int32_t clamp16(double value) {
  double r = std::nearbyint(value);
  if (r > 32767) r = 32767;
  if (r < -32768) r = -32768;
  return static_cast<int32_t>(r);
}

std::string arg_string(int argc, char** argv, const char* key, const std::string& fallback) {
  std::string prefix = std::string("+") + key + "=";
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return argv[i] + prefix.size();
  }
  return fallback;
}

class FftTest {
 public:
  FftTest(int argc, char** argv) : bench_(argc, argv, 4000000), argc_(argc), argv_(argv) {
    dump_path_ = arg_string(argc, argv, "dump",
                            "build/test/" NKS_TEST_NAME "/dump_seed" + std::to_string(bench_.seed()) + ".bin");
    script_ = arg_string(argc, argv, "script", "dv/unit/fft/fft_check.py");
    reset_test_ = bench_.plusarg("reset", 0) != 0;
    groups_ = static_cast<int>(bench_.plusarg("groups", 6));
    verbose_ = bench_.plusarg("verbose", 0) != 0;
    negative_dc_ = bench_.plusarg("negdc", 0) != 0;
  }

  void run() {
    auto& dut = bench_.dut();
    idle_inputs();
    // Assert reset with an edge before the first clock, as the asynchronous reset
    // does on the chip, so no register starts from its random value at the first edge.
    dut.rst_n = 1;
    dut.eval();
    dut.rst_n = 0;
    dut.eval();
    bench_.reset();
    reset_cycle_ = bench_.cycle();
    bench_.check(dut.idle && !dut.in_ready && !dut.out_valid, "first cycle after reset: idle, not ready");

    int reset_group = reset_test_ ? static_cast<int>(bench_.uniform(1, groups_ - 2)) : -1;
    for (int g = 0; g < groups_; ++g) {
      bool inverse = bench_.chance(0.5);
      int count = static_cast<int>(bench_.uniform(1, 3));
      double gap = std::vector<double>{0.0, 0.0, 0.02, 0.3}[bench_.uniform(0, 3)];
      for (int b = 0; b < count; ++b) {
        Block block = make_block(inverse);
        if (verbose_) std::printf("block %d inverse %d gap %.2f cycle %llu idle %d ready %d\n", block.id, inverse, gap,
                                  (unsigned long long)bench_.cycle(), bench_.dut().idle, bench_.dut().in_ready);
        bool last_of_group = b == count - 1;
        bool abort = g == reset_group && b == count - 1;
        send_block(block, gap, abort);
        if (abort) {
          reset_mid_block();
          break;
        }
        if (!last_of_group && bench_.chance(0.25)) {
          // flush, then start the next block as soon as the boundary allows
          pulse_drain();
          wait_ready();
        } else if (!last_of_group && gap > 0.0) {
          idle_cycles(bench_.uniform(0, 40));
        }
      }
      if (g != reset_group) {
        pulse_drain();
        wait_idle();
        idle_cycles(bench_.uniform(0, 20));
      }
    }
    pulse_drain();
    wait_idle();
    idle_cycles(8);
    bench_.check(expected_.empty(), std::to_string(expected_.size()) + " blocks never came out");
    bench_.check(checked_ > 0, "no block was checked");
    finish();
  }

 private:
  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  Block make_block(bool inverse) {
    Block block;
    block.id = next_id_++;
    block.inverse = inverse;
    block.frame_id = static_cast<int>(bench_.uniform(0, 255));
    block.sym_idx = block.id & 0xfff;
    block.gi = static_cast<int>(bench_.uniform(0, 4712));
    block.re.assign(kPoints, 0);
    block.im.assign(kPoints, 0);
    auto& rng = bench_.rng();
    std::normal_distribution<double> normal(0.0, 1.0);
    if (!inverse) {
      block.exponent = -4;
      int pick = static_cast<int>(bench_.uniform(0, 9));
      if (negative_dc_) pick = 9;  // the first forward block of the run
      if (pick < 4) {
        // receive samples, a 12-bit code in bits 15:4
        double sigma = std::vector<double>{256.0, 2048.0, 8192.0, 8192.0}[pick];
        block.shape = Shape::noise;
        for (int n = 0; n < kPoints; ++n) {
          double code = std::min(2047.0, std::max(-2048.0, std::nearbyint(sigma * normal(rng) / 16.0)));
          block.re[n] = static_cast<int32_t>(code) * 16;
        }
      } else if (pick < 7) {
        // A tone's bin is four times its peak, so a peak above 8,191 saturates
        // at least its own bin.
        double amplitude = std::vector<double>{1000.0, 8000.0, 30000.0}[pick - 4];
        double freq = static_cast<double>(bench_.uniform(10, 2040)) + bench_.uniform(0, 999) / 1000.0;
        double phase = bench_.uniform(0, 6283) / 1000.0;
        block.shape = amplitude > 8191.0 ? Shape::saturating : Shape::tone;
        for (int n = 0; n < kPoints; ++n) block.re[n] = clamp16(amplitude * std::cos(2 * M_PI * freq * n / kPoints + phase));
      } else if (pick < 9) {
        double sigma = pick == 7 ? 500.0 : 6000.0;
        block.shape = Shape::complex_noise;
        for (int n = 0; n < kPoints; ++n) {
          block.re[n] = clamp16(sigma * normal(rng));
          block.im[n] = clamp16(sigma * normal(rng));
        }
      } else {
        // full-scale DC, which the last stage must saturate. At -32,768 the first
        // stage's halved sums land exactly on the most negative value, which is
        // not a saturation.
        block.shape = Shape::saturating;
        int32_t level = negative_dc_ || bench_.chance(0.5) ? -32768 : 32767;
        negative_dc_ = false;
        for (int n = 0; n < kPoints; ++n) block.re[n] = level;
      }
    } else {
      block.exponent = -13;
      int pick = static_cast<int>(bench_.uniform(0, 5));
      if (pick < 4) {
        // unity-power points, 8,192 a rail, on the 50 MHz or the 30 MHz band
        int bits_per_rail = std::vector<int>{1, 6, 3, 6}[pick];
        int last = pick == 1 ? 1228 : 2047;
        int levels = 1 << bits_per_rail;
        double power = (static_cast<double>(levels) * levels - 1.0) / 3.0;
        double scale = 8192.0 / std::sqrt(2.0 * power);
        block.shape = Shape::qam;
        for (int k = 74; k <= last; ++k) {
          block.re[k] = clamp16(scale * (2.0 * bench_.uniform(0, levels - 1) - (levels - 1)));
          block.im[k] = clamp16(scale * (2.0 * bench_.uniform(0, levels - 1) - (levels - 1)));
        }
      } else if (pick == 4) {
        block.shape = Shape::single_bin;
        int bin = static_cast<int>(bench_.uniform(1, 2047));
        block.re[bin] = static_cast<int32_t>(bench_.uniform(1000, 30000));
        block.im[bin] = -static_cast<int32_t>(bench_.uniform(0, 30000));
      } else {
        // equal points on every carrier add up to an impulse that saturates
        block.shape = Shape::saturating;
        for (int k = 74; k <= 2047; ++k) block.re[k] = 8192;
      }
    }
    return block;
  }

  void idle_inputs() {
    auto& dut = bench_.dut();
    dut.in_valid = 0;
    dut.in_re = 0;
    dut.in_im = 0;
    dut.in_last = 0;
    dut.drain = 0;
  }

  // One clock: collect the output of the current state, then advance.
  void step() {
    collect();
    bench_.tick();
  }

  void idle_cycles(uint64_t count) {
    idle_inputs();
    for (uint64_t i = 0; i < count; ++i) step();
  }

  void pulse_drain() {
    auto& dut = bench_.dut();
    idle_inputs();
    dut.drain = 1;
    may_wait_ = true;
    follow_pending();
    step();
    dut.drain = bench_.chance(0.5) ? 1 : 0;  // level or pulse, both must work
    step();
    idle_inputs();
  }

  void wait_ready() {
    idle_inputs();
    for (int i = 0; i < 10000 && !bench_.dut().in_ready; ++i) step();
    bench_.check(bench_.dut().in_ready, "in_ready stayed low after a flush");
  }

  void wait_idle() {
    idle_inputs();
    for (int i = 0; i < 20000 && !bench_.dut().idle; ++i) step();
    bench_.check(bench_.dut().idle, "idle never rose after a drain");
  }

  void send_block(Block& block, double gap, bool abort) {
    auto& dut = bench_.dut();
    expected_.push_back(block);
    Block& queued = expected_.back();
    bool unbroken = true;
    int stop_at = abort ? static_cast<int>(bench_.uniform(1, kPoints - 1)) : kPoints;
    int n = 0;
    bool start_offered = false;
    while (n < stop_at) {
      if (gap > 0.0 && !start_offered && bench_.chance(gap)) {
        idle_inputs();
        dut.in_re = static_cast<uint16_t>(bench_.uniform(0, 65535));  // junk while not valid
        dut.drain = n > 0 && bench_.chance(0.3);                       // ignored inside a block
        if (n > 0) unbroken = false;
        step();
        continue;
      }
      dut.drain = bench_.chance(0.1) ? 1 : 0;  // ignored inside a block
      dut.in_valid = 1;
      dut.in_re = static_cast<uint16_t>(block.re[n]);
      dut.in_im = static_cast<uint16_t>(block.im[n]);
      dut.in_last = n == kPoints - 1;
      dut.in_frame_id = block.frame_id;
      dut.in_sym_idx = block.sym_idx;
      dut.in_gi = block.gi;
      dut.in_inverse = block.inverse;
      dut.in_exponent = static_cast<uint8_t>(block.exponent & 0x1f);
      dut.eval();
      if (!dut.in_ready) {
        // only a block start may wait, in the first cycle after reset or during a flush
        bench_.check(n == 0, "in_ready low inside a block");
        bench_.check(may_wait_, "in_ready low at a block start with no flush or reset before it");
        start_offered = true;  // an offered sample stays until taken
        ++start_waits_;
        step();
        continue;
      }
      if (n == 0) {
        may_wait_ = false;
        queued.first_in_cycle = bench_.cycle();
        follow_pending();
      }
      if (n == kPoints - 1) last_accept_cycle_ = bench_.cycle();
      step();
      ++n;
    }
    idle_inputs();
    pending_timed_ = (!abort && unbroken) ? &queued : nullptr;
  }

  // A block sent unbroken and followed in the very next cycle by a sample or a
  // drain moves one advance a cycle until its first output, so its latency is exact.
  void follow_pending() {
    if (pending_timed_ != nullptr && bench_.cycle() == last_accept_cycle_ + 1) pending_timed_->timed = true;
    pending_timed_ = nullptr;
  }

  void reset_mid_block() {
    auto& dut = bench_.dut();
    // everything inside is lost without output
    pending_timed_ = nullptr;
    expected_.clear();
    position_ = 0;
    idle_inputs();
    bench_.reset(static_cast<unsigned>(bench_.uniform(1, 5)));
    reset_cycle_ = bench_.cycle();
    may_wait_ = true;
    bench_.check(dut.idle && !dut.in_ready && !dut.out_valid, "first cycle after reset: idle, not ready");
    ++resets_;
  }

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  void collect() {
    auto& dut = bench_.dut();
    dut.eval();
    if (dut.idle && bench_.cycle() > reset_cycle_) bench_.check(dut.in_ready, "idle high with in_ready low");
    if (!dut.out_valid) return;
    bench_.check(!expected_.empty(), "output sample with no block inside");
    Block& block = expected_.front();
    if (position_ == 0) {
      block.out_re.assign(kPoints, 0);
      block.out_im.assign(kPoints, 0);
      block.out_sat.assign(kPoints, 0);
      block.first_out_cycle = bench_.cycle();
    }
    uint32_t bin = bit_reverse12(position_);
    std::string where = "block " + std::to_string(block.id) + " sample " + std::to_string(position_);
    bench_.check(dut.out_bin == bin, where + ": out_bin " + std::to_string(dut.out_bin) + ", expected " + std::to_string(bin));
    bench_.check(dut.out_last == (position_ == kPoints - 1), where + ": out_last wrong");
    bench_.check(dut.out_frame_id == block.frame_id && dut.out_sym_idx == block.sym_idx && dut.out_gi == block.gi &&
                     dut.out_inverse == block.inverse,
                 where + ": token differs from the block's");
    int exponent = static_cast<int8_t>(static_cast<uint8_t>(dut.out_exponent << 3)) >> 3;
    int shifts = block.inverse ? kInverseShifts : kForwardShifts;
    bench_.check(exponent == block.exponent + shifts, where + ": exponent " + std::to_string(exponent));
    block.out_re[bin] = static_cast<int16_t>(dut.out_re);
    block.out_im[bin] = static_cast<int16_t>(dut.out_im);
    block.out_sat[bin] = dut.out_sat;
    if (++position_ == kPoints) {
      position_ = 0;
      finish_block(block);
      expected_.pop_front();
    }
  }

  void finish_block(Block& block) {
    if (block.timed) {
      uint64_t latency = block.first_out_cycle - block.first_in_cycle;
      bench_.check(latency == kLatencyCycles, "block " + std::to_string(block.id) + ": latency " +
                                                  std::to_string(latency) + " cycles");
      ++timed_;
    }
#ifdef NKS_FFT_MODEL
    nks::FftBlock in;
    in.x.resize(kPoints);
    in.sat.assign(kPoints, 0);
    in.exponent = block.exponent;
    for (int n = 0; n < kPoints; ++n) in.x[n] = nks::Cint{block.re[n], block.im[n]};
    nks::FftBlock model = block.inverse ? nks::ifft(in) : nks::fft(in);
    bench_.check(model.exponent == block.exponent + (block.inverse ? kInverseShifts : kForwardShifts),
                 "model exponent differs");
    for (int k = 0; k < kPoints; ++k) {
      if (model.x[k].re != block.out_re[k] || model.x[k].im != block.out_im[k] ||
          (model.sat[k] != 0) != (block.out_sat[k] != 0)) {
        bench_.fail("block " + std::to_string(block.id) + " bin " + std::to_string(k) + ": RTL (" +
                    std::to_string(block.out_re[k]) + ", " + std::to_string(block.out_im[k]) + ", sat " +
                    std::to_string(block.out_sat[k]) + ") model (" + std::to_string(model.x[k].re) + ", " +
                    std::to_string(model.x[k].im) + ", sat " + std::to_string(model.sat[k]) + ")");
      }
    }
#endif
    dump(block);
    ++checked_;
  }

  void dump(const Block& block) {
    if (dump_ == nullptr) {
      dump_ = std::fopen(dump_path_.c_str(), "wb");
      bench_.check(dump_ != nullptr, "cannot write " + dump_path_);
    }
    int32_t header[4] = {block.inverse ? 1 : 0, block.exponent, block.shape == Shape::saturating ? 1 : 0, block.id};
    std::fwrite(header, sizeof header, 1, dump_);
    std::fwrite(block.re.data(), sizeof(int32_t), kPoints, dump_);
    std::fwrite(block.im.data(), sizeof(int32_t), kPoints, dump_);
    std::fwrite(block.out_re.data(), sizeof(int32_t), kPoints, dump_);
    std::fwrite(block.out_im.data(), sizeof(int32_t), kPoints, dump_);
    std::vector<int32_t> sat(block.out_sat.begin(), block.out_sat.end());
    std::fwrite(sat.data(), sizeof(int32_t), kPoints, dump_);
  }

  void finish() {
    if (dump_ != nullptr) std::fclose(dump_);
    dump_ = nullptr;
    std::string command = "python3 " + script_ + " " + dump_path_;
    std::FILE* pipe = popen(command.c_str(), "r");
    bench_.check(pipe != nullptr, "cannot run " + command);
    std::string output;
    char line[512];
    while (std::fgets(line, sizeof line, pipe) != nullptr) output += line;
    int status = pclose(pipe);
    while (!output.empty() && output.back() == '\n') output.pop_back();
    bench_.check(status == 0 && output.rfind("OK ", 0) == 0, "NumPy check: " + (output.empty() ? command + " failed" : output));
#if VM_COVERAGE
    bench_.dut().contextp()->coveragep()->write(arg_string(argc_, argv_, "coverage", "coverage.dat").c_str());
#endif
    bench_.pass("blocks=" + std::to_string(checked_) + " timed=" + std::to_string(timed_) +
                " resets=" + std::to_string(resets_) + " " + output.substr(3));
  }

  nks::Bench<Vnks_fft_tb_top> bench_;
  int argc_;
  char** argv_;
  std::deque<Block> expected_;
  Block* pending_timed_ = nullptr;
  uint64_t last_accept_cycle_ = 0;
  std::string dump_path_;
  std::string script_;
  std::FILE* dump_ = nullptr;
  uint32_t position_ = 0;
  int next_id_ = 0;
  int checked_ = 0;
  int timed_ = 0;
  int resets_ = 0;
  int start_waits_ = 0;
  int groups_ = 6;
  bool reset_test_ = false;
  bool verbose_ = false;
  bool negative_dc_ = false;
  uint64_t reset_cycle_ = 0;  // first cycle after the last reset
  bool may_wait_ = true;  // a flush or a reset came after the last block start
};

}  // namespace

int main(int argc, char** argv) {
  FftTest test(argc, argv);
  test.run();
  return 0;
}
