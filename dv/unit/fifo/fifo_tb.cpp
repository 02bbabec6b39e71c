#include <deque>
#include <string>

#include "Vnks_fifo.h"
#include "nks_tb.h"

namespace {

struct Phase {
  double push;
  double pop;
};

const Phase kPhases[] = {{1.0, 1.0}, {0.9, 0.3}, {0.3, 0.9}, {0.5, 0.5}, {1.0, 0.0}, {0.0, 1.0}, {0.7, 0.7}};

}  // namespace

int main(int argc, char** argv) {
  nks::Bench<Vnks_fifo> bench(argc, argv, 200000);
  Vnks_fifo& dut = bench.dut();

  const unsigned depth = bench.plusarg("depth", 4);
  const unsigned latency = bench.plusarg("latency", 1);  // push to out_valid
  const uint64_t cycles = bench.plusarg("cycles", 40000);
  const uint64_t reset_at = bench.uniform(cycles / 4, cycles / 2);

  std::deque<uint32_t> expected;
  std::deque<uint64_t> arrival;  // cycle each entry was pushed
  uint32_t sequence = 0;
  uint64_t pushes = 0, pops = 0, full_cycles = 0, empty_cycles = 0, stream_pops = 0;
  bool resets_done = false;
  Phase phase = kPhases[0];

  dut.in_valid = 0;
  dut.out_ready = 0;
  bench.reset();

  for (uint64_t n = 0; n < cycles; ++n) {
    if (n % 400 == 0) phase = kPhases[bench.uniform(0, std::size(kPhases) - 1)];

    // Reset in mid-traffic, then push in the first cycle after it
    if (n == reset_at) {
      dut.rst_n = 0;
      dut.eval();
      bench.check(!dut.out_valid && dut.in_ready && dut.count == 0 && dut.empty && !dut.full,
                  "state not cleared by reset");
      bench.tick();
      bench.tick();
      dut.rst_n = 1;
      expected.clear();
      arrival.clear();
      dut.in_valid = 1;
      dut.in_data = (++sequence << 12) ^ static_cast<uint32_t>(bench.uniform(0, 4095));
      resets_done = true;
    }

    // Drive: a pending input holds until taken
    if (!dut.in_valid && bench.chance(phase.push)) {
      dut.in_valid = 1;
      dut.in_data = (++sequence << 12) ^ static_cast<uint32_t>(bench.uniform(0, 4095));
    }
    dut.out_ready = bench.chance(phase.pop);
    dut.eval();

    // Flags against the scoreboard
    const size_t size = expected.size();
    bench.check(dut.count == size, "count " + std::to_string(dut.count) + " expected " + std::to_string(size));
    bench.check(dut.full == (size == depth), "full flag wrong");
    bench.check(dut.empty == (size == 0), "empty flag wrong");
    bench.check(dut.in_ready == (size < depth), "in_ready does not follow occupancy");
    bench.check(!dut.out_valid || size > 0, "out_valid with nothing stored");
    if (size > 0 && n - arrival.front() >= latency) {
      bench.check(dut.out_valid, "head not presented within " + std::to_string(latency) + " cycles");
    }
    full_cycles += size == depth;
    empty_cycles += size == 0;

    const bool push = dut.in_valid && dut.in_ready;
    const bool pop = dut.out_valid && dut.out_ready;
    if (pop) {
      bench.check(dut.out_data == expected.front(), "out of order: got " + std::to_string(dut.out_data) +
                                                        " expected " + std::to_string(expected.front()));
      expected.pop_front();
      arrival.pop_front();
      ++pops;
      if (phase.push == 1.0 && phase.pop == 1.0) ++stream_pops;
    }
    if (push) {
      expected.push_back(dut.in_data);
      arrival.push_back(n);
      ++pushes;
    }
    bench.tick();
    if (push) dut.in_valid = 0;
  }

  // Drain, letting a pending input in first
  dut.out_ready = 1;
  for (unsigned n = 0; n < depth + 8 && (dut.in_valid || !expected.empty()); ++n) {
    dut.eval();
    if (dut.out_valid) {
      bench.check(dut.out_data == expected.front(), "out of order while draining");
      expected.pop_front();
    }
    const bool push = dut.in_valid && dut.in_ready;
    if (push) expected.push_back(dut.in_data);
    bench.tick();
    if (push) dut.in_valid = 0;
  }
  dut.eval();
  bench.check(expected.empty(), std::to_string(expected.size()) + " entries lost");
  bench.check(!dut.out_valid && dut.empty, "extra entries after draining");
  bench.check(full_cycles > 0 && empty_cycles > 0, "run never reached both full and empty");
  bench.check(resets_done, "mid-traffic reset not reached");
  bench.pass("pushes=" + std::to_string(pushes) + " pops=" + std::to_string(pops) +
             " full_cycles=" + std::to_string(full_cycles));
}
