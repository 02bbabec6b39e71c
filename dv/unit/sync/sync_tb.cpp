#include <deque>
#include <string>

#include "Vnks_sync_tb_top.h"
#include "nks_tb.h"

int main(int argc, char** argv) {
  nks::Bench<Vnks_sync_tb_top> bench(argc, argv, 50000);
  Vnks_sync_tb_top& dut = bench.dut();
  const unsigned reset_value = 5;
  const unsigned stages = 3;

  for (unsigned round = 0; round < 20; ++round) {
    // Reset is asserted without a clock edge
    dut.rst_n = 1;
    dut.eval();
    dut.rst_n = 0;
    dut.eval();
    bench.check(dut.sync_out == reset_value, "sync_out not at its reset value");
    bench.check(!dut.rst_n_out, "reset output not asserted at once");
    for (unsigned n = bench.uniform(1, 4); n > 0; --n) bench.tick();
    dut.rst_n = 1;
    dut.eval();

    // Release after exactly the configured number of edges
    std::deque<unsigned> history;
    for (unsigned edge = 1; edge <= 300; ++edge) {
      if (bench.chance(0.3)) dut.async_in = bench.uniform(0, 7);
      dut.eval();
      history.push_back(dut.async_in);
      if (history.size() > 2) history.pop_front();
      bench.tick();
      bench.check(dut.rst_n_out == (edge >= stages), "reset output released at the wrong edge");
      const unsigned expected = edge >= 2 ? history.front() : reset_value;
      bench.check(dut.sync_out == expected, "sync_out " + std::to_string(dut.sync_out) + " expected " +
                                                std::to_string(expected) + " after edge " + std::to_string(edge));
    }
  }
  bench.pass();
}
