#include <string>

#include "Vnks_rom_tb_top.h"
#include "nks_tb.h"

int main(int argc, char** argv) {
  nks::Bench<Vnks_rom_tb_top> bench(argc, argv, 50000);
  Vnks_rom_tb_top& dut = bench.dut();
  const unsigned depth = 40;
  const unsigned mask = (1u << 12) - 1;
  auto entry = [&](unsigned i) { return (i * i * 37 + i * 11 + 5) & mask; };

  dut.en = 0;
  bench.reset();
  bool known = false;
  unsigned expected = 0, checks = 0;
  for (unsigned n = 0; n < 20000; ++n) {
    dut.eval();
    if (known) {
      bench.check(dut.rdata == expected, "rdata " + std::to_string(dut.rdata) + " expected " +
                                             std::to_string(expected));
      ++checks;
    }
    dut.en = bench.chance(0.6);
    dut.addr = bench.uniform(0, depth - 1);
    if (dut.en) {
      expected = entry(dut.addr);
      known = true;
    }
    bench.tick();
  }
  bench.pass("checks=" + std::to_string(checks));
}
