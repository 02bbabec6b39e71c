#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "Vnks_top.h"
#include "nks_regs.h"
#include "nks_tb.h"

namespace {

constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlverr = 2;
constexpr uint32_t kAllOnes = 0xFFFFFFFFu;

enum class Access { ro, rw, w1c, wo, command };

// The header gives addresses and field macros only, so reset values, access
// and field widths come from the interface chapter's register table. Every
// address is the header's.
struct Register {
  uint32_t address;
  std::string name;
  Access access;
  uint32_t reset;
  uint32_t fields;  // bits a write of all ones sets, for RW registers
  bool tonemap_estimator = false;
};

std::vector<Register> chapter_table() {
  std::vector<Register> table = {
      {NKS_ID, "ID", Access::ro, 0x4E4B5301u, 0},
      {NKS_CTRL, "CTRL", Access::rw, 0, 0x7},
      {NKS_STATUS, "STATUS", Access::ro, 0, 0},
      {NKS_IRQ_STATUS, "IRQ_STATUS", Access::w1c, 0, 0x7FF},
      {NKS_IRQ_ENABLE, "IRQ_ENABLE", Access::rw, 0, 0x7FF},
      {NKS_STATION, "STATION", Access::rw, 0, 0xFF},
      {NKS_RX_CFG, "RX_CFG", Access::command, 0x108, 0x11F},
      {NKS_ROBO_GI, "ROBO_GI", Access::command, 756, 0x1FFF},
      {NKS_TX_ABORT, "TX_ABORT", Access::wo, 0, 0},
      {NKS_TX_QUEUE, "TX_QUEUE", Access::ro, 0, 0},
      {NKS_MISSED_COUNT, "MISSED_COUNT", Access::ro, 0, 0},
      {NKS_DROPPED_COUNT, "DROPPED_COUNT", Access::ro, 0, 0},
      {NKS_FC_FAIL_COUNT, "FC_FAIL_COUNT", Access::ro, 0, 0},
      {NKS_PB_LEN_ERR_COUNT, "PB_LEN_ERR_COUNT", Access::ro, 0, 0},
      {NKS_ORPHAN_COUNT, "ORPHAN_COUNT", Access::ro, 0, 0},
      {NKS_VERSION, "VERSION", Access::ro, 0x100, 0},
      {NKS_RIFS, "RIFS", Access::rw, 36000, 0xFFFFF},
      {NKS_CIFS, "CIFS", Access::rw, 40000, 0xFFFFF},
      {NKS_EIFS, "EIFS", Access::rw, 1168256, 0xFFFFFF},
      {NKS_BIFS, "BIFS", Access::rw, 8000, 0xFFFFF},
      {NKS_RESP_WAIT, "RESP_WAIT", Access::rw, 100000, 0xFFFFF},
      {NKS_LFSR_SEED, "LFSR_SEED", Access::command, 0xACE1, 0xFFFF},
      {NKS_LINE_CFG, "LINE_CFG", Access::rw, 8000000, 0xFFFFFF},
      {NKS_LINE_PERIOD, "LINE_PERIOD", Access::ro, 0, 0},
      {NKS_TM_COMMIT, "TM_COMMIT", Access::command, 0, 0},
      {NKS_TM_STAGE_CFG, "TM_STAGE_CFG", Access::rw, 0, 0x1FFF0003},
      {NKS_BAND_STAGE, "BAND_STAGE", Access::rw, 0, 0x1},
      {NKS_MASK_INFO, "MASK_INFO", Access::ro, 1155, 0},
  };

  // Back-off defaults
  const uint32_t window_low[4] = {7, 15, 31, 63};
  const uint32_t window_high[4] = {7, 15, 15, 31};
  const uint32_t deferral[4] = {0, 1, 3, 15};
  for (uint32_t p = 0; p < 4; ++p) {
    for (uint32_t b = 0; b < 4; ++b) {
      const uint32_t window = p < 2 ? window_low[b] : window_high[b];
      table.push_back({NKS_BACKOFF(p, b), "BACKOFF[" + std::to_string(p) + "][" + std::to_string(b) + "]",
                       Access::rw, window | (deferral[b] << 8), 0xFFF});
    }
    table.push_back({NKS_BACKOFF_STATE(p), "BACKOFF_STATE[" + std::to_string(p) + "]", Access::ro, 0, 0});
  }
  for (uint32_t n = 0; n < NKS_NUM_ACCESS_REGIONS; ++n) {
    table.push_back({NKS_ACCESS_REGION(n), "ACCESS_REGION[" + std::to_string(n) + "]", Access::rw, 0, 0x80FF3FFF});
  }
  for (uint32_t n = 0; n < NKS_NUM_TM_REGIONS; ++n) {
    table.push_back({NKS_TM_REGION(n), "TM_REGION[" + std::to_string(n) + "]", Access::rw, 0, 0x800F0FFF});
  }
  for (uint32_t n = 0; n < NKS_NUM_MAPS; ++n) {
    table.push_back({NKS_MAP_INFO_A(n), "MAP_INFO_A[" + std::to_string(n) + "]", Access::ro, 0, 0});
    table.push_back({NKS_MAP_INFO_B(n), "MAP_INFO_B[" + std::to_string(n) + "]", Access::ro, 0, 0});
  }

  // Tone-map estimator, read once the clear after reset has ended
  const std::vector<Register> estimator = {
      {NKS_TME_CTRL, "TME_CTRL", Access::rw, 0x00FF0730, 0x00FF0771},
      {NKS_TME_MARGIN, "TME_MARGIN", Access::rw, 0x002C1B00, 0x00FFFFFF},
      {NKS_TME_THRESH(0), "TME_THRESH[0]", Access::rw, 43u | (55u << 16), 0x01FF01FF},
      {NKS_TME_THRESH(1), "TME_THRESH[1]", Access::rw, 64u | (68u << 16), 0x01FF01FF},
      {NKS_TME_THRESH(2), "TME_THRESH[2]", Access::rw, 86u | (113u << 16), 0x01FF01FF},
      {NKS_TME_THRESH(3), "TME_THRESH[3]", Access::rw, 142u | (171u << 16), 0x01FF01FF},
      {NKS_TME_CMD, "TME_CMD", Access::command, 0, 0},
      {NKS_TME_STATUS, "TME_STATUS", Access::ro, 0, 0},
      {NKS_TME_READ, "TME_READ", Access::command, 0, 0},
      {NKS_TME_CODES, "TME_CODES", Access::ro, 0, 0},
      {NKS_TME_SNR0, "TME_SNR0", Access::ro, 0, 0},
      {NKS_TME_SNR1, "TME_SNR1", Access::ro, 0, 0},
  };
  for (Register entry : estimator) {
    entry.tonemap_estimator = true;
    table.push_back(entry);
  }
  for (uint32_t r = 0; r < NKS_NUM_TME_REGIONS; ++r) {
    const std::string index = "[" + std::to_string(r) + "]";
    table.push_back({NKS_TME_REGION_A(r), "TME_REGION_A" + index, Access::ro, 0x00020000, 0, true});
    table.push_back({NKS_TME_REGION_B(r), "TME_REGION_B" + index, Access::ro, 0, 0, true});
    table.push_back({NKS_TME_REGION_C(r), "TME_REGION_C" + index, Access::ro, 0x02000000, 0, true});
  }

  // Staging areas
  for (uint32_t w = 0; w < NKS_TM_STAGE_WORDS; ++w) {
    table.push_back({NKS_TM_STAGE(w), "TM_STAGE[" + std::to_string(w) + "]", Access::rw, 0, kAllOnes});
  }
  for (uint32_t w = 0; w < NKS_MASK_STAGE_WORDS; ++w) {
    table.push_back({NKS_MASK_STAGE(w), "MASK_STAGE[" + std::to_string(w) + "]", Access::rw, 0, kAllOnes});
  }
  return table;
}

// Holes of the map, none of them next to a register that the header names
constexpr uint32_t kUnmapped[] = {0x0028, 0x002C, 0x0048, 0x00FC, 0x0120, 0x013C, 0x0190, 0x01FC, 0x0240, 0x027C,
                                  0x02A0, 0x02FC, 0x0310, 0x03FC, 0x0480, 0x04FC, 0x0530, 0x057C, 0x058C,
                                  0x0600, 0x0FFC, 0x1500, 0x2000, 0x8000, 0xFFFC};

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", value);
  return text;
}

