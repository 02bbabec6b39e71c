#include <string>

#include "Vnks_rx_rows_check.h"
#include "nks_tb.h"

// One-PB frames: groups until the PB is complete, then a few surplus groups
// and the frame end. The target row is drawn under reset before each window.
int main(int argc, char** argv) {
  nks::Bench<Vnks_rx_rows_check> bench(argc, argv, 400000);
  Vnks_rx_rows_check& dut = bench.dut();
  const unsigned parity_rows = static_cast<unsigned>(bench.plusarg("parity_rows", 272));
  const unsigned total_rows = 272 + parity_rows;
  const double valid_chance = bench.plusarg("valid_percent", 70) / 100.0;
  const double ready_chance = bench.plusarg("ready_percent", 60) / 100.0;

  uint64_t beats = 0, frames = 0;
  for (unsigned window = 0; window < 30; ++window) {
    dut.target_parity = bench.chance(0.5);
    dut.target_row = bench.uniform(0, (dut.target_parity ? parity_rows : 272) - 1);
    dut.in_valid = 0;
    dut.in_end = 0;
    dut.out_ready = 0;
    bench.reset(2);
    uint64_t window_beats = 0;
    bool pending = false;  // offered and not yet taken
    for (unsigned n = 0; n < 3 * total_rows + 40; ++n) {
      if (!pending) {
        dut.in_valid = bench.chance(valid_chance);
        dut.in_end = bench.chance(0.02);
        dut.in_llr = static_cast<uint32_t>(bench.uniform(0, (1u << 24) - 1));
      }
      dut.out_ready = bench.chance(ready_chance);
      dut.eval();
      // A frame end inside the PB is withdrawn, since only whole PBs are sent.
      if (!dut.environment_ok) {
        dut.in_end = 0;
        dut.eval();
      }
      bench.check(!dut.count_bad, "row counts wrong at cycle " + std::to_string(bench.cycle()));
      bench.check(!dut.once_bad, "target row not emitted once at cycle " + std::to_string(bench.cycle()));
      bench.check(!dut.column_bad, "column order wrong at cycle " + std::to_string(bench.cycle()));
      bench.check(!dut.hold_bad, "generator moved in a stall at cycle " + std::to_string(bench.cycle()));
      bench.check(!dut.restart_bad, "PB did not start from row 0 at cycle " + std::to_string(bench.cycle()));
      window_beats += dut.out_valid && dut.out_ready;
      frames += dut.in_valid && dut.in_ready && dut.in_end;
      pending = dut.in_valid && !dut.in_ready;
      bench.tick();
    }
    bench.check(window_beats >= total_rows, "fewer than one PB of beats in window " + std::to_string(window));
    beats += window_beats;
  }
  bench.pass("beats=" + std::to_string(beats) + " frames=" + std::to_string(frames));
}
