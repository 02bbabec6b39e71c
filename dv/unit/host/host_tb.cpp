#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <string>
#include <vector>

#include "Vnks_host_tb_top.h"
#include "nks_model.h"
#include "nks_model_tonemap.h"
#include "nks_tb.h"

namespace {

using Dut = Vnks_host_tb_top;
using Bench = nks::Bench<Dut>;

constexpr int kOkay = 0;
constexpr int kSlverr = 2;
constexpr int kMaps = 16;
constexpr int kSlots = 17;
constexpr int kWords = 256;  // tone-map words of a slot
constexpr int kMaskWords = 64;
constexpr int kCarriers = 2048;
constexpr int kFirstCarrier = 74;
constexpr int kLast30 = 1228;
constexpr int kLast50 = 2047;
constexpr int kMinGi = 556;
constexpr int kMaxGi = 4712;
constexpr uint32_t kCommitTimeout = 20000;

// Cycles from a TM_COMMIT write to IRQ_STATUS showing its cause, with no
// frame in flight and the slots otherwise idle (host chapter, "Commits")
constexpr uint64_t kMapCommitCycles = 263;
constexpr uint64_t kMaskCommitCycles = 4103;
constexpr uint64_t kRefuseCycles = 2;
constexpr uint64_t kMaskRefuseCycles = 4103;  // pending until the period build has ended

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

uint32_t byte_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (int k = 0; k < 4; ++k) {
    if (strb >> k & 1) mask |= 0xffu << (8 * k);
  }
  return mask;
}

// REGISTER MODEL

enum class Access { ro, rw, w1c, wo };

struct Reg {
  uint16_t addr;
  std::string name;
  Access access;
  uint32_t reset;
  uint32_t fields;  // writable or readable bits
};

std::vector<Reg> register_map() {
  std::vector<Reg> regs = {
      {0x0000, "ID", Access::ro, 0x4E4B5301u, 0xffffffffu},
      {0x0004, "CTRL", Access::rw, 0, 0x7},
      // PREAMBLE_READY follows the harness, which holds preamble_ready high
      {0x0008, "STATUS", Access::ro, 0x40, 0x3f7f},
      {0x000C, "IRQ_STATUS", Access::w1c, 0, 0x7ff},
      {0x0010, "IRQ_ENABLE", Access::rw, 0, 0x7ff},
      {0x0014, "STATION", Access::rw, 0, 0xff},
      {0x0018, "RX_CFG", Access::rw, 0x108, 0x11f},
      {0x001C, "ROBO_GI", Access::rw, 756, 0x1fff},
      {0x0020, "TX_ABORT", Access::wo, 0, 0xff},
      {0x0024, "TX_QUEUE", Access::ro, 0, 0xff3f},
      {0x0030, "MISSED_COUNT", Access::ro, 0, 0xffffffffu},
      {0x0034, "DROPPED_COUNT", Access::ro, 0, 0xffffffffu},
      {0x0038, "FC_FAIL_COUNT", Access::ro, 0, 0xffffffffu},
      {0x003C, "PB_LEN_ERR_COUNT", Access::ro, 0, 0xffffffffu},
      {0x0040, "ORPHAN_COUNT", Access::ro, 0, 0xffff},
      // Release 1.0: major in bits 15:8, minor in bits 7:0
      {0x0044, "VERSION", Access::ro, 0x0100, 0xffffffffu},
      {0x0100, "RIFS", Access::rw, 36000, 0xfffff},
      {0x0104, "CIFS", Access::rw, 40000, 0xfffff},
      {0x0108, "EIFS", Access::rw, 1168256, 0xffffff},
      {0x010C, "BIFS", Access::rw, 8000, 0xfffff},
      {0x0110, "RESP_WAIT", Access::rw, 100000, 0xfffff},
      {0x0114, "LFSR_SEED", Access::rw, 0xACE1, 0xffff},
      {0x0118, "LINE_CFG", Access::rw, 8000000, 0xffffff},
      {0x011C, "LINE_PERIOD", Access::ro, 0, 0xffffff},
      {0x0300, "TM_COMMIT", Access::rw, 0, 0x10f},
      {0x0304, "TM_STAGE_CFG", Access::rw, 0, 0x1fff0003},
      {0x0308, "BAND_STAGE", Access::rw, 0, 0x1},
      // Committed mask and band after reset: no notches, 1.8 to 30 MHz
      {0x030C, "MASK_INFO", Access::ro, kLast30 - kFirstCarrier + 1, 0x107ff},
      // Estimator settings at reset, as the interface chapter gives them
      {0x0500, "TME_CTRL", Access::rw, 0x00ff0730u, 0x00ff0771u},
      {0x0504, "TME_MARGIN", Access::rw, 0x002c1b00u, 0x00ffffffu},
      {0x0508, "TME_THRESH", Access::rw, 0x0037002bu, 0x01ff01ffu},
      {0x050C, "TME_THRESH", Access::rw, 0x00440040u, 0x01ff01ffu},
      {0x0510, "TME_THRESH", Access::rw, 0x00710056u, 0x01ff01ffu},
      {0x0514, "TME_THRESH", Access::rw, 0x00ab008eu, 0x01ff01ffu},
      {0x0518, "TME_CMD", Access::rw, 0, 0x0000ff01u},
      {0x051C, "TME_STATUS", Access::ro, 0, 0x00ffff03u},
      {0x0520, "TME_READ", Access::rw, 0, 0x01ff0007u},
      {0x0524, "TME_CODES", Access::ro, 0, 0xff3fffffu},
      {0x0528, "TME_SNR0", Access::ro, 0, 0x01ff01ffu},
      {0x052C, "TME_SNR1", Access::ro, 0, 0x01ff01ffu},
  };
  // Region results after the clear that follows reset, which moves every
  // sequence number from 1 to 2
  for (int n = 0; n < 8; ++n) {
    regs.push_back({uint16_t(0x580 + 16 * n), "TME_REGION_A", Access::ro, 0x00020000u, 0x00ff0fffu});
    regs.push_back({uint16_t(0x584 + 16 * n), "TME_REGION_B", Access::ro, 0, 0x0fff7fffu});
    regs.push_back({uint16_t(0x588 + 16 * n), "TME_REGION_C", Access::ro, 0x02000000u, 0xff0fffffu});
  }
  const int windows[2][4] = {{7, 15, 31, 63}, {7, 15, 15, 31}};
  const int deferrals[4] = {0, 1, 3, 15};
  for (int p = 0; p < 4; ++p) {
    for (int b = 0; b < 4; ++b) {
      uint32_t reset = uint32_t(windows[p >= 2][b] | deferrals[b] << 8);
      regs.push_back({uint16_t(0x140 + 16 * p + 4 * b), "BACKOFF", Access::rw, reset, 0xfff});
    }
  }
  for (int p = 0; p < 4; ++p) {
    regs.push_back({uint16_t(0x180 + 4 * p), "BACKOFF_STATE", Access::ro, 0, 0x1fff3u});
  }
  for (int n = 0; n < 16; ++n) {
    regs.push_back({uint16_t(0x200 + 4 * n), "ACCESS_REGION", Access::rw, 0, 0x80ff3fffu});
  }
  for (int n = 0; n < 8; ++n) {
    regs.push_back({uint16_t(0x280 + 4 * n), "TM_REGION", Access::rw, 0, 0x800f0fffu});
  }
  for (int n = 0; n < 16; ++n) {
    regs.push_back({uint16_t(0x400 + 8 * n), "MAP_INFO_A", Access::ro, 0, 0x07ffffff});
    regs.push_back({uint16_t(0x404 + 8 * n), "MAP_INFO_B", Access::ro, 0, 0x9fff0003u});
  }
  for (int w = 0; w < kWords; ++w) {
    regs.push_back({uint16_t(0x1000 + 4 * w), "TM_STAGE", Access::rw, 0, 0xffffffffu});
  }
  for (int w = 0; w < kMaskWords; ++w) {
    regs.push_back({uint16_t(0x1400 + 4 * w), "MASK_STAGE", Access::rw, 0, 0xffffffffu});
  }
  return regs;
}

// TONE-MAP MODEL

using MapWords = std::array<uint32_t, kWords>;
using MaskWords = std::array<uint32_t, kMaskWords>;

int code_bits(int code) {
  static const int bits[16] = {0, 1, 2, 3, 4, 6, 8, 10, 12, 0, 0, 0, 0, 0, 0, 0};
  return bits[code & 15];
}

bool carrier_used(const MaskWords &mask, int band, int carrier) {
  const int last = band ? kLast50 : kLast30;
  return carrier >= kFirstCarrier && carrier <= last && !(mask[carrier / 32] >> (carrier % 32) & 1);
}

int used_count(const MaskWords &mask, int band) {
  int used = 0;
  for (int c = 0; c < kCarriers; ++c) used += carrier_used(mask, band, c);
  return used;
}

// Mask limits and AGC offset of a staged mask (interface chapter, "Tone maps,
// mask and commits", and the receive chapter's AGC rule). SYNCP carrier 8m
// for m = 10 to 153.
constexpr int kFirstSyncp = 10;
constexpr int kLastSyncp = 153;
constexpr int kSyncpMin = 18;
constexpr int kProbeFloor = 16;
constexpr int kMinUsed = 128;

bool syncp_kept(const MaskWords &mask, int m) { return m >= kFirstSyncp && m <= kLastSyncp && !(mask[m / 4] >> (8 * (m % 4)) & 1); }

int syncp_count(const MaskWords &mask) {
  int kept = 0;
  for (int m = kFirstSyncp; m <= kLastSyncp; ++m) kept += syncp_kept(mask, m);
  return kept;
}

int probe_usable(const MaskWords &mask) {
  int usable = 0;
  for (int m = kFirstSyncp + 2; m <= kLastSyncp; ++m) {
    usable += syncp_kept(mask, m) && syncp_kept(mask, m - 1) && syncp_kept(mask, m - 2);
  }
  return usable;
}

int agc_level(int power) {
  if (power < 2) return 0;
  int b = 0;
  while ((power >> (b + 1)) != 0) ++b;
  return 2 * b + (power >> (b - 1) & 1);
}

int syncp_offset(const MaskWords &mask, int band) {
  const int excess = agc_level(used_count(mask, band)) - agc_level(8 * syncp_count(mask)) - 1;
  return std::min(15, std::max(0, excess));
}

bool mask_refused(const MaskWords &mask, int band) {
  return used_count(mask, band) < kMinUsed || syncp_count(mask) < kSyncpMin || probe_usable(mask) < kProbeFloor;
}

// MAP_INFO_A of a map under a mask and band, from the modulation chapter
uint32_t count_map_info_a(const MapWords &map, const MaskWords &mask, int band) {
  uint32_t bits = 0;
  uint32_t loaded = 0;
  bool reserved = false;
  for (int c = 0; c < kCarriers; ++c) {
    if (!carrier_used(mask, band, c)) continue;
    const int code = map[c / 8] >> (4 * (c % 8)) & 15;
    bits += code_bits(code);
    loaded += code >= 1 && code <= 8;
    reserved |= code >= 9;
  }
  return bits | uint32_t(reserved) << 15 | loaded << 16;
}

// The same totals from the reference model's commit helper, which must agree
uint32_t map_info_a(const MapWords &map, const MaskWords &mask, int band) {
  nks::ToneMap tone_map;
  nks::CarrierMask carrier_mask;
  for (int c = 0; c < kCarriers; ++c) {
    tone_map.code[c] = uint8_t(map[c / 8] >> (4 * (c % 8)) & 15);
    carrier_mask.notched[c] = uint8_t(mask[c / 32] >> (c % 32) & 1);
  }
  carrier_mask.band = band ? nks::Band::mhz50 : nks::Band::mhz30;
  const nks::MapTotals totals = nks::map_totals(tone_map, carrier_mask);
  const uint32_t model = uint32_t(totals.bits_per_symbol) | uint32_t(totals.reserved) << 15 |
                         uint32_t(totals.loaded_carriers) << 16;
  const uint32_t counted = count_map_info_a(map, mask, band);
  if (model != counted) {
    std::printf("FAIL %s: the model's totals %08x differ from the harness count %08x\n", NKS_TEST_NAME, model,
                counted);
    std::exit(1);
  }
  return model;
}

struct MapState {
  std::array<MapWords, kSlots> slot{};  // physical contents
  std::array<int, kMaps> slot_of_map{};
  int staging = kMaps;
  std::array<uint32_t, kMaps> info_a{};
  std::array<uint32_t, kMaps> info_b{};
  MaskWords mask_staged{};
  MaskWords mask{};
  int band_staged = 0;
  int band = 0;
  uint32_t stage_cfg = 0;

  MapState() {
    for (int n = 0; n < kMaps; ++n) slot_of_map[n] = n;
  }

  uint32_t mask_info() const { return uint32_t(used_count(mask, band)) | uint32_t(band) << 16; }

  // A map commit taking effect: the staging slot becomes map n's slot
  void take_map(int n, uint32_t info_b_word) {
    const int old_slot = slot_of_map[n];
    slot_of_map[n] = staging;
    staging = old_slot;
    info_a[n] = map_info_a(slot[slot_of_map[n]], mask, band);
    info_b[n] = info_b_word;
  }

  // A mask commit taking effect: every map's totals change
  void take_mask() {
    mask = mask_staged;
    band = band_staged;
    for (int m = 0; m < kMaps; ++m) info_a[m] = map_info_a(slot[slot_of_map[m]], mask, band);
  }
};

// HARNESS

class Harness {
 public:
  Harness(int argc, char **argv) : bench_(argc, argv, 4000000), dut_(bench_.dut()) {
    idle();
    bench_.reset();
    clear_count_ = 0;
  }

  Bench &bench() { return bench_; }
  Dut &dut() { return dut_; }

  void idle() {
    Dut &d = dut_;
    d.s_axil_awvalid = 0;
    d.s_axil_wvalid = 0;
    d.s_axil_bready = 0;
    d.s_axil_arvalid = 0;
    d.s_axil_rready = 0;
    d.s_axil_wstrb = 0xf;
    d.txfc_tvalid = 0;
    d.txpb_tvalid = 0;
    d.rxfc_tready = 0;
    d.rxpb_tready = 0;
    d.desc_ready = 0;
    d.unit_txpb_tready = 0;
    d.unit_rxpb_tvalid = 0;
    d.unit_rxfc_tvalid = 0;
    d.unit_status_tvalid = 0;
    d.tx_tm_valid = 0;
    d.rx_tm_valid = 0;
    d.tx_nm_valid = 0;
    d.rx_nm_valid = 0;
    d.query_valid = 0;
    d.tx_in_flight = 0;
    d.rx_in_flight = 0;
    d.line_locked = 0;
    d.line_free_running = 0;
    d.tx_queued = 0;
    d.head_tag = 0;
    d.line_period = 0;
    d.backoff_bpc = 0;
    d.backoff_deferral = 0;
    d.backoff_count = 0;
    d.backoff_held = 0;
    d.orphan_count = 0;
    d.table_map = 0;
    d.select_priority = 0;
    d.select_level = 0;
    d.preset_counters = 0;
    d.period_built = 1;
    d.shaper_idle = 1;
    d.preamble_ready = 1;
    d.flight_start = 0;
    d.flight_info = 0;
    d.flight_sym_count = 0;
    d.flight_fc_fail = 0;
    d.flight_done = 0;
    d.flight_frame_id = 0;
    d.flight_drop = 0;
    d.flight_drop_id = 0;
    d.sound_valid = 0;
    d.frame_start = 0;
    d.frame_start_id = 0;
    d.engine_region_valid = 0;
    d.engine_region = 0;
    clear_events();
  }