class RegisterBench : public nks::Bench<Vnks_top> {
 public:
  RegisterBench(int argc, char** argv) : nks::Bench<Vnks_top>(argc, argv, 2000000) {
    auto& d = dut();
    d.s_axil_awvalid = 0;
    d.s_axil_wvalid = 0;
    d.s_axil_bready = 0;
    d.s_axil_arvalid = 0;
    d.s_axil_rready = 0;
    d.s_axis_txfc_tvalid = 0;
    d.s_axis_txpb_tvalid = 0;
    d.m_axis_rxfc_tready = 1;
    d.m_axis_rxpb_tready = 1;
    d.afe_tick = 0;
    d.adc_data = 0;
    d.mains_zc = 0;
    trace = plusarg("trace", 0) != 0;
  }

  // One clock with the AFE tick and a quiet ADC
  void step() {
    auto& d = dut();
    d.afe_tick = cycle() % 4 == 0;
    d.adc_data = static_cast<uint16_t>(uniform(0, 15) - 8) & 0xFFF;
    d.eval();
    tick();
  }

  struct Result {
    uint32_t data = 0;
    uint32_t resp = 0;
  };

  Result read(uint32_t address) {
    auto& d = dut();
    d.s_axil_arvalid = 1;
    d.s_axil_araddr = address;
    d.s_axil_rready = 1;
    bool taken = false;
    Result result;
    for (int k = 0; k < 1000; ++k) {
      d.eval();
      const bool handshake = d.s_axil_arvalid && d.s_axil_arready;
      const bool response = d.s_axil_rvalid != 0;
      if (response) {
        result.data = d.s_axil_rdata;
        result.resp = d.s_axil_rresp;
      }
      step();
      if (handshake) {
        taken = true;
        d.s_axil_arvalid = 0;
      }
      if (response) {
        d.s_axil_rready = 0;
        return result;
      }
    }
    fail("read of " + hex(address) + (taken ? " got no response" : " was not taken"));
  }

