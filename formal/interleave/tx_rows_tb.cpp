#include <string>

#include "Vnks_tx_rows_check.h"
#include "nks_tb.h"

// The checker holds the target row over a block, so a new one is drawn under
// reset before each window of blocks.
int main(int argc, char** argv) {
  nks::Bench<Vnks_tx_rows_check> bench(argc, argv, 400000);
  Vnks_tx_rows_check& dut = bench.dut();
  const unsigned parity_rows = static_cast<unsigned>(bench.plusarg("parity_rows", 272));
  const unsigned total_rows = 272 + parity_rows;
  const double ready_chance = bench.plusarg("ready_percent", 60) / 100.0;

  uint64_t beats = 0, stalls = 0;
  for (unsigned window = 0; window < 40; ++window) {
    dut.target_parity = bench.chance(0.5);
    dut.target_row = bench.uniform(0, (dut.target_parity ? parity_rows : 272) - 1);
    dut.out_ready = 0;
    bench.reset(2);
    uint64_t window_beats = 0;
    for (unsigned n = 0; n < 3 * total_rows + 20; ++n) {
      dut.out_ready = bench.chance(ready_chance);
      dut.eval();
      bench.check(!dut.count_bad, "row counts wrong at cycle " + std::to_string(bench.cycle()));
      bench.check(!dut.once_bad, "target row not emitted once at cycle " + std::to_string(bench.cycle()));
      bench.check(!dut.rotate_bad, "column rotation wrong at cycle " + std::to_string(bench.cycle()));
      bench.check(!dut.hold_bad, "generator moved in a stall at cycle " + std::to_string(bench.cycle()));
      bench.check(!dut.restart_bad, "block did not start from row 0 at cycle " + std::to_string(bench.cycle()));
      window_beats += dut.out_valid && dut.out_ready;
      stalls += dut.out_valid && !dut.out_ready;
      bench.tick();
    }
    bench.check(window_beats >= total_rows, "fewer than one block of beats in window " + std::to_string(window));
    beats += window_beats;
  }
  bench.pass("beats=" + std::to_string(beats) + " stalls=" + std::to_string(stalls));
}