  void clear_events() {
    Dut &d = dut_;
    d.ev_pb_status = 0;
    d.ev_missed = 0;
    d.ev_dropped = 0;
    d.ev_fc_failed = 0;
    d.ev_pb_len_error = 0;
    d.ev_line_lost = 0;
    d.ev_tx_underrun = 0;
  }

  // One clock, with the per-cycle hook run on the settled inputs first
  void tick() {
    if (hook_) hook_();
    dut_.eval();
    bench_.tick();
    clear_events();
    ++clear_count_;
  }

  void ticks(int count) {
    for (int i = 0; i < count; ++i) tick();
  }

  void set_hook(std::function<void()> hook) { hook_ = std::move(hook); }

  // AXI4-LITE DRIVER
  // The address and data channels start after their own random delays.
  int write(uint16_t addr, uint32_t data, uint8_t strb = 0xf, bool random_delays = true, bool eager_b = false) {
    Dut &d = dut_;
    int aw_delay = random_delays ? int(bench_.uniform(0, 3)) : 0;
    int w_delay = random_delays ? int(bench_.uniform(0, 3)) : 0;
    bool aw_done = false;
    bool w_done = false;
    int guard = 0;
    while (!aw_done || !w_done) {
      d.s_axil_awvalid = !aw_done && aw_delay == 0;
      d.s_axil_awaddr = addr;
      d.s_axil_wvalid = !w_done && w_delay == 0;
      d.s_axil_wdata = data;
      d.s_axil_wstrb = strb;
      d.eval();
      const bool aw_fire = d.s_axil_awvalid && d.s_axil_awready;
      const bool w_fire = d.s_axil_wvalid && d.s_axil_wready;
      tick();
      aw_done |= aw_fire;
      w_done |= w_fire;
      if (aw_delay > 0) --aw_delay;
      if (w_delay > 0) --w_delay;
      bench_.check(++guard < 1000, "write address or data never taken at " + hex(addr));
    }
    d.s_axil_awvalid = 0;
    d.s_axil_wvalid = 0;
    return wait_b(eager_b);
  }

  // Records the cycle in which bvalid first rose
  int wait_b(bool eager) {
    Dut &d = dut_;
    int guard = 0;
    bool seen = false;
    d.s_axil_bready = eager || bench_.chance(0.7);
    while (true) {
      d.eval();
      if (d.s_axil_bvalid && !seen) {
        seen = true;
        last_b_cycle_ = bench_.cycle();
      }
      if (d.s_axil_bvalid && d.s_axil_bready) {
        const int resp = d.s_axil_bresp;
        tick();
        d.s_axil_bready = 0;
        return resp;
      }
      tick();
      d.s_axil_bready = eager || bench_.chance(0.7);
      bench_.check(++guard < 2000, "no write response");
    }
  }

  uint32_t read(uint16_t addr, int *resp = nullptr) {
    Dut &d = dut_;
    int guard = 0;
    d.s_axil_arvalid = 1;
    d.s_axil_araddr = addr;
    while (true) {
      d.eval();
      const bool fire = d.s_axil_arready;
      tick();
      if (fire) break;
      bench_.check(++guard < 1000, "read address never taken at " + hex(addr));
    }
    d.s_axil_arvalid = 0;
    d.s_axil_rready = bench_.chance(0.7);
    guard = 0;
    while (true) {
      d.eval();
      if (d.s_axil_rvalid && d.s_axil_rready) {
        const uint32_t data = d.s_axil_rdata;
        if (resp) *resp = d.s_axil_rresp;
        tick();
        d.s_axil_rready = 0;
        return data;
      }
      tick();
      d.s_axil_rready = bench_.chance(0.7);
      bench_.check(++guard < 2000, "no read data at " + hex(addr));
    }
  }

  uint32_t read_ok(uint16_t addr) {
    int resp = -1;
    const uint32_t data = read(addr, &resp);
    bench_.check(resp == kOkay, "read of " + hex(addr) + " got response " + std::to_string(resp));
    return data;
  }

  void write_ok(uint16_t addr, uint32_t data, uint8_t strb = 0xf) {
    const int resp = write(addr, data, strb);
    bench_.check(resp == kOkay, "write of " + hex(addr) + " got response " + std::to_string(resp));
  }

  uint64_t last_b_cycle() const { return last_b_cycle_; }

  // Waits for a pending commit to end and returns TM_COMMIT
  uint32_t wait_commit() {
    uint64_t start = bench_.cycle();
    while (true) {
      const uint32_t commit = read_ok(0x0300);
      if (!(commit >> 31)) return commit;
      bench_.check(bench_.cycle() - start < kCommitTimeout, "commit still pending");
      ticks(20);
    }
  }

 private:
  Bench bench_;
  Dut &dut_;
  std::function<void()> hook_;
  uint64_t last_b_cycle_ = 0;
  uint64_t clear_count_ = 0;
};

// TONE-MAP PORT CHECK
// Reads every group of every physical slot, transmit and receive ports in the
// same cycles, on one slot in half the cycles (other groups or the same group)
// and on different slots in the rest, and the mask through both mask ports.
void check_read_ports(Harness &h, const MapState &model) {
  Dut &d = h.dut();
  Bench &b = h.bench();
  for (int s = 0; s < kSlots; ++s) {
    const int other = (s + 1 + int(b.uniform(0, kSlots - 2))) % kSlots;
    for (int g = 0; g <= kWords; ++g) {
      const bool issue = g < kWords;
      const bool same_slot = b.chance(0.5);
      const int rx_group = same_slot && b.chance(0.2) ? g % kWords : (g * 37 + 5) % kWords;
      const int rx_slot = same_slot ? s : other;
      d.tx_tm_valid = issue;
      d.tx_tm_slot = s;
      d.tx_tm_group = g % kWords;
      d.rx_tm_valid = issue && b.chance(0.8);
      d.rx_tm_slot = rx_slot;
      d.rx_tm_group = rx_group;
      d.tx_nm_valid = issue;
      d.tx_nm_group = g % kWords;
      d.rx_nm_valid = issue;
      d.rx_nm_group = rx_group;
      const bool rx_issued = d.rx_tm_valid;
      h.tick();
      d.eval();
      if (!issue) break;
      b.check(d.tx_tm_rsp_valid && d.tx_nm_rsp_valid && d.rx_nm_rsp_valid, "read response missing");
      b.check(d.tx_tm_codes == model.slot[s][g],
              "TX tone-map read slot " + std::to_string(s) + " group " + std::to_string(g) + ": " +
                  hex(d.tx_tm_codes) + " expected " + hex(model.slot[s][g]));
      b.check(!rx_issued || (d.rx_tm_rsp_valid && d.rx_tm_codes == model.slot[rx_slot][rx_group]),
              "RX tone-map read slot " + std::to_string(rx_slot) + " group " + std::to_string(rx_group) + ": " +
                  hex(d.rx_tm_codes) + " expected " + hex(model.slot[rx_slot][rx_group]));
      b.check(!(rx_issued == false && d.rx_tm_rsp_valid), "RX response without request");
      const uint32_t tx_mask = model.mask[g / 4] >> (8 * (g % 4)) & 0xff;
      const uint32_t rx_mask = model.mask[rx_group / 4] >> (8 * (rx_group % 4)) & 0xff;
      b.check(d.tx_nm_mask == tx_mask, "TX mask read group " + std::to_string(g));
      b.check(d.rx_nm_mask == rx_mask, "RX mask read group " + std::to_string(rx_group));
    }
    d.tx_tm_valid = d.rx_tm_valid = d.tx_nm_valid = d.rx_nm_valid = 0;
    h.tick();
  }
}

// Committed state as seen by the channel-access engine, the query and MAP_INFO
void check_committed(Harness &h, const MapState &model) {
  Dut &d = h.dut();
  Bench &b = h.bench();
  for (int n = 0; n < kMaps; ++n) {
    d.table_map = n;
    d.eval();
    b.check(d.table_slot == model.slot_of_map[n],
            "map " + std::to_string(n) + " in slot " + std::to_string(d.table_slot) + ", expected " +
                std::to_string(model.slot_of_map[n]));
    b.check(d.table_bits == (model.info_a[n] & 0x7fff), "table bits of map " + std::to_string(n));
    b.check(d.table_rate == (model.info_b[n] & 3), "table rate of map " + std::to_string(n));
    b.check(d.table_gi == (model.info_b[n] >> 16 & 0x1fff), "table GI of map " + std::to_string(n));
    const uint32_t a = h.read_ok(uint16_t(0x400 + 8 * n));
    const uint32_t bword = h.read_ok(uint16_t(0x404 + 8 * n));
    b.check(a == model.info_a[n], "MAP_INFO_A[" + std::to_string(n) + "] " + hex(a) + " expected " +
                                      hex(model.info_a[n]));
    b.check(bword == model.info_b[n], "MAP_INFO_B[" + std::to_string(n) + "] " + hex(bword) +
                                          " expected " + hex(model.info_b[n]));

    // Map query as the receive back end makes it, held until answered
    d.query_valid = 1;
    d.query_map = n;
    int guard = 0;
    while (true) {
      h.tick();
      d.eval();
      if (d.query_rsp_valid) break;
      b.check(++guard < 10, "map query unanswered");
    }
    d.query_valid = 0;
    b.check(d.query_slot == model.slot_of_map[n], "query slot of map " + std::to_string(n));
    b.check(d.query_bits == (model.info_a[n] & 0x7fff), "query bits of map " + std::to_string(n));
    b.check(d.query_used == (model.mask_info() & 0x7ff), "query used carriers");
    // The query counts as a frame until the receive side reports one
    d.rx_in_flight = 1;
    h.tick();
    d.rx_in_flight = 0;
    h.tick();
  }
  b.check(d.table_used == (model.mask_info() & 0x7ff), "table used carriers");
  b.check(d.table_band == model.band, "table band");
  const uint32_t mask_info = h.read_ok(0x030C);
  b.check(mask_info == model.mask_info(), "MASK_INFO " + hex(mask_info) + " expected " + hex(model.mask_info()));
  bool reserved = false;
  for (int n = 0; n < kMaps; ++n) reserved |= model.info_a[n] >> 15 & 1;
  b.check((h.read_ok(0x0008) >> 5 & 1) == reserved, "STATUS[5]");
}


// Cycles from the TM_COMMIT write (the cycle before bvalid rose) to the first
// cycle with irq high, with only causes 3 and 4 enabled and nothing else using
// the tone-map slots
uint64_t commit_latency(Harness &h) {
  Bench &b = h.bench();
  Dut &d = h.dut();
  const uint64_t write_cycle = h.last_b_cycle() - 1;
  while (true) {
    d.eval();
    if (d.irq) return b.cycle() - write_cycle;
    b.check(b.cycle() - write_cycle < kCommitTimeout, "no commit interrupt");
    h.tick();
  }
}

MapWords random_map(Bench &b, bool varied = false) {
  MapWords map{};
  const int style = int(b.uniform(0, varied ? 1 : 3));
  for (int w = 0; w < kWords; ++w) {
    uint32_t word = 0;
    for (int k = 0; k < 8; ++k) {
      int code;
      if (style == 0) {
        code = int(b.uniform(0, 15));
      } else if (style == 1) {
        code = b.chance(0.02) ? int(b.uniform(9, 15)) : int(b.uniform(0, 8));
      } else if (style == 2) {
        code = 8;
      } else {
        code = b.chance(0.01) ? int(b.uniform(1, 8)) : 0;
      }
      word |= uint32_t(code) << (4 * k);
    }
    map[w] = word;
  }
  return map;
}

// Writes the whole staging area, some words in pieces through byte enables
void write_stage(Harness &h, MapState &model, const MapWords &map) {
  Bench &b = h.bench();
  for (int w = 0; w < kWords; ++w) {
    const uint16_t addr = uint16_t(0x1000 + 4 * w);
    if (b.chance(0.15)) {
      // Earlier contents under the disabled bytes must survive each piece
      const uint8_t first = uint8_t(b.uniform(1, 14));
      const uint32_t junk = uint32_t(b.uniform(0, 0xffffffffu));
      h.write_ok(addr, junk);
      h.write_ok(addr, map[w], first);
      const uint32_t merged = (junk & ~byte_mask(first)) | (map[w] & byte_mask(first));
      b.check(h.read_ok(addr) == merged, "TM_STAGE write with byte enables " + std::to_string(first));
      h.write_ok(addr, map[w], uint8_t(~first & 0xf));
    } else {
      h.write_ok(addr, map[w]);
    }
  }
  model.slot[model.staging] = map;
  if (b.chance(0.2)) {
    for (int i = 0; i < 4; ++i) {
      const int w = int(b.uniform(0, kWords - 1));
      b.check(h.read_ok(uint16_t(0x1000 + 4 * w)) == map[w], "TM_STAGE read back");
    }
  }
}

void commit_map(Harness &h, MapState &model, int n, int rate, int gi, bool expect_refused) {
  Bench &b = h.bench();
  const uint32_t cfg = uint32_t(rate) | uint32_t(gi) << 16;
  h.write_ok(0x0304, cfg);
  model.stage_cfg = cfg;
  h.write_ok(0x0010, 0x18);
  h.write_ok(0x000C, 0x1ff);
  b.check(h.write(0x0300, uint32_t(n), 0xf, true, true) == kOkay, "TM_COMMIT write refused");
  const uint64_t latency = commit_latency(h);
  b.check(latency == (expect_refused ? kRefuseCycles : kMapCommitCycles),
          "map commit interrupt " + std::to_string(latency) + " cycles after the write, refused " + std::to_string(expect_refused) + " rate " + std::to_string(rate) + " gi " + std::to_string(gi));
  const uint32_t commit = h.wait_commit();
  const uint32_t irq = h.read_ok(0x000C);
  b.check((commit & 0x10f) == uint32_t(n), "TM_COMMIT request fields");
  if (expect_refused) {
    b.check(commit >> 30 & 1, "map commit with rate " + std::to_string(rate) + " GI " + std::to_string(gi) +
                                  " not refused");
    b.check((irq & 0x18) == 0x10, "refused map commit interrupt causes " + hex(irq));
    return;
  }
  b.check(!(commit >> 30 & 1), "map commit refused");
  b.check((irq & 0x18) == 0x08, "map commit interrupt causes " + hex(irq));
  model.take_map(n, (cfg & 0x1fff0003) | 0x80000000u);
}