  Result write(uint32_t address, uint32_t data, uint32_t strobe = 0xF) {
    if (trace) std::printf("  cycle %llu: write %s of %s\n", static_cast<unsigned long long>(cycle()),
                           hex(address).c_str(), hex(data).c_str());
    auto& d = dut();
    d.s_axil_awvalid = 1;
    d.s_axil_awaddr = address;
    d.s_axil_wvalid = 1;
    d.s_axil_wdata = data;
    d.s_axil_wstrb = strobe;
    d.s_axil_bready = 1;
    Result result;
    for (int k = 0; k < 1000; ++k) {
      d.eval();
      const bool aw = d.s_axil_awvalid && d.s_axil_awready;
      const bool w = d.s_axil_wvalid && d.s_axil_wready;
      const bool response = d.s_axil_bvalid != 0;
      if (response) result.resp = d.s_axil_bresp;
      step();
      if (aw) d.s_axil_awvalid = 0;
      if (w) d.s_axil_wvalid = 0;
      if (response) {
        d.s_axil_bready = 0;
        return result;
      }
    }
    fail("write of " + hex(address) + " got no response");
  }

  // A difference is noted and the run goes on, so one run lists every case
  void expect(bool condition, const std::string& what) {
    ++checks;
    if (condition) return;
    std::printf("  mismatch: %s\n", what.c_str());
    mismatches.push_back(what);
  }

  void expect_read(uint32_t address, uint32_t value, const std::string& what) {
    const Result result = read(address);
    expect(result.resp == kOkay && result.data == value,
           what + ": expected " + hex(value) + " OKAY, seen " + hex(result.data) + (result.resp ? " SLVERR" : " OKAY"));
  }

  void expect_write(uint32_t address, uint32_t data, uint32_t resp, const std::string& what, uint32_t strobe = 0xF) {
    const Result result = write(address, data, strobe);
    expect(result.resp == resp, what + ": write of " + hex(data) + " answered " + (result.resp ? "SLVERR" : "OKAY") +
                                    ", expected " + (resp ? "SLVERR" : "OKAY"));
  }

  // Polls until `done` holds for the value at `address`
  template <typename Done>
  uint32_t poll(uint32_t address, Done done, long limit, const std::string& what) {
    const uint64_t start = cycle();
    for (;;) {
      const uint32_t value = read(address).data;
      if (done(value)) return value;
      if (long(cycle() - start) > limit) fail(what + ": still " + hex(value) + " after " + std::to_string(limit) +
                                              " cycles");
    }
  }

