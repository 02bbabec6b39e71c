#include <string>

#include "Vnks_fifo_check.h"
#include "nks_tb.h"

int main(int argc, char** argv) {
  nks::Bench<Vnks_fifo_check> bench(argc, argv, 100000);
  Vnks_fifo_check& dut = bench.dut();

  dut.tag = bench.uniform(0, 13);
  dut.in_valid = 0;
  dut.out_ready = 0;
  bench.reset();

  // The checker's counters stop after 15 items, so a new tag is drawn under
  // reset every 300 cycles
  uint64_t stalls = 0, windows = 0;
  bool pending = false;  // offered and not yet taken
  for (unsigned n = 0; n < 30000; ++n) {
    if (n % 300 == 299) {
      dut.in_valid = 0;
      pending = false;
      dut.tag = bench.uniform(0, 13);
      bench.reset(2);
      ++windows;
    }
    const bool hold = pending;
    if (!hold) {
      dut.in_valid = bench.chance(0.6);
      dut.in_data = bench.uniform(0, 15);
    }
    dut.out_ready = bench.chance(0.6);
    dut.eval();
    bench.check(dut.environment_ok, "harness broke the input protocol");
    bench.check(!dut.bad, "checker flagged the design at cycle " + std::to_string(n));
    stalls += hold;
    pending = dut.in_valid && !dut.in_ready;
    bench.tick();
  }
  bench.pass("windows=" + std::to_string(windows) + " input_stalls=" + std::to_string(stalls));
}