bool commit_mask(Harness &h, MapState &model) {
  Bench &b = h.bench();
  h.write_ok(0x0010, 0x18);
  h.write_ok(0x000C, 0x1ff);
  b.check(h.write(0x0300, 0x100, 0xf, true, true) == kOkay, "TM_COMMIT write refused");
  const uint64_t latency = commit_latency(h);
  const bool expect_refused = mask_refused(model.mask_staged, model.band_staged);
  b.check(latency == (expect_refused ? kMaskRefuseCycles : kMaskCommitCycles),
          "mask commit interrupt " + std::to_string(latency) + " cycles after the write");
  const uint32_t commit = h.wait_commit();
  const uint32_t irq = h.read_ok(0x000C);
  const bool refused = commit >> 30 & 1;
  b.check(refused == expect_refused,
          "mask commit with " + std::to_string(used_count(model.mask_staged, model.band_staged)) + " used, " +
              std::to_string(syncp_count(model.mask_staged)) + " SYNCP and " +
              std::to_string(probe_usable(model.mask_staged)) + " probe carriers, refused " + std::to_string(refused));
  b.check((irq & 0x18) == (refused ? 0x10u : 0x08u), "mask commit interrupt causes " + hex(irq));
  if (!refused) {
    const int offset = syncp_offset(model.mask_staged, model.band_staged);
    b.check(h.dut().syncp_level == offset, "syncp_level " + std::to_string(h.dut().syncp_level) +
                                                " after a mask commit, expected " + std::to_string(offset));
    model.take_mask();
  }
  return !refused;
}

void write_mask(Harness &h, MapState &model, const MaskWords &mask, int band) {
  for (int w = 0; w < kMaskWords; ++w) h.write_ok(uint16_t(0x1400 + 4 * w), mask[w]);
  h.write_ok(0x0308, uint32_t(band));
  model.mask_staged = mask;
  model.band_staged = band;
}

MaskWords random_mask(Bench &b) {
  MaskWords mask{};
  const double density = b.chance(0.5) ? 0.05 : 0.4;
  for (int c = 0; c < kCarriers; ++c) {
    if (b.chance(density)) mask[c / 32] |= 1u << (c % 32);
  }
  return mask;
}

// Mask that leaves exactly `keep` used carriers in the band, a run of 20
// SYNCP carriers among them, so the SYNCP limits hold
MaskWords mask_keeping(Bench &b, int band, int keep) {
  std::vector<int> in_band;
  const int last = band ? kLast50 : kLast30;
  const int run = int(b.uniform(kFirstSyncp, kLastSyncp - 19));
  for (int c = kFirstCarrier; c <= last; ++c) {
    if (c % 8 != 0 || c / 8 < run || c / 8 >= run + 20) in_band.push_back(c);
  }
  std::shuffle(in_band.begin(), in_band.end(), b.rng());
  for (int m = run; m < run + 20; ++m) in_band.insert(in_band.begin(), 8 * m);
  MaskWords mask{};
  for (int w = 0; w < kMaskWords; ++w) mask[w] = b.uniform(0, 0xffffffffu);
  for (size_t i = 0; i < in_band.size(); ++i) {
    const int c = in_band[i];
    if (int(i) < keep) {
      mask[c / 32] &= ~(1u << (c % 32));
    } else {
      mask[c / 32] |= 1u << (c % 32);
    }
  }
  return mask;
}

// TESTS


// Cycles from the handshake of a write (AW and W together) or a read to the
// rise of bvalid or rvalid, with the response channel always ready
int access_cycles(Harness &h, bool write, uint16_t addr, uint32_t data, uint8_t strb) {
  Bench &b = h.bench();
  Dut &d = h.dut();
  d.s_axil_awvalid = write;
  d.s_axil_wvalid = write;
  d.s_axil_awaddr = addr;
  d.s_axil_wdata = data;
  d.s_axil_wstrb = strb;
  d.s_axil_arvalid = !write;
  d.s_axil_araddr = addr;
  d.s_axil_bready = 1;
  d.s_axil_rready = 1;
  d.eval();
  b.check(write ? d.s_axil_awready && d.s_axil_wready : d.s_axil_arready, "idle port not ready");
  const uint64_t handshake = b.cycle();
  h.tick();
  d.s_axil_awvalid = d.s_axil_wvalid = d.s_axil_arvalid = 0;
  while (true) {
    d.eval();
    if (write ? d.s_axil_bvalid : d.s_axil_rvalid) break;
    b.check(b.cycle() - handshake < 100, "no response");
    h.tick();
  }
  const int cycles = int(b.cycle() - handshake);
  h.tick();
  d.s_axil_bready = d.s_axil_rready = 0;
  return cycles;
}

// READS PAST THE LAST GROUP
// Groups 256 to 511 hold no carrier. They must answer zero codes and a mask of
// all ones and take no slot port, so a TM_STAGE read keeps its five cycles
// while one of the readers names the staging slot with such a group.
void check_reads_past_last(Harness &h, const MapState &model) {
  Dut &d = h.dut();
  Bench &b = h.bench();
  const int other = (model.staging + 1 + int(b.uniform(0, kSlots - 2))) % kSlots;
  bool staging_on_rx = false;
  bool issued = false;
  int answered = 0;
  h.set_hook([&] {
    if (issued) {
      b.check(d.tx_tm_rsp_valid && d.rx_tm_rsp_valid && d.tx_nm_rsp_valid && d.rx_nm_rsp_valid,
              "read past the last group not answered");
      b.check(d.tx_tm_codes == 0 && d.rx_tm_codes == 0,
              "codes past the last group " + hex(d.tx_tm_codes) + " and " + hex(d.rx_tm_codes) + ", expected 0");
      b.check(d.tx_nm_mask == 0xff && d.rx_nm_mask == 0xff, "mask past the last group " + hex(d.tx_nm_mask) +
                                                                " and " + hex(d.rx_nm_mask) + ", expected ff");
      ++answered;
    }
    d.tx_tm_valid = d.rx_tm_valid = d.tx_nm_valid = d.rx_nm_valid = 1;
    d.tx_tm_slot = staging_on_rx ? other : model.staging;
    d.rx_tm_slot = staging_on_rx ? model.staging : other;
    d.tx_tm_group = issued ? int(b.uniform(kWords, 2 * kWords - 1)) : kWords;
    d.rx_tm_group = issued ? int(b.uniform(kWords, 2 * kWords - 1)) : kWords;
    d.tx_nm_group = int(b.uniform(kWords, 2 * kWords - 1));
    d.rx_nm_group = int(b.uniform(kWords, 2 * kWords - 1));
    issued = true;
  });
  for (int i = 0; i < 8; ++i) {
    staging_on_rx = i % 2 == 1;
    const int w = int(b.uniform(0, kWords - 1));
    b.check(access_cycles(h, false, uint16_t(0x1000 + 4 * w), 0, 0xf) == 5,
            "TM_STAGE read timing with a reader past the last group on the staging slot");
  }
  h.set_hook(nullptr);
  d.tx_tm_valid = d.rx_tm_valid = d.tx_nm_valid = d.rx_nm_valid = 0;
  h.tick();
  b.check(answered >= 8 * 5, "too few reads past the last group: " + std::to_string(answered));
}