  bool trace = false;  // each write on stdout
  long checks = 0;
  std::vector<std::string> mismatches;
};

// RESET VALUES

// Every register but the estimator's from the third cycle after rst_n rises,
// the estimator's once the clear that follows reset has ended. STATUS[6]
// rises when the reset mask's period is built, which the chapter describes,
// so it is read first.
void reset_values(RegisterBench& bench, const std::vector<Register>& table) {
  for (const Register& entry : table) {
    if (entry.tonemap_estimator || entry.access == Access::wo) continue;
    bench.expect_read(entry.address, entry.reset, entry.name + " after reset");
  }
  bench.poll(NKS_TME_STATUS, [](uint32_t v) { return !(v & NKS_TME_BUSY); }, 200000, "TME_STATUS after reset");
  for (const Register& entry : table) {
    if (entry.tonemap_estimator) bench.expect_read(entry.address, entry.reset, entry.name + " after reset");
  }
  const uint32_t status =
      bench.poll(NKS_STATUS, [](uint32_t v) { return v & NKS_STATUS_PREAMBLE_READY; }, 400000, "PREAMBLE_READY");
  bench.expect(status == NKS_STATUS_PREAMBLE_READY,
               "STATUS once the reset mask's period is built: expected " + hex(NKS_STATUS_PREAMBLE_READY) +
                   ", seen " + hex(status));
}

// ACCESS TYPES

// A read-only register answers a write with SLVERR and keeps its value.
void read_only(RegisterBench& bench, const std::vector<Register>& table) {
  for (const Register& entry : table) {
    if (entry.access != Access::ro) continue;
    const uint32_t before = bench.read(entry.address).data;
    bench.expect_write(entry.address, kAllOnes, kSlverr, entry.name);
    bench.expect_read(entry.address, before, entry.name + " after a write of ones");
  }
}

// Ones land only in the listed fields, byte enables select bytes, and the
// reset value is written back.
void read_write(RegisterBench& bench, const std::vector<Register>& table) {
  for (const Register& entry : table) {
    if (entry.access != Access::rw) continue;
    bench.expect_write(entry.address, kAllOnes, kOkay, entry.name);
    bench.expect_read(entry.address, entry.fields, entry.name + " after a write of ones");
    const uint32_t strobe = entry.address & 0x4 ? 0x5 : 0xA;
    uint32_t lanes = 0;
    for (int b = 0; b < 4; ++b) lanes |= ((strobe >> b) & 1) ? 0xFFu << (8 * b) : 0;
    bench.expect_write(entry.address, 0, kOkay, entry.name, strobe);
    bench.expect_read(entry.address, entry.fields & ~lanes,
                      entry.name + " after a write of zeros with strobe " + std::to_string(strobe));
    bench.expect_write(entry.address, entry.reset, kOkay, entry.name);
    bench.expect_read(entry.address, entry.reset, entry.name + " written back");
  }
}

