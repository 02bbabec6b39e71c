#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#include "verilated.h"

#ifndef NKS_TEST_NAME
#define NKS_TEST_NAME "unnamed"
#endif

namespace nks {

template <class Dut>
class Bench {
 public:
  Bench(int argc, char** argv, uint64_t watchdog_cycles, const char* name = NKS_TEST_NAME)
      : name_(name), context_(new VerilatedContext), watchdog_(watchdog_cycles) {
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    seed_ = plusarg("seed", 1);
    watchdog_ = plusarg("watchdog", watchdog_);
    rng_.seed(seed_);
    dut_ = std::make_unique<Dut>(context_.get());
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  Dut& dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t seed() const { return seed_; }
  std::mt19937_64& rng() { return rng_; }

  uint64_t plusarg(const char* key, uint64_t fallback) const {
    std::string match = context_->commandArgsPlusMatch(key);
    std::string prefix = std::string("+") + key + "=";
    if (match.rfind(prefix, 0) != 0) return fallback;
    return std::strtoull(match.c_str() + prefix.size(), nullptr, 0);
  }

  bool chance(double probability) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability; }
  uint64_t uniform(uint64_t low, uint64_t high) { return std::uniform_int_distribution<uint64_t>(low, high)(rng_); }

  void tick() {
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycle_;
    if (context_->gotError()) fail("assertion failed at cycle " + std::to_string(cycle_));
    if (cycle_ > watchdog_) fail("watchdog expired at cycle " + std::to_string(cycle_));
  }

  void reset(unsigned cycles = 4) {
    dut_->rst_n = 0;
    dut_->eval();
    for (unsigned i = 0; i < cycles; ++i) tick();
    dut_->rst_n = 1;
    dut_->eval();
  }

  [[noreturn]] void fail(const std::string& reason) {
    write_coverage();
    std::printf("FAIL %s: %s (seed %llu)\n", name_.c_str(), reason.c_str(),
                static_cast<unsigned long long>(seed_));
    std::fflush(stdout);
    std::exit(1);
  }

  void check(bool condition, const std::string& reason) {
    if (!condition) fail(reason);
  }

  [[noreturn]] void pass(const std::string& detail = "") {
    dut_->final();
    if (context_->gotError()) fail("assertion failed at the end");
    write_coverage();
    std::printf("PASS %s seed=%llu cycles=%llu%s%s\n", name_.c_str(), static_cast<unsigned long long>(seed_),
                static_cast<unsigned long long>(cycle_), detail.empty() ? "" : " ", detail.c_str());
    std::fflush(stdout);
    std::exit(0);
  }

 private:
  void write_coverage() {
#if VM_COVERAGE
    context_->coveragep()->write();
#endif
  }

  std::string name_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Dut> dut_;
  std::mt19937_64 rng_;
  uint64_t seed_ = 1;
  uint64_t watchdog_;
  uint64_t cycle_ = 0;
};

}  // namespace nks