void test_registers(Harness &h) {
  Bench &b = h.bench();
  Dut &d = h.dut();
  const std::vector<Reg> regs = register_map();

  // The estimator's clear after reset ends first, about 4,100 cycles in
  h.ticks(4200);

  // Release 1.0, and a write of every byte is refused and changes nothing
  b.check(h.read_ok(0x0044) == 0x0100, "VERSION does not read release 1.0");
  b.check(h.write(0x0044, 0xffffffffu) == kSlverr, "VERSION write not refused");
  b.check(h.read_ok(0x0044) == 0x0100, "VERSION changed by a write");

  // Reset values over the whole decoded range, unmapped words read 0 with SLVERR
  std::vector<const Reg *> by_word(0x1800 / 4, nullptr);
  for (const Reg &reg : regs) by_word[reg.addr / 4] = &reg;
  for (uint32_t addr = 0; addr < 0x1800; addr += 4) {
    int resp = -1;
    const uint32_t data = h.read(uint16_t(addr | (b.chance(0.1) ? b.uniform(1, 3) : 0)), &resp);
    const Reg *reg = by_word[addr / 4];
    if (!reg) {
      b.check(resp == kSlverr && data == 0, "unmapped read at " + hex(addr));
    } else {
      b.check(resp == kOkay, reg->name + " read response at " + hex(addr));
      b.check(data == reg->reset, reg->name + " at " + hex(addr) + " reset " + hex(data) + " expected " +
                                      hex(reg->reset));
    }
  }
  for (int i = 0; i < 200; ++i) {
    const uint16_t addr = uint16_t(b.uniform(0x1800, 0xffff) & ~3u);
    int resp = -1;
    b.check(h.read(addr, &resp) == 0 && resp == kSlverr, "unmapped read at " + hex(addr));
  }

  // Random writes over every register, unmapped and read-only words included
  std::vector<uint32_t> value(0x1800 / 4, 0);
  for (const Reg &reg : regs) value[reg.addr / 4] = reg.reset;
  for (int round = 0; round < 4000; ++round) {
    uint16_t addr;
    if (b.chance(0.1)) {
      addr = uint16_t(b.uniform(0, 0x17ff) & ~3u);
    } else {
      addr = regs[b.uniform(0, regs.size() - 1)].addr;
    }
    const Reg *reg = by_word[addr / 4];
    if (reg && (reg->name == "TM_COMMIT" || reg->name == "TME_CMD" || reg->name == "TME_READ")) continue;
    uint32_t data = uint32_t(b.uniform(0, 0xffffffffu));
    const uint8_t strb = b.chance(0.6) ? 0xf : uint8_t(b.uniform(0, 15));
    if (reg && reg->name == "RX_CFG" && b.chance(0.5)) data = uint32_t(b.uniform(0, 20));
    if (reg && reg->name == "ROBO_GI" && b.chance(0.7)) data = uint32_t(b.uniform(400, 5000));
    if (reg && reg->name == "LFSR_SEED" && b.chance(0.2)) data &= 0xffff0000u;
    if (reg && reg->name == "IRQ_STATUS") continue;
    const uint32_t bytes = byte_mask(strb);
    int expect_resp = kOkay;
    bool expect_abort = false;
    bool expect_load = false;
    if (!reg || reg->access == Access::ro) {
      expect_resp = kSlverr;
    } else if (reg->access == Access::wo) {
      expect_abort = strb & 1;
    } else {
      uint32_t next = ((value[addr / 4] & ~bytes) | (data & bytes)) & reg->fields;
      if (reg->name == "RX_CFG" && ((next & 0x1f) < 1 || (next & 0x1f) > 16)) {
        expect_resp = kSlverr;
      } else if (reg->name == "ROBO_GI" && (next < uint32_t(kMinGi) || next > uint32_t(kMaxGi))) {
        expect_resp = kSlverr;
      } else {
        if (reg->name == "LFSR_SEED") {
          expect_load = true;
          if (next == 0) next = 0xACE1;
        }
        value[addr / 4] = next;
      }
    }
    bool saw_abort = false;
    bool saw_load = false;
    int abort_tag = -1;
    h.set_hook([&] {
      d.eval();
      if (d.abort_valid) {
        saw_abort = true;
        abort_tag = d.abort_tag;
      }
      saw_load |= d.lfsr_load;
    });
    const int resp = h.write(addr, data, strb);
    h.set_hook(nullptr);
    b.check(resp == expect_resp, (reg ? reg->name : std::string("unmapped")) + " write at " + hex(addr) +
                                     " data " + hex(data) + " strobes " + std::to_string(strb) +
                                     " response " + std::to_string(resp));
    b.check(saw_abort == expect_abort, "TX_ABORT pulse");
    b.check(!saw_abort || abort_tag == int(data & 0xff), "TX_ABORT tag");
    b.check(saw_load == expect_load, "LFSR_SEED load pulse");
    if (b.chance(0.3) || !reg || reg->access != Access::rw) {
      const uint16_t check_addr = reg && reg->access == Access::rw ? addr : regs[b.uniform(0, 30)].addr;
      const Reg *check_reg = by_word[check_addr / 4];
      if (check_reg->name == "STATUS" || check_reg->name == "IRQ_STATUS" || check_reg->name == "TM_COMMIT") continue;
      const uint32_t got = h.read_ok(check_addr);
      b.check(got == value[check_addr / 4], check_reg->name + " at " + hex(check_addr) + " reads " + hex(got) +
                                                " expected " + hex(value[check_addr / 4]));
    }
  }
  for (const Reg &reg : regs) {
    if (reg.name == "STATUS" || reg.name == "IRQ_STATUS" || reg.name == "TM_COMMIT") continue;
    const uint32_t got = h.read_ok(reg.addr);
    b.check(got == value[reg.addr / 4], reg.name + " at " + hex(reg.addr) + " reads " + hex(got) + " expected " +
                                            hex(value[reg.addr / 4]));
  }

  // Configuration outputs carry the registers
  d.eval();
  b.check(d.cfg_ctrl == value[0x4 / 4], "CTRL output");
  b.check(d.cfg_station == value[0x14 / 4], "STATION output");
  b.check(d.cfg_iter_limit == (value[0x18 / 4] & 0x1f), "RX_CFG iteration limit output");
  b.check(d.cfg_rx_early_stop == ((value[0x18 / 4] >> 8) & 1), "RX_CFG early stop output");
  b.check(d.cfg_robo_gi == value[0x1C / 4], "ROBO_GI output");
  b.check(d.cfg_rifs == value[0x100 / 4] && d.cfg_cifs == value[0x104 / 4] && d.cfg_eifs == value[0x108 / 4] &&
              d.cfg_bifs == value[0x10C / 4] && d.cfg_resp_wait == value[0x110 / 4],
          "interframe space outputs");
  b.check(d.cfg_lfsr_seed == value[0x114 / 4] && d.cfg_line_cfg == value[0x118 / 4], "seed and line outputs");
  for (int p = 0; p < 4; ++p) {
    for (int l = 0; l < 4; ++l) {
      d.select_priority = p;
      d.select_level = l;
      d.eval();
      b.check(d.cfg_backoff == value[(0x140 + 16 * p + 4 * l) / 4], "BACKOFF output");
    }
  }
  for (int n = 0; n < 16; ++n) {
    d.table_map = n;
    d.eval();
    b.check(d.cfg_access_region == value[(0x200 + 4 * n) / 4], "ACCESS_REGION output");
    if (n < 8) b.check(d.cfg_tm_region == value[(0x280 + 4 * n) / 4], "TM_REGION output");
  }

  // Status inputs
  d.line_locked = 1;
  d.line_free_running = 0;
  d.tx_queued = 37;
  d.head_tag = 0x2a;
  d.line_period = 0x7a1200;
  d.tx_in_flight = 1;
  b.check(h.read_ok(0x0008) == (1u | 4u | 0x40u | 37u << 8), "STATUS from its inputs");
  d.tx_in_flight = 0;
  d.rx_in_flight = 1;
  d.line_locked = 0;
  d.line_free_running = 1;
  d.preamble_ready = 0;
  b.check(h.read_ok(0x0008) == (2u | 8u | 37u << 8), "STATUS from its inputs");
  d.preamble_ready = 1;
  d.rx_in_flight = 0;
  b.check(h.read_ok(0x0024) == (37u | 0x2au << 8), "TX_QUEUE");
  b.check(h.read_ok(0x011C) == 0x7a1200u, "LINE_PERIOD");

  // Back-off state of each priority and the orphan count, from random inputs
  for (int round = 0; round < 20; ++round) {
    uint32_t bpc[4], deferral[4], count[4], held[4];
    d.backoff_bpc = 0;
    d.backoff_deferral = 0;
    d.backoff_count = 0;
    d.backoff_held = 0;
    for (int p = 0; p < 4; ++p) {
      bpc[p] = uint32_t(b.uniform(0, 3));
      deferral[p] = uint32_t(b.uniform(0, 15));
      count[p] = uint32_t(b.uniform(0, 255));
      held[p] = uint32_t(b.uniform(0, 1));
      d.backoff_bpc |= bpc[p] << (2 * p);
      d.backoff_deferral |= deferral[p] << (4 * p);
      d.backoff_count |= count[p] << (8 * p);
      d.backoff_held |= held[p] << p;
    }
    const uint32_t orphans = uint32_t(b.uniform(0, 0xffff));
    d.orphan_count = orphans;
    for (int p = 0; p < 4; ++p) {
      const uint32_t expected_state = bpc[p] | deferral[p] << 4 | count[p] << 8 | held[p] << 16;
      const uint32_t got = h.read_ok(uint16_t(0x180 + 4 * p));
      b.check(got == expected_state, "BACKOFF_STATE[" + std::to_string(p) + "] reads " + hex(got) + " expected " +
                                         hex(expected_state));
    }
    b.check(h.read_ok(0x0040) == orphans, "ORPHAN_COUNT");
  }
  d.backoff_bpc = 0;
  d.backoff_deferral = 0;
  d.backoff_count = 0;
  d.backoff_held = 0;
  d.orphan_count = 0;

  // Interrupt causes, W1C with set-wins, and the level output
  h.write_ok(0x0010, 0x1ff);
  const int cause_events = 6;
  for (int round = 0; round < 60; ++round) {
    const int which = int(b.uniform(0, cause_events - 1));
    const int bit[cause_events] = {2, 5, 6, 7, 8, 5};
    auto pulse = [&](int index) {
      switch (index) {
        case 0: d.ev_pb_status = 1; break;
        case 1: d.ev_missed = 1; break;
        case 2: d.ev_line_lost = 1; break;
        case 3: d.ev_pb_len_error = 1; break;
        case 4: d.ev_tx_underrun = 1; break;
        default: d.ev_missed = 1; break;
      }
    };
    // Set the cause, then clear it with an event placed k cycles after the handshake
    pulse(which);
    h.tick();
    b.check(h.read_ok(0x000C) >> bit[which] & 1, "cause " + std::to_string(bit[which]) + " not set");
    d.eval();
    b.check(d.irq, "irq low with an enabled cause");
    const int offset = int(b.uniform(0, 4));
    uint64_t handshake = 0;
    uint64_t event_cycle = 0;
    int cycle_index = 0;
    h.set_hook([&] {
      d.eval();
      if (handshake == 0 && d.s_axil_awvalid && d.s_axil_awready) handshake = b.cycle();
      if (handshake != 0 && event_cycle == 0 && b.cycle() == handshake + uint64_t(offset)) {
        pulse(which);
        event_cycle = b.cycle();
      }
      ++cycle_index;
    });
    h.write(0x000C, 1u << bit[which], 0xf, false);
    h.set_hook(nullptr);
    // The write happens in the cycle before bvalid first rises
    const uint64_t write_cycle = h.last_b_cycle() - 1;
    const bool expect_set = event_cycle != 0 && event_cycle >= write_cycle;
    const uint32_t status = h.read_ok(0x000C);
    b.check((status >> bit[which] & 1) == expect_set,
            "W1C of cause " + std::to_string(bit[which]) + " with the event " + std::to_string(offset) +
                " cycles after the handshake, write in cycle " + std::to_string(write_cycle - handshake));
    h.write_ok(0x000C, 0x1ff);
  }
  b.check(h.read_ok(0x000C) == 0, "IRQ_STATUS after clearing");
  d.ev_pb_status = 1;
  h.tick();
  h.write_ok(0x0010, 0x1fb);
  d.eval();
  b.check(!d.irq, "irq high with only a disabled cause");
  h.write_ok(0x0010, 0x004, 0x1);
  d.eval();
  b.check(d.irq, "irq low with an enabled cause");
  h.write_ok(0x000C, 0x4);
  d.eval();
  b.check(!d.irq, "irq high after the cause was cleared");

  // Counters
  uint32_t expected[4] = {h.read_ok(0x30), h.read_ok(0x34), h.read_ok(0x38), h.read_ok(0x3C)};
  for (int i = 0; i < 500; ++i) {
    d.ev_missed = b.chance(0.3);
    d.ev_dropped = b.chance(0.3);
    d.ev_fc_failed = b.chance(0.3);
    d.ev_pb_len_error = b.chance(0.3);
    expected[0] += d.ev_missed;
    expected[1] += d.ev_dropped;
    expected[2] += d.ev_fc_failed;
    expected[3] += d.ev_pb_len_error;
    h.tick();
  }
  b.check(h.read_ok(0x30) == expected[0], "MISSED_COUNT");
  b.check(h.read_ok(0x34) == expected[1], "DROPPED_COUNT");
  b.check(h.read_ok(0x38) == expected[2], "FC_FAIL_COUNT");
  b.check(h.read_ok(0x3C) == expected[3], "PB_LEN_ERR_COUNT");

  // Saturation from 16 below the limit
  d.preset_counters = 1;
  h.tick();
  d.preset_counters = 0;
  h.tick();
  b.check(h.read_ok(0x30) == 0xfffffff0u, "counter preset");
  const int steps[3] = {14, 1, 25};
  const uint32_t after[3] = {0xfffffffeu, 0xffffffffu, 0xffffffffu};
  for (int step = 0; step < 3; ++step) {
    for (int i = 0; i < steps[step]; ++i) {
      d.ev_missed = d.ev_dropped = d.ev_fc_failed = d.ev_pb_len_error = 1;
      h.tick();
    }
    for (uint16_t addr = 0x30; addr <= 0x3C; addr += 4) {
      b.check(h.read_ok(addr) == after[step], "counter at " + hex(addr) + " after " + std::to_string(step) +
                                                  " steps toward saturation");
    }
  }

  // Response timing (host chapter, "Register port")
  h.ticks(300);
  b.check(access_cycles(h, true, 0x0014, 0x12, 0xf) == 2, "register write timing");
  b.check(access_cycles(h, false, 0x0014, 0, 0xf) == 2, "register read timing");
  b.check(access_cycles(h, true, 0x1000, 0x12345678, 0xf) == 4, "TM_STAGE full write timing");
  b.check(access_cycles(h, true, 0x1000, 0xabcdef01u, 0x5) == 6, "TM_STAGE partial write timing");
  b.check(access_cycles(h, false, 0x1000, 0, 0xf) == 5, "TM_STAGE read timing");
  b.check(h.read_ok(0x1000) == 0x12cd5601u, "TM_STAGE after the timed writes");
  b.check(h.read_ok(0x0014) == 0x12, "STATION after the timed write");

  // A read and a write of one register handshaken in the same cycle
  for (int i = 0; i < 20; ++i) {
    const uint16_t addr = i % 2 ? 0x0014 : uint16_t(0x1000 + 4 * b.uniform(0, 255));
    const uint32_t before = h.read_ok(addr);
    const uint32_t after = addr == 0x0014 ? uint32_t(b.uniform(0, 255)) : uint32_t(b.uniform(0, 0xffffffffu));
    d.s_axil_awvalid = 1;
    d.s_axil_awaddr = addr;
    d.s_axil_wvalid = 1;
    d.s_axil_wdata = after;
    d.s_axil_wstrb = 0xf;
    d.s_axil_arvalid = 1;
    d.s_axil_araddr = addr;
    d.eval();
    b.check(d.s_axil_awready && d.s_axil_wready && d.s_axil_arready, "idle port not ready");
    h.tick();
    d.s_axil_awvalid = d.s_axil_wvalid = d.s_axil_arvalid = 0;
    d.s_axil_bready = d.s_axil_rready = 1;
    bool got_b = false;
    bool got_r = false;
    uint32_t data = 0;
    for (int c = 0; c < 50 && !(got_b && got_r); ++c) {
      d.eval();
      if (d.s_axil_rvalid) {
        got_r = true;
        data = d.s_axil_rdata;
      }
      got_b |= d.s_axil_bvalid && d.s_axil_bresp == kOkay;
      h.tick();
    }
    d.s_axil_bready = d.s_axil_rready = 0;
    b.check(got_b && got_r, "same-cycle read and write not both answered");
    b.check(data == before, "same-cycle read at " + hex(addr) + " returned " + hex(data) + " not the value " +
                                hex(before) + " before the write");
    b.check(h.read_ok(addr) == after, "same-cycle write lost");
  }
}


// CONCURRENT REGISTER TRAFFIC
// Independent write and read streams with random delays and ready stalls. A
// read must return a value its register held at some cycle from its AR
// handshake to its rvalid, a write taking effect by the cycle of its bvalid.
void test_concurrent(Harness &h) {
  Bench &b = h.bench();
  Dut &d = h.dut();
  const std::vector<Reg> regs = register_map();
  std::vector<const Reg *> pool;
  for (const Reg &reg : regs) {
    // The estimator's registers have their own test (host_tme)
    if (reg.name == "STATUS" || reg.name == "IRQ_STATUS" || reg.name == "TM_COMMIT" || reg.name == "TX_ABORT" ||
        reg.name.rfind("TME_", 0) == 0) {
      continue;
    }
    if ((reg.name == "TM_STAGE" || reg.name == "MASK_STAGE") && (reg.addr & 0x1c) != 0) continue;
    pool.push_back(&reg);
  }
  std::vector<std::vector<std::pair<uint64_t, uint32_t>>> history(0x1800 / 4);
  for (const Reg &reg : regs) history[reg.addr / 4].push_back({0, reg.reset});
  auto current = [&](uint16_t addr) { return history[addr / 4].back().second; };

  struct Write {
    bool active = false;
    uint16_t addr = 0;
    uint32_t data = 0;
    uint8_t strb = 0;
    int aw_delay = 0;
    int w_delay = 0;
    bool aw_done = false;
    bool w_done = false;
  } wr;
  struct Read {
    bool active = false;
    uint16_t addr = 0;
    int delay = 0;
    bool ar_done = false;
    uint64_t handshake = 0;
  } rd;
  int writes = 0;
  int reads = 0;
  bool b_seen = false;
  bool r_seen = false;
  uint64_t first_r = 0;
  const int total = int(b.plusarg("accesses", 6000));
  while (writes < total || reads < total || wr.active || rd.active) {
    if (!wr.active && writes < total) {
      const Reg *reg = pool[b.uniform(0, pool.size() - 1)];
      wr = Write{};
      wr.active = true;
      wr.addr = reg->addr;
      wr.data = uint32_t(b.uniform(0, 0xffffffffu));
      if (reg->name == "RX_CFG") wr.data = uint32_t(b.uniform(0, 18)) | (b.chance(0.5) ? 0x100u : 0u);
      if (reg->name == "ROBO_GI") wr.data = uint32_t(b.uniform(500, 4800));
      wr.strb = b.chance(0.7) ? 0xf : uint8_t(b.uniform(0, 15));
      wr.aw_delay = int(b.uniform(0, 4));
      wr.w_delay = int(b.uniform(0, 4));
    }
    if (!rd.active && reads < total) {
      rd = Read{};
      rd.active = true;
      rd.addr = b.chance(0.3) ? wr.addr : pool[b.uniform(0, pool.size() - 1)]->addr;
      rd.delay = int(b.uniform(0, 4));
    }
    d.s_axil_awvalid = wr.active && !wr.aw_done && wr.aw_delay == 0;
    d.s_axil_awaddr = wr.addr;
    d.s_axil_wvalid = wr.active && !wr.w_done && wr.w_delay == 0;
    d.s_axil_wdata = wr.data;
    d.s_axil_wstrb = wr.strb;
    d.s_axil_arvalid = rd.active && !rd.ar_done && rd.delay == 0;
    d.s_axil_araddr = rd.addr;
    d.s_axil_bready = b.chance(0.6);
    d.s_axil_rready = b.chance(0.6);
    d.eval();
    const uint64_t now = b.cycle();
    if (d.s_axil_awvalid && d.s_axil_awready) wr.aw_done = true;
    if (d.s_axil_wvalid && d.s_axil_wready) wr.w_done = true;
    if (d.s_axil_arvalid && d.s_axil_arready) {
      rd.ar_done = true;
      rd.handshake = now;
    }
    // The write has taken effect by the cycle in which bvalid rises
    if (wr.active && d.s_axil_bvalid && !b_seen) {
      b_seen = true;
      const Reg *reg = nullptr;
      for (const Reg *candidate : pool) {
        if (candidate->addr == wr.addr) reg = candidate;
      }
      const uint32_t bytes = byte_mask(wr.strb);
      uint32_t next = ((current(wr.addr) & ~bytes) | (wr.data & bytes)) & reg->fields;
      bool ok = reg->access == Access::rw;
      if (reg->name == "RX_CFG") ok = (next & 0x1f) >= 1 && (next & 0x1f) <= 16;
      if (reg->name == "ROBO_GI") ok = next >= uint32_t(kMinGi) && next <= uint32_t(kMaxGi);
      if (reg->name == "LFSR_SEED" && next == 0) next = 0xACE1;
      b.check(d.s_axil_bresp == (ok ? kOkay : kSlverr), reg->name + " concurrent write response");
      if (ok) history[wr.addr / 4].push_back({now, next});
    }
    if (wr.active && d.s_axil_bvalid && d.s_axil_bready) {
      wr.active = false;
      ++writes;
    }
    if (rd.active && d.s_axil_rvalid && !r_seen) {
      r_seen = true;
      first_r = now;
    }
    if (rd.active && d.s_axil_rvalid && d.s_axil_rready) {
      b.check(d.s_axil_rresp == kOkay, "concurrent read response");
      const auto &entries = history[rd.addr / 4];
      bool match = false;
      for (size_t i = 0; i < entries.size(); ++i) {
        const uint64_t from = entries[i].first;
        const uint64_t until = i + 1 < entries.size() ? entries[i + 1].first - 1 : ~uint64_t(0);
        if (from <= first_r && until >= rd.handshake && entries[i].second == d.s_axil_rdata) match = true;
      }
      b.check(match, "concurrent read at " + hex(rd.addr) + " returned " + hex(d.s_axil_rdata) +
                         ", which the register did not hold between its request and its answer");
      rd.active = false;
      r_seen = false;
      ++reads;
    }
    h.tick();
    if (!wr.active) b_seen = false;
    if (wr.aw_delay > 0) --wr.aw_delay;
    if (wr.w_delay > 0) --wr.w_delay;
    if (rd.delay > 0) --rd.delay;
    b.check(b.cycle() < 4000000, "concurrent traffic stalled");
  }
  d.s_axil_awvalid = d.s_axil_wvalid = d.s_axil_arvalid = 0;
  d.s_axil_bready = d.s_axil_rready = 0;
}