// Registers whose writes are checked or start an action
void checked_writes(RegisterBench& bench) {
  // Iteration limit 1 to 16
  bench.expect_write(NKS_RX_CFG, 0, kSlverr, "RX_CFG limit 0");
  bench.expect_write(NKS_RX_CFG, 17, kSlverr, "RX_CFG limit 17");
  bench.expect_read(NKS_RX_CFG, 0x108, "RX_CFG after refused writes");
  bench.expect_write(NKS_RX_CFG, 0xFFFFFFF0u, kOkay, "RX_CFG limit 16 with ones elsewhere");
  bench.expect_read(NKS_RX_CFG, 0x110, "RX_CFG after a write of limit 16 and ones");
  bench.expect_write(NKS_RX_CFG, 1, kOkay, "RX_CFG limit 1");
  bench.expect_read(NKS_RX_CFG, 0x001, "RX_CFG limit 1");
  bench.expect_write(NKS_RX_CFG, 0x108, kOkay, "RX_CFG reset value");

  // ROBO_GI from 556 to 4,712
  bench.expect_write(NKS_ROBO_GI, 555, kSlverr, "ROBO_GI 555");
  bench.expect_write(NKS_ROBO_GI, 4713, kSlverr, "ROBO_GI 4713");
  bench.expect_read(NKS_ROBO_GI, 756, "ROBO_GI after refused writes");
  bench.expect_write(NKS_ROBO_GI, 0xFFFFE000u | 4712u, kOkay, "ROBO_GI 4712 with ones above");
  bench.expect_read(NKS_ROBO_GI, 4712, "ROBO_GI 4712");
  bench.expect_write(NKS_ROBO_GI, 556, kOkay, "ROBO_GI 556");
  bench.expect_read(NKS_ROBO_GI, 556, "ROBO_GI 556");
  bench.expect_write(NKS_ROBO_GI, 756, kOkay, "ROBO_GI reset value");

  // A seed of 0 loads 0xACE1
  bench.expect_write(NKS_LFSR_SEED, kAllOnes, kOkay, "LFSR_SEED");
  bench.expect_read(NKS_LFSR_SEED, 0xFFFF, "LFSR_SEED after a write of ones");
  bench.expect_write(NKS_LFSR_SEED, 0, kOkay, "LFSR_SEED");
  bench.expect_read(NKS_LFSR_SEED, 0xACE1, "LFSR_SEED after a write of 0");

  // A tag that is not queued
  bench.expect_write(NKS_TX_ABORT, kAllOnes, kOkay, "TX_ABORT of a tag not queued");
  bench.expect_read(NKS_TX_QUEUE, 0, "TX_QUEUE after TX_ABORT");

  // A carrier read and a clear of no region, each answered with its fields
  bench.expect_write(NKS_TME_READ, NKS_TME_READ_SET(5, 300), kOkay, "TME_READ");
  const uint32_t read_state = bench.poll(NKS_TME_READ, [](uint32_t v) { return !(v >> 31); }, 20000, "TME_READ");
  bench.expect(read_state == NKS_TME_READ_SET(5, 300), "TME_READ after the read: seen " + hex(read_state));
  bench.expect_write(NKS_TME_CMD, NKS_TME_CMD_SET(NKS_TME_CLEAR, 0), kOkay, "TME_CMD");
  const uint32_t command = bench.poll(NKS_TME_CMD, [](uint32_t v) { return !(v >> 31); }, 200000, "TME_CMD");
  bench.expect(command == NKS_TME_CMD_SET(NKS_TME_CLEAR, 0), "TME_CMD after the clear: seen " + hex(command));
}

// IRQ_STATUS: ones clear, zeros keep, reserved bits read 0. A refused mask
// commit sets cause 4 and a map commit cause 3. The staging area is written
// `settle` cycles after the refusal is read.
void write_one_to_clear(RegisterBench& bench, long settle) {
  bench.expect_write(NKS_IRQ_STATUS, kAllOnes, kOkay, "IRQ_STATUS");
  bench.expect_read(NKS_IRQ_STATUS, 0, "IRQ_STATUS after ones with no cause set");

  for (uint32_t w = 0; w < NKS_MASK_STAGE_WORDS; ++w) bench.write(NKS_MASK_STAGE(w), kAllOnes);
  bench.expect_write(NKS_TM_COMMIT, NKS_COMMIT_MASK, kOkay, "TM_COMMIT of a mask without carriers");
  const uint32_t refused =
      bench.poll(NKS_TM_COMMIT, [](uint32_t v) { return !(v & NKS_COMMIT_PENDING); }, 200000, "refused commit");
  bench.expect(refused == (NKS_COMMIT_REFUSED | NKS_COMMIT_MASK),
               "TM_COMMIT after a mask without carriers: seen " + hex(refused));
  for (long k = 0; k < settle; ++k) bench.step();
  for (uint32_t w = 0; w < NKS_MASK_STAGE_WORDS; ++w) bench.write(NKS_MASK_STAGE(w), 0);

  bench.expect_write(NKS_TM_STAGE_CFG, NKS_STAGE_RATE(NKS_RATE_1_2) | NKS_STAGE_GI(556), kOkay, "TM_STAGE_CFG");
  bench.expect_write(NKS_TM_COMMIT, NKS_COMMIT_MAP(3), kOkay, "TM_COMMIT of map 3");
  const uint32_t taken =
      bench.poll(NKS_TM_COMMIT, [](uint32_t v) { return !(v & NKS_COMMIT_PENDING); }, 200000, "map commit");
  bench.expect(taken == NKS_COMMIT_MAP(3), "TM_COMMIT after a map commit: seen " + hex(taken));
  bench.expect_read(NKS_MAP_INFO_B(3), NKS_RATE_1_2 | (556u << 16) | (1u << 31), "MAP_INFO_B[3] after its commit");

  const uint32_t both = NKS_IRQ_COMMIT_DONE | NKS_IRQ_COMMIT_REFUSED;
  bench.expect_read(NKS_IRQ_STATUS, both, "IRQ_STATUS after a refused and a taken commit");
  bench.expect_write(NKS_IRQ_STATUS, ~both, kOkay, "IRQ_STATUS");
  bench.expect_read(NKS_IRQ_STATUS, both, "IRQ_STATUS after zeros on its set bits");
  bench.expect_write(NKS_IRQ_STATUS, NKS_IRQ_COMMIT_DONE, kOkay, "IRQ_STATUS");
  bench.expect_read(NKS_IRQ_STATUS, NKS_IRQ_COMMIT_REFUSED, "IRQ_STATUS after a one on bit 3");
  bench.expect_write(NKS_IRQ_STATUS, kAllOnes, kOkay, "IRQ_STATUS", 0xE);
  bench.expect_read(NKS_IRQ_STATUS, NKS_IRQ_COMMIT_REFUSED, "IRQ_STATUS after ones outside byte 0");
  bench.expect_write(NKS_IRQ_STATUS, kAllOnes, kOkay, "IRQ_STATUS");
  bench.expect_read(NKS_IRQ_STATUS, 0, "IRQ_STATUS after ones");
}

