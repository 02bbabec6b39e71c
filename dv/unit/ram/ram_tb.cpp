#include <string>
#include <vector>

#include "nks_tb.h"

#ifdef RAM_1R1W
#include "Vnks_ram_1r1w.h"
using Dut = Vnks_ram_1r1w;
#else
#include "Vnks_ram_1rw.h"
using Dut = Vnks_ram_1rw;
#endif

namespace {

using Word = std::vector<uint32_t>;

template <class Port>
void put(Port& port, const Word& word) {
  port = static_cast<Port>(word[0] | (word.size() > 1 ? static_cast<uint64_t>(word[1]) << 32 : 0));
}

template <std::size_t N>
void put(VlWide<N>& port, const Word& word) {
  for (std::size_t i = 0; i < N; ++i) port[i] = i < word.size() ? word[i] : 0;
}

template <class Port>
Word get(const Port& port, unsigned width) {
  const uint64_t value = static_cast<uint64_t>(port);
  Word word{static_cast<uint32_t>(value)};
  if (width > 32) word.push_back(static_cast<uint32_t>(value >> 32));
  return word;
}

template <std::size_t N>
Word get(const VlWide<N>& port, unsigned width) {
  Word word((width + 31) / 32);
  for (std::size_t i = 0; i < word.size(); ++i) word[i] = port[i];
  return word;
}

std::string hex(const Word& word) {
  std::string text;
  char part[12];
  for (auto it = word.rbegin(); it != word.rend(); ++it) {
    std::snprintf(part, sizeof part, "%08x", *it);
    text += part;
  }
  return text;
}

}  // namespace

int main(int argc, char** argv) {
  nks::Bench<Dut> bench(argc, argv, 100000);
  Dut& dut = bench.dut();

  const unsigned depth = bench.plusarg("depth", 0);
  const unsigned width = bench.plusarg("width", 0);
  const uint64_t cycles = bench.plusarg("cycles", 30000);
  bench.check(depth > 0 && width > 0, "+depth and +width must match the build");
  const uint64_t reset_at = bench.uniform(cycles / 3, cycles / 2);

  auto random_word = [&]() {
    Word word((width + 31) / 32);
    for (auto& part : word) part = static_cast<uint32_t>(bench.uniform(0, 0xffffffffu));
    if (width % 32) word.back() &= (1u << (width % 32)) - 1;
    return word;
  };

  std::vector<Word> memory(depth);
  std::vector<bool> written(depth, false);
  Word expected;  // read data now on rdata, empty when unknown
  uint64_t reads = 0, writes = 0, checked = 0;

#ifdef RAM_1R1W
  dut.wen = 0;
  dut.ren = 0;
#else
  dut.en = 0;
  dut.we = 0;
#endif
  bench.reset();

  for (uint64_t n = 0; n < cycles; ++n) {
    // Contents survive a reset, but the read data is unknown until the next read
    if (n == reset_at) {
#ifdef RAM_1R1W
      dut.wen = 0;
      dut.ren = 0;
#else
      dut.en = 0;
#endif
      bench.reset(3);
      expected.clear();
    }

    if (!expected.empty()) {
      const Word actual = get(dut.rdata, width);
      bench.check(actual == expected, "rdata " + hex(actual) + " expected " + hex(expected) + " at cycle " +
                                          std::to_string(n));
      ++checked;
    }

    const unsigned write_addr = bench.uniform(0, depth - 1);
    unsigned read_addr = bench.uniform(0, depth - 1);
    const Word data = random_word();
#ifdef RAM_1R1W
    const bool write = bench.chance(0.5);
    bool read = bench.chance(0.5);
    if (write && read && read_addr == write_addr) read_addr = (read_addr + 1) % depth;
    dut.wen = write;
    dut.waddr = write_addr;
    put(dut.wdata, data);
    dut.ren = read;
    dut.raddr = read_addr;
#else
    const bool enable = bench.chance(0.8);
    const bool write = enable && bench.chance(0.5);
    const bool read = enable && !write;
    read_addr = write_addr;
    dut.en = enable;
    dut.we = write;
    dut.addr = write_addr;
    put(dut.wdata, data);
#endif

    if (read) {
      expected = written[read_addr] ? memory[read_addr] : Word();
      ++reads;
    }
    if (write) {
      memory[write_addr] = data;
      written[write_addr] = true;
      ++writes;
    }
    bench.tick();
  }

  bench.check(checked > cycles / 4, "too few read checks");
  bench.pass("reads=" + std::to_string(reads) + " writes=" + std::to_string(writes) +
             " checks=" + std::to_string(checked));
}