void test_commits(Harness &h, bool masks) {
  Bench &b = h.bench();
  MapState model;
  check_committed(h, model);
  check_read_ports(h, model);
  check_reads_past_last(h, model);
  const int rounds = int(b.plusarg("rounds", masks ? 6 : 10));
  for (int round = 0; round < rounds; ++round) {
    if (masks && round % 2 == 1) {
      const int band = int(b.uniform(0, 1));
      MaskWords mask = random_mask(b);
      if (round == 1) mask = mask_keeping(b, band, 127);
      if (round == 3) mask = mask_keeping(b, band, 128);
      write_mask(h, model, mask, band);
      const bool accepted = commit_mask(h, model);
      if (round == 1) b.check(!accepted, "mask with 127 used carriers accepted");
      if (round == 3) b.check(accepted, "mask with 128 used carriers refused");
    } else {
      const int n = int(b.uniform(0, kMaps - 1));
      // The staging area reads back the previous map n after the last commit
      if (b.chance(0.5)) {
        for (int i = 0; i < 8; ++i) {
          const int w = int(b.uniform(0, kWords - 1));
          b.check(h.read_ok(uint16_t(0x1000 + 4 * w)) == model.slot[model.staging][w],
                  "staging area does not hold the replaced map");
        }
      }
      write_stage(h, model, random_map(b));
      if (b.chance(0.2)) {
        const int bad = int(b.uniform(0, 2));
        commit_map(h, model, n, bad == 0 ? 3 : 0, bad == 1 ? kMinGi - 1 : bad == 2 ? kMaxGi + 1 : kMinGi, true);
      }
      const int rate = int(b.uniform(0, 2));
      const int gi = b.chance(0.3) ? (b.chance(0.5) ? kMinGi : kMaxGi) : int(b.uniform(kMinGi, kMaxGi));
      commit_map(h, model, n, rate, gi, false);
    }
    check_committed(h, model);
    if (round % 3 == 2 || round == rounds - 1) check_read_ports(h, model);
  }
  for (int w = 0; w < kWords; w += 17) {
    b.check(h.read_ok(uint16_t(0x1000 + 4 * w)) == model.slot[model.staging][w], "staging area after commits");
  }
  check_reads_past_last(h, model);
}

// Commits held off by frames in flight and queries, and the staging writes refused meanwhile
void test_hold(Harness &h) {
  Bench &b = h.bench();
  Dut &d = h.dut();
  MapState model;
  for (int round = 0; round < 8; ++round) {
    const int n = int(b.uniform(0, kMaps - 1));
    const MapWords map = random_map(b);
    write_stage(h, model, map);
    const uint32_t cfg = uint32_t(b.uniform(0, 2)) | uint32_t(b.uniform(kMinGi, kMaxGi)) << 16;
    h.write_ok(0x0304, cfg);
    const int blocker = round % 4;  // 0 TX, 1 RX, 2 sizing in the freeing cycle, 3 query
    d.tx_in_flight = blocker == 0;
    d.rx_in_flight = blocker == 1 || blocker == 2;
    if (blocker == 3) {
      d.query_valid = 1;
      d.query_map = n;
    }
    h.write_ok(0x0300, uint32_t(n));
    d.query_valid = 0;

    // Staging writes and a second commit are refused while pending, reads are allowed
    const int w = int(b.uniform(0, kWords - 1));
    b.check(h.write(uint16_t(0x1000 + 4 * w), ~map[w]) == kSlverr, "TM_STAGE write while pending");
    b.check(h.write(uint16_t(0x1000 + 4 * w), ~map[w], 0x3) == kSlverr, "partial TM_STAGE write while pending");
    b.check(h.write(uint16_t(0x1400 + 4 * (w % 64)), 0xffffffffu) == kSlverr, "MASK_STAGE write while pending");
    b.check(h.write(0x0304, 0) == kSlverr, "TM_STAGE_CFG write while pending");
    b.check(h.write(0x0308, 1) == kSlverr, "BAND_STAGE write while pending");
    b.check(h.write(0x0300, uint32_t((n + 1) % 16) | 0x100) == kSlverr, "TM_COMMIT write while pending");
    b.check(h.read_ok(uint16_t(0x1000 + 4 * w)) == map[w], "staging word changed by a refused write");
    b.check(h.read_ok(uint16_t(0x1400 + 4 * (w % 64))) == 0, "mask word changed by a refused write");
    b.check(h.read_ok(0x0304) == cfg && h.read_ok(0x0308) == 0, "stage settings changed by refused writes");
    b.check((h.read_ok(0x0300) & 0x8000010f) == (0x80000000u | uint32_t(n)), "pending commit changed");

    // Well past the totals walk, nothing has changed
    h.ticks(3000);
    d.table_map = n;
    d.eval();
    b.check(d.table_slot == model.slot_of_map[n], "commit took effect with a frame in flight");
    b.check(h.read_ok(0x0008) >> 4 & 1, "STATUS[4] low while pending");
    b.check(!(h.read_ok(0x000C) >> 3 & 1), "commit interrupt while held");

    if (blocker == 2) {
      // The receive frame ends in the cycle a transmit frame is sized
      d.rx_in_flight = 0;
      d.tx_in_flight = 1;
      d.eval();
      b.check(d.table_slot == model.slot_of_map[n], "table changed in the sizing cycle");
      h.tick();
      d.eval();
      b.check(d.table_slot == model.slot_of_map[n], "commit took effect in the sizing cycle");
      h.ticks(int(b.uniform(1, 200)));
      d.eval();
      b.check(d.table_slot == model.slot_of_map[n], "commit took effect during the sized frame");
    }
    if (blocker == 3) {
      // The frame of the query is reported in flight later
      h.ticks(int(b.uniform(0, 20)));
      d.eval();
      b.check(d.table_slot == model.slot_of_map[n], "commit took effect between query and frame");
      d.rx_in_flight = 1;
      h.ticks(int(b.uniform(1, 200)));
    }
    d.tx_in_flight = 0;
    d.rx_in_flight = 0;
    h.tick();
    d.eval();
    const int old_slot = model.slot_of_map[n];
    b.check(d.table_slot == model.staging, "commit not in effect in the first free cycle");
    model.slot_of_map[n] = model.staging;
    model.staging = old_slot;
    model.info_a[n] = map_info_a(map, model.mask, model.band);
    model.info_b[n] = (cfg & 0x1fff0003) | 0x80000000u;
    const uint32_t commit = h.wait_commit();
    b.check(!(commit >> 30 & 1), "held commit refused");
    b.check(h.read_ok(0x000C) >> 3 & 1, "commit interrupt missing");
    h.write_ok(0x000C, 0x1ff);
    check_committed(h, model);
  }

  // A query in the very cycle in which a held commit takes effect is answered
  // with the state that the commit loads, and holds the next commit off
  for (int round = 0; round < 4; ++round) {
    const bool mask_commit = round % 2 == 1;
    const int n = int(b.uniform(0, kMaps - 1));
    const int queried = round < 2 ? n : (n + 1 + int(b.uniform(0, kMaps - 2))) % kMaps;
    uint32_t cfg = 0;
    if (mask_commit) {
      const int band = int(b.uniform(0, 1));
      write_mask(h, model, mask_keeping(b, band, int(b.uniform(300, 1100))), band);
    } else {
      write_stage(h, model, random_map(b, true));
      cfg = uint32_t(b.uniform(0, 2)) | uint32_t(b.uniform(kMinGi, kMaxGi)) << 16;
      h.write_ok(0x0304, cfg);
    }
    d.tx_in_flight = 1;
    h.write_ok(0x0300, mask_commit ? 0x100u : uint32_t(n));
    h.ticks(4500);
    b.check(d.commit_pending, "held commit ended");
    d.tx_in_flight = 0;
    d.query_valid = 1;
    d.query_map = queried;
    h.tick();
    d.query_valid = 0;
    d.eval();
    b.check(d.query_rsp_valid, "query in the commit's cycle unanswered");
    b.check(!d.commit_pending, "commit did not take effect in its first free cycle");
    if (mask_commit) {
      model.take_mask();
    } else {
      model.take_map(n, (cfg & 0x1fff0003) | 0x80000000u);
    }
    b.check(d.query_slot == model.slot_of_map[queried], "query slot in the commit's cycle");
    b.check(d.query_bits == (model.info_a[queried] & 0x7fff), "query bits in the commit's cycle");
    b.check(d.query_used == (model.mask_info() & 0x7ff), "query used carriers in the commit's cycle");

    // The query holds a map commit off until its frame is reported
    write_stage(h, model, random_map(b));
    h.write_ok(0x0304, 756u << 16);
    h.write_ok(0x0300, uint32_t(queried));
    h.ticks(400);
    b.check(d.commit_pending, "commit took effect between a query and its frame");
    d.rx_in_flight = 1;
    h.ticks(5);
    d.rx_in_flight = 0;
    model.take_map(queried, (756u << 16) | 0x80000000u);
    b.check(!(h.wait_commit() >> 30 & 1), "commit after the frame refused");
    h.write_ok(0x000C, 0x7ff);
    check_committed(h, model);
  }
  check_read_ports(h, model);
}


// Frames read their maps and the mask while commits are staged, walked and
// held, so the walk loses cycles to the readers
void test_busy(Harness &h) {
  Bench &b = h.bench();
  Dut &d = h.dut();
  MapState model;
  bool outstanding = false;
  bool paused = false;
  bool active = false;
  bool transmit = false;
  int slot = 0;
  int remaining = 0;
  int gap = 0;
  int phase = 0;
  bool tm_expected = false;
  uint32_t tm_expect = 0;
  uint32_t nm_expect = 0;
  uint64_t reads = 0;
  uint64_t pending_reads = 0;

  // Every map loaded first, so a read served to the wrong client shows
  for (int n = 0; n < kMaps; ++n) {
    write_stage(h, model, random_map(b, true));
    commit_map(h, model, n, int(b.uniform(0, 2)), int(b.uniform(kMinGi, kMaxGi)), false);
  }

  const std::function<void()> frames = [&] {
    d.eval();
    if (tm_expected) {
      const uint32_t codes = transmit ? d.tx_tm_codes : d.rx_tm_codes;
      const uint32_t mask = transmit ? d.tx_nm_mask : d.rx_nm_mask;
      b.check(codes == tm_expect, "frame read slot " + std::to_string(slot) + ": " + hex(codes) + " expected " +
                                      hex(tm_expect));
      b.check(mask == nm_expect, "frame mask read");
      ++reads;
    }
    tm_expected = false;
    d.tx_tm_valid = d.rx_tm_valid = d.tx_nm_valid = d.rx_nm_valid = 0;
    if (!active) {
      if (gap > 0) {
        --gap;
      } else if (!paused && (!outstanding || d.commit_pending)) {
        // A frame is sized with the committed table
        active = true;
        transmit = b.chance(0.5);
        d.table_map = uint32_t(b.uniform(0, kMaps - 1));
        d.eval();
        slot = d.table_slot;
        remaining = int(b.uniform(50, 1500));
        phase = 0;
        d.tx_in_flight = transmit;
        d.rx_in_flight = !transmit;
      }
    } else if (--remaining == 0) {
      active = false;
      d.tx_in_flight = d.rx_in_flight = 0;
      gap = int(b.uniform(0, 20));
    }
    if (active && phase++ % 8 == 0) {
      const int group = int(b.uniform(0, kWords - 1));
      if (transmit) {
        d.tx_tm_valid = d.tx_nm_valid = 1;
        d.tx_tm_slot = slot;
        d.tx_tm_group = d.tx_nm_group = group;
      } else {
        d.rx_tm_valid = d.rx_nm_valid = 1;
        d.rx_tm_slot = slot;
        d.rx_tm_group = d.rx_nm_group = group;
      }
      tm_expected = true;
      pending_reads += d.commit_pending;
      tm_expect = model.slot[slot][group];
      nm_expect = model.mask[group / 4] >> (8 * (group % 4)) & 0xff;
    }
  };
  h.set_hook(frames);

  for (int round = 0; round < 12; ++round) {
    const bool mask_commit = round % 3 == 2;
    const int n = int(b.uniform(0, kMaps - 1));
    uint32_t cfg = 0;
    if (mask_commit) {
      MaskWords mask = random_mask(b);
      const int band = int(b.uniform(0, 1));
      for (int w = 0; w < kMaskWords; ++w) h.write_ok(uint16_t(0x1400 + 4 * w), mask[w]);
      h.write_ok(0x0308, uint32_t(band));
      model.mask_staged = mask;
      model.band_staged = band;
    } else {
      write_stage(h, model, random_map(b, true));
      cfg = uint32_t(b.uniform(0, 2)) | uint32_t(b.uniform(kMinGi, kMaxGi)) << 16;
      h.write_ok(0x0304, cfg);
    }
    outstanding = true;
    h.write_ok(0x0300, mask_commit ? 0x100u : uint32_t(n));
    const uint32_t commit = h.wait_commit();
    paused = true;
    while (active) h.tick();
    if (!(commit >> 30 & 1)) {
      if (mask_commit) {
        model.take_mask();
      } else {
        model.take_map(n, (cfg & 0x1fff0003) | 0x80000000u);
      }
    } else {
      b.check(mask_commit && mask_refused(model.mask_staged, model.band_staged), "commit refused");
    }
    outstanding = false;
    h.set_hook(nullptr);
    check_committed(h, model);
    h.set_hook(frames);
    paused = false;
  }
  b.check(pending_reads > 1000, "too few frame reads during commits: " + std::to_string(pending_reads));
}

// STREAMS

struct Record {
  int source;
  std::vector<uint32_t> words;
};

