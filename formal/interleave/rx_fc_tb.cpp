#include <string>

#include "Vnks_rx_fc_check.h"
#include "nks_tb.h"

// FC symbols of 128 to 400 used carriers in order, with input gaps and output
// stalls. The target row is drawn under reset before each window.
int main(int argc, char** argv) {
  nks::Bench<Vnks_rx_fc_check> bench(argc, argv, 400000);
  Vnks_rx_fc_check& dut = bench.dut();
  const double ready_chance = bench.plusarg("ready_percent", 60) / 100.0;

  uint64_t beats = 0, symbols = 0;
  for (unsigned window = 0; window < 60; ++window) {
    dut.target_parity = bench.chance(0.5);
    dut.target_row = bench.uniform(0, 31);
    dut.in_valid = 0;
    dut.in_last = 0;
    dut.out_ready = 0;
    bench.reset(2);
    uint64_t window_beats = 0;
    unsigned carriers = static_cast<unsigned>(bench.uniform(128, 400));
    unsigned index = 0;
    bool pending = false;
    for (unsigned n = 0; n < 2000; ++n) {
      if (!pending) {
        dut.in_valid = bench.chance(0.8);
        dut.in_index = index;
        dut.in_last = index == carriers - 1;
        dut.in_llr_i = static_cast<uint8_t>(bench.uniform(0, 63));
        dut.in_llr_q = static_cast<uint8_t>(bench.uniform(0, 63));
      }
      dut.out_ready = bench.chance(ready_chance);
      dut.eval();
      bench.check(!dut.count_bad, "row counts wrong at cycle " + std::to_string(bench.cycle()));
      bench.check(!dut.once_bad, "target row not emitted once at cycle " + std::to_string(bench.cycle()));
      bench.check(!dut.column_bad, "column order wrong at cycle " + std::to_string(bench.cycle()));
      bench.check(!dut.hold_bad, "generator moved in a stall at cycle " + std::to_string(bench.cycle()));
      bench.check(!dut.restart_bad, "block did not start from row 0 at cycle " + std::to_string(bench.cycle()));
      window_beats += dut.out_valid && dut.out_ready;
      const bool fire = dut.in_valid && dut.in_ready;
      if (fire) {
        if (dut.in_last) {
          ++symbols;
          index = 0;
          carriers = static_cast<unsigned>(bench.uniform(128, 400));
        } else {
          ++index;
        }
      }
      pending = dut.in_valid && !dut.in_ready;
      bench.tick();
    }
    bench.check(window_beats >= 64, "fewer than one FC block of beats in window " + std::to_string(window));
    beats += window_beats;
  }
  bench.pass("beats=" + std::to_string(beats) + " symbols=" + std::to_string(symbols));
}
