#include <string>

#include "Vnks_dec_addr_check.h"
#include "nks_tb.h"

// Half-iterations of both decoders back to back or with gaps, a few of them
// aborted, each with a new target symbol.
int main(int argc, char** argv) {
  nks::Bench<Vnks_dec_addr_check> bench(argc, argv, 2000000);
  Vnks_dec_addr_check& dut = bench.dut();
  const unsigned symbols = static_cast<unsigned>(bench.plusarg("symbols", 64));

  dut.start = 0;
  dut.half_abort = 0;
  bench.reset();
  uint64_t starts = 0, aborts = 0;
  for (unsigned n = 0; n < 200000; ++n) {
    dut.start = 0;
    dut.half_abort = 0;
    dut.eval();
    if (!dut.busy && bench.chance(0.3)) {
      dut.start = 1;
      dut.start_decoder = bench.chance(0.6);
      dut.start_first_pass = bench.chance(0.2);
      dut.target = static_cast<uint16_t>(bench.uniform(0, symbols - 1));
      ++starts;
    } else if (dut.busy && bench.chance(0.0005)) {
      dut.half_abort = 1;
      ++aborts;
    }
    dut.eval();
    bench.check(!dut.addr_bad, "read address wrong at cycle " + std::to_string(bench.cycle()));
    bench.check(!dut.bank_bad, "two windows on one bank at cycle " + std::to_string(bench.cycle()));
    bench.check(!dut.once_bad, "target symbol not read once at cycle " + std::to_string(bench.cycle()));
    bench.check(!dut.reads_bad, "half-iteration ended short at cycle " + std::to_string(bench.cycle()));
    bench.check(!dut.helper_bad, "sequencer invariant broken at cycle " + std::to_string(bench.cycle()));
    bench.tick();
  }
  bench.check(starts > 100, "too few half-iterations");
  bench.pass("half_iterations=" + std::to_string(starts) + " aborts=" + std::to_string(aborts));
}