void test_streams(Harness &h) {
  Bench &b = h.bench();
  Dut &d = h.dut();
  const int cycles = int(b.plusarg("cycles", 60000));

  // Descriptors: mostly three words, some short or long
  std::deque<std::pair<uint32_t, bool>> txfc_words;
  std::deque<std::array<uint32_t, 3>> desc_expected;
  int desc_errors = 0;
  for (int i = 0; i < 600; ++i) {
    int length = 3;
    if (b.chance(0.15)) length = b.chance(0.5) ? int(b.uniform(1, 2)) : int(b.uniform(4, 6));
    std::array<uint32_t, 3> desc{};
    for (int k = 0; k < length; ++k) {
      const uint32_t word = uint32_t(b.uniform(0, 0xffffffffu));
      if (k < 3) desc[k] = word;
      txfc_words.push_back({word, k == length - 1});
    }
    if (length == 3) {
      desc_expected.push_back(desc);
    } else {
      ++desc_errors;
    }
  }

  std::deque<std::pair<uint32_t, bool>> txpb_words;
  for (int i = 0; i < 20000; ++i) txpb_words.push_back({uint32_t(b.uniform(0, 0xffffffffu)), b.chance(0.05)});
  std::deque<std::pair<uint32_t, bool>> txpb_expected = txpb_words;

  std::deque<std::array<uint32_t, 3>> rxpb_words;
  for (int i = 0; i < 20000; ++i) {
    rxpb_words.push_back({uint32_t(b.uniform(0, 0xffffffffu)), uint32_t(b.chance(0.05)), uint32_t(b.chance(0.05))});
  }
  std::deque<std::array<uint32_t, 3>> rxpb_expected = rxpb_words;

  // Record sources: word = source << 31 | record << 8 | word index
  std::deque<Record> sources[2];
  for (int s = 0; s < 2; ++s) {
    for (int r = 0; r < 1500; ++r) {
      Record record{s, {}};
      const int length = int(b.uniform(1, 5));
      for (int k = 0; k < length; ++k) record.words.push_back(uint32_t(s) << 31 | uint32_t(r) << 8 | uint32_t(k));
      sources[s].push_back(record);
    }
  }
  std::deque<Record> pending[2] = {sources[0], sources[1]};
  size_t word_index[2] = {0, 0};
  int next_record[2] = {0, 0};
  std::vector<uint32_t> current;
  int current_source = -1;
  int fc_records_seen = 0;
  int status_records_seen = 0;

  const double stall = b.chance(0.5) ? 0.5 : 0.1;
  h.write_ok(0x000C, 0x1ff);
  uint32_t pb_len_events = 0;
  for (int cycle = 0; cycle < cycles; ++cycle) {
    // Sources keep tvalid and data until taken
    if (!d.txfc_tvalid && !txfc_words.empty() && b.chance(0.6)) {
      d.txfc_tvalid = 1;
      d.txfc_tdata = txfc_words.front().first;
      d.txfc_tlast = txfc_words.front().second;
    }
    if (!d.txpb_tvalid && !txpb_words.empty() && b.chance(0.8)) {
      d.txpb_tvalid = 1;
      d.txpb_tdata = txpb_words.front().first;
      d.txpb_tlast = txpb_words.front().second;
    }
    if (!d.unit_rxpb_tvalid && !rxpb_words.empty() && b.chance(0.8)) {
      d.unit_rxpb_tvalid = 1;
      d.unit_rxpb_tdata = rxpb_words.front()[0];
      d.unit_rxpb_tuser = rxpb_words.front()[1];
      d.unit_rxpb_tlast = rxpb_words.front()[2];
    }
    if (!d.unit_rxfc_tvalid && !pending[0].empty() && b.chance(0.5)) {
      d.unit_rxfc_tvalid = 1;
      d.unit_rxfc_tdata = pending[0].front().words[word_index[0]];
      d.unit_rxfc_tlast = word_index[0] + 1 == pending[0].front().words.size();
    }
    if (!d.unit_status_tvalid && !pending[1].empty() && b.chance(0.5)) {
      d.unit_status_tvalid = 1;
      d.unit_status_tdata = pending[1].front().words[word_index[1]];
      d.unit_status_tlast = word_index[1] + 1 == pending[1].front().words.size();
    }
    d.desc_ready = b.chance(1.0 - stall);
    d.unit_txpb_tready = b.chance(1.0 - stall);
    d.rxpb_tready = b.chance(1.0 - stall);
    d.rxfc_tready = b.chance(1.0 - stall);
    if (b.chance(0.01)) {
      d.ev_pb_len_error = 1;
      ++pb_len_events;
    }
    d.eval();

    // Sinks
    if (d.desc_valid && d.desc_ready) {
      b.check(!desc_expected.empty(), "descriptor out of nowhere");
      const auto &want = desc_expected.front();
      b.check(d.desc_word0 == want[0] && d.desc_word1 == want[1] && d.desc_word2 == want[2], "descriptor words");
      desc_expected.pop_front();
    }
    if (d.unit_txpb_tvalid && d.unit_txpb_tready) {
      b.check(!txpb_expected.empty(), "TX PB word out of nowhere");
      b.check(d.unit_txpb_tdata == txpb_expected.front().first &&
                  d.unit_txpb_tlast == txpb_expected.front().second,
              "TX PB word");
      txpb_expected.pop_front();
    }
    if (d.rxpb_tvalid && d.rxpb_tready) {
      b.check(!rxpb_expected.empty(), "RX PB word out of nowhere");
      const auto &want = rxpb_expected.front();
      b.check(d.rxpb_tdata == want[0] && d.rxpb_tuser == want[1] && d.rxpb_tlast == want[2], "RX PB word");
      rxpb_expected.pop_front();
    }
    if (d.rxfc_tvalid && d.rxfc_tready) {
      b.check(!d.rxfc_tuser, "RX FC tuser set");
      const int source = int(d.rxfc_tdata >> 31);
      if (current.empty()) current_source = source;
      b.check(source == current_source, "records interleaved on m_axis_rxfc");
      current.push_back(d.rxfc_tdata);
      if (d.rxfc_tlast) {
        const Record want = sources[source].front();
        sources[source].pop_front();
        b.check(current == want.words, "record " + std::to_string(next_record[source]) + " of source " +
                                           std::to_string(source) + " changed");
        ++next_record[source];
        (source ? status_records_seen : fc_records_seen)++;
        current.clear();
      }
    }

    // Source handshakes
    if (d.txfc_tvalid && d.txfc_tready) {
      txfc_words.pop_front();
    }
    if (d.txpb_tvalid && d.txpb_tready) txpb_words.pop_front();
    if (d.unit_rxpb_tvalid && d.unit_rxpb_tready) rxpb_words.pop_front();
    const bool fc_taken = d.unit_rxfc_tvalid && d.unit_rxfc_tready;
    const bool status_taken = d.unit_status_tvalid && d.unit_status_tready;
    h.tick();
    if (fc_taken) {
      d.unit_rxfc_tvalid = 0;
      if (++word_index[0] == pending[0].front().words.size()) {
        pending[0].pop_front();
        word_index[0] = 0;
      }
    }
    if (status_taken) {
      d.unit_status_tvalid = 0;
      if (++word_index[1] == pending[1].front().words.size()) {
        pending[1].pop_front();
        word_index[1] = 0;
      }
    }
    if (d.txfc_tvalid && txfc_words.size() > 0 && !(d.txfc_tdata == txfc_words.front().first)) d.txfc_tvalid = 0;
    if (d.txpb_tvalid && (txpb_words.empty() || d.txpb_tdata != txpb_words.front().first)) d.txpb_tvalid = 0;
    if (d.unit_rxpb_tvalid && (rxpb_words.empty() || d.unit_rxpb_tdata != rxpb_words.front()[0])) {
      d.unit_rxpb_tvalid = 0;
    }
    if (txfc_words.empty()) d.txfc_tvalid = 0;
  }
  d.txfc_tvalid = d.txpb_tvalid = d.unit_rxpb_tvalid = 0;
  d.unit_rxfc_tvalid = d.unit_status_tvalid = 0;
  d.desc_ready = d.unit_txpb_tready = d.rxpb_tready = d.rxfc_tready = 1;
  h.ticks(10);
  d.desc_ready = d.unit_txpb_tready = d.rxpb_tready = d.rxfc_tready = 0;
  b.check(desc_expected.empty() && txfc_words.empty(), "descriptors left: " + std::to_string(desc_expected.size()));
  b.check(txpb_expected.empty(), "TX PB words left: " + std::to_string(txpb_expected.size()));
  b.check(rxpb_expected.empty(), "RX PB words left: " + std::to_string(rxpb_expected.size()));
  b.check(pending[0].empty() && pending[1].empty() && current.empty(), "records left");
  b.check(fc_records_seen == 1500 && status_records_seen == 1500, "record counts");
  const uint32_t errors = h.read_ok(0x3C);
  b.check(errors == uint32_t(desc_errors) + pb_len_events,
          "PB_LEN_ERR_COUNT " + std::to_string(errors) + " expected " + std::to_string(desc_errors) + " + " +
              std::to_string(pb_len_events));
  const uint32_t irq = h.read_ok(0x000C);
  b.check((irq & 0x83) == 0x83, "stream interrupt causes " + hex(irq));
}

// RESET IN MID-TRAFFIC

void test_reset(Harness &h) {
  Bench &b = h.bench();
  Dut &d = h.dut();
  for (int round = 0; round < 6; ++round) {
    // Traffic: a commit in progress, non-default registers, streams busy
    h.write_ok(0x0018, 3);
    h.write_ok(0x0010, 0x1ff);
    for (int w = 0; w < kWords; w += 8) h.write_ok(uint16_t(0x1000 + 4 * w), 0x88888888u);
    h.write_ok(0x0304, 0x02000000u | 1);
    d.tx_in_flight = 1;
    h.write_ok(0x0300, uint32_t(round));
    d.ev_missed = 1;
    h.tick();
    d.txfc_tvalid = 1;
    d.txfc_tdata = 0x1234;
    d.txfc_tlast = 0;
    d.txpb_tvalid = 1;
    d.unit_rxpb_tvalid = 1;
    d.unit_rxfc_tvalid = 1;
    d.unit_status_tvalid = 1;
    d.tx_tm_valid = 1;
    d.tx_tm_slot = 3;
    d.tx_nm_valid = 1;
    h.ticks(int(b.uniform(1, 300)));
    if (round % 2) {
      d.s_axil_awvalid = 1;
      d.s_axil_wvalid = 1;
      d.s_axil_awaddr = 0x0014;
      d.s_axil_wdata = 0x55;
      d.s_axil_arvalid = 1;
      d.s_axil_araddr = 0x0018;
      d.eval();
    }

    // Reset in the middle, with every input still active
    d.rst_n = 0;
    const int hold = int(b.uniform(1, 5));
    for (int c = 0; c < hold; ++c) {
      d.eval();
      b.check(!d.s_axil_awready && !d.s_axil_wready && !d.s_axil_arready && !d.s_axil_bvalid &&
                  !d.s_axil_rvalid,
              "register port active in reset");
      b.check(!d.txfc_tready && !d.txpb_tready && !d.rxfc_tvalid && !d.rxpb_tvalid, "stream port active in reset");
      b.check(!d.desc_valid && !d.unit_txpb_tvalid && !d.unit_rxpb_tready && !d.unit_rxfc_tready &&
                  !d.unit_status_tready,
              "unit stream active in reset");
      b.check(!d.irq && !d.tx_tm_rsp_valid && !d.tx_nm_rsp_valid && !d.query_rsp_valid, "output active in reset");
      h.tick();
    }
    h.idle();
    d.rst_n = 1;

    // First cycle after reset: the register port takes a write and a read
    const uint32_t station = uint32_t(b.uniform(1, 255));
    d.s_axil_awvalid = 1;
    d.s_axil_awaddr = 0x0014;
    d.s_axil_wvalid = 1;
    d.s_axil_wdata = station;
    d.s_axil_wstrb = 0xf;
    d.s_axil_arvalid = 1;
    d.s_axil_araddr = 0x0018;
    d.eval();
    b.check(d.s_axil_awready && d.s_axil_wready && d.s_axil_arready, "register port not ready after reset");
    b.check(d.txfc_tready && d.txpb_tready, "TX streams not ready after reset");
    b.check(!d.rxfc_tvalid && !d.rxpb_tvalid, "RX streams not empty after reset");
    h.tick();
    d.s_axil_awvalid = d.s_axil_wvalid = d.s_axil_arvalid = 0;
    d.s_axil_bready = d.s_axil_rready = 1;
    bool got_b = false;
    bool got_r = false;
    for (int c = 0; c < 10 && !(got_b && got_r); ++c) {
      d.eval();
      if (d.s_axil_rvalid) {
        got_r = true;
        b.check(d.s_axil_rdata == 0x108 && d.s_axil_rresp == kOkay, "RX_CFG after reset");
      }
      if (d.s_axil_bvalid) {
        got_b = true;
        b.check(d.s_axil_bresp == kOkay, "first write after reset refused");
      }
      h.tick();
    }
    d.s_axil_bready = d.s_axil_rready = 0;
    b.check(got_b && got_r, "first accesses after reset not answered");

    // The staging slot held codes before the reset and reads as unloaded at once
    for (int c = 0; c < 300; ++c) {
      d.rx_tm_valid = 1;
      d.rx_tm_slot = 16;
      d.rx_tm_group = (8 * c) % kWords;
      h.tick();
      d.eval();
      b.check(d.rx_tm_rsp_valid && d.rx_tm_codes == 0, "tone map not unloaded after reset");
    }
    d.rx_tm_valid = 0;
    b.check(h.read_ok(0x0014) == station, "first write after reset lost");
    b.check(h.read_ok(0x000C) == 0 && h.read_ok(0x0010) == 0, "interrupt registers after reset");
    b.check(h.read_ok(0x0030) == 0, "counter after reset");
    b.check(h.read_ok(0x0300) == 0, "commit state after reset");
    MapState model;
    check_committed(h, model);
    check_read_ports(h, model);
    for (int w = 0; w < kWords; w += 8) b.check(h.read_ok(uint16_t(0x1000 + 4 * w)) == 0, "staging after reset");
  }
}