// Unmapped addresses, and the two low address bits
void address_decode(RegisterBench& bench) {
  for (uint32_t address : kUnmapped) {
    bench.expect_write(address, kAllOnes, kSlverr, "unmapped " + hex(address));
    const RegisterBench::Result result = bench.read(address);
    bench.expect(result.resp == kSlverr && result.data == 0,
                 "unmapped read at " + hex(address) + ": seen " + hex(result.data) + (result.resp ? " SLVERR" : " OKAY"));
  }
  bench.expect_read(NKS_ID | 0x3, NKS_ID_VALUE, "ID at byte address 3");
  bench.expect_write(NKS_STATION | 0x2, 0x5A, kOkay, "STATION at byte address 0x16");
  bench.expect_read(NKS_STATION, 0x5A, "STATION after a write at byte address 0x16");
  bench.write(NKS_STATION, 0);
}

}  // namespace

int main(int argc, char** argv) {
  RegisterBench bench(argc, argv);
  auto& d = bench.dut();
  d.rst_n = 0;
  for (int k = 0; k < 8; ++k) bench.step();
  d.rst_n = 1;
  for (int k = 0; k < 2; ++k) bench.step();

  const std::vector<Register> table = chapter_table();
  bench.expect(NKS_ID_VALUE == 0x4E4B5301u, "NKS_ID_VALUE of the header is " + hex(NKS_ID_VALUE));
  bench.expect(NKS_VERSION_VALUE == 0x100u, "NKS_VERSION_VALUE of the header is " + hex(NKS_VERSION_VALUE));
  bench.expect(NKS_VERSION_MAJOR(NKS_VERSION_VALUE) == 1 && NKS_VERSION_MINOR(NKS_VERSION_VALUE) == 0,
               "the header's VERSION fields do not give release 1.0");
  bench.expect(NKS_SYNCP_MIN == 18u && NKS_PROBE_FLOOR == 16u, "the header's mask limits are " +
                                                                   std::to_string(NKS_SYNCP_MIN) + " and " +
                                                                   std::to_string(NKS_PROBE_FLOOR));
  reset_values(bench, table);
  read_only(bench, table);
  read_write(bench, table);
  checked_writes(bench);
  write_one_to_clear(bench, long(bench.plusarg("settle", 0)));
  address_decode(bench);

  std::printf("  %zu registers, %ld checks, %zu mismatches\n", table.size(), bench.checks, bench.mismatches.size());
  if (!bench.mismatches.empty()) bench.fail(std::to_string(bench.mismatches.size()) + " mismatches, first: " +
                                            bench.mismatches.front());
  bench.pass("registers=" + std::to_string(table.size()) + " checks=" + std::to_string(bench.checks));
}