// PREAMBLE PERIOD AND MASK COMMITS
// A mask commit asks for the period build once, waits for the build, for an
// idle shaper and for no frame in flight, and pulses mask_swap in the cycle
// before the new mask is visible. Each round holds the commit by one of these.
void test_preamble(Harness &h) {
  Bench &b = h.bench();
  Dut &d = h.dut();
  MapState model;

  // PREAMBLE_READY from the first cycle after reset
  d.preamble_ready = 0;
  d.rst_n = 0;
  h.ticks(3);
  d.rst_n = 1;
  d.eval();
  b.check(!(h.read_ok(0x0008) >> 6 & 1), "STATUS[6] set with preamble_ready low");
  d.preamble_ready = 1;
  b.check(h.read_ok(0x0008) >> 6 & 1, "STATUS[6] clear with preamble_ready high");
  h.ticks(300);

  int builds = 0;
  int swaps = 0;
  uint64_t build_cycle = 0;
  uint64_t swap_cycle = 0;
  uint64_t used_change_cycle = 0;
  int build_delay = 0;
  int countdown = 0;
  uint32_t used_before = 0;
  MaskWords built_mask{};
  bool mask_moved = false;
  int swap_level = -1;
  auto staged_now = [&] {
    MaskWords words{};
    for (int w = 0; w < kMaskWords; ++w) words[w] = d.mask_staged[w];
    return words;
  };
  h.set_hook([&] {
    d.eval();
    if (d.period_build) {
      ++builds;
      build_cycle = b.cycle();
      countdown = build_delay;
      built_mask = staged_now();
    }
    // The staged mask holds from the build request to the commit
    if (builds > 0 && swaps == 0 && staged_now() != built_mask) mask_moved = true;
    d.period_built = !d.period_build && countdown == 0;
    if (countdown > 0 && !d.period_build) --countdown;
    d.eval();
    if (d.mask_swap) {
      ++swaps;
      swap_cycle = b.cycle();
      swap_level = d.syncp_level;
      b.check(d.period_built && d.shaper_idle && !d.tx_in_flight && !d.rx_in_flight, "mask_swap while held");
    }
    if (d.table_used != used_before) {
      used_change_cycle = b.cycle();
      used_before = d.table_used;
    }
  });
  used_before = d.table_used;

  const char *names[5] = {"none", "period build", "shaper busy", "TX frame", "RX frame"};
  for (int round = 0; round < 10; ++round) {
    const int blocker = round % 5;
    MaskWords mask = random_mask(b);
    const int band = int(b.uniform(0, 1));
    while (mask_refused(mask, band)) mask = random_mask(b);
    // Carrier 321, which is no SYNCP carrier
    if (used_count(mask, band) == used_count(model.mask, model.band)) mask[10] ^= 1u << 1;
    write_mask(h, model, mask, band);
    build_delay = blocker == 1 ? 6000 : int(b.uniform(0, 2000));
    d.shaper_idle = blocker != 2;
    d.tx_in_flight = blocker == 3;
    d.rx_in_flight = blocker == 4;
    builds = swaps = 0;
    mask_moved = false;
    b.check(h.write(0x0300, 0x100, 0xf, true, true) == kOkay, "mask TM_COMMIT refused");
    const uint64_t write_cycle = h.last_b_cycle() - 1;
    b.check(builds == 1 && build_cycle == write_cycle + 1,
            "period_build for a mask commit, " + std::to_string(builds) + " pulses");
    b.check(built_mask == model.mask_staged, "mask_staged at period_build is not the staged mask");

    // Past the walk, the commit still waits for its blocker
    while (b.cycle() < write_cycle + 5000) h.tick();
    const std::string name = names[blocker];
    if (blocker != 0) {
      b.check(d.commit_pending && swaps == 0, "mask commit took effect under " + name);
      b.check(d.table_used == model.mask_info() % 65536, "mask changed under " + name);
      d.shaper_idle = 1;
      d.tx_in_flight = 0;
      d.rx_in_flight = 0;
    }
    while (d.commit_pending) {
      h.tick();
      d.eval();
      b.check(b.cycle() < write_cycle + 10000, "mask commit never took effect after " + name);
    }
    h.tick();
    b.check(builds == 1 && swaps == 1, "mask_swap pulses " + std::to_string(swaps));
    b.check(!mask_moved, "mask_staged changed between period_build and mask_swap");
    b.check(swap_level == syncp_offset(model.mask_staged, model.band_staged),
            "syncp_level " + std::to_string(swap_level) + " at mask_swap, expected " +
                std::to_string(syncp_offset(model.mask_staged, model.band_staged)));
    b.check(used_change_cycle == swap_cycle + 1, "committed mask visible in cycle " + std::to_string(used_change_cycle) +
                                                     ", mask_swap in " + std::to_string(swap_cycle));
    if (blocker == 1) b.check(swap_cycle >= build_cycle + 6000, "mask commit before its period was built");
    model.mask = model.mask_staged;
    model.band = model.band_staged;
    b.check(h.read_ok(0x030C) == model.mask_info(), "MASK_INFO after the commit");
    h.write_ok(0x000C, 0x7ff);

    // A map commit needs no period and is not held by the shaper
    if (round % 2 == 0) {
      d.shaper_idle = 0;
      build_delay = 100000;
      countdown = 100000;
      builds = swaps = 0;
      commit_map(h, model, int(b.uniform(0, kMaps - 1)), 0, 756, false);
      b.check(builds == 0 && swaps == 0, "period_build or mask_swap for a map commit");
      countdown = 0;
      d.shaper_idle = 1;
    }
  }
  h.set_hook(nullptr);
  check_committed(h, model);
}

// MASK LIMITS
// Masks at the edges of the SYNCP and probe limits, each refused or accepted
// as the interface chapter says, and the AGC offset of accepted masks against
// the receive chapter's arithmetic. Carriers other than SYNCP carriers stay
// used, except where a case notches them to move the offset.
MaskWords syncp_mask(const std::vector<std::pair<int, int>> &runs) {
  MaskWords mask{};
  for (int m = kFirstSyncp; m <= kLastSyncp; ++m) mask[m / 4] |= 1u << (8 * (m % 4));
  for (const auto &run : runs) {
    for (int m = run.first; m < run.first + run.second; ++m) mask[m / 4] &= ~(1u << (8 * (m % 4)));
  }
  return mask;
}

void test_limits(Harness &h) {
  Bench &b = h.bench();
  MapState model;
  struct Case {
    std::string name;
    std::vector<std::pair<int, int>> runs;  // first m and length of each kept SYNCP run
    int kept;
    int usable;
  };
  const int start = int(b.uniform(kFirstSyncp, 100));
  const std::vector<Case> cases = {
      {"K 17 in one run", {{start, 17}}, 17, 15},
      {"K 18 in one run", {{start, 18}}, 18, 16},
      {"K 18, U 15", {{start, 17}, {start + 30, 1}}, 18, 15},
      {"K 19, U 15", {{start, 16}, {start + 30, 3}}, 19, 15},
      {"K 20, U 16", {{start, 16}, {start + 30, 4}}, 20, 16},
      {"K 17, split", {{start, 9}, {start + 20, 8}}, 17, 13},
      {"every SYNCP carrier", {{kFirstSyncp, kLastSyncp - kFirstSyncp + 1}}, 144, 142},
  };
  for (const Case &test_case : cases) {
    for (int band = 0; band < 2; ++band) {
      const MaskWords mask = syncp_mask(test_case.runs);
      b.check(syncp_count(mask) == test_case.kept && probe_usable(mask) == test_case.usable,
              "case " + test_case.name + " builds K " + std::to_string(syncp_count(mask)) + " U " +
                  std::to_string(probe_usable(mask)));
      write_mask(h, model, mask, band);
      const bool accepted = commit_mask(h, model);
      const bool expect = test_case.kept >= kSyncpMin && test_case.usable >= kProbeFloor;
      b.check(accepted == expect, "mask " + test_case.name + " band " + std::to_string(band) + ", accepted " +
                                      std::to_string(accepted));
    }
  }

  // Offsets from 0 to the largest a kept SYNCP limit allows, with payload
  // carriers notched in steps so both levels move
  std::vector<int> offsets;
  for (int round = 0; round < 24; ++round) {
    const int band = round % 2;
    const int length = round < 2 ? kSyncpMin : round < 4 ? 144 : int(b.uniform(kSyncpMin, 144));
    const int first = int(b.uniform(kFirstSyncp, kLastSyncp + 1 - length));
    MaskWords mask = syncp_mask({{first, length}});
    const double density = round < 4 ? 0.0 : (round / 2) % 4 * 0.3;
    for (int c = 0; c < kCarriers; ++c) {
      if (c % 8 != 0 && b.chance(density)) mask[c / 32] |= 1u << (c % 32);
    }
    write_mask(h, model, mask, band);
    if (commit_mask(h, model)) offsets.push_back(syncp_offset(mask, band));
  }
  b.check(offsets.size() >= 16, "too few accepted masks for the offset check");
  b.check(*std::max_element(offsets.begin(), offsets.end()) >= 4 &&
              *std::min_element(offsets.begin(), offsets.end()) == 0,
          "offsets checked do not reach both 0 and 4");

  // A refused commit leaves the committed mask
  write_mask(h, model, syncp_mask({{start, 17}}), 1);
  b.check(!commit_mask(h, model), "K 17 accepted");
  check_committed(h, model);
  b.check(model.mask_info() == h.read_ok(0x030C), "MASK_INFO after a refused commit");
}

// RECEIVE FRAME IN FLIGHT
// A map commit requested between a frame's preamble block and its frame-info
// token waits for the frame to end: at a failed FC, at a frame without payload
// or at the demapper's end, with a second frame started meanwhile, and at the
// synchronizer's drop of a frame whose token came too late. That token, which
// may announce payload, then changes nothing.
void test_flight(Harness &h) {
  Bench &b = h.bench();
  Dut &d = h.dut();
  MapState model;
  h.write_ok(0x0304, 756u << 16);
  auto pulse = [&](unsigned char &pin) {
    pin = 1;
    h.tick();
    pin = 0;
  };
  auto info = [&](bool fc_fail, int sym_count) {
    d.flight_fc_fail = fc_fail;
    d.flight_sym_count = sym_count;
    pulse(d.flight_info);
    d.flight_fc_fail = 0;
    d.flight_sym_count = 0;
  };
  auto held = [&](int n, const std::string &where) {
    d.table_map = n;
    d.eval();
    b.check(d.commit_pending && d.table_slot == model.slot_of_map[n], "commit took effect " + where);
    b.check(d.flight_rx_in_flight, "rx_in_flight low " + where);
  };
  const char *names[5] = {"failed FC", "no payload", "payload", "second frame", "late frame information"};
  for (int round = 0; round < 20; ++round) {
    const int ending = round % 5;
    const int n = int(b.uniform(0, kMaps - 1));
    d.flight_frame_id = round;
    pulse(d.flight_start);
    h.ticks(int(b.uniform(0, 300)));
    b.check(h.write(0x0300, uint32_t(n), 0xf, true, true) == kOkay, "TM_COMMIT refused");
    h.ticks(600);
    const std::string name = names[ending];
    held(n, "before the frame info of a frame with " + name);
    if (ending == 0) {
      info(true, 0);
    } else if (ending == 1) {
      info(false, 0);
    } else if (ending == 4) {
      d.flight_drop_id = round;
      pulse(d.flight_drop);
    } else {
      info(false, int(b.uniform(1, 40)));
      h.ticks(int(b.uniform(1, 500)));
      held(n, "before the demapper's end of a frame with " + name);
      if (ending == 3) {
        pulse(d.flight_start);
        h.ticks(int(b.uniform(0, 50)));
      }
      pulse(d.flight_done);
      if (ending == 3) {
        h.ticks(int(b.uniform(1, 300)));
        held(n, "while the second frame is open");
        info(b.chance(0.5), 0);
      }
    }
    // Free from the cycle after the closing pulse
    d.eval();
    b.check(!d.flight_rx_in_flight, "rx_in_flight high after the frame with " + name + " ended");
    h.tick();
    d.eval();
    b.check(!d.commit_pending, "commit still pending after the frame with " + name + " ended");
    model.take_map(n, (756u << 16) | 0x80000000u);
    check_committed(h, model);
    if (ending == 4) {
      h.ticks(int(b.uniform(1, 2000)));
      info(b.chance(0.25), b.chance(0.25) ? 0 : int(b.uniform(1, 40)));
      d.eval();
      b.check(!d.flight_rx_in_flight, "rx_in_flight high after the late frame information");
    }
  }
}

// TONE-MAP ESTIMATOR REGISTERS
// The estimator sits behind the host's ports in the testbench, and the
// estimator model follows every beat, command and read as the unit sees them.
namespace tme = nks::tonemap;

constexpr uint16_t kTmeCtrl = 0x0500;
constexpr uint16_t kTmeMargin = 0x0504;
constexpr uint16_t kTmeThresh = 0x0508;
constexpr uint16_t kTmeCmd = 0x0518;
constexpr uint16_t kTmeStatus = 0x051C;
constexpr uint16_t kTmeRead = 0x0520;
constexpr uint16_t kTmeCodes = 0x0524;
constexpr uint16_t kTmeSnr0 = 0x0528;
constexpr uint16_t kTmeRegion = 0x0580;
constexpr int kIrqTmeDone = 9;
constexpr int kIrqTmeFull = 10;

// A sound beat, or the frame start (preamble block) that precedes a frame's
// beats, which carries the engine's region of that cycle
struct SoundBeat {
  bool start = false;
  int carrier = 0;
  int error = 0;
  bool last = false;
  int frame = 0;
  int sym_idx = 0;
  bool erased = false;
  bool region_valid = false;
  int region = 0;
};

// Fields of a region that change only when a command ends
struct RegionUpdate {
  bool evaluated = false;
  int rate = 0;
  int bits = 0;
  int snr_sum = 0;
  int carriers = 0;
};

class TmeSide {
 public:
  explicit TmeSide(Harness &h) : h_(h) {
    busy_prev_ = h.dut().tme_busy;
    sequence_.fill(1);
  }

  // Runs before every clock edge
  void cycle() {
    Dut &d = h_.dut();
    std::optional<SoundBeat> beat;
    if (!beats_.empty()) {
      beat = beats_.front();
      beats_.pop_front();
    }
    // The engine's region moves on after every frame start, as it does for a
    // frame that ends near its region's end
    Bench &b = h_.bench();
    d.frame_start = beat && beat->start;
    d.sound_valid = beat && !beat->start;
    if (beat && beat->start) {
      d.frame_start_id = beat->frame;
      d.engine_region_valid = beat->region_valid;
      d.engine_region = beat->region;
    } else {
      d.engine_region_valid = b.chance(0.5);
      d.engine_region = int(b.uniform(0, 7));
    }
    if (d.sound_valid) {
      d.sound_carrier = beat->carrier;
      d.sound_error = beat->error;
      d.sound_last = beat->last;
      d.sound_frame_id = beat->frame;
      d.sound_sym_idx = beat->sym_idx;
      d.sound_kind_sound = 1;
      d.sound_erased = beat->erased;
    }
    d.eval();
    const bool busy = d.tme_busy;
    if (busy_prev_ && !busy) complete();
    busy_prev_ = busy;
    if (d.tme_rd_valid && d.tme_rd_ready) {
      read_expected_ = model_.read(d.tme_rd_region, d.tme_rd_group);
      read_sequence_ = sequence_[d.tme_rd_region];
    }
    if (beat && beat->start) {
      started_frame_ = beat->frame;
    } else if (beat) {
      const bool region_valid = beat->region_valid && beat->frame == started_frame_ &&
                                (region_enable_ >> beat->region & 1);
      b.check(bool(d.tme_region_valid) == region_valid && (!region_valid || d.tme_region == beat->region),
              "region of frame " + std::to_string(beat->frame) + " not the one at its frame start");
      model_.beat(beat->carrier, beat->error, beat->last, beat->frame, beat->sym_idx, true, beat->erased,
                  region_valid, beat->region, busy, running_mask_);
    }
    if (d.tme_cmd_valid && d.tme_cmd_ready) {
      running_kind_ = d.tme_cmd_kind;
      running_mask_ = d.tme_cmd_regions;
      for (int r = 0; r < tme::kRegions; ++r) {
        if (running_mask_ >> r & 1) sequence_[r] = (sequence_[r] + 1) & 0xff;
      }
      ++commands_;
    }
  }

  void complete() {
    if (running_kind_ == 0) {
      model_.clear(running_mask_);
    } else {
      model_.evaluate(running_mask_);
    }
    for (int r = 0; r < tme::kRegions; ++r) {
      if (!(running_mask_ >> r & 1)) continue;
      sequence_[r] = (sequence_[r] + 1) & 0xff;
      const tme::RegionResult result = model_.region(r);
      history_[r][sequence_[r]] = {result.evaluated, result.rate, result.bits, result.snr_sum, result.carriers};
      if (!history_[r].count((sequence_[r] - 2) & 0xff)) history_[r][(sequence_[r] - 2) & 0xff] = RegionUpdate{};
    }
  }

  void add_start(int frame, int region, bool region_valid) {
    SoundBeat start;
    start.start = true;
    start.frame = frame;
    start.region = region;
    start.region_valid = region_valid;
    beats_.push_back(start);
  }

  void set_region_enable(int enable) { region_enable_ = enable; }

  // One symbol on the given carriers, some beats dropped
  void add_symbol(const std::vector<int> &carriers, int frame, int sym_idx, int region, bool region_valid,
                  bool erased, int noise) {
    Bench &b = h_.bench();
    std::vector<SoundBeat> symbol;
    for (int c : carriers) {
      if (b.chance(0.05)) continue;
      SoundBeat beat;
      beat.carrier = c;
      const int error = noise + int(b.uniform(0, 24)) - 12;
      beat.error = std::clamp(error, 0, 255);
      beat.frame = frame;
      beat.sym_idx = sym_idx;
      beat.erased = erased;
      beat.region_valid = region_valid;
      beat.region = region;
      symbol.push_back(beat);
    }
    if (symbol.empty()) return;
    symbol.back().last = true;
    for (const SoundBeat &beat : symbol) beats_.push_back(beat);
  }

  bool quiet() const { return beats_.empty(); }

  tme::Estimator &model() { return model_; }
  int sequence(int r) const { return sequence_[r]; }
  int commands() const { return commands_; }
  const tme::ReadResponse &read_expected() const { return read_expected_; }
  int read_sequence() const { return read_sequence_; }
  bool known(int r, int seq) const { return history_[r].count(seq) != 0; }
  const RegionUpdate &update(int r, int seq) const { return history_[r].at(seq); }

 private:
  Harness &h_;
  tme::Estimator model_;
  std::deque<SoundBeat> beats_;
  bool busy_prev_ = false;
  int running_kind_ = 0;
  int running_mask_ = 0xff;  // the clear after reset
  int region_enable_ = 0xff;
  int started_frame_ = -1;
  int commands_ = 0;
  std::array<int, tme::kRegions> sequence_{};
  std::array<std::map<int, RegionUpdate>, tme::kRegions> history_;
  tme::ReadResponse read_expected_;
  int read_sequence_ = 0;
};

void wait_tme_idle(Harness &h, TmeSide &side) {
  Bench &b = h.bench();
  Dut &d = h.dut();
  const uint64_t start = b.cycle();
  while (!side.quiet() || d.tme_busy || d.tme_cmd_valid) {
    h.tick();
    d.eval();
    b.check(b.cycle() - start < 200000, "estimator never went idle");
  }
  h.ticks(4);
}

// Writes every setting and gives the model the same
void write_tme_config(Harness &h, TmeSide &side, const tme::Config &config, int region_enable) {
  h.write_ok(kTmeCtrl, uint32_t(config.enable) | uint32_t(config.average_log2) << 4 |
                           uint32_t(config.rate_enable) << 8 | uint32_t(region_enable) << 16);
  h.write_ok(kTmeMargin, uint32_t(config.margin) | uint32_t(config.rate_offset[0]) << 8 |
                             uint32_t(config.rate_offset[1]) << 16);
  for (int i = 0; i < 4; ++i) {
    h.write_ok(uint16_t(kTmeThresh + 4 * i),
               uint32_t(config.threshold[2 * i]) | uint32_t(config.threshold[2 * i + 1]) << 16);
  }
  side.model().set_config(config);
  side.set_region_enable(region_enable);
}

tme::Config random_tme_config(Bench &b) {
  tme::Config config;
  config.enable = true;
  config.average_log2 = int(b.uniform(1, 3));
  config.margin = int(b.uniform(0, 40));
  int level = int(b.uniform(20, 60));
  for (int i = 0; i < tme::kCodes; ++i) {
    config.threshold[i] = std::min(level, 511);
    level += int(b.uniform(5, 30));
  }
  config.rate_offset = {int(b.uniform(0, 20)), int(b.uniform(10, 40))};
  config.rate_enable = int(b.uniform(1, 7));
  return config;
}

// Three words of a region, read in order, against the model when quiet
void check_tme_region(Harness &h, TmeSide &side, int r) {
  Bench &b = h.bench();
  const uint16_t base = uint16_t(kTmeRegion + 16 * r);
  const uint32_t a = h.read_ok(base);
  const uint32_t bw = h.read_ok(uint16_t(base + 4));
  const uint32_t c = h.read_ok(uint16_t(base + 8));
  const tme::RegionResult m = side.model().region(r);
  const uint32_t ea = uint32_t(m.count) | uint32_t(m.full) << 8 | uint32_t(m.evaluated) << 9 |
                      uint32_t(m.rate) << 10 | uint32_t(side.sequence(r)) << 16;
  const uint32_t eb = uint32_t(m.bits) | uint32_t(m.carriers) << 16;
  const uint32_t ec = uint32_t(m.snr_sum) | uint32_t(side.sequence(r)) << 24;
  b.check(a == ea && bw == eb && c == ec, "TME_REGION " + std::to_string(r) + ": " + hex(a) + " " + hex(bw) +
                                              " " + hex(c) + ", the model gives " + hex(ea) + " " + hex(eb) +
                                              " " + hex(ec));
}

// TME_READ of one group, against the model at the cycle the unit took it
void check_tme_read(Harness &h, TmeSide &side, int r, int group) {
  Bench &b = h.bench();
  h.write_ok(kTmeRead, uint32_t(r) | uint32_t(group) << 16);
  int guard = 0;
  while (h.read_ok(kTmeStatus) >> 1 & 1) b.check(++guard < 1000, "TME_READ never answered");
  const uint32_t codes = h.read_ok(kTmeCodes);
  const uint32_t snr01 = h.read_ok(kTmeSnr0);
  const uint32_t snr23 = h.read_ok(uint16_t(kTmeSnr0 + 4));
  const tme::ReadResponse &m = side.read_expected();
  uint32_t ecodes = uint32_t(m.rate) << 20 | uint32_t(side.read_sequence()) << 24;
  for (int k = 0; k < 4; ++k) ecodes |= uint32_t(m.lane[k].code) << (4 * k) | uint32_t(m.lane[k].seen) << (16 + k);
  const uint32_t esnr01 = uint32_t(m.lane[0].snr) | uint32_t(m.lane[1].snr) << 16;
  const uint32_t esnr23 = uint32_t(m.lane[2].snr) | uint32_t(m.lane[3].snr) << 16;
  b.check(codes == ecodes && snr01 == esnr01 && snr23 == esnr23,
          "TME_READ region " + std::to_string(r) + " group " + std::to_string(group) + ": " + hex(codes) + " " +
              hex(snr01) + " " + hex(snr23) + ", the model gives " + hex(ecodes) + " " + hex(esnr01) + " " +
              hex(esnr23));
}

// Sound frames of one region, their symbols queued back to back
int frame_counter = 0;

void queue_frames(Harness &h, TmeSide &side, int region, int symbols, const std::vector<int> &carriers) {
  Bench &b = h.bench();
  const int frame = frame_counter++ & 0xff;
  const int noise = int(b.uniform(40, 200));
  // A frame without its own start takes no region
  const bool started = !b.chance(0.05);
  const bool region_valid = !b.chance(0.05);
  if (started) side.add_start(frame, region, region_valid);
  for (int i = 0; i < symbols; ++i) {
    side.add_symbol(carriers, frame, i, region, region_valid, b.chance(0.05), noise);
  }
}

std::vector<int> random_carriers(Bench &b, int count) {
  std::vector<int> carriers;
  int c = int(b.uniform(74, 200));
  while (int(carriers.size()) < count && c < kCarriers) {
    carriers.push_back(c);
    c += int(b.uniform(1, 6));
  }
  return carriers;
}

void test_tme(Harness &h) {
  Bench &b = h.bench();
  Dut &d = h.dut();
  MapState model;
  TmeSide side(h);
  h.set_hook([&] { side.cycle(); });

  // The clear after reset, then the settings
  wait_tme_idle(h, side);
  for (int r = 0; r < tme::kRegions; ++r) b.check(side.sequence(r) == 2, "reset clear did not end");
  for (int r = 0; r < tme::kRegions; ++r) check_tme_region(h, side, r);
  tme::Config config = random_tme_config(b);
  int region_enable = int(b.uniform(1, 254)) | 1;
  write_tme_config(h, side, config, region_enable);
  h.write_ok(0x0010, 0x7ff);
  h.write_ok(0x000C, 0x7ff);

  for (int round = 0; round < 6; ++round) {
    // Averages in every region, the disabled ones included
    for (int r = 0; r < tme::kRegions; ++r) {
      const std::vector<int> carriers = random_carriers(b, int(b.uniform(60, 200)));
      queue_frames(h, side, r, int(b.uniform(1, (1 << config.average_log2) + 1)), carriers);
    }
    wait_tme_idle(h, side);
    for (int r = 0; r < tme::kRegions; ++r) check_tme_region(h, side, r);
    const uint32_t irq = h.read_ok(0x000C);
    bool any_full = false;
    for (int r = 0; r < tme::kRegions; ++r) any_full |= side.model().region(r).full && (region_enable >> r & 1);
    b.check(!any_full || (irq >> kIrqTmeFull & 1), "no full interrupt with a full enabled region");
    h.write_ok(0x000C, 0x7ff);

    // An evaluation, with the region's three words read while it ends.
    // Every read must give one update, never a mix.
    const int target = int(b.uniform(0, 7));
    const int eval_mask = (1 << target) | int(b.uniform(0, 255));
    const int before = side.commands();
    h.write_ok(kTmeCmd, 1u | uint32_t(eval_mask) << 8);
    b.check(h.write(kTmeCmd, 0u | 0xffu << 8) == kSlverr, "TME_CMD accepted while a command runs");
    b.check(h.write(kTmeThresh, 0x01230045u) == kSlverr, "TME_THRESH written while a command runs");
    b.check(h.write(kTmeMargin, 0x00000001u) == kSlverr, "TME_MARGIN written while a command runs");
    b.check(h.read_ok(kTmeStatus) & 1, "TME_STATUS busy low while a command runs");
    // An odd sequence number is a read taken while the command ran, which
    // gives the update before it or the one after it.
    std::vector<std::array<uint32_t, 3>> during;
    while (d.tme_busy || d.tme_cmd_valid || side.commands() == before) {
      const uint16_t base = uint16_t(kTmeRegion + 16 * target);
      const uint32_t a = h.read_ok(base);
      const uint32_t bw = h.read_ok(uint16_t(base + 4));
      const uint32_t c = h.read_ok(uint16_t(base + 8));
      during.push_back({a, bw, c});
      b.check(during.size() < 5000, "evaluation never ended");
    }
    wait_tme_idle(h, side);
    int odd_reads = 0;
    for (const auto &words : during) {
      const uint32_t a = words[0];
      const uint32_t bw = words[1];
      const uint32_t c = words[2];
      const int seq = int(a >> 16 & 0xff);
      b.check(seq == int(c >> 24), "TME_REGION words of two updates: " + hex(a) + " " + hex(c));
      auto matches = [&](int s) {
        if (!side.known(target, s)) return false;
        const RegionUpdate &u = side.update(target, s);
        return bool(a >> 9 & 1) == u.evaluated && int(a >> 10 & 3) == u.rate &&
               bw == (uint32_t(u.bits) | uint32_t(u.carriers) << 16) && int(c & 0xfffff) == u.snr_sum;
      };
      const bool odd = seq & 1;
      odd_reads += odd;
      b.check(odd ? (matches((seq - 1) & 0xff) || matches((seq + 1) & 0xff)) : matches(seq),
              "TME_REGION " + std::to_string(target) + " read during its evaluation: " + hex(a) + " " + hex(bw) +
                  " " + hex(c) + " is not the update of sequence number " + std::to_string(seq));
    }
    b.check(odd_reads > 0, "no read while the evaluation ran");
    b.check(h.read_ok(0x000C) >> kIrqTmeDone & 1, "no interrupt at the end of an evaluation");
    h.write_ok(0x000C, 0x7ff);
    for (int r = 0; r < tme::kRegions; ++r) check_tme_region(h, side, r);
    for (int i = 0; i < 12; ++i) check_tme_read(h, side, target, int(b.uniform(0, 511)));

    // A clear of a region while its symbols arrive: the open symbol ends
    // first and the next ones that begin before the clear ends are dropped
    const int cleared = int(b.uniform(0, 7));
    const std::vector<int> carriers = random_carriers(b, 150);
    queue_frames(h, side, cleared, 3, carriers);
    h.ticks(int(b.uniform(10, 300)));
    h.write_ok(kTmeCmd, 0u | 1u << (8 + cleared));
    wait_tme_idle(h, side);
    for (int r = 0; r < tme::kRegions; ++r) check_tme_region(h, side, r);
    check_tme_read(h, side, cleared, carriers[0] / 4);

    // A notch mask commit restarts every average
    for (int r = 0; r < tme::kRegions; ++r) {
      queue_frames(h, side, r, 1, random_carriers(b, 80));
    }
    wait_tme_idle(h, side);
    std::array<int, tme::kRegions> sequence_before{};
    for (int r = 0; r < tme::kRegions; ++r) sequence_before[r] = side.sequence(r);
    MaskWords mask = random_mask(b);
    const int band = int(b.uniform(0, 1));
    while (mask_refused(mask, band)) mask = random_mask(b);
    write_mask(h, model, mask, band);
    h.write_ok(0x000C, 0x7ff);
    h.write_ok(0x0300, 0x100);
    h.wait_commit();
    wait_tme_idle(h, side);
    for (int r = 0; r < tme::kRegions; ++r) {
      b.check(side.sequence(r) == ((sequence_before[r] + 2) & 0xff), "no clear of every region after a commit");
      b.check(side.model().region(r).count == 0, "an average survived a mask commit");
      check_tme_region(h, side, r);
    }
    b.check(h.read_ok(0x000C) >> kIrqTmeDone & 1, "no interrupt at the end of the clear after a commit");
    h.write_ok(0x000C, 0x7ff);

    if (round % 2 == 1) {
      config = random_tme_config(b);
      region_enable = int(b.uniform(0, 255));
      write_tme_config(h, side, config, region_enable);
    }
  }

  // Every group of one evaluated region
  for (int r = 0; r < tme::kRegions; ++r) {
    queue_frames(h, side, r, 1 << config.average_log2, random_carriers(b, 300));
  }
  wait_tme_idle(h, side);
  h.write_ok(kTmeCmd, 1u | 0xffu << 8);
  wait_tme_idle(h, side);
  const int r = int(b.uniform(0, 7));
  for (int g = 0; g < 512; g += 3) check_tme_read(h, side, r, g);
  h.set_hook(nullptr);
}

}  // namespace

int main(int argc, char **argv) {
  Harness h(argc, argv);
  Bench &b = h.bench();
  const std::string mode = [&] {
    for (int i = 1; i < argc; ++i) {
      std::string arg = argv[i];
      if (arg.rfind("+mode=", 0) == 0) return arg.substr(6);
    }
    return std::string("regs");
  }();
  if (mode == "regs") {
    test_registers(h);
  } else if (mode == "concurrent") {
    test_concurrent(h);
  } else if (mode == "maps") {
    test_commits(h, false);
  } else if (mode == "masks") {
    test_commits(h, true);
  } else if (mode == "hold") {
    test_hold(h);
  } else if (mode == "busy") {
    test_busy(h);
  } else if (mode == "streams") {
    test_streams(h);
  } else if (mode == "reset") {
    test_reset(h);
  } else if (mode == "preamble") {
    test_preamble(h);
  } else if (mode == "flight") {
    test_flight(h);
  } else if (mode == "limits") {
    test_limits(h);
  } else if (mode == "tme") {
    test_tme(h);
  } else {
    b.fail("unknown mode " + mode);
  }
  b.pass("mode=" + mode);
}
