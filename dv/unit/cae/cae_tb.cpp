#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "Vnks_cae_tb_top.h"
#include "cae_ref.h"
#include "nks_model.h"
#include "nks_tb.h"

namespace {

using Bench = nks::Bench<Vnks_cae_tb_top>;
using namespace cae_ref;

constexpr int kData = 0;
constexpr int kSack = 1;
constexpr int kSound = 2;
constexpr int kBeacon = 3;
constexpr int kSent = 0;
constexpr int kUnderrun = 1;
constexpr int kRejected = 2;
constexpr int kAborted = 3;
constexpr uint64_t kShaperLatency = 9;  // command to sample 0, at the latest tick phase
constexpr uint64_t kLine = 400000;      // line period of the tests
constexpr int kStation = 0x21;
constexpr int kStateBackoff = 4;
constexpr int kStateSize = 6;  // the engine's final sizing state, observed for timing only
constexpr uint64_t kEndLead = 128;  // the receiver's frame_end strobe ahead of the last sample (access chapter)

// STIMULUS

struct Desc {
  int tag = 0;
  int type = kData;
  int pb_size = 1;
  int robo = 0;
  int map = 0;
  int count = 1;
  int prio = 1;
  bool resp = false;
  bool tdma = false;
  bool region_map = false;
  int dest = 0x42;
  int link = 0;
  uint32_t host = 0;
  bool aborted = false;  // the harness aborted it while queued

  uint32_t word0() const {
    return static_cast<uint32_t>(tag) | type << 8 | pb_size << 10 | robo << 12 | map << 14 | count << 18 |
           prio << 24 | (resp ? 1u << 26 : 0) | (tdma ? 1u << 27 : 0) | (region_map ? 1u << 28 : 0);
  }
  uint32_t word1() const { return static_cast<uint32_t>(dest) | link << 8; }
};

struct Token {
  uint64_t cycle;
  int id, type, pb_size, rate, robo, band, slot, gi, pb_count, syms, bits, used, fc_gi;
  bool resp, discard;
};

struct Status {
  int tag, result;
  bool resp_ok, collision;
  uint32_t pbs;
};

struct MapInfo {
  int bits = 2000;
  int rate = 0;
  int gi = 556;
  int slot = 0;
};

class Harness {
 public:
  Harness(int argc, char** argv, uint64_t watchdog) : bench(argc, argv, watchdog), dut(bench.dut()) {
    for (int m = 0; m < 16; ++m) maps[m].slot = m + 1;
    for (int p = 0; p < 4; ++p)
      for (int b = 0; b < 4; ++b) backoff[p * 4 + b] = default_window(p, b) | default_deferral(b) << 8;
  }

  Bench bench;
  Vnks_cae_tb_top& dut;

  // Register settings and the shaper's preamble
  bool tx_enable = true;
  bool preamble_ready = true;
  bool sack_enable = true;
  int robo_gi = 756;
  uint32_t rifs = 36000, cifs = 40000, eifs = 60000, bifs = 8000, resp_wait = 100000;
  uint32_t lfsr_seed = 0xACE1;
  uint32_t line_cfg = kLine;
  std::array<uint32_t, 16> backoff{};
  std::vector<AccessEntry> access = std::vector<AccessEntry>(16);
  std::array<uint32_t, 8> tm{};
  std::array<MapInfo, 16> maps{};
  int used_carriers = 917;

  // Mains: rising edges at these cycles, each high for a quarter period
  std::deque<uint64_t> edges;
  uint64_t mains_high_until = 0;

  // Stimulus queues
  std::deque<Desc> to_send;
  std::deque<Desc> queued;  // accepted by the engine, in order
  std::map<uint64_t, std::vector<std::function<void()>>> events;
  bool bits_stall = false;
  bool fc_random_ready = true;
  bool underrun_next = false;
  bool status_hold = false;  // the host holds the TX status path

  // Receiver inputs driven this cycle
  uint64_t cs_busy_until = 0;
  std::function<void()> on_prs_slot;  // called in every cycle of a listening slot
  bool abort_on_sizing = false;
  int abort_tag = -1;

  // Shaper model
  uint64_t shaper_free = 0;
  uint64_t active_from = 0, active_to = 0;
  int last_samples = 0;
  int last_token_id = 0;

  // Records
  std::vector<Token> tokens;
  std::vector<Status> statuses;
  std::vector<std::pair<uint64_t, int>> commands;  // cycle, kind (0 PPDU, 1 PRS)
  std::vector<std::array<uint32_t, 4>> fc_frames;
  std::vector<uint32_t> fc_words;
  std::vector<uint64_t> bp_starts;
  std::vector<uint64_t> bp_lengths;
  std::vector<uint64_t> listen_starts;
  std::vector<uint64_t> sack_rises;  // cycles in which tx_sack rose
  uint64_t line_lost_count = 0;
  uint64_t size_starts = 0;
  std::vector<uint64_t> size_start_cycles;
  std::vector<uint64_t> final_size_cycles;  // sizing that may lead to a start, for timing only

  // Beacon period in force, as observed
  bool bp_valid = false;
  uint64_t bp_begin = 0;
  std::vector<Segment> segments;

  uint64_t now() const { return bench.cycle(); }

  void apply() {
    dut.tx_enable = tx_enable;
    dut.preamble_ready = preamble_ready;
    dut.rx_enable = 1;
    dut.sack_enable = sack_enable;
    dut.station = kStation;
    dut.robo_gi = robo_gi;
    dut.rifs = rifs;
    dut.cifs = cifs;
    dut.eifs = eifs;
    dut.bifs = bifs;
    dut.resp_wait = resp_wait;
    dut.lfsr_seed = lfsr_seed;
    dut.line_cfg = line_cfg;
    for (int i = 0; i < 16; ++i) {
      dut.backoff_words[i / 2] &= ~(0xFFFFu << (16 * (i % 2)));
      dut.backoff_words[i / 2] |= backoff[i] << (16 * (i % 2));
      const AccessEntry& entry = access[i];
      dut.access_words[i] =
          (entry.valid ? 1u << 31 : 0) | entry.link << 16 | (entry.kind & 3) << 12 | (entry.start & 0xFFF);
      dut.map_words[i] = maps[i].bits | maps[i].rate << 15 | maps[i].gi << 17;
    }
    for (int i = 0; i < 8; ++i) dut.tm_words[i] = tm[i];
    for (int i = 0; i < 16; ++i) {
      dut.map_slots[i / 4] &= ~(0xFFu << (8 * (i % 4)));
      dut.map_slots[i / 4] |= maps[i].slot << (8 * (i % 4));
    }
    dut.used_carriers = used_carriers;
    dut.band = 0;
  }

  void at(uint64_t cycle, std::function<void()> action) { events[cycle].push_back(std::move(action)); }

  void reset() {
    apply();
    dut.mains_zc = 0;
    clear_inputs();
    bench.reset(4);
    bp_valid = false;
    shaper_free = 0;
    active_from = active_to = 0;
  }

  void clear_inputs() {
    dut.desc_valid = 0;
    dut.abort_valid = 0;
    dut.map_status_valid = 0;
    dut.map_status_underrun = 0;
    dut.cs_busy = 0;
    dut.prs_detect = 0;
    dut.frame_end = 0;
    dut.rx_valid = 0;
    dut.rx_fc_fail = 0;
    dut.rx_refused = 0;
    dut.sack_valid = 0;
    dut.status_ready = !status_hold;
    dut.lfsr_load = 0;
  }

  // Frame length the shaper will play for a token
  static int token_samples(const Token& token) {
    return static_cast<int>(ppdu_samples(token.fc_gi, token.syms, token.gi));
  }

  void step() {
    const uint64_t t = now();
    apply();
    clear_inputs();

    // Mains
    if (!edges.empty() && edges.front() == t) {
      edges.pop_front();
      mains_high_until = t + kLine / 4;
    }
    dut.mains_zc = t < mains_high_until;

    // Scheduled receiver and host events
    auto found = events.find(t);
    if (found != events.end()) {
      for (auto& action : found->second) action();
      events.erase(found);
    }
    dut.cs_busy = t < cs_busy_until;

    // Host
    if (!to_send.empty()) {
      dut.desc_valid = 1;
      dut.desc_w0 = to_send.front().word0();
      dut.desc_w1 = to_send.front().word1();
      dut.desc_w2 = to_send.front().host;
    }
    if (abort_tag >= 0) {
      dut.abort_valid = 1;
      dut.abort_tag = abort_tag;
    }

    // Consumers
    dut.bits_frame_ready = !bits_stall;
    dut.map_frame_ready = 1;
    dut.fc_tready = fc_random_ready ? bench.chance(0.7) : 1;
    dut.cmd_ready = t >= shaper_free;
    dut.tx_active = t >= active_from && t < active_to;
    dut.eval();

    if (dut.prs_slot && on_prs_slot) {
      on_prs_slot();
      dut.eval();
    }
    if (abort_on_sizing && dut.tx_in_flight && !in_flight_before_) {
      dut.abort_valid = 1;
      dut.abort_tag = queued.empty() ? 0 : queued.front().tag;
      abort_on_sizing = false;
      abort_at_sizing_ = true;
      dut.eval();
    } else {
      abort_at_sizing_ = false;
    }

    monitor(t);

    // Handshakes in this cycle
    if (dut.desc_valid && dut.desc_ready) {
      queued.push_back(to_send.front());
      to_send.pop_front();
    }
    if (dut.abort_valid && !abort_at_sizing_) {
      for (Desc& desc : queued)
        if (desc.tag == static_cast<int>(dut.abort_tag)) desc.aborted = true;
      abort_tag = -1;
    }
    if (dut.bits_frame_valid && dut.bits_frame_ready) take_token(t);
    if (dut.cmd_valid && dut.cmd_ready) take_command(t);
    if (dut.fc_tvalid && dut.fc_tready) {
      fc_words.push_back(dut.fc_tdata);
      bench.check(fc_words.size() <= 4, "FC item longer than four words");
      bench.check(static_cast<bool>(dut.fc_tlast) == (fc_words.size() == 4), "FC tlast not on word 3");
      if (dut.fc_tlast) {
        fc_frames.push_back({fc_words[0], fc_words[1], fc_words[2], fc_words[3]});
        fc_words.clear();
      }
    }
    if (dut.status_valid && dut.status_ready) {
      statuses.push_back({dut.status_tag, dut.status_result, static_cast<bool>(dut.status_resp_ok),
                          static_cast<bool>(dut.status_collision), dut.status_pb_results});
    }
    in_flight_before_ = dut.tx_in_flight;
    // tx_sack marks the window of a SACK and of nothing else
    if (dut.tx_sack && !sack_before_) {
      sack_rises.push_back(now());
      bench.check(!tokens.empty() && tokens.back().type == kSack && !tokens.back().discard,
                  "tx_sack rose in the window of a frame that is not a SACK");
    }
    sack_before_ = dut.tx_sack;
    if (!queued.empty() && (!head_before_ || pops != head_pops_)) {
      head_since_ = t + 1;
      head_pops_ = pops;
    }
    head_before_ = !queued.empty();
    bench.tick();
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
  }

  bool run_until(const std::function<bool()>& done, uint64_t limit) {
    for (uint64_t i = 0; i < limit; ++i) {
      if (done()) return true;
      step();
    }
    return done();
  }

  // Rising edges every period from a start cycle
  void mains_from(uint64_t first, int count, uint64_t period = kLine) {
    for (int i = 0; i < count; ++i) edges.push_back(first + i * period);
  }

  // A received frame: carrier sense, FC token after the FC symbol, end pulse
  // kEndLead cycles before the last sample, as the receiver gives it. With
  // short_carrier the physical carrier sense ends with the FC token. Returns
  // the cycle of the frame-info token.
  uint64_t receive(uint64_t start, int id, int type, int syms, int gi, bool resp, int dest, int fc_id, int source,
               uint32_t host, bool fc_fail = false, bool refused = false, bool short_carrier = false) {
    const uint64_t fc_at = start + 4 * (kPreambleSamples + 4096 + robo_gi) + 200;
    const uint64_t end = start + 4 * ppdu_samples(robo_gi, syms, gi);
    const uint64_t carrier_end = short_carrier ? fc_at + 1 : end;
    at(start, [this, carrier_end] { cs_busy_until = carrier_end; });
    at(fc_at, [=, this] {
      std::array<uint32_t, 4> fc{};
      fc[0] = type | (resp ? 0u : 0u);
      fc[1] = (resp ? 1u << 11 : 0) | (static_cast<uint32_t>(fc_id) << 16) | (static_cast<uint32_t>(source) << 24);
      fc[2] = static_cast<uint32_t>(dest) | (host << 8);
      fc[3] = host >> 24;
      put_token(id, type, syms, gi, resp, fc, fc_fail, refused);
    });
    if (!fc_fail) {
      at(end - kEndLead, [=, this] {
        dut.frame_end = 1;
        dut.frame_end_id = id;
      });
    }
    return fc_at;
  }

  // A frame-information token alone, with no carrier sense around it, whose
  // virtual carrier sense holds the medium from `from` or earlier up to
  // `until`. Returns the cycle of the token.
  uint64_t hold_medium(uint64_t from, uint64_t until, int id = 9) {
    int syms = 1, gi = 0;
    while (virtual_sense_end(0, robo_gi, syms, 8191, false, rifs) < until - from) ++syms;
    while (gi < 8191 && virtual_sense_end(0, robo_gi, syms, gi, false, rifs) < until - from) ++gi;
    const uint64_t token = until - virtual_sense_end(0, robo_gi, syms, gi, false, rifs);
    bench.check(token > now(), "test setup: frame information in the past");
    at(token, [=, this] { put_token(id, kData, syms, gi, false, {kData, 0x5au << 16 | 0x42u << 24, 3, 0}); });
    return token;
  }

  // Frame-information token to the engine for this cycle
  void put_token(int id, int type, int syms, int gi, bool resp, const std::array<uint32_t, 4>& fc,
                 bool fc_fail = false, bool refused = false) {
    dut.rx_valid = 1;
    dut.rx_refused = refused;
    dut.rx_frame_id = id;
    dut.rx_type = type;
    dut.rx_sym_count = syms;
    dut.rx_gi = gi;
    dut.rx_resp = resp;
    dut.rx_fc_fail = fc_fail;
    for (int w = 0; w < 4; ++w) dut.rx_fc[w] = fc[w];
  }

  void sack_record(uint64_t cycle, int id, int pb, int result) {
    at(cycle, [=, this] {
      dut.sack_valid = 1;
      dut.sack_frame_id = id;
      dut.sack_pb_idx = pb;
      dut.sack_result = result;
    });
  }

  // Expected token fields of a descriptor
  void expected_size(const Desc& desc, uint64_t& syms, int& gi, int& bits, int& rate) const {
    expected_size_on(desc, maps, syms, gi, bits, rate);
  }

  void expected_size_on(const Desc& desc, const std::array<MapInfo, 16>& maps, uint64_t& syms, int& gi, int& bits,
                        int& rate) const {
    if (desc.type == kSound) {
      // The PB size and ROBO fields mean nothing in a sound frame
      const MapInfo& map = maps[desc.map];
      bits = map.bits;
      gi = map.gi;
      rate = 0;
    } else if (desc.robo != 0) {
      bits = 2 * used_carriers;
      gi = robo_gi;
      rate = 0;
    } else {
      const MapInfo& map = maps[desc.map];
      bits = map.bits;
      gi = map.gi;
      rate = map.rate;
    }
    if (desc.type == kSound)
      syms = desc.count;
    else
      syms = symbol_count(desc.count, coded_bits(desc.pb_size, rate, desc.robo), bits);
  }

  uint64_t expected_air(const Desc& desc) const { return expected_air_on(desc, maps); }

  uint64_t expected_air_on(const Desc& desc, const std::array<MapInfo, 16>& table) const {
    uint64_t syms;
    int gi, bits, rate;
    expected_size_on(desc, table, syms, gi, bits, rate);
    if (syms > 4095) return UINT64_MAX;
    return air_cycles(robo_gi, syms, gi, desc.resp, rifs);
  }

  int desc_kind(const Desc& desc) const {
    if (desc.type == kBeacon) return kKindBeacon;
    return desc.tdma ? kKindTdma : kKindCsma;
  }

  bool expected_reject(const Desc& desc) const {
    if (desc.type == kSack || desc.count == 0 || desc.count > 32) return true;
    if ((desc.type == kSound || desc.type == kBeacon) && desc.resp) return true;
    if (desc.type != kSound) {
      if (desc.robo == 1 && desc.pb_size != 1) return true;
      if (desc.robo >= 2 && desc.pb_size != 2) return true;
      if (desc.robo == 0 && desc.pb_size != 1 && desc.pb_size != 2) return true;
    }
    if (desc.region_map) return !region_map_fits(desc);
    const uint64_t air = expected_air(desc);
    if (air == UINT64_MAX) return true;
    return start_margin(desc) < 0;
  }

  // Room left in the best region after the checked air time and the start need
  int64_t start_margin(const Desc& desc) const {
    const bool sound = desc.type == kSound;
    const uint64_t usable = longest_usable(segments, desc_kind(desc), desc.link, settle_cycle(sound, false));
    return static_cast<int64_t>(usable) - static_cast<int64_t>(expected_air(desc) + 16 + start_need(sound));
  }

  // Tone-map table in the reference's form, the map in place of the link
  std::vector<AccessEntry> tone_table() const {
    std::vector<AccessEntry> table(8);
    for (int i = 0; i < 8; ++i)
      table[i] = {static_cast<bool>(tm[i] >> 31), kKindCsma, static_cast<int>((tm[i] >> 16) & 0xF), tm[i] & 0xFFF};
    return table;
  }

  // Margin of a region-map frame in the tone-map region that suits it best:
  // the longest usable overlap less the checked air time on that region's map
  // and the start need
  int64_t region_map_margin(const Desc& desc) const {
    const std::vector<AccessEntry> table = tone_table();
    const bool sound = desc.type == kSound;
    const std::vector<uint64_t> overlaps = longest_overlaps(segments, table, bp_length_, desc_kind(desc), desc.link,
                                                            settle_cycle(sound, true), true);
    int64_t best = INT64_MIN;
    for (size_t j = 0; j < table.size(); ++j) {
      if (overlaps[j] == 0) continue;
      Desc sized = desc;
      sized.map = table[j].link;
      const uint64_t air = expected_air(sized);
      if (air == UINT64_MAX) continue;
      best = std::max(best, static_cast<int64_t>(overlaps[j]) - static_cast<int64_t>(air + 16 + start_need(sound)));
    }
    return best;
  }

  bool region_map_fits(const Desc& desc) const { return region_map_margin(desc) >= 0; }

  // Tone-map region in force at a cycle: its map and the cycle it ends
  bool tm_at(uint64_t t, int& map, uint64_t& end) const {
    if (!bp_valid) return false;
    const uint64_t length = bp_length_;
    const uint64_t half = length / 2;
    uint64_t pos = t - bp_begin;
    uint64_t base = bp_begin;
    uint64_t line = half;
    if (pos >= half) {
      pos -= half;
      base += half;
      line = length - half;
    }
    std::vector<AccessEntry> table(8);
    for (int i = 0; i < 8; ++i) table[i] = {static_cast<bool>(tm[i] >> 31), kKindCsma,
                                            static_cast<int>((tm[i] >> 16) & 0xF), tm[i] & 0xFFF};
    const auto line_segments = schedule(table, line);
    const Segment* segment = segment_at(line_segments, pos);
    if (!segment || segment->index < 0) return false;
    map = segment->link;
    end = base + segment->end;
    return true;
  }

  bool relaxed_reject = false;  // the table changes during the run
  std::string detail;

  struct Pass {
    uint64_t cycle;   // first cycle without room
    uint64_t period;  // first cycle of its beacon period
    uint64_t room;    // first cycle of the room
    bool busy;        // the medium was busy
  };
  struct HeadRooms {
    uint64_t serial = UINT64_MAX;  // frames that left the head before this one
    uint64_t since = 0;             // first cycle at the head
    uint64_t sized_period = UINT64_MAX;
    uint64_t probed_from = UINT64_MAX;
    std::array<MapInfo, 16> sized_maps{};  // maps of the latest sizing
    bool record = false;
    uint64_t record_room = 0;  // first cycle of the room recorded
    std::vector<Pass> passes;
  };
  struct LeftHead {
    int tag;
    uint64_t cycle;
    bool discard;
    int misses;  // passes with the medium busy
    int open;    // passes with the medium idle
    std::vector<uint64_t> pass_cycles;
  };
  HeadRooms head_rooms;
  std::vector<LeftHead> left_head;
  uint64_t pops = 0;

 private:
  bool in_flight_before_ = false;
  bool sack_before_ = false;
  uint64_t bp_length_ = 0;
  bool abort_at_sizing_ = false;  // an abort that sizing must win
  int left_periods_ = 0;          // periods with a busy miss of the frame that left the head

  void monitor(uint64_t t) {
    bench.check(!(dut.afe_tx_en && dut.afe_rx_en), "afe_tx_en and afe_rx_en both high");
    if (dut.line_lost) ++line_lost_count;
    if (dut.bp_start) {
      bp_valid = true;
      bp_begin = t;
      bp_starts.push_back(t);
      bp_lengths.push_back(dut.bp_len);
      segments = schedule(access, dut.bp_len);
      bp_length_ = dut.bp_len;
      const std::vector<AccessEntry> table = tone_table();
      tone_lines_[0] = schedule(table, bp_length_ / 2);
      tone_lines_[1] = schedule(table, bp_length_ - bp_length_ / 2);
    }
    if (dut.tx_in_flight && !in_flight_before_) size_start_cycles.push_back(t);
    if (dut.rx_valid && !dut.rx_fc_fail)
      virtual_until_ = std::max(virtual_until_, virtual_sense_end(t, robo_gi, dut.rx_sym_count, dut.rx_gi,
                                                                  dut.rx_resp, rifs));
    reckon_rooms(t);
    if (dut.engine_state == kStateSize && last_engine_state_ != kStateSize) final_size_cycles.push_back(t - 1);
    last_engine_state_ = dut.engine_state;
    if (trace_state && dut.engine_state != last_state_) {
      std::printf("%llu state %d\n", (unsigned long long)t, dut.engine_state);
      last_state_ = dut.engine_state;
    }
    if (dut.afe_tx_en) {
      bench.check(bp_valid, "transmission before the first beacon period");
      const Segment* segment = segment_at(segments, t - bp_begin);
      bench.check(segment != nullptr && segment->index >= 0 && segment->kind != kKindStayOut,
                  "afe_tx_en high in a stay-out region at cycle " + std::to_string(t));
    }
    if (dut.prs_slot) {
      if (listen_starts.empty() || listen_last_ + 1 != t) listen_starts.push_back(t);
      listen_last_ = t;
    }
  }
  uint64_t listen_last_ = 0;
  int last_state_ = -1;
  int last_engine_state_ = -1;
  bool head_before_ = false;
  uint64_t head_pops_ = 0;
  uint64_t head_since_ = 0;
  std::vector<Segment> tone_lines_[2];
  uint64_t room_in_force_ = UINT64_MAX;  // first cycle of the head frame's region or overlap in force
  uint64_t virtual_until_ = 0;

  // Misses counted per beacon period
  static int miss_periods(const std::vector<Pass>& passes, bool busy_only) {
    std::vector<uint64_t> periods;
    for (const Pass& pass : passes)
      if ((pass.busy || !busy_only) && std::find(periods.begin(), periods.end(), pass.period) == periods.end())
        periods.push_back(pass.period);
    return static_cast<int>(periods.size());
  }

  // MISSED ROOMS
  // The head frame has room in a cycle when transmission is enabled, the
  // region in force suits it, it was at the head when that region (or its
  // tone-map region, if later) began, it has been probed in this period, and
  // the gate that begins its try holds. A room passes when that ends without
  // the frame leaving the head. The harness cannot see the idle state or the
  // back-off, so it judges by the medium in the cycle of the pass. Received
  // traffic or an own transmission then keeps every engine state from the
  // try, which makes the pass a miss of that period. A pass with the medium
  // idle may be a miss or a back-off that drew or counted down, so it allows
  // a rejection but never forbids a start. Disabling transmission clears
  // every pass.
  void reckon_rooms(uint64_t t) {
    if (queued.empty()) {
      head_rooms = HeadRooms{};
      return;
    }
    if (head_rooms.serial != pops || head_rooms.since != head_since_) {
      head_rooms = HeadRooms{};
      head_rooms.serial = pops;
      head_rooms.since = head_since_;
    }
    const Desc& desc = queued.front();
    const bool sound = desc.type == kSound;
    if (dut.tx_in_flight && !in_flight_before_ && bp_valid) {
      if (head_rooms.sized_period != bp_begin) {
        head_rooms.sized_period = bp_begin;
        head_rooms.probed_from = t + settle_cycle(sound, desc.region_map) - 1;
      }
      head_rooms.sized_maps = maps;
    }
    if (!tx_enable) {
      head_rooms.record = false;
      head_rooms.passes.clear();
      return;
    }
    if (bp_valid && t == bp_begin) return;  // no miss in the first cycle of a period
    bool room = false;
    room_in_force_ = UINT64_MAX;
    const int kind = desc_kind(desc);
    const uint64_t pos = bp_valid ? t - bp_begin : 0;
    const Segment* region = bp_valid ? segment_at(segments, pos) : nullptr;
    if (region && region->index >= 0 && region->kind == kind && (kind != kKindTdma || region->link == desc.link) &&
        head_rooms.sized_period == bp_begin && t >= head_rooms.probed_from) {
      uint64_t begin = region->begin;
      uint64_t end = region->end;
      Desc sized = desc;
      bool usable = true;
      if (desc.region_map) {
        const uint64_t half = bp_length_ / 2;
        const int line = pos >= half ? 1 : 0;
        const uint64_t base = line ? half : 0;
        const Segment* piece = segment_at(tone_lines_[line], pos - base);
        usable = piece != nullptr && piece->index >= 0;
        if (usable) {
          begin = std::max(begin, base + piece->begin);
          end = std::min(end, base + piece->end);
          sized.map = piece->link;
        }
      }
      if (usable) room_in_force_ = bp_begin + begin;
      if (usable && head_since_ <= bp_begin + begin) {
        const uint64_t air = expected_air_on(sized, head_rooms.sized_maps);
        room = air != UINT64_MAX && air + 16 + start_need(sound) + contend_lead(kind) <= end - pos;
      }
    }
    if (room) {
      head_rooms.record = true;
      head_rooms.record_room = room_in_force_;
    } else if (head_rooms.record) {
      head_rooms.record = false;
      const bool busy = dut.cs_busy || t < virtual_until_ || dut.afe_tx_en || (t >= active_from && t < active_to);
      head_rooms.passes.push_back({t, bp_begin, head_rooms.record_room, busy});
    }
  }

 public:
  bool trace_state = false;

 private:

  void take_token(uint64_t t) {
    bench.check(dut.map_frame_valid && dut.map_frame_ready, "bit path and mapper tokens not taken together");
    Token token{t,
                dut.tok_frame_id,
                dut.tok_type,
                dut.tok_pb_size,
                dut.tok_rate,
                dut.tok_robo,
                dut.tok_band,
                dut.tok_map_slot,
                dut.tok_gi,
                dut.tok_pb_count,
                dut.tok_sym_count,
                dut.tok_bits,
                dut.tok_used,
                dut.tok_fc_gi,
                static_cast<bool>(dut.tok_resp),
                static_cast<bool>(dut.tok_discard)};
    tokens.push_back(token);
    if (token.type == kSack && !token.discard) return;
    bench.check(!queued.empty(), "frame token with no queued descriptor");
    const Desc desc = queued.front();
    queued.pop_front();
    bench.check(token.id == desc.tag, "token tag " + std::to_string(token.id) + " for head " + std::to_string(desc.tag));
    // A room that passes during the try it starts from is not missed
    std::vector<Pass> passes = head_rooms.passes;
    if (!token.discard && !passes.empty() && passes.back().room == room_in_force_) passes.pop_back();
    std::vector<uint64_t> pass_cycles;
    int busy = 0;
    for (const Pass& pass : passes) {
      pass_cycles.push_back(pass.cycle);
      busy += pass.busy;
    }
    left_head.push_back({desc.tag, t, token.discard, busy, static_cast<int>(passes.size()) - busy, pass_cycles});
    left_periods_ = miss_periods(passes, true);
    ++pops;
    const int consumed = desc.type == kSound ? 0 : desc.count;
    if (token.discard) {
      bench.check(desc.aborted || expected_reject(desc) || relaxed_reject || miss_periods(passes, false) >= 2,
                  "frame " + std::to_string(desc.tag) + " discarded without cause, rooms passed at the head in " +
                      std::to_string(miss_periods(passes, false)) + " periods");
      bench.check(token.pb_count == consumed, "discard token does not consume the PB count");
      expected_status.push_back({desc.tag, desc.aborted ? kAborted : kRejected, false, false, 0});
      return;
    }
    bench.check(!desc.aborted, "aborted frame " + std::to_string(desc.tag) + " sent");
    Desc resolved = desc;
    if (desc.region_map) {
      int map = 0;
      uint64_t end = 0;
      bench.check(tm_at(t, map, end), "region-map frame started outside a tone-map region");
      resolved.map = map;
      region_map_end = end;
    }
    take_host_token(token, resolved);
  }

  void take_host_token(const Token& token, const Desc& desc) {
    const int consumed = desc.type == kSound ? 0 : desc.count;
    bench.check(!expected_reject(desc) || relaxed_reject, "oversize frame " + std::to_string(desc.tag) + " sent");
    std::string passes;
    for (uint64_t cycle : left_head.back().pass_cycles) passes += " " + std::to_string(cycle);
    bench.check(left_periods_ < 2 || relaxed_reject,
                "frame " + std::to_string(desc.tag) + " sent after missing rooms in two periods, rooms passed at" +
                    passes);
    uint64_t syms;
    int gi, bits, rate;
    expected_size(desc, syms, gi, bits, rate);
    bench.check(static_cast<uint64_t>(token.syms) == syms,
                "symbol count " + std::to_string(token.syms) + " expected " + std::to_string(syms));
    bench.check(token.gi == gi && token.bits == bits && token.rate == rate, "token GI, bits or rate wrong");
    bench.check(token.pb_count == consumed && token.fc_gi == robo_gi && token.resp == desc.resp,
                "token PB count, FC GI or response wrong");
    bench.check(desc.robo != 0 || desc.type == kSound || token.slot == maps[desc.map].slot, "token map slot wrong");
    if (desc.type == kSound)
      bench.check(token.slot == maps[desc.map].slot && token.robo == 0 && token.pb_size == 0,
                  "sound token slot, ROBO mode or PB size wrong");
    bench.check(dut.tx_in_flight, "frame token while not in flight");
    pending_fc.push_back(expected_fc(desc, token));
    sent.push_back({token, desc});
    expected_status.push_back({desc.tag, underrun_next ? kUnderrun : kSent, false, false, 0});
    current_desc = desc;
  }

  void take_command(uint64_t t) {
    commands.push_back({t, dut.cmd_kind});
    const bool prs = dut.cmd_kind;
    int samples = static_cast<int>(kPrsSamples);
    if (!prs) {
      bench.check(!tokens.empty() && tokens.back().cycle == t, "PPDU command without a frame token");
      samples = token_samples(tokens.back());
      const Token& token = tokens.back();
      // The PPDU, and RIFS and the SACK when a response is expected, end in the region
      uint64_t end = t + kShaperLatency + 4ull * samples;
      if (token.resp) end += rifs + 4 * ppdu_samples(robo_gi, 0, 0);
      const Segment* segment = segment_at(segments, t - bp_begin);
      bench.check(bp_valid && segment && segment->index >= 0 && segment->kind != kKindStayOut,
                  "PPDU started outside a region");
      bench.check(end <= bp_begin + segment->end, "PPDU or its response runs past the region end at cycle " +
                                                       std::to_string(t));
      if (token.type != kSack) {
        const Desc& desc = current_desc;
        bench.check(segment->kind == desc_kind(desc), "frame started in a region of the wrong kind");
        if (desc_kind(desc) == kKindTdma)
          bench.check(segment->link == desc.link, "TDMA frame in another link's region");
        if (desc.region_map)
          bench.check(end <= region_map_end, "region-map frame runs past its tone-map region");
      }
      map_status_at = t + kShaperLatency + 4ull * samples / 2;
      const int id = token.id;
      const bool underrun = underrun_next;
      at(map_status_at, [this, id, underrun] {
        dut.map_status_valid = 1;
        dut.map_status_frame_id = id;
        dut.map_status_underrun = underrun;
      });
    } else {
      const Segment* segment = segment_at(segments, t - bp_begin);
      bench.check(bp_valid && segment && segment->kind == kKindCsma, "PRS outside a CSMA region");
      bench.check(t + kShaperLatency + 4ull * samples <= bp_begin + segment->end, "PRS runs past the region end");
    }
    active_from = t + kShaperLatency;
    active_to = active_from + 4ull * samples;
    shaper_free = active_to + 1;
  }

  std::array<uint32_t, 4> expected_fc(const Desc& desc, const Token& token) const {
    uint64_t low = 0, high = 0;  // bits 0..63, 64..103
    const bool sound = desc.type == kSound;
    low |= static_cast<uint64_t>(desc.type);
    low |= static_cast<uint64_t>(sound ? 0 : desc.pb_size) << 2;
    low |= static_cast<uint64_t>(sound ? 0 : token.rate) << 4;
    low |= static_cast<uint64_t>(sound ? 0 : desc.robo) << 6;
    low |= static_cast<uint64_t>(desc.map) << 8;
    low |= static_cast<uint64_t>(sound ? 0 : desc.count) << 12;
    low |= static_cast<uint64_t>(token.syms) << 18;
    low |= static_cast<uint64_t>(token.gi) << 30;
    low |= static_cast<uint64_t>(desc.resp) << 43;
    low |= static_cast<uint64_t>(desc.tag) << 48;
    low |= static_cast<uint64_t>(kStation) << 56;
    high |= static_cast<uint64_t>(desc.dest);
    high |= static_cast<uint64_t>(desc.host) << 8;
    return {static_cast<uint32_t>(low), static_cast<uint32_t>(low >> 32), static_cast<uint32_t>(high),
            static_cast<uint32_t>(high >> 32) & 0xFF};
  }

 public:
  std::deque<std::array<uint32_t, 4>> pending_fc;
  std::vector<std::pair<Token, Desc>> sent;  // frames that went on air, in order
  std::vector<Status> expected_status;
  Desc current_desc;
  uint64_t map_status_at = 0;
  uint64_t region_map_end = 0;

  // FC items in order of their tokens, SACKs checked by their own test
  void check_fc() {
    size_t host_index = 0;
    for (size_t i = 0; i < fc_frames.size(); ++i) {
      const auto& words = fc_frames[i];
      if ((words[0] & 3) == kSack) continue;
      bench.check(host_index < pending_fc.size(), "FC item with no frame");
      bench.check(words == pending_fc[host_index], "FC fields of frame " + std::to_string(host_index) + " wrong");
      ++host_index;
    }
  }

  void expect_results(const std::vector<int>& results) {
    bench.check(statuses.size() == results.size(), "status count " + std::to_string(statuses.size()));
    for (size_t i = 0; i < results.size(); ++i)
      bench.check(statuses[i].result == results[i], "status " + std::to_string(i) + " result " +
                                                        std::to_string(statuses[i].result) + " expected " +
                                                        std::to_string(results[i]));
  }

  void check_statuses() {
    bench.check(statuses.size() == expected_status.size(),
                "status records " + std::to_string(statuses.size()) + " expected " +
                    std::to_string(expected_status.size()));
    for (size_t i = 0; i < statuses.size(); ++i) {
      const Status& got = statuses[i];
      const Status& want = expected_status[i];
      bench.check(got.tag == want.tag && got.result == want.result,
                  "status " + std::to_string(i) + " tag " + std::to_string(got.tag) + " result " +
                      std::to_string(got.result) + ", expected tag " + std::to_string(want.tag) + " result " +
                      std::to_string(want.result));
    }
  }

  // A CSMA region over most of the period, then stay-out
  void simple_table() {
    access[0] = {true, kKindCsma, 0, 1};
    access[1] = {true, kKindStayOut, 0, 180};
  }
};

// TESTS

// Frames of every kind in a plain CSMA period, exact tokens, FC and status
void test_basic(Harness& h) {
  h.simple_table();
  h.reset();
  h.mains_from(100, 40);
  for (int i = 0; i < 6; ++i) {
    Desc desc;
    desc.tag = 10 + i;
    desc.count = 1 + i;
    desc.map = i % 3;
    desc.pb_size = i % 2 ? 2 : 1;
    desc.prio = i % 4;
    desc.host = 0x1000u * i + 7;
    if (i == 3) desc.robo = 1, desc.pb_size = 1;
    if (i == 4) desc.type = kSound, desc.count = 3;
    h.to_send.push_back(desc);
  }
  h.maps[1] = {3000, 1, 756, 4};
  h.maps[2] = {9000, 2, 1000, 9};
  h.bench.check(h.run_until([&] { return h.statuses.size() == 6; }, 12000000), "six frames not all sent");
  h.run(1000);
  h.check_statuses();
  h.expect_results({kSent, kSent, kSent, kSent, kSent, kSent});
  h.check_fc();
}

// DR-03: a TDMA region that holds a frame alone but not with RIFS and its SACK
void test_region_end(Harness& h) {
  Desc plain;
  plain.tag = 1;
  plain.tdma = true;
  plain.link = 7;
  plain.count = 4;
  Desc asks = plain;
  asks.tag = 2;
  asks.resp = true;
  const uint64_t short_air = h.expected_air(plain) + 16;
  const uint64_t long_air = h.expected_air(asks) + 16;
  // Short region fits the plain frame with little room, the long one fits both
  const uint32_t short_au = static_cast<uint32_t>((short_air + 3 * kAuCycles) / kAuCycles);
  h.bench.check(short_au * kAuCycles < long_air, "test setup: short region fits the response too");
  h.access[0] = {true, kKindCsma, 0, 1};
  h.access[1] = {true, kKindTdma, 7, 20};
  h.access[2] = {true, kKindStayOut, 0, 20 + short_au};
  h.access[3] = {true, kKindTdma, 7, 100};
  h.access[4] = {true, kKindStayOut, 0, 190};
  h.reset();
  h.mains_from(100, 40);
  h.to_send.push_back(plain);
  h.to_send.push_back(asks);
  h.bench.check(h.run_until([&] { return h.statuses.size() == 2; }, 8000000), "frames not sent");
  h.check_statuses();
  h.expect_results({kSent, kSent});
  const auto& first = h.tokens[0];
  const auto& second = h.tokens[1];
  h.bench.check(first.id == 1 && second.id == 2 && !first.discard && !second.discard, "frames out of order");
  // The plain frame fits the short region, the one that expects a SACK waits for the long one
  const uint64_t base = h.bp_starts[0];
  h.bench.check(first.cycle - base >= 20 * kAuCycles && first.cycle - base < (20 + short_au) * kAuCycles,
                "plain frame not in the short region");
  h.bench.check(second.cycle - base >= 100 * kAuCycles && second.cycle - base < 190 * kAuCycles,
                "response frame not in the long region");
  h.check_fc();
}

// Beacon periods against the line-timer rule of the access chapter. A crossing
// is taken 4,097 cycles after its rising edge, and the period it opens starts
// in the next cycle.
void check_periods(Harness& h, const std::vector<uint64_t>& edge_list) {
  std::vector<uint64_t> taken;
  for (uint64_t edge : edge_list) taken.push_back(edge + 4097);
  const auto& starts = h.bp_starts;
  const auto& lengths = h.bp_lengths;
  h.bench.check(!starts.empty() && starts[0] == taken[0] + 1,
                "first period starts at " + std::to_string(starts.empty() ? 0 : starts[0]));
  h.bench.check(lengths[0] == 2ull * h.line_cfg, "first period length");
  int64_t applied = 0;
  for (size_t k = 1; k < starts.size(); ++k) {
    const uint64_t begin = starts[k - 1];
    const uint64_t length = lengths[k - 1];
    h.bench.check(starts[k] == begin + length,
                  "period " + std::to_string(k - 1) + " did not keep the length it started with");
    const uint64_t last = starts[k] - 1;  // the length is fixed in this cycle
    const int64_t period = line_period(taken, last, h.line_cfg);
    int64_t error = 0;
    for (uint64_t c : taken) {
      if (c < begin || c >= last) continue;
      const int64_t q = static_cast<int64_t>(c - begin);
      const int64_t len = static_cast<int64_t>(length);
      if (q < len / 4)
        error = q + 1 - applied;
      else if (q >= len - len / 4)
        error = q + 1 - len;
    }
    error = std::max<int64_t>(-4096, std::min<int64_t>(4096, error));
    const int64_t expected = std::max<int64_t>(2, 2 * period + error);
    h.bench.check(static_cast<int64_t>(lengths[k]) == expected,
                  "period " + std::to_string(k) + " length " + std::to_string(lengths[k]) + " expected " +
                      std::to_string(expected));
    applied = error;
  }
}

// DR-15: an early and a late crossing change only later beacon periods
void test_line_shift(Harness& h, bool early) {
  h.simple_table();
  h.reset();
  const uint64_t first = 1000;
  const uint64_t shift = 2000;
  // Crossings every period, and from the one that should open period 3 on they move
  std::vector<uint64_t> edge_list;
  for (int i = 0; i < 12; ++i) {
    uint64_t edge = first + i * kLine;
    if (i >= 6) edge = early ? edge - shift : edge + shift;
    edge_list.push_back(edge);
    h.edges.push_back(edge);
  }
  // A frame waits in the queue throughout, so frames are sized against moving crossings
  for (int i = 0; i < 6; ++i) {
    Desc desc;
    desc.tag = 5 + i;
    desc.count = 4;
    h.to_send.push_back(desc);
  }
  h.run(first + 11 * kLine);
  if (h.bench.plusarg("debug", 0))
    for (size_t i = 0; i < h.bp_starts.size(); ++i)
      std::printf("period %zu start %llu length %llu\n", i, (unsigned long long)h.bp_starts[i],
                  (unsigned long long)h.bp_lengths[i]);
  h.bench.check(h.bp_starts.size() >= 5, "too few beacon periods");
  check_periods(h, edge_list);
  // The crossing that moved was seen while period 2 ran, which kept its length
  h.bench.check(h.bp_starts[3] - h.bp_starts[2] == 2 * kLine, "the running period changed its length");
  h.bench.check(h.bp_lengths[3] != 2 * kLine || h.bp_lengths[4] != 2 * kLine, "the moved crossing was ignored");
  h.check_statuses();
}

// A step of the mains phase by a quarter period, early or late, with the
// period kept. The short or long interval is not taken as the line period, and
// the timer never free-runs.
void test_line_phase_step(Harness& h, bool early) {
  h.simple_table();
  h.reset();
  const uint64_t first = 1000;
  const uint64_t shift = kLine / 4 - 8;
  std::vector<uint64_t> edge_list;
  for (int i = 0; i < 16; ++i) {
    uint64_t edge = first + i * kLine;
    if (i >= 5) edge = early ? edge - shift : edge + shift;
    edge_list.push_back(edge);
    h.edges.push_back(edge);
  }
  bool free_seen = false;
  bool period_wrong = false;
  const uint64_t settled = first + 2 * kLine;
  for (uint64_t t = 0; t < first + 15 * kLine + kLine / 2; ++t) {
    h.step();
    free_seen = free_seen || h.dut.free_running;
    if (h.now() > settled) period_wrong = period_wrong || h.dut.line_period != kLine;
  }
  if (h.bench.plusarg("debug", 0))
    for (size_t i = 0; i < h.bp_starts.size(); ++i)
      std::printf("period %zu start %llu length %llu\n", i, (unsigned long long)h.bp_starts[i],
                  (unsigned long long)h.bp_lengths[i]);
  h.bench.check(!free_seen && h.line_lost_count == 0, "STATUS[1] free-run after the phase step");
  h.bench.check(!period_wrong, "LINE_PERIOD left the mains period after the phase step");
  h.bench.check(h.dut.locked, "not locked at the end");
  h.bench.check(h.bp_starts.size() >= 7, "too few beacon periods");
  check_periods(h, edge_list);
}

// Loss of crossings: free-run after 1.25 periods, status and event
void test_line_lost(Harness& h) {
  h.simple_table();
  h.reset();
  h.mains_from(1000, 4);
  h.run(1000 + 3 * kLine + 10000);
  h.bench.check(h.dut.locked && !h.dut.free_running, "not locked after three periods");
  h.bench.check(h.dut.line_period == kLine, "line period " + std::to_string(h.dut.line_period));
  const uint64_t last_taken = 1000 + 3 * kLine + 4098;
  h.bench.check(h.run_until([&] { return h.line_lost_count > 0; }, 2 * kLine), "no line_lost event");
  const uint64_t lost_at = h.now();
  h.bench.check(lost_at >= last_taken + kLine + kLine / 4 && lost_at <= last_taken + kLine + kLine / 4 + 4,
                "free-run started at " + std::to_string(lost_at - last_taken));
  h.run(4);
  h.bench.check(h.dut.free_running && !h.dut.locked, "status bits after the loss");
  const size_t before = h.bp_starts.size();
  h.run(5 * kLine);
  h.bench.check(h.bp_starts.size() >= before + 2, "periods stopped while free-running");
  for (size_t i = before; i + 1 < h.bp_starts.size(); ++i)
    h.bench.check(h.bp_starts[i + 1] - h.bp_starts[i] == 2 * kLine, "free-running period length");
  h.bench.check(h.line_lost_count == 1, "line_lost raised more than once");
  // Crossings come back
  h.mains_from(h.now() + 100, 3);
  h.run(3 * kLine);
  h.bench.check(h.dut.locked && !h.dut.free_running, "not locked again after the crossings returned");
}

// Reset with mains_zc high (case 0) or low shortly before a rise, 1, 100 or
// 5,000 cycles after rst_n rises (cases 1 to 3). The level at reset is no
// crossing, so the first beacon period starts at the first real rise. The
// mains is a square wave of the line period, high for its first half.
void test_line_reset(Harness& h) {
  static const uint64_t first_rise[4] = {199968, 1, 100, 5000};
  const int which = static_cast<int>(h.bench.plusarg("case", 0));
  h.bench.check(which >= 0 && which < 4, "unknown case");
  const uint64_t line = kLine / 2;
  h.line_cfg = line;
  h.access[0] = {true, kKindTdma, 1, 1};

  h.apply();
  h.clear_inputs();
  h.dut.mains_zc = which == 0;
  h.bench.reset(4);
  const uint64_t release = h.now();
  if (which == 0) h.mains_high_until = release + first_rise[0] - line / 2;
  const uint64_t first = release + first_rise[which];
  std::vector<uint64_t> edge_list;
  for (int i = 0; i < 8; ++i) edge_list.push_back(first + i * line);
  h.mains_from(first, 8, line);

  Desc frame;
  frame.tag = 90;
  frame.tdma = true;
  frame.link = 1;
  h.to_send.push_back(frame);

  h.run(first + 6 * line + 8000 - h.now());
  h.bench.check(h.bp_starts.size() >= 4, "too few beacon periods");
  check_periods(h, edge_list);
  h.bench.check(h.line_lost_count == 0, "free-run before the first crossing");
  h.bench.check(!h.tokens.empty() && h.tokens[0].cycle >= h.bp_starts[0] + kAuCycles &&
                    h.tokens[0].cycle < h.bp_starts[0] + h.bp_lengths[0],
                "TDMA frame not in the first beacon period");
  h.check_statuses();
  h.expect_results({kSent});
  h.detail = "first_period=" + std::to_string(h.bp_starts[0] - release);
}

// DR-09: an oversize frame is rejected with its PBs consumed, the next one goes
void test_oversize(Harness& h) {
  h.simple_table();
  h.maps[5] = {12, 0, 556, 6};  // a few loaded carriers
  h.reset();
  h.mains_from(100, 30);
  Desc big;
  big.tag = 30;
  big.map = 5;
  big.count = 4;
  // Above the 32 PBs a frame holds, up to the 6-bit field's maximum
  Desc over;
  over.tag = 32;
  over.count = 33;
  Desc field_max;
  field_max.tag = 33;
  field_max.count = 63;
  Desc next;
  next.tag = 31;
  h.to_send.push_back(big);
  h.to_send.push_back(over);
  h.to_send.push_back(field_max);
  h.to_send.push_back(next);
  h.bench.check(h.run_until([&] { return h.statuses.size() == 4; }, 6000000), "statuses missing");
  h.check_statuses();
  h.bench.check(h.tokens.size() == 4 && h.tokens[0].discard && h.tokens[0].pb_count == 4 &&
                    h.tokens[1].discard && h.tokens[1].pb_count == 33 && h.tokens[2].discard &&
                    h.tokens[2].pb_count == 63 && !h.tokens[3].discard,
                "three discard tokens then the next frame expected");
  h.check_fc();
}

// Abort of a queued frame, and an abort that meets sizing
void test_abort(Harness& h) {
  h.simple_table();
  h.tx_enable = false;
  h.reset();
  h.mains_from(100, 30);
  for (int i = 0; i < 3; ++i) {
    Desc desc;
    desc.tag = 40 + i;
    h.to_send.push_back(desc);
  }
  h.run(20000);
  h.bench.check(h.tokens.empty() && h.dut.tx_queued == 3 && h.dut.head_tag == 40, "queue count or head tag");
  h.abort_tag = 41;
  h.run(10);
  h.tx_enable = true;
  h.bench.check(h.run_until([&] { return h.statuses.size() == 3; }, 6000000), "statuses missing");
  h.check_statuses();
  h.bench.check(h.statuses[1].result == kAborted, "second frame not aborted");
  // Abort in the cycle in which the next frame's sizing starts
  Desc late;
  late.tag = 50;
  h.abort_on_sizing = true;
  h.to_send.push_back(late);
  h.bench.check(h.run_until([&] { return h.statuses.size() == 4; }, 6000000), "frame 50 status missing");
  h.bench.check(h.statuses[3].tag == 50 && h.statuses[3].result == kSent, "abort at sizing did not lose");
  h.check_fc();
}

// Priority resolution for every pair: the other station follows the table
void test_priority(Harness& h) {
  h.simple_table();
  h.reset();
  h.mains_from(100, 200);
  h.run(10000);
  for (int own = 0; own < 4; ++own) {
    for (int other = 0; other < 4; ++other) {
      const size_t frames_before = h.statuses.size();
      const size_t prs_before = h.commands.size();
      bool other_lost = false;
      int heard_slot = -1;
      uint64_t round_start = 0;
      // Detect the round's slots from the engine's PRS commands and listening
      Desc desc;
      desc.tag = own * 4 + other;
      desc.prio = own;
      const uint64_t listen_before = h.listen_starts.size();
      h.on_prs_slot = [&] {
        // The other station sends in this slot if its table says so and it
        // has not heard the engine's PRS in an earlier slot.
        const uint64_t t = h.now();
        if (round_start == 0) round_start = t;
        const int slot = t - round_start >= kSlotCycles - 100 ? 1 : 0;
        if (!other_lost && prs_sends(other, slot) && heard_slot < 0 && t - round_start == (slot ? kSlotCycles : 0) + 4000) {
          h.dut.prs_detect = 1;
          heard_slot = slot;
        }
      };
      h.to_send.push_back(desc);
      // Run the first round only, up to the end of its second priority slot
      h.bench.check(h.run_until([&] { return h.commands.size() > prs_before || h.listen_starts.size() > listen_before; },
                                3000000),
                    "no contention round");
      const uint64_t first_activity = h.now();
      // Round start: the first listening cycle or the PRS command, less the switch gap
      if (h.commands.size() > prs_before)
        round_start = h.commands[prs_before].first - 17;
      else
        round_start = first_activity;
      if (prs_sends(own, 0) && !prs_sends(other, 0)) other_lost = true;  // other listened and heard us
      h.run(2 * kSlotCycles - (h.now() - round_start) + 10);
      const bool lost = own < other;
      size_t prs_count = 0;
      for (size_t i = prs_before; i < h.commands.size(); ++i) prs_count += h.commands[i].second;
      size_t expected_prs = 0;
      if (prs_sends(own, 0)) ++expected_prs;
      const bool lost_in_slot0 = !prs_sends(own, 0) && prs_sends(other, 0);
      if (prs_sends(own, 1) && !lost_in_slot0) ++expected_prs;
      h.bench.check(prs_count == expected_prs, "priorities " + std::to_string(own) + "/" + std::to_string(other) +
                                                   ": PRS count " + std::to_string(prs_count));
      h.bench.check((heard_slot >= 0) == lost, "priorities " + std::to_string(own) + "/" + std::to_string(other) +
                                                   ": PRS heard " + std::to_string(heard_slot));
      if (lost) {
        // A detection that ends without frame information, as a false one in
        // the winner's payload does, must not end the lost round
        const std::string pair = "priorities " + std::to_string(own) + "/" + std::to_string(other);
        const size_t tokens_before = h.tokens.size();
        const size_t commands_before = h.commands.size();
        const size_t listens_before = h.listen_starts.size();
        h.cs_busy_until = h.now() + 5000;
        h.run(5000 + h.eifs - 2000);
        h.bench.check(h.tokens.size() == tokens_before && h.commands.size() == commands_before &&
                          h.listen_starts.size() == listens_before,
                      pair + ": a station that lost contended again after a detection without frame information");
        // The winner's frame with its FC ends the round, and the next one
        // starts CIFS after it
        const uint64_t start = h.now();
        h.receive(start, 9, kData, 2, 556, false, 0x55, 0x60, 0x42, 0);
        const uint64_t end = start + 4 * ppdu_samples(h.robo_gi, 2, 556);
        h.bench.check(h.run_until([&] { return h.commands.size() > commands_before ||
                                               h.listen_starts.size() > listens_before; }, 3000000),
                      pair + ": no round after the winner's frame");
        h.bench.check(h.tokens.size() == tokens_before && h.now() >= end + h.cifs,
                      pair + ": next round " + std::to_string(int64_t(h.now()) - int64_t(end)) +
                          " cycles after the winner's frame, CIFS is " + std::to_string(h.cifs));
      }
      h.on_prs_slot = nullptr;
      h.bench.check(h.run_until([&] { return h.statuses.size() > frames_before; }, 4000000),
                    "frame never sent after the round");
    }
  }
  h.check_statuses();
}

// BPC, deferral counter and kept count of one priority on the engine's
// back-off outputs, against the reference. A kept count of -1 means none.
void check_backoff_state(Harness& h, int prio, int bpc, int deferral, int kept, const std::string& when) {
  const int got_bpc = int((h.dut.backoff_bpc >> (2 * prio)) & 3);
  const int got_deferral = int((h.dut.backoff_deferral >> (4 * prio)) & 15);
  const int got_count = int((h.dut.backoff_count >> (8 * prio)) & 255);
  const bool got_held = (h.dut.backoff_held >> prio) & 1;
  h.bench.check(got_bpc == bpc && got_deferral == deferral && got_held == (kept >= 0) &&
                    (kept < 0 || got_count == kept),
                "priority " + std::to_string(prio) + " " + when + ": BPC " + std::to_string(got_bpc) + ", deferral " +
                    std::to_string(got_deferral) + ", count " + std::to_string(got_count) + (got_held ? " held" : "") +
                    ", expected BPC " + std::to_string(bpc) + ", deferral " + std::to_string(deferral) +
                    (kept >= 0 ? ", count " + std::to_string(kept) + " held" : ", no count"));
}

// Back-off draws, deferrals and collisions against the LFSR reference
void test_backoff(Harness& h) {
  // A long period, and every round starts just after a period boundary, so no
  // back-off runs into the cycle between two periods.
  const uint64_t line = 1000000;
  h.access[0] = {true, kKindCsma, 0, 1};
  h.resp_wait = 20000;
  h.line_cfg = line;
  h.reset();
  h.mains_from(100, 40, line);
  h.run(10000);
  Lfsr lfsr;
  int bpc = 0, deferral = 0, kept = -1;
  const int prio = 3;  // sends PRS in both slots, so the rounds are visible
  for (int round = 0; round < 8; ++round) {
    Desc desc;
    desc.tag = 60 + round;
    desc.prio = prio;
    desc.resp = round % 2 == 1;  // these collide: no SACK comes
    const size_t periods = h.bp_starts.size();
    h.bench.check(h.run_until([&] { return h.bp_starts.size() > periods; }, 3 * line), "no period boundary");
    size_t cmd_before = h.commands.size();
    const size_t size_before = h.size_start_cycles.size();
    h.to_send.push_back(desc);
    bool done_round = false;
    while (!done_round) {
      // Slot 0 PRS command marks the round
      h.bench.check(h.run_until([&] { return h.commands.size() >= cmd_before + 2; }, 3000000), "no PRS");
      const uint64_t slot0 = h.commands[h.commands.size() - 2].first - 17;
      const uint64_t backoff_start = slot0 + 2 * kSlotCycles;
      int count = kept;
      if (count < 0) count = lfsr.draw(default_window(prio, bpc));
      // Defer once in round 2, in the second slot of the count
      if (round == 2 && count >= 2 && deferral == 0) {
        h.run(backoff_start + kSlotCycles + 5000 - h.now());
        h.cs_busy_until = h.now() + 50000;
        h.run(2000);
        kept = count - 1;
        ++deferral;
        if (deferral > default_deferral(bpc)) {
          bpc = std::min(bpc + 1, 3);
          deferral = 0;
          kept = -1;
        }
        h.bench.check(h.size_start_cycles.size() == size_before + 1, "sized during a deferral");
        check_backoff_state(h, prio, bpc, deferral, kept, "after the deferral of round 2");
        cmd_before = h.commands.size();
        continue;
      }
      // Sizing starts at the end of the last counted slot
      h.bench.check(h.run_until([&] { return !h.final_size_cycles.empty() && h.final_size_cycles.back() >= backoff_start; },
                                3000000),
                    "no sizing after back-off");
      const uint64_t sized_at = h.final_size_cycles.back();
      if (h.bench.plusarg("debug", 0)) {
        std::printf("round %d slot0 %llu backoff %llu sized %llu count %d cmds", round, (unsigned long long)slot0,
                    (unsigned long long)backoff_start, (unsigned long long)sized_at, count);
        for (size_t i = cmd_before; i < h.commands.size(); ++i) std::printf(" %llu", (unsigned long long)h.commands[i].first);
        std::printf(" sizes");
        for (size_t i = size_before; i < h.size_start_cycles.size(); ++i)
          std::printf(" %llu", (unsigned long long)h.size_start_cycles[i]);
        std::printf("\n");
      }
      const int64_t slots = static_cast<int64_t>(sized_at - backoff_start) / static_cast<int64_t>(kSlotCycles);
      h.bench.check(sized_at >= backoff_start && slots == count,
                    "round " + std::to_string(round) + ": back-off of " + std::to_string(slots) + " slots, expected " +
                        std::to_string(count));
      done_round = true;
    }
    kept = -1;
    h.bench.check(h.run_until([&] { return h.statuses.size() == static_cast<size_t>(round + 1); }, 3000000),
                  "status missing");
    if (desc.resp) {
      h.bench.check(h.statuses.back().collision, "no collision without a SACK");
      bpc = std::min(bpc + 1, 3);
    } else {
      bpc = 0;
    }
    deferral = 0;
    h.expected_status.back().collision = desc.resp;
    h.run(10);
    check_backoff_state(h, prio, bpc, deferral, -1, "after round " + std::to_string(round));
  }
  h.check_statuses();
}

// A seed whose draws in the window tell apart every load the LFSR test
// expects: the seed at reset from the LFSR's reset state, a reload from the
// next step, and a write of 0 from the step after that
uint16_t reload_seed(int window) {
  Lfsr reset_state;
  const int reset_draw = reset_state.draw(window);
  for (uint16_t seed = 1;; ++seed) {
    Lfsr lfsr;
    lfsr.state = seed;
    const int first = lfsr.draw(window);
    const int second = lfsr.draw(window);
    const int third = lfsr.draw(window);
    if (seed != 0xACE1 && first != reset_draw && first != second && third != reset_draw) return seed;
  }
}

// A write of LFSR_SEED reloads the LFSR even when the value is unchanged.
// Priority-3 frames draw in turn: the seed in force at reset, the same seed
// written again, no write, and a write of 0, which loads 0xACE1.
void test_lfsr_load(Harness& h) {
  const int prio = 3;
  const int window = default_window(prio, 0);
  const uint16_t seed = reload_seed(window);
  h.simple_table();
  h.lfsr_seed = seed;
  h.reset();
  h.mains_from(100, 40);
  h.bench.check(h.run_until([&] { return h.bp_starts.size() == 1; }, 1000000), "no beacon period");
  h.run(10000);

  auto write_seed = [&h](uint32_t value) {
    h.at(h.now(), [&h, value] {
      h.lfsr_seed = value;
      h.dut.lfsr_seed = value;
      h.dut.lfsr_load = 1;
    });
    h.step();
  };
  auto held = [&h, prio] { return ((h.dut.backoff_held >> prio) & 1) != 0; };
  auto draw_of = [&](int tag) {
    Desc desc;
    desc.tag = tag;
    desc.prio = prio;
    const size_t sent = h.statuses.size() + 1;
    h.bench.check(!held(), "a count is held before frame " + std::to_string(tag));
    h.to_send.push_back(desc);
    h.bench.check(h.run_until(held, 3000000), "frame " + std::to_string(tag) + " drew no count");
    const int count = static_cast<int>((h.dut.backoff_count >> (8 * prio)) & 255);
    h.bench.check(h.run_until([&] { return h.statuses.size() == sent; }, 3000000),
                  "frame " + std::to_string(tag) + " not sent");
    h.run(100);
    return count;
  };

  Lfsr lfsr;
  lfsr.state = seed;
  std::string draws;
  auto expect = [&](int tag, int want, const std::string& when) {
    const int got = draw_of(tag);
    draws += (draws.empty() ? "" : ",") + std::to_string(got);
    h.bench.check(got == want, "frame " + std::to_string(tag) + " " + when + ": count " + std::to_string(got) +
                                   " expected " + std::to_string(want));
  };

  expect(100, lfsr.draw(window), "after reset");
  write_seed(seed);
  lfsr.state = seed;
  expect(101, lfsr.draw(window), "after the same seed was written again");
  expect(102, lfsr.draw(window), "with no write");
  write_seed(0);
  lfsr.state = 0xACE1;
  expect(103, lfsr.draw(window), "after a write of 0");

  h.check_statuses();
  h.expect_results({kSent, kSent, kSent, kSent});
  h.detail = "lfsr=" + std::to_string(seed) + " draws=" + draws;
}

// TDMA frames in their link's regions and beacons in beacon regions
void test_tdma_beacon(Harness& h) {
  h.access[0] = {true, kKindBeacon, 0, 2};
  h.access[1] = {true, kKindCsma, 0, 40};
  h.access[2] = {true, kKindTdma, 5, 80};
  h.access[3] = {true, kKindTdma, 6, 110};
  h.access[4] = {true, kKindStayOut, 0, 140};
  h.access[5] = {true, kKindCsma, 0, 160};
  h.reset();
  h.mains_from(100, 40);
  Desc tdma6;
  tdma6.tag = 70;
  tdma6.tdma = true;
  tdma6.link = 6;
  Desc beacon;
  beacon.tag = 71;
  beacon.type = kBeacon;
  beacon.robo = 1;
  Desc csma;
  csma.tag = 72;
  Desc tdma5;
  tdma5.tag = 73;
  tdma5.tdma = true;
  tdma5.link = 5;
  Desc tdma9;  // no region of link 9: rejected
  tdma9.tag = 74;
  tdma9.tdma = true;
  tdma9.link = 9;
  Desc answered_beacon;  // only data frames are answered: rejected
  answered_beacon.tag = 75;
  answered_beacon.type = kBeacon;
  answered_beacon.robo = 1;
  answered_beacon.resp = true;
  for (const Desc& d : {tdma6, beacon, csma, tdma5, tdma9, answered_beacon}) h.to_send.push_back(d);
  h.bench.check(h.run_until([&] { return h.statuses.size() == 6; }, 10000000), "statuses missing");
  h.bench.check(h.statuses.back().tag == 75 && h.statuses.back().result == kRejected,
                "a beacon that asks for a response was not rejected");
  h.check_statuses();
  h.check_fc();
}

// Automatic SACK that fits, and one that would run into stay-out
void test_sack(Harness& h) {
  h.access[0] = {true, kKindCsma, 0, 1};
  h.access[1] = {true, kKindStayOut, 0, 120};
  h.access[2] = {true, kKindCsma, 0, 121};
  h.reset();
  h.mains_from(100, 20);
  h.run(10000);
  h.bench.check(h.run_until([&] { return h.bp_starts.size() == 1; }, 1000000), "no beacon period");
  const uint64_t base = h.bp_starts.back();
  // Frame 1 ends well inside the CSMA region
  const uint64_t start1 = base + 20 * kAuCycles;
  h.receive(start1, 3, kData, 2, 556, true, kStation, 0x77, 0x42, 0);
  const uint64_t end1 = start1 + 4 * ppdu_samples(h.robo_gi, 2, 556);
  h.sack_record(end1 + 1000, 3, 0, 0);
  h.sack_record(end1 + 2000, 3, 1, 1);
  h.sack_record(end1 + 3000, 3, 2, 0);
  // Frame 2 ends so that RIFS and a SACK would cross into stay-out
  const uint64_t sack_cycles = 4 * ppdu_samples(h.robo_gi, 0, 0);
  const uint64_t end2 = base + 120 * kAuCycles - h.rifs - sack_cycles / 2;
  const uint64_t start2 = end2 - 4 * ppdu_samples(h.robo_gi, 1, 556);
  h.receive(start2, 4, kData, 1, 556, true, kStation, 0x78, 0x42, 0);
  h.sack_record(end2 + 500, 4, 0, 0);
  h.run(end2 + h.rifs + sack_cycles + 100000 - h.now());
  int sacks = 0;
  for (const Token& token : h.tokens) {
    if (token.type != kSack) continue;
    ++sacks;
    h.bench.check(token.id == 0x77, "SACK token for the wrong frame");
    h.bench.check(token.cycle >= end1 + h.rifs && token.cycle <= end1 + h.rifs + 64,
                  "SACK not sent RIFS after the frame: " + std::to_string(token.cycle - end1));
  }
  h.bench.check(sacks == 1, "expected one SACK, got " + std::to_string(sacks));
  h.bench.check(h.sack_rises.size() == 1, "tx_sack rose " + std::to_string(h.sack_rises.size()) + " times for one SACK");
  h.bench.check(h.fc_frames.size() == 1, "SACK FC item missing");
  const auto& fc = h.fc_frames[0];
  h.bench.check((fc[0] & 0x3) == kSack && ((fc[1] >> 16) & 0xFF) == 0x77 && ((fc[1] >> 24) & 0xFF) == kStation &&
                    (fc[2] & 0xFF) == 0x42 && ((fc[2] >> 8) & 0x7) == 0x5,
                "SACK FC fields wrong");
}

// Reset while a frame is on air, then a clean frame
void test_reset(Harness& h) {
  h.simple_table();
  h.reset();
  h.mains_from(100, 40);
  Desc first;
  first.tag = 80;
  first.count = 8;
  h.to_send.push_back(first);
  h.bench.check(h.run_until([&] { return static_cast<bool>(h.dut.afe_tx_en); }, 3000000), "frame never on air");
  h.run(20000);
  h.dut.rst_n = 0;
  h.dut.eval();
  h.bench.check(!h.dut.afe_tx_en && !h.dut.afe_rx_en && !h.dut.desc_ready && !h.dut.cmd_valid &&
                    !h.dut.bits_frame_valid && !h.dut.status_valid,
                "outputs active during reset");
  h.bench.reset(4);
  // The host resends, the harness forgets the lost frame
  h.queued.clear();
  h.to_send.clear();
  h.expected_status.clear();
  h.statuses.clear();
  h.tokens.clear();
  h.pending_fc.clear();
  h.fc_frames.clear();
  h.fc_words.clear();
  h.bp_valid = false;
  h.active_from = h.active_to = 0;
  h.shaper_free = 0;
  h.edges.clear();
  h.mains_high_until = 0;
  h.mains_from(h.now() + 50, 40);
  Desc second;
  second.tag = 81;
  h.to_send.push_back(second);
  h.bench.check(h.run_until([&] { return h.statuses.size() == 1; }, 6000000), "frame after reset not sent");
  h.check_statuses();
  h.check_fc();
}

// Region-map frames take the map of the tone-map region they start in
void test_region_map(Harness& h) {
  h.access[0] = {true, kKindCsma, 0, 1};
  // Line cycles of 400,000 cycles (97 AU): three tone-map regions each
  h.tm[0] = 1u << 31 | 1u << 16 | 0;
  h.tm[1] = 1u << 31 | 2u << 16 | 30;
  h.tm[2] = 1u << 31 | 3u << 16 | 60;
  h.maps[1] = {1500, 0, 556, 3};
  h.maps[2] = {4000, 1, 756, 7};
  h.maps[3] = {9000, 2, 900, 11};
  h.reset();
  h.mains_from(100, 40);
  for (int i = 0; i < 8; ++i) {
    Desc desc;
    desc.tag = 90 + i;
    desc.region_map = true;
    desc.count = 1 + i % 3;
    desc.prio = 3;
    h.to_send.push_back(desc);
  }
  h.bench.check(h.run_until([&] { return h.statuses.size() == 8; }, 12000000), "region-map frames not sent");
  h.check_statuses();
  h.expect_results({kSent, kSent, kSent, kSent, kSent, kSent, kSent, kSent});
  std::vector<int> slots;
  for (const Token& token : h.tokens) slots.push_back(token.slot);
  std::sort(slots.begin(), slots.end());
  slots.erase(std::unique(slots.begin(), slots.end()), slots.end());
  h.bench.check(slots.size() >= 2, "region-map frames all used one map");
  h.check_fc();
  h.detail = "maps=" + std::to_string(slots.size());
}

// Region-map frames against the longest usable overlap of a tone-map region
// with a region of their kind and link. With +x=N the second tone-map region
// starts at AU N and the link 5 region holds no tone-map region long enough.
// With +csma=1 a CSMA region starts 4 AU before the only tone-map region that
// can hold a frame, and of two frames the one that needs the round to open
// before that tone-map region is rejected. Otherwise the tables and the TDMA
// and CSMA frames are random.
void test_region_map_fit(Harness& h) {
  const int x = static_cast<int>(h.bench.plusarg("x", 0));
  const bool csma = h.bench.plusarg("csma", 0) != 0;
  const uint64_t line = x > 0 ? 100000 : 200000;
  h.line_cfg = line;  // no crossings: the line timer free-runs at LINE_CFG
  h.robo_gi = 556;
  h.used_carriers = 1155;
  h.maps[3] = {1155 * 12, 2, 556, 4};  // 4096-QAM 8/9
  h.maps[7] = {1155 * 8, 1, 556, 8};   // 256-QAM 16/21
  h.maps[9] = {1155 * 4, 0, 556, 10};
  h.maps[11] = {1155 * 2, 1, 1000, 12};
  // CSMA frames draw from a window of 0, so none waits out a long back-off
  for (int p = 0; p < 4; ++p)
    for (int b = 0; b < 4; ++b) h.backoff[p * 4 + b] = 0 | default_deferral(b) << 8;
  std::vector<Desc> frames;
  if (x > 0) {
    h.access[0] = {true, kKindTdma, 5, 1};
    h.access[1] = {true, kKindStayOut, 0, 20};
    h.access[2] = {true, kKindTdma, 6, 25};
    h.tm[0] = 1u << 31 | 3u << 16;
    h.tm[1] = 1u << 31 | 7u << 16 | static_cast<uint32_t>(x);
    Desc six;
    six.tag = 1;
    six.tdma = true;
    six.region_map = true;
    six.link = 6;
    Desc five = six;
    five.tag = 2;
    five.link = 5;
    Desc plain;
    plain.tag = 3;
    plain.tdma = true;
    plain.link = 5;
    frames = {six, five, plain};
    h.reset();
    h.bench.check(h.run_until([&] { return h.bp_valid; }, 4 * line), "no beacon period");
  }

  // CSMA from AU 1 to 40, and the fast map from AU 5 to 30 between two slow
  // ones. Two symbols fit the overlap only with the round opened before AU 5.
  if (csma) {
    h.access[0] = {true, kKindCsma, 0, 1};
    h.access[1] = {true, kKindStayOut, 0, 40};
    h.tm[0] = 1u << 31 | 11u << 16;
    h.tm[1] = 1u << 31 | 3u << 16 | 5;
    h.tm[2] = 1u << 31 | 11u << 16 | 30;
    Desc two;
    two.tag = 1;
    two.region_map = true;
    two.pb_size = 2;
    two.count = 3;
    Desc one = two;
    one.tag = 2;
    one.count = 1;
    frames = {two, one};
    h.reset();
    h.bench.check(h.run_until([&] { return h.bp_valid; }, 4 * line), "no beacon period");
    // With the round opened at the CSMA region's start, the fast map's overlap would hold two symbols
    Desc fast = two;
    fast.map = 3;
    const uint64_t opened_early = 30 * kAuCycles - (kAuCycles + kContendLead);
    h.bench.check(opened_early >= h.expected_air(fast) + 16 + kStartNeed,
                  "test setup: two symbols do not fit with the round opened at the CSMA region's start");
  }

  // Random tables until the frames drawn on them include one that fits and
  // one that does not. The reference is read once the first period has
  // captured the tables.
  for (int attempt = 0; x == 0 && !csma && attempt < 20; ++attempt) {
    for (auto& entry : h.access) entry = AccessEntry{};
    h.tm = {};
    uint32_t au = static_cast<uint32_t>(h.bench.uniform(0, 4));
    for (int i = 0; i < 10 && au < 97; ++i) {
      int kind = i % 2 ? (h.bench.chance(0.5) ? kKindStayOut : kKindTdma) : kKindTdma;
      if (i % 2 == 0 && h.bench.chance(0.3)) kind = kKindCsma;
      h.access[i] = {true, kind, static_cast<int>(h.bench.uniform(0, 1)), au};
      if (kind == kKindCsma)
        au += static_cast<uint32_t>(h.bench.uniform(20, 40));
      else
        au += static_cast<uint32_t>(h.bench.uniform(kind == kKindTdma ? 12 : 2, kind == kKindTdma ? 30 : 6));
    }
    const uint32_t tone_maps[4] = {3, 7, 9, 11};
    au = static_cast<uint32_t>(h.bench.uniform(0, 3));
    for (int i = 0; i < 5 && au < 48; ++i) {
      h.tm[i] = 1u << 31 | tone_maps[h.bench.uniform(0, 3)] << 16 | au;
      au += static_cast<uint32_t>(h.bench.uniform(6, 32));
    }
    h.reset();
    h.bench.check(h.run_until([&] { return h.bp_valid; }, 4 * line), "no beacon period");
    frames.clear();
    int fits = 0;
    for (int tag = 1; frames.size() < 16; ++tag) {
      Desc desc;
      desc.tag = tag;
      desc.tdma = h.bench.chance(0.65);
      desc.region_map = true;
      desc.prio = static_cast<int>(h.bench.uniform(0, 3));
      desc.link = static_cast<int>(h.bench.uniform(0, 1));
      desc.pb_size = static_cast<int>(h.bench.uniform(1, 2));
      desc.count = static_cast<int>(h.bench.uniform(1, 3));
      fits += h.region_map_fits(desc);
      frames.push_back(desc);
    }
    if (fits > 0 && fits < static_cast<int>(frames.size())) break;
  }

  std::vector<int> results;
  for (const Desc& desc : frames) {
    h.to_send.push_back(desc);
    results.push_back(h.expected_reject(desc) ? kRejected : kSent);
  }
  if (x > 0)
    h.bench.check(results == std::vector<int>{kSent, kRejected, kSent},
                  "test setup: the reference does not reject only the link 5 region-map frame");
  else if (csma)
    h.bench.check(results == std::vector<int>{kRejected, kSent},
                  "test setup: the reference does not reject only the two-symbol frame");
  else
    h.bench.check(std::count(results.begin(), results.end(), kSent) > 0 &&
                      std::count(results.begin(), results.end(), kRejected) > 0,
                  "test setup: no random tables gave frames that fit and frames that do not");
  // Every frame is started or rejected, with two beacon periods allowed for each
  const uint64_t limit = (2 * frames.size() + 2) * 2 * line;
  const bool done = h.run_until([&] { return h.statuses.size() == frames.size(); }, limit);
  h.bench.check(done, "frames left waiting: " + std::to_string(h.statuses.size()) + " of " +
                          std::to_string(frames.size()) + " statuses");
  h.run(1000);
  h.check_statuses();
  h.expect_results(results);
  h.check_fc();
  if (x > 0 && !h.sent.empty()) {
    // The link 6 frame goes out in tone-map region 1 of the second line cycle
    const Token& token = h.sent.front().first;
    size_t period = 0;
    while (period + 1 < h.bp_starts.size() && h.bp_starts[period + 1] <= token.cycle) ++period;
    const uint64_t half = h.bp_lengths[period] / 2;
    const uint64_t pos = token.cycle - h.bp_starts[period];
    const Segment* piece =
        pos >= half ? segment_at(schedule(h.tone_table(), h.bp_lengths[period] - half), pos - half) : nullptr;
    h.bench.check(token.id == 1 && piece != nullptr && piece->index == 1,
                  "link 6 frame not in tone-map region 1 of the second line cycle");
  }
  if (csma && !h.sent.empty()) {
    // The one-symbol frame's round opens inside the overlap
    const Token& token = h.sent.front().first;
    size_t period = 0;
    while (period + 1 < h.bp_starts.size() && h.bp_starts[period + 1] <= token.cycle) ++period;
    const uint64_t position = token.cycle - h.bp_starts[period];
    h.bench.check(token.id == 2 && position >= 5 * kAuCycles + kContendLead && position < 30 * kAuCycles,
                  "one-symbol frame started at " + std::to_string(position) + " of its period");
  }
  size_t sent = 0;
  for (int result : results) sent += result == kSent;
  h.detail = "frames=" + std::to_string(frames.size()) + " sent=" + std::to_string(sent);
}

// Frames of every kind sized near the room boundary of random regions, with
// adjacent regions of one kind and link. Each group is queued in the stay-out
// that ends a period, after CIFS of idle medium. A frame with room must start
// in the first room the reference gives it, within the start need of that
// room's earliest cycle, and a frame without room must be rejected at the
// head before the period starts, with the frames behind it going on.
void test_try_random(Harness& h) {
  const uint64_t line = 400000;
  h.line_cfg = line;  // no crossings: the line timer free-runs at LINE_CFG
  // A short RIFS lets frames that expect a response fit the regions, and a
  // CSMA frame that expects one can then have exactly no spare
  h.rifs = static_cast<uint32_t>(4 * h.bench.uniform(1000, 3000) + 2);
  h.robo_gi = static_cast<int>(h.bench.uniform(556, 1000));
  for (int p = 0; p < 4; ++p)
    for (int b = 0; b < 4; ++b) h.backoff[p * 4 + b] = 0 | default_deferral(b) << 8;
  // One symbol a 136-octet PB. Maps 1 to 5 belong to tone-map entries 0 to 4,
  // and maps 8 to 10 to the fixed-map frames of a group.
  for (int m = 1; m < 16; ++m) h.maps[m] = {2176, 0, static_cast<int>(h.bench.uniform(0, 2000)), m + 1};

  // TABLES
  auto random_tables = [&] {
    for (auto& entry : h.access) entry = AccessEntry{};
    h.tm = {};
    uint32_t au = h.bench.chance(0.25) ? 0 : static_cast<uint32_t>(h.bench.uniform(1, 3));
    int i = 0;
    while (i < 14 && au < 160) {
      const uint64_t pick = h.bench.uniform(0, 99);
      const int kind = pick < 20 ? kKindBeacon : pick < 55 ? kKindCsma : kKindTdma;
      const int link = static_cast<int>(h.bench.uniform(0, 1));
      const int run = static_cast<int>(h.bench.uniform(1, 3));
      for (int r = 0; r < run && i < 14 && au < 170; ++r) {
        h.access[i++] = {true, kind, link, au};
        au += static_cast<uint32_t>(kind == kKindCsma ? h.bench.uniform(20, 48) : h.bench.uniform(12, 34));
      }
      h.access[i++] = {true, kKindStayOut, 0, std::min(au, 180u)};
      au += static_cast<uint32_t>(h.bench.uniform(1, 4));
    }
    au = static_cast<uint32_t>(h.bench.uniform(0, 3));
    for (uint32_t entry = 0; entry < 5 && au < 90; ++entry) {
      h.tm[entry] = 1u << 31 | (entry + 1) << 16 | au;
      au += static_cast<uint32_t>(h.bench.uniform(10, 40));
    }
  };

  // REFERENCE
  auto checked = [&](const Desc& desc) {
    const uint64_t air = h.expected_air(desc);
    return air == UINT64_MAX ? kNeverTried : air + 16;
  };
  auto rooms_of = [&](const Desc& desc) {
    const int kind = h.desc_kind(desc);
    if (!desc.region_map)
      return fixed_rooms(h.segments, kind, desc.link, settle_cycle(false, false), checked(desc), kStartNeed);
    const std::vector<AccessEntry> table = h.tone_table();
    std::vector<uint64_t> air(table.size(), kNeverTried);
    for (size_t entry = 0; entry < table.size(); ++entry) {
      Desc sized = desc;
      sized.map = table[entry].link;
      air[entry] = checked(sized);
    }
    return overlap_rooms(h.segments, table, h.bp_lengths.back(), kind, desc.link, settle_cycle(false, true), air,
                         kStartNeed);
  };

  // Count and GI of the tuning map that bring the spare against one room to
  // the least value at or above `want`
  auto tune = [&](Desc& desc, int map, size_t target, int64_t want) {
    std::vector<int> counts;
    for (int count = 1; count <= (desc.pb_size == 1 ? 32 : 8); ++count) counts.push_back(count);
    for (size_t i = counts.size(); i > 1; --i) std::swap(counts[i - 1], counts[h.bench.uniform(0, i - 1)]);
    auto spare = [&](int count, int gi) {
      desc.count = count;
      h.maps[map].gi = gi;
      return rooms_of(desc)[target].spare;
    };
    for (int count : counts) {
      if (spare(count, 0) < want || spare(count, 8191) > want) continue;
      int low = 0, high = 8191;  // spare(low) >= want
      while (low < high) {
        const int middle = (low + high + 1) / 2;
        if (spare(count, middle) >= want)
          low = middle;
        else
          high = middle - 1;
      }
      spare(count, low);
      return true;
    }
    return false;
  };

  // A quarter each short of the room, at none to spare, up to 8 over and up
  // to 300 over. A short frame aims at the room with the most spare, so that
  // it misses every room.
  auto make_frame = [&](Desc& desc, int slot) {
    const uint64_t band = h.bench.uniform(0, 3);
    const int64_t want = band == 0   ? -static_cast<int64_t>(h.bench.uniform(1, 8))
                         : band == 1 ? 0
                         : band == 2 ? static_cast<int64_t>(h.bench.uniform(1, 8))
                                     : static_cast<int64_t>(h.bench.uniform(9, 300));
    const uint64_t pick = h.bench.uniform(0, 99);
    const int kind = pick < 20 ? kKindBeacon : pick < 60 ? kKindCsma : kKindTdma;
    desc.type = kind == kKindBeacon ? kBeacon : kData;
    desc.tdma = kind == kKindTdma;
    desc.link = static_cast<int>(h.bench.uniform(0, 1));
    desc.prio = static_cast<int>(h.bench.uniform(0, 3));
    desc.resp = desc.type == kData && (h.bench.chance(0.3) || (kind == kKindCsma && band == 1));
    desc.region_map = h.bench.chance(0.5);
    desc.pb_size = h.bench.chance(0.8) ? 1 : 2;
    desc.map = 8 + slot;
    desc.count = 1;
    const std::vector<Room> rooms = rooms_of(desc);
    if (rooms.empty()) return false;
    size_t target = h.bench.uniform(0, rooms.size() - 1);
    if (band == 0 || h.bench.chance(0.5))
      for (size_t i = 0; i < rooms.size(); ++i)
        if (rooms[i].spare > rooms[target].spare) target = i;
    const int map = desc.region_map ? h.tone_table()[rooms[target].entry].link : desc.map;
    return tune(desc, map, target, want);
  };

  struct Expect {
    Desc desc;
    bool rejected = false;
    Room room;
    int period = 0;      // 0 for the first period after queueing
    bool after = false;  // an earlier room of the frame had none
  };
  auto expect_of = [&](const Desc& desc) {
    Expect expect;
    expect.desc = desc;
    const std::vector<Room> rooms = rooms_of(desc);
    const Room* room = first_start(rooms, h.desc_kind(desc), expect.period);
    expect.rejected = room == nullptr;
    if (room) {
      expect.room = *room;
      expect.after = room->begin > rooms.front().begin;
    }
    return expect;
  };

  // RUN
  h.reset();
  h.bench.check(h.run_until([&] { return h.bp_valid; }, 4 * line), "no beacon period");
  int tag = 1;
  size_t statuses = 0;
  int sent = 0, rejected = 0, later = 0, after = 0, mapped = 0, behind = 0;
  int kinds[3] = {0, 0, 0};
  for (int table = 0; table < 3; ++table) {
    random_tables();
    const size_t periods = h.bp_starts.size();
    h.bench.check(h.run_until([&] { return h.bp_starts.size() > periods; }, 2 * 2 * line),
                  "no period captured the tables");
    for (int group = 0; group < 8; ++group) {
      // Queue in the closing stay-out once the medium has been idle for CIFS
      uint64_t queue_at = 0;
      for (;;) {
        const uint64_t begin = h.bp_starts.back();
        const uint64_t next = begin + h.bp_lengths.back();
        queue_at = begin + h.segments.back().begin + 1000;
        if (h.now() <= queue_at && h.active_to + 16 + h.cifs + 1000 < next) break;
        const size_t count = h.bp_starts.size();
        h.bench.check(h.run_until([&] { return h.bp_starts.size() > count; }, 2 * 2 * line), "no period start");
      }
      h.run(queue_at - h.now());
      h.bench.check(h.queued.empty() && !h.dut.tx_in_flight && h.statuses.size() == statuses,
                    "test setup: the engine is not idle before the group");

      // Frames until one has room, each with its own tuning map
      std::vector<Expect> frames;
      for (int slot = 0; slot < 3; ++slot) {
        Desc desc;
        desc.tag = tag++ & 0xFF;
        bool made = false;
        for (int attempt = 0; attempt < 50 && !made; ++attempt) made = make_frame(desc, slot);
        h.bench.check(made, "test setup: no frame near a room boundary");
        frames.push_back(expect_of(desc));
        if (!frames.back().rejected) break;
      }
      // Later tuning can move an earlier region-map frame's spare, so the
      // reference is read again and the group ends at the first frame sent
      for (size_t i = 0; i < frames.size(); ++i) {
        frames[i] = expect_of(frames[i].desc);
        if (!frames[i].rejected) {
          frames.resize(i + 1);
          break;
        }
      }
      for (const Expect& frame : frames) h.to_send.push_back(frame.desc);
      const size_t first_period = h.bp_starts.size();
      statuses += frames.size();
      const uint64_t limit = h.bp_starts.back() + 4 * h.bp_lengths.back();
      const bool done = h.run_until([&] { return h.statuses.size() == statuses; }, limit - h.now());
      if (!done) {
        const Expect& head = frames[frames.size() - (statuses - h.statuses.size())];
        h.bench.fail("watchdog: frame " + std::to_string(head.desc.tag) + " (table " + std::to_string(table) +
                     " group " + std::to_string(group) + ", kind " + std::to_string(h.desc_kind(head.desc)) +
                     (head.desc.region_map ? ", region map" : "") + ") not sent, expected in period +" +
                     std::to_string(head.period) + " from " + std::to_string(head.room.earliest) + " (room " +
                     std::to_string(head.room.begin) + ".." + std::to_string(head.room.end) + " spare " +
                     std::to_string(head.room.spare) + ")");
      }

      // Every frame where the reference puts it
      for (const Expect& frame : frames) {
        const std::string name = "frame " + std::to_string(frame.desc.tag) + " (table " + std::to_string(table) +
                                 " group " + std::to_string(group) + ")";
        const Token* token = nullptr;
        for (auto it = h.tokens.rbegin(); it != h.tokens.rend(); ++it)
          if (it->id == frame.desc.tag && !(it->type == kSack && !it->discard)) {
            token = &*it;
            break;
          }
        h.bench.check(token != nullptr, name + " has no token");
        if (frame.rejected) {
          h.bench.check(token->discard && token->cycle < h.bp_starts[first_period - 1] + h.bp_lengths.back(),
                        name + " not rejected at the head before the period");
          ++rejected;
          behind += &frame != &frames.back();
          continue;
        }
        h.bench.check(!token->discard, name + " rejected, expected in the room at " +
                                           std::to_string(frame.room.earliest) + " spare " +
                                           std::to_string(frame.room.spare));
        size_t period = 0;
        while (period + 1 < h.bp_starts.size() && h.bp_starts[period + 1] <= token->cycle) ++period;
        const uint64_t earliest = h.bp_starts[period] + frame.room.earliest;
        const uint64_t position = token->cycle - h.bp_starts[period];
        h.bench.check(period == first_period + frame.period && token->cycle >= earliest &&
                          token->cycle <= earliest + kStartNeed + 1,
                      name + " started in period +" + std::to_string(period - first_period) + " at " +
                          std::to_string(position) + ", expected period +" + std::to_string(frame.period) +
                          " from " + std::to_string(frame.room.earliest) + " (room " +
                          std::to_string(frame.room.begin) + ".." + std::to_string(frame.room.end) + " spare " +
                          std::to_string(frame.room.spare) + ")");
        ++sent;
        later += frame.period;
        after += frame.after;
        mapped += frame.desc.region_map;
        ++kinds[h.desc_kind(frame.desc)];
      }
    }
  }
  h.run(1000);
  h.check_statuses();
  h.check_fc();
  h.bench.check(sent > 0 && rejected > 0 && after > 0 && mapped > 0 && behind > 0,
                "random run exercised too little");
  h.detail = "sent=" + std::to_string(sent) + " rejected=" + std::to_string(rejected) +
             " behind=" + std::to_string(behind) + " after=" + std::to_string(after) +
             " later=" + std::to_string(later) + " map=" + std::to_string(mapped) +
             " beacon=" + std::to_string(kinds[0]) + " csma=" + std::to_string(kinds[1]) +
             " tdma=" + std::to_string(kinds[2]);
}

// Sound frames: the descriptor's symbol count of PN symbols, no PBs, and the
// FC and PPDU length of the model's transmitter for the same descriptor
void test_sound(Harness& h) {
  h.simple_table();
  h.maps[1] = {3000, 1, 756, 4};
  h.maps[2] = {0, 0, 600, 9};  // no loaded carrier, which a sound frame does not need
  nks::CarrierMask mask;
  h.used_carriers = static_cast<int>(nks::used_carriers(mask).size());
  h.reset();
  h.mains_from(100, 60);
  auto sound = [](int tag, int count, int map) {
    Desc desc;
    desc.tag = tag;
    desc.type = kSound;
    desc.count = count;
    desc.map = map;
    desc.prio = 2;
    desc.host = 0xA5000000u | static_cast<uint32_t>(tag);
    return desc;
  };
  std::vector<Desc> list;
  list.push_back(sound(1, 1, 0));
  list.push_back(sound(2, 5, 1));
  list.push_back(sound(3, 32, 2));
  Desc robo = sound(4, 3, 2);  // PB size and ROBO mode are ignored
  robo.robo = 1;
  robo.pb_size = 3;
  list.push_back(robo);
  list.push_back(sound(5, 0, 0));   // no symbols
  list.push_back(sound(6, 33, 0));  // too many symbols
  Desc asks = sound(7, 2, 0);       // no SACK answers a sound frame
  asks.resp = true;
  list.push_back(asks);
  Desc data;  // its PBs follow the sound frames' nothing
  data.tag = 8;
  data.count = 2;
  list.push_back(data);
  for (const Desc& desc : list) h.to_send.push_back(desc);
  h.bench.check(h.run_until([&] { return h.statuses.size() == list.size(); }, 16000000), "statuses missing");
  h.run(1000);
  h.check_statuses();
  h.expect_results({kSent, kSent, kSent, kSent, kRejected, kRejected, kRejected, kSent});
  h.check_fc();
  for (const Token& token : h.tokens)
    if (token.discard) h.bench.check(token.pb_count == 0, "discard token of a sound frame consumes PBs");

  // The model's transmitter for the same descriptors
  int checked = 0;
  for (size_t i = 0; i < h.sent.size(); ++i) {
    const Token& token = h.sent[i].first;
    const Desc& desc = h.sent[i].second;
    if (desc.type != kSound) continue;
    nks::ToneMap map;
    map.gi = h.maps[desc.map].gi;
    map.rate = static_cast<nks::CodeRate>(h.maps[desc.map].rate);
    const std::array<uint32_t, 3> words = {desc.word0(), desc.word1(), desc.host};
    const nks::TxFrame frame = nks::frame_from_descriptor(words, {}, kStation, map, mask, h.robo_gi);
    const nks::TxResult model = nks::transmit(frame);
    const auto& fc = h.fc_frames[i];
    bool same = true;
    for (int bit = 0; bit < 104; ++bit) same = same && model.fc_block[bit] == ((fc[bit / 32] >> (bit % 32)) & 1);
    h.bench.check(same, "sound frame " + std::to_string(desc.tag) + ": FC fields differ from the model");
    h.bench.check(model.fc.symbols == token.syms && model.fc.gi == token.gi &&
                      model.bins.size() == static_cast<size_t>(token.syms) + 1,
                  "sound frame " + std::to_string(desc.tag) + ": symbols or GI differ from the model");
    h.bench.check(model.dac.size() == ppdu_samples(token.fc_gi, token.syms, token.gi),
                  "sound frame " + std::to_string(desc.tag) + ": PPDU length differs from the model");
    ++checked;
  }
  h.bench.check(checked == 4, "sound frames checked against the model: " + std::to_string(checked));
  h.detail = "model=" + std::to_string(checked);
}

// Nothing starts before the shaper's preamble is built: neither the first
// descriptor after reset nor a SACK owed in that time
void test_preamble(Harness& h) {
  h.simple_table();
  h.preamble_ready = false;
  h.reset();
  h.mains_from(100, 40);
  Desc first;
  first.tag = 0x31;
  first.count = 2;
  h.to_send.push_back(first);
  h.bench.check(h.run_until([&] { return h.bp_starts.size() == 1; }, 1000000), "no beacon period");
  const uint64_t base = h.bp_starts[0];
  const uint64_t start = base + 20 * kAuCycles;
  h.receive(start, 9, kData, 2, 556, true, kStation, 0x66, 0x42, 0);
  const uint64_t rx_end = start + 4 * ppdu_samples(h.robo_gi, 2, 556);
  h.sack_record(rx_end + 1000, 9, 0, 0);
  // The owed SACK is dropped 4,096 cycles after it was due
  const uint64_t ready_at = rx_end + h.rifs + 4096 + 20000;
  bool transmitted = false;
  bool in_flight = false;
  while (h.now() < ready_at) {
    h.step();
    transmitted = transmitted || h.dut.afe_tx_en;
    in_flight = in_flight || h.dut.tx_in_flight;
  }
  h.bench.check(h.tokens.empty() && h.commands.empty() && h.fc_frames.empty(),
                "a token or shaper command before the preamble was ready");
  h.bench.check(!transmitted && !in_flight && h.size_start_cycles.empty(),
                "sizing or transmission before the preamble was ready");
  h.bench.check(h.dut.tx_queued == 1 && h.dut.head_tag == 0x31, "the first descriptor left the queue");
  h.preamble_ready = true;
  h.bench.check(h.run_until([&] { return h.statuses.size() == 1; }, 4000000), "frame not sent after ready");
  h.bench.check(h.tokens.size() == 1 && h.tokens[0].cycle > ready_at && h.tokens[0].id == 0x31,
                "first token not the waiting frame");
  h.check_statuses();
  h.check_fc();
  // A SACK owed once the preamble is ready goes out as usual
  const uint64_t second = h.now() + 20000;
  h.receive(second, 10, kData, 1, 556, true, kStation, 0x67, 0x42, 0);
  const uint64_t second_end = second + 4 * ppdu_samples(h.robo_gi, 1, 556);
  h.run(second_end + h.rifs + 100000 - h.now());
  int sacks = 0;
  for (const Token& token : h.tokens) {
    if (token.type != kSack) continue;
    ++sacks;
    h.bench.check(token.id == 0x67 && token.cycle >= second_end + h.rifs, "SACK for the wrong frame or early");
  }
  h.bench.check(sacks == 1, "expected one SACK, got " + std::to_string(sacks));
  h.bench.check(h.sack_rises.size() == 1, "tx_sack rose " + std::to_string(h.sack_rises.size()) + " times for one SACK");
}

// The first LFSR seed whose first draw in a window of 255 keeps a frame in
// back-off for eight slots or more
uint16_t long_backoff_seed() {
  for (uint16_t seed = 1;; ++seed) {
    Lfsr lfsr;
    lfsr.state = seed;
    if (lfsr.draw(255) >= 8) return seed;
  }
}

// A frame refused at admission still carries its length, so the
// medium stays busy to its end although physical carrier sense stopped at
// the FC, and a back-off in progress does not expire inside it
void test_refused(Harness& h) {
  h.simple_table();
  const int prio = 3;  // sends in both priority slots, so the round is visible
  h.backoff[prio * 4] = 255u | static_cast<uint32_t>(default_deferral(0)) << 8;
  h.lfsr_seed = long_backoff_seed();
  h.reset();
  h.mains_from(100, 40);
  h.bench.check(h.run_until([&] { return h.bp_starts.size() == 1; }, 1000000), "no beacon period");
  h.run(10000);
  Desc desc;
  desc.tag = 0x44;
  desc.prio = prio;
  h.to_send.push_back(desc);
  h.bench.check(h.run_until([&] { return h.commands.size() >= 2; }, 2000000), "no priority round");
  const uint64_t slot0 = h.commands[0].first - 17;
  const uint64_t backoff_start = slot0 + 2 * kSlotCycles;
  const uint64_t start = backoff_start + 2 * kSlotCycles + 1000;
  h.bench.check(h.now() < start && h.final_size_cycles.empty(), "the frame left back-off too early");
  const int syms = 40;
  const int gi = 556;
  h.receive(start, 12, kData, syms, gi, true, 0x55, 0x70, 0x42, 0, false, true, true);
  const uint64_t end = start + 4 * ppdu_samples(h.robo_gi, syms, gi);
  const uint64_t held = end + h.rifs + 4 * ppdu_samples(h.robo_gi, 0, 0);
  const size_t commands = h.commands.size();
  bool transmitted = false;
  h.run(start - h.now());
  while (h.now() < held + h.cifs) {
    h.step();
    transmitted = transmitted || h.dut.afe_tx_en;
  }
  if (h.bench.plusarg("debug", 0)) {
    std::printf("tokens %zu tx %d start %llu end %llu held %llu cifs %u\n", h.tokens.size(), transmitted, (unsigned long long)start, (unsigned long long)end,
                (unsigned long long)held, h.cifs);
    for (const auto& command : h.commands) std::printf("command %llu kind %d\n", (unsigned long long)command.first, command.second);
    for (uint64_t c : h.final_size_cycles) std::printf("size %llu\n", (unsigned long long)c);
  }
  h.bench.check(h.commands.size() == commands && h.tokens.empty() && h.final_size_cycles.empty() && !transmitted,
                "a transmission started inside the refused frame or its response");
  h.bench.check(h.run_until([&] { return h.statuses.size() == 1; }, 8000000), "frame not sent after the refused one");
  h.bench.check(h.commands[commands].first >= held + h.cifs, "first command after the refused frame too early");
  h.check_statuses();
  h.check_fc();
  h.detail = "lfsr=" + std::to_string(h.lfsr_seed) + " wait=" + std::to_string(h.commands[commands].first - end);
}

// Queues desc and answers its first priority round with a PRS heard in slot 0,
// where the engine listens, so the round is lost. Returns the round's start.
uint64_t lose_priority_round(Harness& h, const Desc& desc) {
  uint64_t round_start = 0;
  bool heard = false;
  h.on_prs_slot = [&] {
    const uint64_t t = h.now();
    if (round_start == 0) round_start = t;
    if (!heard && t == round_start + 4000) {
      h.dut.prs_detect = 1;
      heard = true;
    }
  };
  h.to_send.push_back(desc);
  h.bench.check(h.run_until([&] { return heard; }, 3000000), "no priority round");
  h.run(10);
  h.on_prs_slot = nullptr;
  return round_start;
}

// The SACK token owed to frame fc_id, whose last sample was in cycle end, RIFS
// and the switch gap after it. Returns the cycle it was issued.
uint64_t wait_sack_token(Harness& h, int fc_id, uint64_t end) {
  auto sack_token = [&]() -> const Token* {
    for (const Token& token : h.tokens)
      if (token.type == kSack && !token.discard) return &token;
    return nullptr;
  };
  h.run_until([&] { return sack_token() != nullptr; }, sack_latest(end, h.rifs) + 100 - h.now());
  const Token* sack = sack_token();
  h.bench.check(sack != nullptr, "no SACK within " + std::to_string(kSackLate) + " cycles of its time");
  const uint64_t issued = sack->cycle;
  h.bench.check(sack->id == fc_id, "SACK token for the wrong frame");
  h.bench.check(issued >= sack_earliest(end, h.rifs) && issued <= sack_earliest(end, h.rifs) + 64,
                "SACK issued " + std::to_string(int64_t(issued) - int64_t(end)) + " cycles after the frame");
  return issued;
}

// A SACK owed while the engine contends: in a lost round (case 0, and case 3
// with a frame refused at admission), in back-off (1), while deferring to the
// frame that asks for it (2), and in back-off after its own frame was aborted
// (4). The SACK goes out at its time in every case, and the next round waits
// for CIFS of idle medium after the SACK and the frame's virtual carrier sense.
void test_sack_owed(Harness& h) {
  const int which = static_cast<int>(h.bench.plusarg("case", 0));
  const bool lost = which == 0 || which == 3;
  const bool backoff = which == 1 || which == 4;
  const int prio = lost ? 0 : 3;
  h.simple_table();
  if (backoff) {
    // A window of 255 and a deferral limit of 3
    h.backoff[prio * 4] = 255u | 3u << 8;
    h.lfsr_seed = long_backoff_seed();
  }
  h.reset();
  h.mains_from(100, 40);
  h.bench.check(h.run_until([&] { return h.bp_starts.size() == 1; }, 1000000), "no beacon period");
  h.run(10000);

  Desc desc;
  desc.tag = 0x50 + which;
  desc.prio = prio;
  const int syms = 2;
  const int gi = 556;
  const int fc_id = 0x66;
  uint64_t start = 0;

  // CONTENTION STATE AT THE RECEIVED FRAME
  if (lost) {
    // The other station sends a PRS in slot 0, where this one listens
    start = lose_priority_round(h, desc) + 2 * kSlotCycles + 3000;
  } else if (backoff) {
    h.to_send.push_back(desc);
    h.bench.check(h.run_until([&] { return h.commands.size() >= 2; }, 2000000), "no priority round");
    const uint64_t backoff_start = h.commands[0].first - 17 + 2 * kSlotCycles;
    if (which == 4) {
      h.run(backoff_start + kSlotCycles - h.now());
      h.abort_tag = desc.tag;
    }
    start = backoff_start + 2 * kSlotCycles + 1000;
  } else {
    start = h.now() + 1000;
    h.at(start + 4 * (kPreambleSamples + 4096 + h.robo_gi) + 5000, [&h, desc] { h.to_send.push_back(desc); });
  }
  h.bench.check(h.now() < start && h.tokens.empty(), "the frame was sized before the received frame");

  // RECEIVED FRAME THAT ASKS FOR A SACK
  const bool refused = which == 3;
  const uint64_t fc_at = h.receive(start, 9, kData, syms, gi, true, kStation, fc_id, 0x42, 0, false, refused);
  const uint64_t end = start + 4 * ppdu_samples(h.robo_gi, syms, gi);
  if (!refused) h.sack_record(end - 20000, 9, 0, 0);
  const size_t commands = h.commands.size();
  const size_t listens = h.listen_starts.size();
  const uint64_t issued = wait_sack_token(h, fc_id, end);
  h.bench.check(h.commands.size() == commands + 1 && h.listen_starts.size() == listens,
                "the engine contended between the received frame and its SACK");
  h.run_until([&] { return !h.fc_frames.empty(); }, 1000);
  h.bench.check(h.fc_frames.size() == 1, "SACK FC item missing");
  const auto& fc = h.fc_frames[0];
  h.bench.check((fc[0] & 0x3) == kSack && ((fc[1] >> 16) & 0xFF) == static_cast<uint32_t>(fc_id) &&
                    ((fc[1] >> 24) & 0xFF) == kStation && (fc[2] & 0xFF) == 0x42 &&
                    ((fc[2] >> 8) & 0x1) == (refused ? 0u : 1u),
                "SACK FC fields wrong");

  if (which == 1) {
    // One deferral, with the count of two slots fewer kept
    Lfsr lfsr;
    lfsr.state = h.lfsr_seed;
    check_backoff_state(h, prio, 0, 1, lfsr.draw(255) - 2, "after the deferral to the received frame");
  }

  // THE ROUND AFTER THE SACK
  const uint64_t busy_end = std::max(virtual_sense_end(fc_at, h.robo_gi, syms, gi, true, h.rifs),
                                     sack_busy_end(issued, h.robo_gi));
  if (which == 4) {
    h.bench.check(h.run_until([&] { return h.statuses.size() == 1; }, 3000000), "aborted frame has no status");
    h.expected_status = {{desc.tag, kAborted, false, false, 0}};
    h.bench.check(h.commands.size() == commands + 1, "the aborted frame contended after the SACK");
  } else {
    h.bench.check(h.run_until([&] { return h.commands.size() > commands + 1 || h.listen_starts.size() > listens; },
                              3000000),
                  "no round after the SACK");
    const uint64_t round_start =
        h.listen_starts.size() > listens ? h.listen_starts[listens] : h.commands[commands + 1].first - 17;
    h.bench.check(round_start >= busy_end + h.cifs && round_start <= busy_end + h.cifs + 64,
                  "next round " + std::to_string(int64_t(round_start) - int64_t(busy_end)) +
                      " cycles after the medium went idle, CIFS is " + std::to_string(h.cifs));
    h.bench.check(h.run_until([&] { return h.statuses.size() == 1; }, 4000000), "frame not sent after the SACK");
  }
  h.check_statuses();
  h.check_fc();
  h.detail = "case=" + std::to_string(which) + " sack=" + std::to_string(issued - end);
}

// A SACK owed in a lost round brings only that round's frame information. The
// engine loses the round after the SACK too, and the winner never sends, so
// it contends again only after EIFS of idle medium from that second loss.
void test_lost_after_sack(Harness& h) {
  h.simple_table();
  h.reset();
  h.mains_from(100, 40);
  h.bench.check(h.run_until([&] { return h.bp_starts.size() == 1; }, 1000000), "no beacon period");
  h.run(10000);

  Desc desc;
  desc.tag = 0x5a;
  desc.prio = 0;
  const int syms = 2;
  const int gi = 556;
  const int fc_id = 0x66;

  // FIRST ROUND, LOST TO A FRAME THAT ASKS FOR A SACK
  const uint64_t start = lose_priority_round(h, desc) + 2 * kSlotCycles + 3000;
  h.receive(start, 9, kData, syms, gi, true, kStation, fc_id, 0x42, 0, false, false);
  const uint64_t end = start + 4 * ppdu_samples(h.robo_gi, syms, gi);
  h.sack_record(end - 20000, 9, 0, 0);
  bool sack_sent = false;
  h.bench.check(h.run_until([&] {
                  for (const Token& token : h.tokens) sack_sent = sack_sent || (token.type == kSack && !token.discard);
                  return sack_sent;
                },
                            sack_latest(end, h.rifs) + 100 - h.now()),
                "no SACK within " + std::to_string(kSackLate) + " cycles of its time");

  // SECOND ROUND, LOST, WITH NO FRAME FROM THE WINNER
  uint64_t second_start = 0;
  uint64_t lost_at = 0;
  h.on_prs_slot = [&] {
    const uint64_t t = h.now();
    if (second_start == 0) second_start = t;
    if (lost_at == 0 && t == second_start + 4000) {
      h.dut.prs_detect = 1;
      lost_at = t;
    }
  };
  h.bench.check(h.run_until([&] { return lost_at != 0; }, 3000000), "no round after the SACK");
  h.run(10);
  h.on_prs_slot = nullptr;
  const size_t commands = h.commands.size();
  const size_t listens = h.listen_starts.size();
  h.bench.check(h.run_until([&] { return h.commands.size() > commands || h.listen_starts.size() > listens; }, 3000000),
                "no round after the second lost one");
  const uint64_t next_start =
      h.listen_starts.size() > listens ? h.listen_starts[listens] : h.commands[commands].first - 17;
  h.bench.check(next_start >= lost_at + h.eifs,
                "round " + std::to_string(next_start - lost_at) + " cycles after a loss without frame information, EIFS is " +
                    std::to_string(h.eifs));
  h.bench.check(h.run_until([&] { return h.statuses.size() == 1; }, 4000000), "frame not sent after the lost rounds");
  h.check_statuses();
  h.check_fc();
  h.detail = "wait=" + std::to_string(next_start - lost_at);
}

// Abort of a frame that won its priority round and counts down in back-off:
// it is discarded at once, and nothing is sent
void test_abort_backoff(Harness& h) {
  h.simple_table();
  const int prio = 3;
  h.backoff[prio * 4] = 255u | 3u << 8;
  h.lfsr_seed = long_backoff_seed();
  h.reset();
  h.mains_from(100, 40);
  h.bench.check(h.run_until([&] { return h.bp_starts.size() == 1; }, 1000000), "no beacon period");
  h.run(10000);
  Desc desc;
  desc.tag = 0x58;
  desc.prio = prio;
  h.to_send.push_back(desc);
  h.bench.check(h.run_until([&] { return h.commands.size() >= 2; }, 2000000), "no priority round");
  const uint64_t backoff_start = h.commands[0].first - 17 + 2 * kSlotCycles;
  h.run(backoff_start + kSlotCycles - h.now());
  h.abort_tag = desc.tag;
  const uint64_t aborted_at = h.now();
  h.bench.check(h.run_until([&] { return h.statuses.size() == 1; }, 16 * kSlotCycles), "no status after the abort");
  h.bench.check(h.now() < aborted_at + 64, "discard " + std::to_string(h.now() - aborted_at) + " cycles after the abort");
  h.run(8 * kSlotCycles);
  h.bench.check(h.commands.size() == 2 && h.final_size_cycles.empty(), "the aborted frame was sized or sent");
  h.check_statuses();
}

// The SACK owed to frame fc_id from source, whose last sample was in cycle
// end: one token and one FC item, RIFS and the switch gap after the frame,
// with the PB results in the host field. Returns the cycle it was issued.
uint64_t check_owed_sack(Harness& h, int fc_id, int source, uint64_t end, uint32_t pbs) {
  const uint64_t issued = wait_sack_token(h, fc_id, end);
  h.run(4 * ppdu_samples(h.robo_gi, 0, 0) + 1000);
  int items = 0;
  for (const auto& fc : h.fc_frames) {
    if ((fc[0] & 0x3) != kSack) continue;
    ++items;
    h.bench.check(((fc[1] >> 16) & 0xFF) == static_cast<uint32_t>(fc_id) && ((fc[1] >> 24) & 0xFF) == kStation &&
                      (fc[2] & 0xFF) == static_cast<uint32_t>(source) && ((fc[2] >> 8) | fc[3] << 24) == pbs,
                  "SACK FC fields wrong");
  }
  h.bench.check(items == 1, "SACK FC items: " + std::to_string(items));
  h.bench.check(h.sack_rises.size() == 1, "tx_sack rose " + std::to_string(h.sack_rises.size()) + " times for one SACK");
  return issued;
}

// A SACK owed while the engine holds the TX status of its own frame because
// the host holds the status path. Two TDMA frames go out, the first record is
// offered and the second waits in the engine. The SACK still goes at its time,
// and both records are delivered once the host takes them.
void test_sack_status_held(Harness& h) {
  h.access[0] = {true, kKindTdma, 6, 1};
  h.access[1] = {true, kKindStayOut, 0, 180};
  h.status_hold = true;
  h.reset();
  h.mains_from(100, 40);
  h.bench.check(h.run_until([&] { return h.bp_starts.size() == 1; }, 1000000), "no beacon period");
  h.run(10000);
  for (int i = 0; i < 2; ++i) {
    Desc desc;
    desc.tag = 0x60 + i;
    desc.tdma = true;
    desc.link = 6;
    h.to_send.push_back(desc);
  }
  h.bench.check(h.run_until([&] { return h.commands.size() == 2; }, 1000000), "own frames not sent");
  const uint64_t own_end = h.active_to;
  h.run(own_end + 100 - h.now());
  h.bench.check(h.statuses.empty() && h.dut.status_valid && h.dut.status_tag == 0x60,
                "the first record is not held on the status path");

  // RECEIVED FRAME THAT ASKS FOR A SACK
  const int syms = 2;
  const int gi = 556;
  const int fc_id = 0x6c;
  const int source = 0x42;
  const uint64_t start = h.now() + 1000;
  h.receive(start, 9, kData, syms, gi, true, kStation, fc_id, source, 0);
  const uint64_t end = start + 4 * ppdu_samples(h.robo_gi, syms, gi);
  h.sack_record(end - 20000, 9, 0, 0);
  h.sack_record(end - 15000, 9, 1, 0);
  const uint64_t issued = check_owed_sack(h, fc_id, source, end, 0x3);
  h.bench.check(h.commands.size() == 3,
                "transmissions after the own frames: " + std::to_string(h.commands.size() - 2) + ", expected the SACK");

  // THE HOST TAKES THE RECORDS
  h.bench.check(h.statuses.empty() && h.dut.status_valid && h.dut.status_tag == 0x60,
                "the first record changed while the host held the status path");
  h.status_hold = false;
  h.bench.check(h.run_until([&] { return h.statuses.size() >= 2; }, 1000), "held records not delivered");
  h.run(200000);
  h.check_statuses();
  h.expect_results({kSent, kSent});
  h.check_fc();
  h.detail = "sack=" + std::to_string(issued - end);
}

// A SACK that cannot start within 4,096 cycles of its time because the bit
// path holds off its token is dropped, and the engine then sends a host frame
void test_sack_bits_stalled(Harness& h) {
  h.simple_table();
  h.reset();
  h.mains_from(100, 40);
  h.bench.check(h.run_until([&] { return h.bp_starts.size() == 1; }, 1000000), "no beacon period");
  h.run(10000);
  const int syms = 2;
  const int gi = 556;
  const uint64_t start = h.now() + 1000;
  h.receive(start, 9, kData, syms, gi, true, kStation, 0x6d, 0x42, 0);
  const uint64_t end = start + 4 * ppdu_samples(h.robo_gi, syms, gi);
  h.sack_record(end - 20000, 9, 0, 0);
  h.run(end - h.now());
  h.bits_stall = true;
  bool transmitted = false;
  while (h.now() < sack_latest(end, h.rifs) + 1000) {
    h.step();
    transmitted = transmitted || h.dut.afe_tx_en;
  }
  h.bits_stall = false;
  Desc desc;
  desc.tag = 0x68;
  h.to_send.push_back(desc);
  h.bench.check(h.run_until([&] { return h.statuses.size() == 1; }, 4000000), "host frame not sent after the stall");
  h.bench.check(!transmitted, "transmission while the bit path held off the SACK's token");
  for (const Token& token : h.tokens)
    h.bench.check(token.type != kSack, "SACK token " + std::to_string(token.cycle - end) +
                                           " cycles after the frame, past its limit");
  h.bench.check(h.sack_rises.empty(), "tx_sack rose for a dropped SACK");
  h.check_statuses();
  h.check_fc();
}

// A SACK that becomes owed while a host frame is in its final sizing: the FC
// token comes in the first cycles of the sizing, with no carrier sense before
// it. The frame goes back to waiting, the SACK goes at its time, and the frame
// is sent after it.
void test_sack_at_sizing(Harness& h) {
  h.access[0] = {true, kKindTdma, 6, 1};
  h.access[1] = {true, kKindStayOut, 0, 180};
  h.reset();
  h.mains_from(100, 40);
  h.bench.check(h.run_until([&] { return h.bp_starts.size() == 1; }, 1000000), "no beacon period");
  h.run(10000);
  Desc desc;
  desc.tag = 0x69;
  desc.tdma = true;
  desc.link = 6;
  h.to_send.push_back(desc);
  h.bench.check(h.run_until([&] { return !h.final_size_cycles.empty(); }, 1000000), "no final sizing");
  const int syms = 1;
  const int gi = 556;
  const int fc_id = 0x6e;
  const uint64_t fc_lead = 4 * (kPreambleSamples + 4096 + h.robo_gi) + 200;
  const uint64_t start = h.now() + 1 - fc_lead;
  h.receive(start, 9, kData, syms, gi, true, kStation, fc_id, 0x42, 0);
  const uint64_t end = start + 4 * ppdu_samples(h.robo_gi, syms, gi);
  h.sack_record(end - 2000, 9, 0, 0);
  const uint64_t issued = check_owed_sack(h, fc_id, 0x42, end, 0x1);
  h.bench.check(h.run_until([&] { return h.statuses.size() == 1; }, 4000000), "host frame not sent after the SACK");
  h.bench.check(h.tokens.size() == 2 && h.tokens[0].type == kSack && h.tokens[1].id == desc.tag,
                "the host frame went ahead of the owed SACK");
  h.check_statuses();
  h.check_fc();
  h.detail = "sack=" + std::to_string(issued - end) + " frame=" + std::to_string(h.tokens[1].cycle - issued);
}

// A SACK owed while the engine waits for the response to its own frame, from
// a station that never answers. The SACK goes at its time, the response window
// runs on through it, and the frame's record says collided at the window's end.
void test_sack_response_wait(Harness& h) {
  const uint64_t gap = h.bench.plusarg("gap", 1000);
  h.access[0] = {true, kKindTdma, 6, 1};
  h.access[1] = {true, kKindStayOut, 0, 180};
  h.resp_wait = 400000;
  h.reset();
  h.mains_from(100, 40);
  h.bench.check(h.run_until([&] { return h.bp_starts.size() == 1; }, 1000000), "no beacon period");
  h.run(10000);
  Desc desc;
  desc.tag = 0x70;
  desc.tdma = true;
  desc.link = 6;
  desc.resp = true;
  desc.dest = 0x55;
  h.to_send.push_back(desc);
  h.bench.check(h.run_until([&] { return h.commands.size() == 1; }, 1000000), "own frame not sent");
  const uint64_t own_end = h.active_to;

  // ANOTHER STATION'S FRAME THAT ASKS FOR A SACK
  const int syms = 2;
  const int gi = 556;
  const int fc_id = 0x7b;
  const int source = 0x33;
  const uint64_t start = own_end + gap;
  h.receive(start, 11, kData, syms, gi, true, kStation, fc_id, source, 0);
  const uint64_t end = start + 4 * ppdu_samples(h.robo_gi, syms, gi);
  h.sack_record(end - 20000, 11, 0, 0);
  h.sack_record(end - 15000, 11, 1, 0);
  const uint64_t issued = check_owed_sack(h, fc_id, source, end, 0x3);
  h.bench.check(h.statuses.empty(), "own record before the end of the response window");

  // END OF THE RESPONSE WINDOW
  h.expected_status.back().collision = true;
  h.bench.check(h.run_until([&] { return !h.statuses.empty(); }, own_end + h.resp_wait + 1000 - h.now()),
                "no record by the end of the response window");
  const uint64_t taken = h.now();
  h.bench.check(taken >= own_end + h.resp_wait && taken <= own_end + h.resp_wait + 64,
                "own record " + std::to_string(int64_t(taken) - int64_t(own_end)) +
                    " cycles after the frame, RESP_WAIT is " + std::to_string(h.resp_wait));
  h.run(200000);
  h.check_statuses();
  h.bench.check(h.statuses.size() == 1 && h.statuses[0].collision && !h.statuses[0].resp_ok &&
                    h.statuses[0].pbs == 0,
                "own record does not say collided");
  h.bench.check(h.commands.size() == 2, "transmissions besides the frame and the SACK");
  h.check_fc();
  h.detail = "gap=" + std::to_string(gap) + " sack=" + std::to_string(issued - end) +
             " record=" + std::to_string(taken - own_end);
}

// Frames at the edge of the start need in one region of each kind. With
// +case=N (0 CSMA, 1 TDMA, 2 beacon, 3 region-map TDMA, 4 TDMA in a region
// that starts with the period, 5 TDMA sound) a frame short of the need by a
// few cycles, though its checked air time fits the region, is
// followed by one that meets it exactly or within 3 cycles, and a CSMA frame.
// The back-off window is 0, so the CSMA frame can start at its lead.
void test_start_need(Harness& h) {
  const int which = static_cast<int>(h.bench.plusarg("case", 0));
  // A response moves the air time by RIFS modulo 4, so that one of the frames
  // can meet the need exactly
  h.rifs = which == 0 || which == 4 ? 36002 : 36003;
  h.robo_gi = which == 5 ? 756 : 757;  // lets a frame without a response fall 1 or 2 cycles short
  h.access[0] = {true, kKindTdma, 6, 8};
  h.access[1] = {true, kKindStayOut, 0, 44};
  h.access[2] = {true, kKindBeacon, 0, 46};
  h.access[3] = {true, kKindStayOut, 0, 62};
  h.access[4] = {true, kKindTdma, 5, 64};
  h.access[5] = {true, kKindStayOut, 0, 100};
  h.access[6] = {true, kKindCsma, 0, 102};
  h.access[7] = {true, kKindStayOut, 0, 142};
  h.access[8] = {true, kKindTdma, 7, 150};
  h.access[9] = {true, kKindStayOut, 0, 186};
  // Link 6 lies in tone-map region 0 of the first line cycle, link 7 in
  // region 1 of the second
  h.tm[0] = 1u << 31 | 1u << 16;
  h.tm[1] = 1u << 31 | 2u << 16 | 48;
  if (which == 4) h.access[0] = {true, kKindTdma, 5, 0};
  for (int b = 0; b < 4; ++b) h.backoff[1 * 4 + b] = 0 | default_deferral(b) << 8;
  h.reset();
  h.mains_from(100, 40);
  h.bench.check(h.run_until([&] { return h.bp_valid; }, 2 * kLine), "no beacon period");

  // One symbol a PB on maps 1 to 4, whose GI the search below sets
  for (int m = 1; m <= 4; ++m) h.maps[m] = {2176, 0, 0, m + 1};
  Desc base;
  base.count = 1;
  if (which == 0) {
    base.prio = 1;
  } else if (which == 2) {
    base.type = kBeacon;
  } else {
    if (which == 5) base.type = kSound;
    base.tdma = true;
    base.link = 5;
  }

  // Tight: short of the need by 1 to 4 cycles. Fit: meets it with 0 to 3 to
  // spare. Each takes the map it is given (region-map frames that of the
  // tone-map region holding their link's region).
  auto margin_of = [&](const Desc& desc) {
    return desc.region_map ? h.region_map_margin(desc) : h.start_margin(desc);
  };
  auto search = [&](Desc desc, int map, int64_t low, int64_t high) {
    Desc best;
    int best_gi = 0;
    int64_t best_margin = INT64_MIN;
    for (int resp = 0; resp < (desc.type == kData ? 2 : 1); ++resp)
      for (int count = 1; count <= 6; ++count)
        for (int gi = 0; gi < 8192; ++gi) {
          h.maps[map].gi = gi;
          desc.resp = resp;
          desc.count = count;
          const int64_t margin = margin_of(desc);
          const bool better = low < 0 ? margin > best_margin : best_margin == INT64_MIN || margin < best_margin;
          if (margin >= low && margin <= high && better) {
            best = desc;
            best_gi = gi;
            best_margin = margin;
          }
        }
    h.bench.check(best_margin != INT64_MIN, "test setup: no frame with a margin in the band");
    h.maps[map].gi = best_gi;
    return best;
  };
  Desc tight = base;
  Desc fit = base;
  tight.tag = 1;
  tight.map = 1;
  fit.tag = 2;
  fit.map = 2;
  if (which == 3) {
    tight.region_map = fit.region_map = true;
    tight.link = 6;
    fit.link = 7;
  }
  tight = search(tight, 1, -4, -1);
  fit = search(fit, 2, 0, 3);
  Desc next;
  next.tag = 3;
  next.map = 3;

  // The tight frame's checked air time alone fits its region
  const uint64_t tight_air = h.expected_air(tight) + 16;
  uint64_t room = longest(h.segments, h.desc_kind(tight), tight.link);
  if (tight.region_map)
    room = longest_overlaps(h.segments, h.tone_table(), h.bp_lengths.back(), kKindTdma, tight.link)[0];
  h.bench.check(tight_air <= room, "test setup: the tight frame does not fit its region without the need");

  h.to_send = {tight, fit, next};
  std::vector<int> results;
  for (const Desc& desc : h.to_send) results.push_back(h.expected_reject(desc) ? kRejected : kSent);
  h.bench.check(results == std::vector<int>{kRejected, kSent, kSent}, "test setup: reference outcomes");
  const bool done = h.run_until([&] { return h.statuses.size() == 3; }, 8 * 2 * kLine);
  h.bench.check(done, "frames left waiting: " + std::to_string(h.statuses.size()) + " of 3 statuses");
  h.check_statuses();
  h.expect_results(results);
  h.check_fc();
  h.detail = "case=" + std::to_string(which) + " tight=" + std::to_string(margin_of(tight)) +
             " fit=" + std::to_string(margin_of(fit));
}

// Where a frame can first start in one beacon period by the room rule: the
// earliest region (or overlap of a region with a tone-map region) whose room
// holds its checked air time and the start need
struct Room {
  bool found = false;
  uint64_t open = 0;  // first cycle of the region or overlap, from the period start
  uint64_t end = 0;   // cycle after its last
  int map = 0;
  uint64_t checked = 0;
  int64_t spare = 0;
};

static Room first_room(const Harness& h, const Desc& desc, uint64_t length) {
  const bool sound = desc.type == kSound;
  const uint64_t kNeed = sound ? 37 : 45;
  constexpr uint64_t kShaperStart = 16;
  constexpr uint64_t kContend = 2 * kSlotCycles + 1;
  const uint64_t settle = desc.region_map ? (sound ? 162 : 226) : (sound ? 21 : 29);
  const int kind = h.desc_kind(desc);

  // Tone-map regions of both line cycles, or the whole period on the frame's own map
  std::vector<Segment> pieces;
  if (desc.region_map) {
    const uint64_t half = length / 2;
    for (int line = 0; line < 2; ++line) {
      const uint64_t base = line == 0 ? 0 : half;
      for (Segment piece : schedule(h.tone_table(), line == 0 ? half : length - half)) {
        if (piece.index < 0) continue;
        piece.begin += base;
        piece.end += base;
        pieces.push_back(piece);
      }
    }
  } else {
    pieces.push_back({0, length, kKindCsma, desc.map, 0});
  }

  Room best;
  for (const Segment& region : schedule(h.access, length)) {
    if (region.index < 0 || region.kind != kind) continue;
    if (kind == kKindTdma && region.link != desc.link) continue;
    for (const Segment& piece : pieces) {
      const uint64_t open = std::max({region.begin, piece.begin, settle});
      const uint64_t end = std::min(region.end, piece.end);
      Desc sized = desc;
      sized.map = piece.link;
      const uint64_t air = h.expected_air(sized);
      if (air == UINT64_MAX || open >= end) continue;
      const uint64_t checked = air + kShaperStart;
      const int64_t spare = static_cast<int64_t>(end - open) -
                            static_cast<int64_t>(checked + kNeed + (kind == kKindCsma ? kContend : 0));
      if (spare < 0 || (best.found && best.open <= open)) continue;
      best = {true, open, end, piece.link, checked, spare};
    }
  }
  return best;
}

// The GI of map 1 (and RIFS modulo 4, for a frame with a response) that leaves
// the frame the given spare in the region or overlap opening at the given cycle
static bool set_spare(Harness& h, const Desc& desc, uint64_t length, uint64_t open, int64_t spare) {
  const uint32_t rifs = h.rifs;
  for (uint32_t extra = 0; extra < (desc.resp ? 4u : 1u); ++extra) {
    h.rifs = rifs + extra;
    for (int gi = 0; gi < 8192; ++gi) {
      h.maps[1].gi = gi;
      const Room room = first_room(h, desc, length);
      if (room.found && room.open == open && room.spare == spare) return true;
    }
  }
  return false;
}

// A frame that only a later region (or tone-map region) of its kind has room
// for, behind an earlier one that it never fits. With +case=N the frame is
//   0  TDMA, link 5 regions from AU 1 and AU 3, 135 cycles to spare
//   1  the same with a response and no cycle to spare
//   2  a beacon, beacon regions from AU 1 and AU 3, 3 to spare
//   3  region-map TDMA, a link 5 region from AU 17 across tone-map regions
//      from AU 0 and AU 20, 3 to spare in the second
//   4  CSMA, CSMA regions from AU 1 and AU 10, a response and 1 to spare
//   5  region-map CSMA, one CSMA region from AU 1 with tone-map regions from
//      AU 0 and AU 3, 2 to spare in the second
//   6  region-map TDMA in a region from AU 0, from cycle 226
//   7  TDMA in a region from AU 0, from cycle 29
//   8  CSMA in a region from AU 0, its round from cycle 29
//   9  region-map TDMA sound frame in a region from AU 0, from cycle 162
//  10  region-map CSMA in a region from AU 0, its round from cycle 226
//  11  region-map TDMA whose tone-map region opens the second line cycle
//  12  region-map TDMA whose tone-map region ends inside its access region
//  13  CSMA with a response and no cycle to spare in either of two CSMA
//      regions, from AU 1 and AU 50, started in the second by its kept 0
// Cases 6 to 12 take the least spare of 0 to 3 (1 to 4 for CSMA) that the
// region end and the GI can give.
// The frame must start in the first beacon period exactly where its region
// opens, after no failed try, and a frame behind it must go out as well. The
// back-off window is 0, so every draw is a fresh 0 and costs one cycle.
void test_try_room(Harness& h) {
  const int which = static_cast<int>(h.bench.plusarg("case", 0));
  uint64_t line = 60000;
  uint64_t open_au = 3;
  int64_t spare = 3;
  h.robo_gi = 756;
  h.bifs = 3936;
  h.maps[1] = {2176, 0, 0, 2};  // one symbol a PB, GI set by the search
  h.maps[2] = {544, 0, 556, 3};
  h.maps[4] = {2176, 0, 100, 5};
  for (int b = 0; b < 4; ++b) h.backoff[1 * 4 + b] = 0 | default_deferral(b) << 8;

  Desc first;
  first.tag = 1;
  first.map = 1;
  if (which <= 1 || which == 3) {
    first.tdma = true;
    first.link = 5;
  }
  if (which == 2) first.type = kBeacon;
  // Regions that open with the period, and the second line cycle
  if (which >= 6) {
    first.tdma = which != 8 && which != 10 && which != 13;
    first.link = first.tdma ? 5 : 0;
    first.region_map = which == 6 || which == 9 || which == 10 || which == 11;
    if (which == 9) first.type = kSound;
    if (which == 12) first.region_map = true;
  }
  const int kind = h.desc_kind(first);

  // REGION LAYOUT
  switch (which) {
    case 0:
    case 1:
    case 2:
      h.access[0] = {true, kind, first.link, 1};
      h.access[1] = {true, kind, first.link, 3};
      h.access[2] = {true, kKindStayOut, 0, 21};
      if (which == 0) spare = 135;
      if (which == 1) {
        // A response lets RIFS set the air time to the cycle, and needs a longer region
        line = 100000;
        h.access[2].start = 36;
        first.resp = true;
        spare = 0;
      }
      break;
    case 3:
      // Map 2 of tone-map region 0 holds the frame in the link 5 region of the
      // second line cycle, so the walk leaves entry 0 usable
      line = 200000;
      open_au = 20;
      h.access[0] = {true, kind, first.link, 17};
      h.access[1] = {true, kKindStayOut, 0, 38};
      h.access[2] = {true, kind, first.link, 50};
      h.access[3] = {true, kKindStayOut, 0, 68};
      h.maps[2].bits = 2176;
      h.tm[0] = 1u << 31 | 2u << 16;
      h.tm[1] = 1u << 31 | 1u << 16 | 20;
      first.region_map = true;
      break;
    case 5:
      line = 100000;
      h.access[0] = {true, kind, first.link, 1};
      h.access[1] = {true, kKindStayOut, 0, 24};
      h.tm[0] = 1u << 31 | 2u << 16;
      h.tm[1] = 1u << 31 | 1u << 16 | 3;
      first.region_map = true;
      spare = 2;
      break;
    case 6:
    case 7:
    case 8:
    case 9:
    case 10:
      // One region from AU 0 and one tone-map region from AU 0 on map 1
      line = 100000;
      open_au = 0;
      h.access[0] = {true, kind, first.link, 0};
      h.access[1] = {true, kKindStayOut, 0, 1};
      h.tm[0] = 1u << 31 | 1u << 16;
      spare = which == 8 || which == 10 ? 1 : 0;
      break;
    case 11:
      // The link 5 region spans the line cycles' boundary at cycle 100,000. Map 2
      // of tone-map region 1 never holds the frame in the first line cycle, and
      // map 1 of region 0 holds it from the second line cycle's cycle 1
      line = 100000;
      open_au = 0;
      h.access[0] = {true, kKindStayOut, 0, 0};
      h.access[1] = {true, kind, first.link, 23};
      h.access[2] = {true, kKindStayOut, 0, 39};
      h.tm[0] = 1u << 31 | 1u << 16;
      h.tm[1] = 1u << 31 | 2u << 16 | 22;
      spare = 0;
      break;
    case 13:
      // Two CSMA regions of 40 AU, from AU 1 and AU 50, with no cycle to spare in
      // either. The freshly drawn 0 misses the first, and the kept 0 meets the second.
      line = 200000;
      open_au = 1;
      h.access[0] = {true, kKindCsma, 0, 1};
      h.access[1] = {true, kKindStayOut, 0, 41};
      h.access[2] = {true, kKindCsma, 0, 50};
      h.access[3] = {true, kKindStayOut, 0, 90};
      first.resp = true;
      spare = 0;
      break;
    case 12:
      // Tone-map region 0 on map 1 ends inside the link 5 region, and map 2 of
      // region 1 never holds the frame
      line = 100000;
      open_au = 1;
      h.access[0] = {true, kind, first.link, 1};
      h.access[1] = {true, kKindStayOut, 0, 30};
      h.maps[2] = {544, 0, 556, 3};
      h.tm[0] = 1u << 31 | 1u << 16;
      h.tm[1] = 1u << 31 | 2u << 16 | 16;
      break;
    default:
      line = 200000;
      open_au = 10;
      h.access[0] = {true, kKindCsma, 0, 1};
      h.access[1] = {true, kKindCsma, 0, 10};
      h.access[2] = {true, kKindStayOut, 0, 50};
      first.resp = true;
      spare = 1;
      break;
  }
  h.line_cfg = static_cast<uint32_t>(line);  // no crossings: the line timer free-runs at LINE_CFG
  const uint64_t length = 2 * line;
  uint64_t open = open_au * kAuCycles;
  if (which >= 6 && which <= 10) open = first.region_map ? (first.type == kSound ? 162 : 226) : 29;
  if (which == 11) open = line + 1;
  // Air times move in steps of the symbol count, so the new cases take the
  // least spare from the given one up
  if (which >= 6 && which <= 10) {
    // The first region end that leaves the frame 0 to 3 cycles to spare
    bool placed = false;
    const uint32_t rifs = h.rifs;
    for (uint32_t end_au = 2; end_au < 40 && !placed; ++end_au) {
      h.access[1].start = end_au;
      for (int64_t extra = 0; extra <= 3 && !placed; ++extra) {
        h.rifs = rifs;
        placed = set_spare(h, first, length, open, spare + extra);
        if (placed) spare += extra;
      }
    }
  }
  if (which == 12) {
    // The first end of tone-map region 0 that leaves the frame 0 to 3 cycles to spare
    spare = 0;
    bool placed = false;
    for (uint32_t end_au = 2; end_au < 24 && !placed; ++end_au) {
      h.tm[1] = 1u << 31 | 2u << 16 | end_au;
      for (int64_t extra = 0; extra <= 3 && !placed; ++extra) {
        placed = set_spare(h, first, length, open, extra);
        if (placed) spare = extra;
      }
    }
  }
  if (which == 11)
    while (spare < 3 && !set_spare(h, first, length, open, spare)) ++spare;
  h.bench.check(set_spare(h, first, length, open, spare),
                "test setup: no GI leaves " + std::to_string(spare) + " cycles to spare");
  Room room = first_room(h, first, length);
  if (which == 13) {
    room.open = 50 * kAuCycles;
    room.end = 90 * kAuCycles;
  }

  Desc second = first;
  second.tag = 2;
  second.map = 4;
  second.resp = false;
  second.region_map = false;
  h.to_send = {first, second};
  h.reset();

  // FIRST PERIOD
  h.bench.check(h.run_until([&] { return h.bp_valid; }, 2 * line), "no beacon period");
  const uint64_t period = h.bp_starts.front();
  h.bench.check(h.bp_lengths.front() == length, "first period lasts " + std::to_string(h.bp_lengths.front()));
  h.bench.check(h.run_until([&] { return !h.tokens.empty() || h.bp_starts.size() > 1; }, length + 1),
                "watchdog: the first period never ended");
  size_t sizings = 0;
  int64_t late = -1;  // first sizing in the region with room, from its first cycle
  for (uint64_t cycle : h.size_start_cycles) {
    if (cycle < period || cycle >= period + length) continue;
    ++sizings;
    if (late < 0 && cycle >= period + room.open) late = static_cast<int64_t>(cycle - period - room.open);
  }
  h.detail = "case=" + std::to_string(which) + " spare=" + std::to_string(room.spare) +
             " checked=" + std::to_string(room.checked) + " sizings=" + std::to_string(sizings) +
             " late=" + std::to_string(late);
  h.bench.check(!h.tokens.empty(), "frame 1 not started in the first period, " + std::to_string(sizings) +
                                       " sizings there, " + h.detail);

  // START CYCLE AND WINDOW
  // A beacon or TDMA frame is sized in the region's first cycle, a CSMA frame
  // two priority slots and a freshly drawn 0 after its round opens there
  const Token& token = h.tokens.front();
  const uint64_t sized = period + room.open + (kind == kKindCsma ? 2 * kSlotCycles + (which == 13 ? 1 : 2) : 0);
  h.bench.check(token.id == first.tag && !token.discard, "first token is not frame 1");
  h.bench.check(sizings == 2 && h.size_start_cycles.back() == sized,
                "frame 1 sized at " + std::to_string(h.size_start_cycles.back() - period) + " after " +
                    std::to_string(sizings - 1) + " earlier sizings, expected once at " +
                    std::to_string(sized - period) + ", " + h.detail);
  const uint64_t to_start = first.type == kSound ? 36 : 44;
  h.bench.check(token.cycle == sized + to_start, "frame 1 started " + std::to_string(int64_t(token.cycle - sized)) +
                                                     " cycles after its sizing, expected " + std::to_string(to_start));
  h.bench.check(token.cycle + 1 >= period + room.open && token.cycle + room.checked < period + room.end,
                "frame 1 window outside its region");
  h.bench.check(token.slot == h.maps[room.map].slot, "frame 1 not sent on the map of its tone-map region");

  // FRAME BEHIND IT
  h.bench.check(h.run_until([&] { return h.statuses.size() == 2; }, 6 * length),
                "watchdog: " + std::to_string(h.statuses.size()) + " of 2 statuses");
  h.run(1000);
  h.check_statuses();
  h.expect_results({kSent, kSent});
  h.check_fc();
}

// Rooms of a frame by the reference, on the maps the harness holds now
std::vector<cae_ref::Room> reference_rooms(Harness& h, const std::vector<Segment>& segments, uint64_t length,
                                           int kind, const Desc& desc) {
  const bool sound = desc.type == kSound;
  if (desc.region_map) {
    const std::vector<AccessEntry> table = h.tone_table();
    std::vector<uint64_t> checked(table.size(), kNeverTried);
    for (size_t entry = 0; entry < table.size(); ++entry) {
      Desc sized = desc;
      sized.map = table[entry].link;
      const uint64_t air = h.expected_air(sized);
      if (air != UINT64_MAX) checked[entry] = air + 16;
    }
    return overlap_rooms(segments, table, length, kind, desc.link, settle_cycle(sound, true), checked,
                         start_need(sound));
  }
  const uint64_t air = h.expected_air(desc);
  const uint64_t checked = air == UINT64_MAX ? kNeverTried : air + 16;
  return fixed_rooms(segments, kind, desc.link, settle_cycle(sound, false), checked, start_need(sound));
}

// A frame with a few cycles to spare in the later of two regions of its kind
// (the earlier one has no room), tried in the second beacon period while
// something the access chapter allows gets in the way. With +kind=N the frame
// is 0 TDMA, 1 a beacon, 2 a TDMA sound frame, 3 CSMA, 4 region-map CSMA
// (the later of two tone-map regions in one CSMA region) or 5 region-map CSMA
// with a third tone-map region later in the line cycle, on a faster map, that
// has room for it on that map only. A kind 5 frame kept from its first room
// must go in the third in the same period, or after a SACK in the second line
// cycle's region on map 1. With +case=N
//   0  nothing in the way
//   1  a SACK owed to a received frame, due +delta cycles from the sizing,
//      sent only when the region it falls due in holds it
//   2  a SACK owed to an FC token that comes +delta cycles into the final
//      sizing with no carrier sense before it
//   3  two rejected descriptors ahead of the frame, the host holding the
//      status path until +delta cycles from the region's start
//   4  one rejected descriptor ahead, the host holding the status path until
//      the sizing of the third period has passed
//   5  a preamble with no FC that ends +delta cycles before the region opens
//   6  virtual carrier sense that ends +delta cycles before the region opens
//   7  the frame's map made slower by 2 samples of GI after the probe
//   8  the frame's map made faster by 2 samples of GI after the probe
//   9  the descriptors queued +delta cycles from the region's start
// The sizing is the region's first cycle, or for CSMA two priority slots and a
// fresh draw after it. The frame must go in the period the chapter gives it,
// at its room, or be rejected at the head or at a miss in a second period, and
// the frame behind it must go.
// +spare=N asks for at least N cycles to spare (1 unless given), and 0 gives a
// CSMA frame a response so that it can meet its room exactly.
void test_try_disturb(Harness& h) {
  const int kind_arg = static_cast<int>(h.bench.plusarg("kind", 0));
  const int which = static_cast<int>(h.bench.plusarg("case", 0));
  const int64_t delta = static_cast<int64_t>(h.bench.plusarg("delta", 0));
  const bool sound = kind_arg == 2;
  const bool csma = kind_arg >= 3;
  const bool mapped = kind_arg >= 4;
  const bool third = kind_arg == 5;
  uint64_t line = 60000;
  uint64_t open_au = 3;
  h.robo_gi = 756;
  h.bifs = 3936;
  h.rifs = 8000;  // lets the SACK of a received frame fit the region after it
  h.line_cfg = static_cast<uint32_t>(line);
  h.maps[1] = {2176, 0, 0, 2};
  h.maps[4] = {2176, 0, 100, 5};
  for (int b = 0; b < 4; ++b) h.backoff[1 * 4 + b] = 0 | default_deferral(b) << 8;

  Desc first;
  first.tag = 1;
  first.map = 1;
  if (kind_arg == 1) {
    first.type = kBeacon;
  } else if (!csma) {
    first.tdma = true;
    first.link = 5;
    if (sound) first.type = kSound;
  }
  const int kind = h.desc_kind(first);
  if (third) {
    line = 200000;
    h.line_cfg = static_cast<uint32_t>(line);
    h.access[0] = {true, kKindCsma, 0, 1};
    h.access[1] = {true, kKindStayOut, 0, 97};
    h.maps[2] = {544, 0, 556, 3};
    h.maps[3] = {2176, 0, 0, 4};
    h.tm[0] = 1u << 31 | 2u << 16;
    h.tm[1] = 1u << 31 | 1u << 16 | 3;
    h.tm[2] = 1u << 31 | 3u << 16 | 26;
    first.region_map = true;
  } else if (mapped) {
    line = 100000;
    h.line_cfg = static_cast<uint32_t>(line);
    h.access[0] = {true, kKindCsma, 0, 1};
    h.access[1] = {true, kKindStayOut, 0, 24};
    h.maps[2] = {544, 0, 556, 3};
    h.tm[0] = 1u << 31 | 2u << 16;
    h.tm[1] = 1u << 31 | 1u << 16 | 3;
    first.region_map = true;
  } else if (csma) {
    line = 200000;
    open_au = 10;
    h.line_cfg = static_cast<uint32_t>(line);
    h.access[0] = {true, kKindCsma, 0, 1};
    h.access[1] = {true, kKindCsma, 0, 10};
    h.access[2] = {true, kKindStayOut, 0, 50};
  } else {
    h.access[0] = {true, kind, first.link, 1};
    h.access[1] = {true, kind, first.link, 3};
    h.access[2] = {true, kKindStayOut, 0, 21};
  }
  const uint64_t length = 2 * line;
  const std::vector<Segment> segments = schedule(h.access, length);

  // ROOMS BY THE REFERENCE
  auto rooms_of = [&](const Desc& desc) { return reference_rooms(h, segments, length, kind, desc); };
  // Least spare of 1 to 4 in the region from open_au, none in the one before.
  // Map 3 of kind 5 is 200 samples of GI faster than map 1.
  const int64_t least = static_cast<int64_t>(h.bench.plusarg("spare", 1));
  if (csma && least == 0) {
    // Only a response, with RIFS 2 modulo 4, lets a CSMA frame meet its room exactly
    first.resp = true;
    h.rifs = 8002;
  }
  int64_t spare = -1;
  for (int64_t want = least; want <= least + 3 && spare < 0; ++want)
    for (int gi = 0; gi < 8192 * 8 && spare < 0; ++gi) {
      first.count = 1 + gi / 8192;
      h.maps[1].gi = gi % 8192;
      if (third) h.maps[3].gi = std::max(0, h.maps[1].gi - 200);
      const std::vector<cae_ref::Room> rooms = rooms_of(first);
      if (rooms.size() >= 2 && rooms[0].spare < 0 && rooms[1].begin == open_au * kAuCycles &&
          rooms[1].spare == want && (third ? rooms.size() == 6 : rooms.size() == 2))
        spare = want;
    }
  h.bench.check(spare >= 0, "test setup: no GI leaves the spare asked for");
  const std::vector<cae_ref::Room> all_rooms = rooms_of(first);
  const cae_ref::Room room = all_rooms[1];
  if (third) {
    // Room in the third tone-map region on map 3, none there on map 1
    const cae_ref::Room& later = all_rooms[2];
    Desc fast = first;
    fast.map = 3;
    const int64_t slower = static_cast<int64_t>(h.expected_air(first) - h.expected_air(fast));
    h.bench.check(later.spare >= 0 && later.spare < slower && h.tone_table()[later.entry].link == 3,
                  "test setup: the third tone-map region");
  }
  const uint64_t lead = csma ? 2 * kSlotCycles + 2 : 0;  // region start to sizing
  const uint64_t ifs = csma ? h.cifs : h.bifs;

  Desc second = first;
  second.tag = 2;
  second.map = 4;
  second.region_map = false;
  std::vector<Desc> descs;
  const int rejected = which == 3 ? 2 : which == 4 ? 1 : 0;
  for (int i = 0; i < rejected; ++i) {
    Desc bad;
    bad.tag = 0x30 + i;
    bad.count = 0;
    descs.push_back(bad);
  }
  descs.push_back(first);
  descs.push_back(second);

  // FIRST PERIOD
  h.status_hold = which == 3 || which == 4;
  h.reset();
  h.bench.check(h.run_until([&] { return h.bp_valid; }, 2 * line), "no beacon period");
  const uint64_t p1 = h.bp_starts.front();
  const uint64_t p2 = p1 + length;
  const uint64_t sized = p2 + room.begin + lead;
  const uint64_t release = p2 + length + room.begin + lead + 1;
  auto at_cycle = [&](int64_t cycle) { return static_cast<uint64_t>(cycle); };

  // A SACK due +delta from the sizing must go when its region holds it from
  // 100 cycles before, and must not go when the region it falls due in
  // cannot hold it
  int sack_expect = -1;
  if (which == 1 || which == 2) {
    const uint64_t fc_lead = 4 * (kPreambleSamples + 4096 + h.robo_gi) + 200;
    const uint64_t due = which == 1 ? sized + delta - p2
                                    : sized + delta - p2 - fc_lead + 4 * ppdu_samples(h.robo_gi, 1, 556) + h.rifs +
                                          kGapCycles;
    const uint64_t busy = 4 * ppdu_samples(h.robo_gi, 0, 0) + 100;
    const Segment* early = segment_at(segments, due - 100);
    const Segment* late = segment_at(segments, due + 100);
    if (early == late && early->kind != kKindStayOut && due + busy <= early->end) sack_expect = 1;
    if (early == late && (early->kind == kKindStayOut || due + busy > early->end + 200)) sack_expect = 0;
  }

  // Expected period of frame 1, counted from the first, -1 for a rejection at
  // the head and -2 for one at a miss in a second period
  int expect = 2;
  uint64_t owed_from = 0;  // FC token of the frame owed a SACK in case 1
  std::string cause;
  switch (which) {
    case 1: {
      const int syms = 2, gi = 556;
      const uint64_t end = at_cycle(static_cast<int64_t>(sized) + delta) - h.rifs - kGapCycles;
      const uint64_t start = end - 4 * ppdu_samples(h.robo_gi, syms, gi);
      h.bench.check(start > p1 + 1000, "test setup: received frame before the first period");
      owed_from = h.receive(start, 9, kData, syms, gi, true, kStation, 0x6c, 0x42, 0);
      h.sack_record(end - 10000, 9, 0, 0);
      expect = 3;
      cause = "SACK";
      break;
    }
    case 2: {
      const int syms = 1, gi = 556;
      const uint64_t fc_lead = 4 * (kPreambleSamples + 4096 + h.robo_gi) + 200;
      const uint64_t fc_at = at_cycle(static_cast<int64_t>(sized) + delta);
      h.receive(fc_at - fc_lead, 9, kData, syms, gi, true, kStation, 0x6e, 0x42, 0);
      h.at(fc_at - fc_lead, [&h] { h.cs_busy_until = 0; });  // no carrier sense before the token
      expect = 3;
      cause = "SACK at sizing";
      break;
    }
    case 3:
      h.at(at_cycle(static_cast<int64_t>(p2 + room.begin) + delta), [&h] { h.status_hold = false; });
      expect = delta < -200 ? 2 : delta > 0 ? 3 : 0;
      cause = "status held";
      break;
    case 4:
      h.at(release, [&h] { h.status_hold = false; });
      cause = "status held behind";
      break;
    case 5:
    case 6: {
      const uint64_t idle_from = at_cycle(static_cast<int64_t>(p2 + room.begin) - delta);
      if (which == 5) {
        h.at(idle_from - 20000, [&h, idle_from] { h.cs_busy_until = idle_from; });
      } else {
        const int syms = 2, gi = 556;
        const uint64_t sense = 4 * (syms * (4096 + gi) + kTailSamples) + 1;
        const uint64_t fc_lead = 4 * (kPreambleSamples + 4096 + h.robo_gi) + 200;
        h.receive(idle_from - sense - fc_lead, 9, kData, syms, gi, false, 3, 0x6f, 0x42, 0);
        h.bench.check(virtual_sense_end(idle_from - sense, h.robo_gi, syms, gi, false, h.rifs) == idle_from,
                      "test setup: virtual carrier sense end");
      }
      expect = delta >= static_cast<int64_t>(ifs) + 50 ? 2 : delta <= static_cast<int64_t>(ifs) - 50 ? 3 : 0;
      cause = which == 5 ? "preamble" : "virtual carrier sense";
      break;
    }
    case 7:
    case 8:
      h.at(p2 + room.begin - (csma ? 0 : 2000) + (csma ? kSlotCycles : 0), [&h, which] {
        h.bench.check(!h.dut.tx_in_flight, "test setup: commit while in flight");
        h.maps[1].gi += which == 7 ? 2 : -2;
      });
      expect = which == 7 ? -1 : 2;
      cause = which == 7 ? "slower map" : "faster map";
      break;
    case 9:
      expect = delta <= -300 ? 2 : delta >= 1 ? 3 : 0;
      cause = "late descriptor";
      break;
    default:
      break;
  }
  h.bench.check(expect != 0, "test setup: delta too close to the boundary");

  const cae_ref::Room* expected_room = &room;
  const bool kept_from_first = which == 3 || which == 5 || which == 6 || which == 7 || which == 9;
  const bool kept_before = expect != 2;
  if (third && kept_from_first && expect != 2) {
    expect = 2;
    expected_room = &all_rooms[2];
  }
  // A SACK keeps the medium past the third region's start, and the frame then
  // goes in the second line cycle's region on map 1
  if (third && (which == 1 || which == 2)) {
    expect = 2;
    expected_room = &all_rooms[4];
  }

  // MISSED ROOMS
  // A room is missed when the frame was at the head and probed in the period
  // as the room began and did not start from it. A frame does not wait for
  // the room's end to be tried, so each hold above that moved the frame on
  // costs one miss in period 2, unless it kept the frame from its probe (a
  // held record, or a SACK owed from before the period start) or from the
  // head (a late descriptor). A miss in a later period than an earlier one
  // rejects the frame in the idle state after it.
  const bool probed = !(which == 3 && delta > 0) && !(which == 9 && delta > 0) &&
                      !(which == 1 && owed_from <= p2 + 1);
  std::vector<int> miss_periods;
  uint64_t reject_from = 0, reject_to = 0;
  auto miss = [&](int period, uint64_t from, uint64_t to) {
    if (!miss_periods.empty() && period > miss_periods.front() && reject_to == 0) {
      reject_from = from;
      reject_to = to;
    }
    miss_periods.push_back(period);
  };
  auto passed = [&](const cae_ref::Room& candidate) {
    return candidate.earliest - (csma ? kContendLead : 0) + static_cast<uint64_t>(candidate.spare) + 1;
  };
  if (third) {
    if (kept_before && probed) miss(2, 0, 0);
    if (expected_room == &all_rooms[4]) miss(2, p2 + passed(all_rooms[2]), p2 + all_rooms[4].begin);
  } else {
    if (expect >= 3 && probed) miss(2, 0, 0);
    // With no cycle to spare the first fresh draw of 0 is a cycle late, and
    // the frame goes back to idle with the 0 kept for the next round. The
    // back-off drew, so that is no miss. A SACK at the sizing comes after the
    // draw.
    if (csma && spare == 0 && expect > 0 && which != 2) ++expect;
  }
  if (reject_to != 0) expect = -2;

  // Queue in the closing stay-out of the first period, or mid-period
  const uint64_t queue_at =
      which == 9 ? at_cycle(static_cast<int64_t>(p2 + room.begin) + delta) : p1 + segments.back().begin + 1000;
  h.run(queue_at - h.now());
  for (const Desc& desc : descs) h.to_send.push_back(desc);

  const size_t records = descs.size();
  const bool done = h.run_until([&] { return h.statuses.size() == records; }, p1 + 8 * length - h.now());
  h.run(1000);

  // Where frame 1 went
  const Token* token = nullptr;
  for (const Token& candidate : h.tokens)
    if (candidate.id == first.tag && !(candidate.type == kSack && !candidate.discard)) token = &candidate;
  std::string seen = "not sent";
  int period = 0;
  if (token) {
    period = static_cast<int>((token->cycle - p1) / length) + 1;
    seen = std::string(token->discard ? "rejected" : "sent") + " in period " + std::to_string(period) + " at " +
           std::to_string((token->cycle - p1) % length);
  }
  h.detail = "kind=" + std::to_string(kind_arg) + " case=" + std::to_string(which) + " delta=" +
             std::to_string(delta) + " spare=" + std::to_string(spare) + " room=" + std::to_string(room.begin) +
             ".." + std::to_string(room.end) + " frame1 " + seen;
  for (const Harness::LeftHead& left : h.left_head) {
    if (left.tag != first.tag) continue;
    h.detail += " passed";
    for (uint64_t cycle : left.pass_cycles)
      h.detail += " " + std::to_string((cycle - p1) / length + 1) + ":" + std::to_string((cycle - p1) % length);
  }
  h.bench.check(done, "watchdog: " + std::to_string(h.statuses.size()) + " of " + std::to_string(records) +
                          " records after 7 periods (" + cause + "), " + h.detail);
  h.bench.check(token != nullptr, "frame 1 has no token, " + h.detail);
  if (expect == -2) {
    h.bench.check(token->discard && token->cycle >= reject_from && token->cycle <= reject_to,
                  "frame 1 not rejected at its miss in a second period, from " + std::to_string((reject_from - p1) % length) +
                      " to " + std::to_string((reject_to - p1) % length) + " of period " +
                      std::to_string((reject_from - p1) / length + 1) + ", " + h.detail);
  } else if (expect < 0) {
    // The final sizing of a fixed-map frame repeats the comparison, so the try
    // itself can reject. A region-map frame is rejected by the next walk only.
    const bool at_try = !mapped && period == 2 && token->cycle >= sized && token->cycle < sized + 100;
    const bool at_probe = period == 3 && (token->cycle - p1) % length < (mapped ? 300 : 100);
    h.bench.check(token->discard && (at_try || at_probe),
                  "frame 1 not rejected at its try or the next probe, " + h.detail);
  } else {
    const uint64_t from = p1 + (expect - 1) * length + expected_room->begin;
    h.bench.check(!token->discard && token->cycle >= from && token->cycle <= from + lead + 46,
                  "frame 1 expected in period " + std::to_string(expect) + " from " +
                      std::to_string(expected_room->begin) + ", " + h.detail);
  }
  bool sack = false;
  for (const Token& candidate : h.tokens) sack = sack || (candidate.type == kSack && !candidate.discard);
  h.detail += sack ? " sack" : "";
  if (sack_expect >= 0)
    h.bench.check(sack == (sack_expect == 1), sack ? "SACK sent that its region cannot hold" : "no SACK sent");
  if (which == 4) {
    const Token& behind = h.tokens.back();
    h.bench.check(behind.id == second.tag && behind.cycle > release,
                  "frame 2 sent while the engine held frame 1's record");
  }
  h.check_statuses();
  h.check_fc();
}

// A head frame that misses its room in two periods. Frame 1 has the only room of its
// kind in the period, from the region (or tone-map region) at AU 8 to 17 on,
// and is at the head when it begins. With +kind=N it is 0 TDMA, 1 a beacon,
// 2 a TDMA sound frame, 3 CSMA, 4 region-map TDMA or 5 region-map CSMA, and
// with +case=N
//   0  the medium held past the room in periods 1 and 2, by the virtual
//      carrier sense of an FC token or, with +sense=1, by physical carrier
//      sense: it waits in period 1 and is rejected in period 2 as the room
//      passes
//   1  the same in period 1 only: sent in period 2 at its room, or for CSMA
//      with no cycle to spare (+spare=0) in period 3 on the 0 that the fresh
//      draw of period 2 keeps when it misses the room by one cycle
//   2  frame 1 behind frame 0, which is sent as the region begins, with room
//      after it until the medium is held past that room: sent in period 2,
//      or with +held=1 held past its room in period 2 as well and sent in
//      period 3
//   3  as 2, with frame 1 queued 1,000 cycles into the region
//   4  transmission disabled through the room in period 1, or with +from=1
//      from the region's second cycle with the medium held, and the medium
//      held past the room in period 2: sent in period 3
//   5  the round lost in periods 1 and 2 (CSMA): rejected in the idle state
//      after the second lost round
//   6  an owed SACK sent across the room in periods 1 and 2: rejected in the
//      idle state after the second SACK
//   7  CSMA with a checked air time near 58,000 cycles in a region of 22 AU,
//      a first draw of 6 from window 7 and an idle medium: the back-off ends
//      with the region keeping 2, the 2 reaches 0 without room in period 2,
//      and the kept 0 starts the frame in period 3
//   8  region-map CSMA in two adjacent tone-map overlaps that both hold it,
//      with one received frame holding the medium across both in period 1:
//      two misses in one period, sent in period 2
//   9  held in period 1, transmission disabled from after that miss until
//      just before period 3, held in period 3: the misses were cleared, so
//      it waits in period 3 and is sent in period 4
//  10  as 0, with TX_ABORT of frame 1 written +abort=N cycles from the
//      rejecting miss in period 2: rejected for N >= 0, aborted for N <= -2
// Frame 1 has the least spare from +spare=N (1 unless given) up, except in
// cases 2 and 3 (much) and 6 (about 600). Frame 2, a short frame of the same
// kind on a fixed map, must go where the reference's rooms put it once frame 1
// has left the head.
void test_try_miss(Harness& h) {
  const int kind_arg = static_cast<int>(h.bench.plusarg("kind", 0));
  const int which = static_cast<int>(h.bench.plusarg("case", 0));
  const bool physical = h.bench.plusarg("sense", 0) != 0;
  const bool held = h.bench.plusarg("held", 0) != 0;
  const bool from_second = h.bench.plusarg("from", 0) != 0;
  const int64_t abort_at = static_cast<int64_t>(h.bench.plusarg("abort", 0));
  const int64_t least = static_cast<int64_t>(h.bench.plusarg("spare", 1));
  const bool csma = kind_arg == 3 || kind_arg == 5;
  const bool mapped = kind_arg >= 4;
  const bool sound = kind_arg == 2;
  const bool late = which == 2 || which == 3;
  constexpr uint64_t kNotice = 8;  // cycles from the miss to the discard token
  h.bench.check(which >= 0 && which <= 10 && kind_arg >= 0 && kind_arg <= 5, "unknown case or kind");
  h.bench.check(which != 5 || csma, "test setup: a lost round needs a CSMA frame");
  h.bench.check(which != 7 || kind_arg == 3, "test setup: case 7 is a fixed-map CSMA frame");
  h.bench.check(which != 8 || kind_arg == 5, "test setup: case 8 is a region-map CSMA frame");
  h.bench.check(which != 10 || abort_at >= 0 || abort_at <= -2, "test setup: +abort=-1 is not fixed");
  h.robo_gi = 756;
  h.bifs = 3936;
  h.rifs = 8000;
  h.maps[1] = {2176, 0, 0, 2};  // one symbol a PB, GI set by the search
  h.maps[2] = {544, 0, 556, 3};
  h.maps[4] = {2176, 0, 100, 5};
  for (int p = 0; p < 4; ++p)
    for (int b = 0; b < 4; ++b) h.backoff[p * 4 + b] = 0 | default_deferral(b) << 8;

  Desc first;
  first.tag = 1;
  first.map = 1;
  first.prio = 0;  // listens in both slots, so no PRS of its own holds the medium
  first.region_map = mapped;
  if (kind_arg == 1) first.type = kBeacon;
  if (!csma && kind_arg != 1) {
    first.tdma = true;
    first.link = 5;
  }
  if (sound) first.type = kSound;
  const int kind = h.desc_kind(first);

  // REGION LAYOUT
  // Fixed-map frames have one region of their kind. A region-map frame's
  // region begins 4 AU before its tone-map region on map 1, and the overlap
  // with the slow tone-map region before has no room for it.
  const uint64_t line = which == 8 ? 400000 : csma ? 200000 : 100000;
  uint32_t begin_au = csma ? 10 : 14;
  uint32_t end_au = csma ? 45 : 34;
  if (late) end_au = csma ? 90 : 48;
  if (which == 6) {
    begin_au = 17;
    end_au = csma ? 52 : 37;
  }
  if (which == 7) end_au = begin_au + 22;
  uint32_t access_au = begin_au;
  if (mapped) {
    access_au = csma ? 6 : 4;
    begin_au = csma ? 10 : 8;
    end_au = csma ? 46 : 24;
    h.tm[0] = 1u << 31 | 2u << 16;
    h.tm[1] = 1u << 31 | 1u << 16 | begin_au;
    if (which == 8) {
      end_au = 90;
      h.tm[2] = 1u << 31 | 1u << 16 | 50;
    }
  }
  h.bench.check(!mapped || which != 6, "test setup: no SACK case for region-map frames");
  h.access[0] = {true, kind, first.link, access_au};
  h.access[1] = {true, kKindStayOut, 0, end_au};
  h.line_cfg = static_cast<uint32_t>(line);  // no crossings: the line timer free-runs at LINE_CFG
  const uint64_t length = 2 * line;
  const std::vector<Segment> segments = schedule(h.access, length);
  const uint64_t lead = csma ? kContendLead : 0;
  const uint64_t ifs = csma ? h.cifs : h.bifs;
  const uint64_t to_start = sound ? 36 : 44;  // final sizing to the frame token

  // ROOMS BY THE REFERENCE
  auto rooms_of = [&](const Desc& desc) { return reference_rooms(h, segments, length, kind, desc); };
  auto only_room = [&](const Desc& desc, cae_ref::Room& room) {
    int count = 0;
    for (const cae_ref::Room& candidate : rooms_of(desc))
      if (candidate.spare >= 0) {
        room = candidate;
        ++count;
      }
    return count == 1 && room.begin == begin_au * kAuCycles;
  };

  // The least spare of `least` to 3 more, or about 600 for the SACK case, in
  // the one room. Frame 1 of cases 2 and 3 is one symbol on map 1 with much
  // to spare. Only a response, with RIFS 2 modulo 4, lets a CSMA frame meet
  // its room exactly.
  if (csma && least == 0) {
    first.resp = true;
    h.rifs = 8002;
  }
  cae_ref::Room room, next_room;
  int64_t spare = -1;
  if (which == 7) {
    for (int gi = 0; gi < 8192 * 8 && spare < 0; ++gi) {
      first.count = 1 + gi / 8192;
      h.maps[1].gi = gi % 8192;
      const uint64_t checked = h.expected_air(first) + 16;
      if (checked >= 57900 && checked <= 58100 && only_room(first, room)) spare = room.spare;
    }
  } else if (which == 8) {
    first.count = 1;
    h.maps[1].gi = 1000;
    std::vector<cae_ref::Room> holding;
    for (const cae_ref::Room& candidate : rooms_of(first))
      if (candidate.spare >= 0) holding.push_back(candidate);
    if (holding.size() == 2 && holding[0].begin == begin_au * kAuCycles && holding[1].begin == holding[0].end &&
        holding[1].spare > 0) {
      room = holding[0];
      next_room = holding[1];
      spare = room.spare;
    }
  } else if (late) {
    first.count = 1;
    h.maps[1].gi = 1000;
    if (only_room(first, room)) spare = room.spare;
  } else {
    const int64_t low = which == 6 ? 600 : least;
    for (int64_t want = low; want <= low + 3 && spare < 0; ++want)
      for (int gi = 0; gi < 8192 * 8 && spare < 0; ++gi) {
        first.count = 1 + gi / 8192;
        h.maps[1].gi = gi % 8192;
        if (only_room(first, room) && room.spare == want) spare = want;
      }
  }
  h.bench.check(spare >= 0, "test setup: no GI leaves frame 1 the spare asked for");
  // First cycle, from the period start, in which the gate that begins the try fails
  const uint64_t passed = room.earliest - lead + static_cast<uint64_t>(room.spare) + 1;
  const uint64_t next_passed = next_room.earliest - lead + static_cast<uint64_t>(next_room.spare) + 1;

  // A seed whose first draw from window 7 is 6
  if (which == 7) {
    uint16_t seed = 1;
    for (;; ++seed) {
      Lfsr lfsr;
      lfsr.state = seed;
      if (lfsr.draw(7) == 6) break;
    }
    h.lfsr_seed = seed;
    h.backoff[0] = 7 | default_deferral(0) << 8;
  }

  Desc second;
  second.tag = 2;
  second.type = first.type;
  second.tdma = first.tdma;
  second.link = first.link;
  second.map = 4;
  second.count = 1;
  second.prio = which == 7 ? 1 : 0;  // window 0, apart from frame 1's
  Desc before = second;
  before.tag = 5;
  std::vector<Desc> descs;
  if (which == 2) descs.push_back(before);
  descs.push_back(first);
  descs.push_back(second);

  // First final sizing of a fixed-map frame that may be tried from `ready`
  // on, with the medium idle for its interframe space: at once if the region
  // in force still has room to begin its try, or else at the earliest cycle
  // of its next room. A freshly drawn 0 takes one cycle more.
  auto sizing_of = [&](const Desc& desc, uint64_t base, uint64_t ready, bool kept) {
    const uint64_t extra = csma && !kept ? 1 : 0;
    const std::vector<cae_ref::Room> rooms = rooms_of(desc);
    for (uint64_t period = base + (ready - base) / length * length;; period += length)
      for (const cae_ref::Room& candidate : rooms) {
        if (candidate.spare < static_cast<int64_t>(extra)) continue;
        const uint64_t open = period + candidate.earliest - lead;
        const uint64_t last = open + static_cast<uint64_t>(candidate.spare) - extra;
        if (ready > last) continue;
        return std::max(ready, open) + lead + extra;
      }
  };

  // FIRST PERIOD
  h.reset();
  h.bench.check(h.run_until([&] { return h.bp_valid; }, 2 * line), "no beacon period");
  const uint64_t p1 = h.bp_starts.front();
  h.bench.check(h.bp_lengths.front() == length, "first period lasts " + std::to_string(h.bp_lengths.front()));
  auto period_at = [&](int k) { return p1 + static_cast<uint64_t>(k - 1) * length; };
  std::vector<uint64_t> idle_at(4, 0);  // first idle cycle after the hold of a period
  auto hold_room = [&](int k) {
    const uint64_t from = period_at(k) + room.begin - 5000;
    const uint64_t until = period_at(k) + passed + 1000;
    if (physical)
      h.at(from, [&h, until] { h.cs_busy_until = until; });
    else
      h.hold_medium(from, until);
    idle_at[k] = until;
  };
  auto set_enable = [&h](bool enable) {
    h.tx_enable = enable;
    h.dut.tx_enable = enable;
  };

  // Lost rounds: a PRS heard 4,000 cycles into the first listening slot of
  // periods 1 and 2, then the winner's frame
  uint64_t round_start = 0, last_listen = 0;
  int lost = 0;
  std::vector<uint64_t> winner_idle;
  if (which == 5) {
    h.on_prs_slot = [&] {
      const uint64_t t = h.now();
      if (last_listen + 1 != t) round_start = t;
      last_listen = t;
      if (lost < 2 && t == round_start + 4000) {
        h.dut.prs_detect = 1;
        ++lost;
        const uint64_t start = t + 10000;
        const uint64_t token = h.receive(start, 9, kData, 1, 556, false, 3, 0x6a, 0x42, 0);
        winner_idle.push_back(std::max(start + 4 * ppdu_samples(h.robo_gi, 1, 556),
                                       virtual_sense_end(token, h.robo_gi, 1, 556, false, h.rifs)));
      }
    };
  }

  // Owed SACKs due 100 cycles into the room of periods 1 and 2
  auto owe_sack = [&](int k) {
    const uint64_t due = period_at(k) + room.begin + 100;
    const uint64_t end = due - h.rifs - kGapCycles;
    const uint64_t start = end - 4 * ppdu_samples(h.robo_gi, 1, 556);
    h.bench.check(start > h.now() + 100, "test setup: received frame in the past");
    const uint64_t token = h.receive(start, 9, kData, 1, 556, true, kStation, 0x6b + k, 0x42, 0);
    h.sack_record(end - 10000, 9, 0, 0);
    idle_at[k] = virtual_sense_end(token, h.robo_gi, 1, 556, true, h.rifs);
  };

  std::string cause;
  switch (which) {
    case 0:
      hold_room(1);
      hold_room(2);
      cause = physical ? "carrier sense" : "virtual carrier sense";
      break;
    case 1:
      hold_room(1);
      cause = "hold in period 1";
      break;
    case 3:
      hold_room(1);
      if (held) hold_room(2);
      cause = "late descriptor";
      break;
    case 2:
      if (held) hold_room(2);
      cause = "behind a frame";
      break;
    case 4:
      if (from_second) {
        hold_room(1);
        h.at(p1 + room.begin + 1, [&] { set_enable(false); });
        h.at(p1 + passed + 2000, [&] { set_enable(true); });
      } else {
        h.at(p1 + room.begin - 2000, [&] { set_enable(false); });
        h.at(p1 + passed + 1000, [&] { set_enable(true); });
      }
      hold_room(2);
      cause = "transmission disabled";
      break;
    case 5:
      cause = "lost round";
      break;
    case 6:
      owe_sack(1);
      owe_sack(2);
      cause = "owed SACK";
      break;
    case 7:
      // Four idle slots fit the region after the draw, and two more bring the count to 0
      h.at(p1 + room.end + 10, [&] { check_backoff_state(h, first.prio, 0, 0, 2, "after the region of period 1"); });
      cause = "back-off across the region end";
      break;
    case 8: {
      // One frame from another station whose virtual carrier sense outlasts both rooms
      const uint64_t start = p1 + room.begin - 5000;
      const uint64_t until = p1 + next_passed + 1000;
      const uint64_t fc_lead = 4 * (kPreambleSamples + 4096 + h.robo_gi) + 200;
      int syms = 1;
      while (virtual_sense_end(start + fc_lead, h.robo_gi, syms, 556, false, h.rifs) < until) ++syms;
      const uint64_t token = h.receive(start, 9, kData, syms, 556, false, 3, 0x6a, 0x42, 0);
      idle_at[1] = virtual_sense_end(token, h.robo_gi, syms, 556, false, h.rifs);
      h.bench.check(idle_at[1] + 50000 < p1 + length, "test setup: the received frame reaches period 2");
      cause = "received frame across two rooms";
      break;
    }
    case 9:
      hold_room(1);
      h.at(p1 + passed + 5000, [&] { set_enable(false); });
      h.at(period_at(3) - 1000, [&] { set_enable(true); });
      hold_room(3);
      cause = "misses cleared with transmission";
      break;
    case 10:
      hold_room(1);
      hold_room(2);
      h.at(static_cast<uint64_t>(static_cast<int64_t>(period_at(2) + passed) + abort_at),
           [&h, tag = first.tag] { h.abort_tag = tag; });
      cause = "abort at the rejecting miss";
      break;
  }

  const uint64_t queue_at = which == 3 ? p1 + room.begin + 1000 : p1 + 200;
  h.run(queue_at - h.now());
  for (const Desc& desc : descs) h.to_send.push_back(desc);
  auto token_of = [&](int tag) -> const Token* {
    for (const Token& token : h.tokens)
      if (token.id == tag && !(token.type == kSack && !token.discard)) return &token;
    return nullptr;
  };
  auto position = [&](uint64_t cycle) {
    return "period " + std::to_string((cycle - p1) / length + 1) + " at " + std::to_string((cycle - p1) % length);
  };
  h.detail = "kind=" + std::to_string(kind_arg) + " case=" + std::to_string(which) + " spare=" +
             std::to_string(spare) + " room=" + std::to_string(room.begin) + ".." + std::to_string(room.end) +
             " passed=" + std::to_string(passed);

  // Frame 0 goes as the region begins, and the medium is held past frame 1's
  // room from just after it
  if (which == 2) {
    h.bench.check(h.run_until([&] { return token_of(before.tag) != nullptr; }, p1 + length - h.now()),
                  "frame 0 not sent in period 1, " + h.detail);
    const Token& token = *token_of(before.tag);
    h.bench.check(!token.discard && token.cycle == p1 + room.earliest + (csma ? 1 : 0) + to_start,
                  "frame 0 sent in " + position(token.cycle) + ", expected at its room, " + h.detail);
    h.run(1);
    h.bench.check(h.active_to + 5000 < p1 + passed, "test setup: frame 1 has no room after frame 0");
    h.hold_medium(h.active_to + 100, p1 + passed + 1000);
    idle_at[1] = p1 + passed + 1000;
  }
  if (which == 3) h.bench.check(room.begin + 1300 < passed, "test setup: frame 1 has no room when queued");

  // PERIOD 1: frame 1 waits
  const uint64_t p2 = period_at(2);
  h.run(p2 - h.now());
  h.bench.check(token_of(first.tag) == nullptr && h.statuses.size() == (which == 2 ? 1u : 0u),
                "frame 1 left the head in period 1 (" + cause + "), " + h.detail);
  if (which == 5) h.bench.check(lost == 1, "test setup: no lost round in period 1");
  if (which == 6) {
    bool sack = false;
    for (const Token& token : h.tokens) sack = sack || (token.type == kSack && !token.discard);
    h.bench.check(sack, "test setup: no SACK in period 1");
  }

  // FRAME 1
  int reject_period = 0, send_period = 0;
  uint64_t reject_from = 0, reject_to = 0;
  bool kept_zero = false;  // frame 1 starts on a kept count of 0
  bool aborted = false;
  switch (which) {
    case 0:
      reject_period = 2;
      reject_from = p2 + passed;
      reject_to = reject_from + kNotice;
      break;
    case 1:
      // With no cycle to spare the round opens at the room and the fresh 0 is
      // a cycle late for the final sizing. The back-off drew, so the frame
      // misses nothing and keeps the 0 for period 3.
      kept_zero = csma && spare == 0;
      send_period = kept_zero ? 3 : 2;
      break;
    case 2:
    case 3:
    case 4:
      send_period = which == 4 || held ? 3 : 2;
      break;
    case 7:
      kept_zero = true;
      send_period = 3;
      break;
    case 8:
      send_period = 2;
      break;
    case 9:
      send_period = 4;
      break;
    case 10:
      reject_period = 2;
      aborted = abort_at <= -2;
      reject_from = p2 + passed + (aborted ? abort_at : 0);
      reject_to = p2 + passed + kNotice + (aborted ? 0 : abort_at);
      break;
    default:
      reject_period = 2;
      break;
  }
  const size_t records = descs.size();
  if (which == 1 && kept_zero) {
    h.run(p2 + room.end + 10 - h.now());
    check_backoff_state(h, first.prio, 0, 0, 0, "after the region of period 2");
  }
  if (which == 7) {
    h.run(p2 + room.end + 10 - h.now());
    check_backoff_state(h, first.prio, 0, 0, 0, "after the region of period 2");
  }
  h.run_until([&] { return token_of(first.tag) != nullptr; }, p1 + 6 * length - h.now());
  const Token* token = token_of(first.tag);
  h.detail += " frame1 " + (token ? std::string(token->discard ? "rejected in " : "sent in ") + position(token->cycle)
                                  : std::string("not sent"));
  h.bench.check(token != nullptr, "watchdog: frame 1 never left the head (" + cause + "), " + h.detail);
  const Token frame1 = *token;  // the token list grows on
  token = &frame1;
  if (which == 5) {
    h.bench.check(lost == 2 && winner_idle.size() == 2, "test setup: no lost round in period 2");
    reject_from = winner_idle[1];
    reject_to = reject_from + kNotice;
  }
  std::vector<uint64_t> sacks;
  if (which == 6) {
    for (const Token& candidate : h.tokens)
      if (candidate.type == kSack && !candidate.discard) sacks.push_back(candidate.cycle);
    h.bench.check(sacks.size() == 2, "test setup: " + std::to_string(sacks.size()) + " SACKs, expected 2");
    for (uint64_t issued : sacks)
      h.bench.check((issued - p1) % length >= room.begin && (issued - p1) % length < passed,
                    "test setup: SACK issued outside frame 1's room, " + position(issued));
    reject_from = sacks[1] + 1 + 4 * ppdu_samples(h.robo_gi, 0, 0);
    reject_to = sack_busy_end(sacks[1], h.robo_gi) + kNotice;
    idle_at[2] = std::max(idle_at[2], sack_busy_end(sacks[1], h.robo_gi));
  }
  if (reject_period > 0) {
    h.bench.check(token->discard && token->cycle >= reject_from && token->cycle <= reject_to,
                  "frame 1 expected " + std::string(aborted ? "aborted" : "rejected") + " in " +
                      position(reject_from) + " to " + std::to_string((reject_to - p1) % length) + " (" + cause +
                      "), " + h.detail);
  } else {
    const uint64_t sized = period_at(send_period) + room.earliest + (csma && !kept_zero ? 1 : 0);
    h.bench.check(!token->discard && token->cycle == sized + to_start,
                  "frame 1 expected sent in " + position(sized + to_start) + " (" + cause + "), " + h.detail);
  }

  // The abort marks the frame either way, so the harness cannot tell its status
  if (which == 10)
    for (auto& expected : h.expected_status)
      if (expected.tag == first.tag) expected.result = aborted ? kAborted : kRejected;

  // Rooms passed by the harness's own reckoning, with the medium busy and idle
  int misses = 0, open = 0;
  if (which == 0 || which == 6 || which == 8 || (which == 10 && !aborted)) misses = 2;
  if (which == 1 || which == 4 || which == 9 || (late && held) || (which == 10 && aborted)) misses = 1;
  if (which == 5 || which == 7) open = 2;
  if (kept_zero && which == 1) open = 1;
  // An aborted frame's discard may come before its room passes
  for (const Harness::LeftHead& left : h.left_head)
    if (left.tag == first.tag)
      h.bench.check((left.misses == misses || (aborted && left.misses == 2)) && left.open == open,
                    "harness counted " + std::to_string(left.misses) + " rooms passed with the medium busy and " +
                        std::to_string(left.open) + " idle for frame 1, expected " + std::to_string(misses) +
                        " and " + std::to_string(open));

  // FRAME 2
  const bool done = h.run_until([&] { return h.statuses.size() == records; }, p1 + 6 * length - h.now());
  h.run(1000);
  h.bench.check(done, "watchdog: " + std::to_string(h.statuses.size()) + " of " + std::to_string(records) +
                          " records, " + h.detail);
  const Token* behind = token_of(second.tag);
  h.bench.check(behind != nullptr && !behind->discard, "frame 2 not sent, " + h.detail);
  uint64_t ready = token->cycle + settle_cycle(sound, false);
  if (!token->discard) {
    const uint64_t own_end = token->cycle + kShaperLatency + 4 * ppdu_samples(h.robo_gi, token->syms, token->gi);
    ready = own_end + kGapCycles + ifs;
  }
  for (int k = 1; k <= 3; ++k)
    if (idle_at[k] != 0 && period_at(k) <= ready) ready = std::max(ready, idle_at[k] + ifs);
  if (which == 5) ready = std::max(ready, winner_idle[1] + ifs);
  const uint64_t sized = sizing_of(second, p1, ready, false);
  h.detail += " frame2 sent in " + position(behind->cycle) + " expected from " + position(sized + to_start);
  h.bench.check(behind->cycle >= sized + to_start && behind->cycle <= sized + to_start + 64,
                "frame 2 not sent where its rooms put it, " + h.detail);
  h.check_statuses();
  h.check_fc();
}

// Random tables, frames and receive traffic: nothing ever sent in stay-out
void test_random(Harness& h) {
  auto random_table = [&] {
    for (auto& entry : h.access) entry = AccessEntry{};
    uint32_t au = h.bench.uniform(0, 10);
    const int entries = static_cast<int>(h.bench.uniform(1, 16));
    for (int i = 0; i < entries; ++i) {
      AccessEntry& entry = h.access[i];
      entry.valid = !h.bench.chance(0.03);
      entry.kind = static_cast<int>(h.bench.uniform(0, 3));
      if (h.bench.chance(0.4)) entry.kind = kKindCsma;
      entry.link = static_cast<int>(h.bench.uniform(0, 2));
      entry.start = au;
      au += static_cast<uint32_t>(h.bench.uniform(1, 40));
      if (h.bench.chance(0.03)) entry.start = au / 2;  // not increasing: ends the table
    }
  };
  random_table();
  h.relaxed_reject = true;
  h.resp_wait = 30000;
  h.reset();
  h.mains_from(100, 60);
  int tag = 0;
  const uint64_t end = 20 * kLine;
  while (h.now() < end) {
    if (h.to_send.size() < 2 && h.bench.chance(0.5)) {
      Desc desc;
      desc.tag = tag++ & 0xFF;
      desc.type = h.bench.chance(0.1) ? kSound : h.bench.chance(0.1) ? kBeacon : kData;
      desc.pb_size = static_cast<int>(h.bench.uniform(1, 2));
      desc.count = static_cast<int>(h.bench.uniform(1, 8));
      desc.map = static_cast<int>(h.bench.uniform(0, 3));
      desc.prio = static_cast<int>(h.bench.uniform(0, 3));
      desc.resp = h.bench.chance(0.3);
      desc.tdma = h.bench.chance(0.2);
      desc.link = static_cast<int>(h.bench.uniform(0, 2));
      h.to_send.push_back(desc);
    }
    if (h.bench.chance(0.2)) {
      const uint64_t start = h.now() + h.bench.uniform(1000, 200000);
      h.receive(start, static_cast<int>(h.bench.uniform(0, 255)), h.bench.chance(0.5) ? kData : kSound,
                static_cast<int>(h.bench.uniform(0, 6)), 556, h.bench.chance(0.3),
                h.bench.chance(0.5) ? kStation : 3, 0x55, 0x42, 0, h.bench.chance(0.1));
    }
    if (h.bench.chance(0.05)) random_table();
    h.run(h.bench.uniform(20000, 200000));
  }
  size_t sent = 0, discarded = 0, sacks = 0, prs = 0;
  for (const Token& token : h.tokens) {
    if (token.discard)
      ++discarded;
    else if (token.type == kSack)
      ++sacks;
    else
      ++sent;
  }
  for (const auto& command : h.commands) prs += command.second;
  h.bench.check(sent > 3 && discarded > 0 && prs > 3, "random run exercised too little");
  // Every frame that left the queue has its status, in order, apart from the last one
  h.bench.check(h.statuses.size() + 1 >= h.expected_status.size(), "status records missing");
  for (size_t i = 0; i < h.statuses.size(); ++i)
    h.bench.check(h.statuses[i].tag == h.expected_status[i].tag, "status out of order");
  h.detail = "sent=" + std::to_string(sent) + " discarded=" + std::to_string(discarded) +
             " sacks=" + std::to_string(sacks) + " prs=" + std::to_string(prs) +
             " periods=" + std::to_string(h.bp_starts.size());
}

}  // namespace

// fft_guard against the slot timing: high in the last 2,048 cycles of
// priority slot 1 and of every back-off slot and while the count is drawn,
// low everywhere else, and the sizing starts in the cycle after it falls
void test_fft_guard(Harness& h) {
  constexpr uint64_t kGuard = 2048;
  constexpr uint64_t kGap = 16;  // a PRS command comes after 16 cycles of afe_rx_en low
  const uint64_t line = 1000000;
  h.access[0] = {true, kKindCsma, 0, 1};
  h.line_cfg = line;
  h.reset();
  h.mains_from(100, 20, line);

  std::vector<std::pair<uint64_t, uint64_t>> seen;  // first and last cycle high
  std::vector<uint64_t> listen_ends;                // prs_slot falls
  bool high = false;
  bool listening = false;
  auto watch_until = [&](const std::function<bool()>& done, uint64_t limit) {
    for (uint64_t i = 0; i < limit && !done(); ++i) {
      const bool guard = h.dut.fft_guard;
      if (guard && !high) seen.push_back({h.now(), 0});
      if (!guard && high) seen.back().second = h.now() - 1;
      high = guard;
      if (listening && !h.dut.prs_slot) listen_ends.push_back(h.now());
      listening = h.dut.prs_slot;
      h.step();
    }
    return done();
  };

  // Four frames queued at a period start, one of each priority, so that a
  // listening and a sending slot 1 both end a round
  h.bench.check(watch_until([&] { return h.bp_starts.size() == 1; }, 2 * line), "no beacon period");
  const int prios[] = {2, 3, 0, 1};
  const int rounds = 4;
  for (int round = 0; round < rounds; ++round) {
    Desc desc;
    desc.tag = 0x70 + round;
    desc.prio = prios[round];
    h.to_send.push_back(desc);
  }
  h.bench.check(watch_until([&] { return h.statuses.size() == rounds; }, 2 * line - 100000), "frames not sent");
  h.bench.check(h.bp_starts.size() == 1, "rounds ran into the next beacon period");
  h.bench.check(!high, "fft_guard high after the last frame");

  // Back-off starts where slot 1 ends: the fall of prs_slot for a station
  // that listens in slot 1, and one slot after the start of its slot-1 PRS
  // for one that sends there
  std::vector<std::pair<uint64_t, uint64_t>> expected;
  std::vector<uint64_t> sizings;
  Lfsr lfsr;
  uint64_t round_from = 0;
  int round = 0;
  for (const auto& command : h.commands) {
    if (command.second != 0) continue;
    h.bench.check(round < rounds, "more PPDUs than frames");
    uint64_t backoff_start = 0;
    uint64_t first_prs = 0, last_prs = 0;
    for (const auto& prs : h.commands)
      if (prs.second == 1 && prs.first > round_from && prs.first < command.first) {
        if (first_prs == 0) first_prs = prs.first;
        last_prs = prs.first;
      }
    const int prio = prios[round];
    if (prs_sends(prio, 1)) {
      h.bench.check(last_prs != 0, "no slot-1 PRS in round " + std::to_string(round));
      backoff_start = last_prs - kGap + kSlotCycles;
    } else {
      for (uint64_t end : listen_ends)
        if (end > round_from && end < command.first) backoff_start = end;
      h.bench.check(backoff_start != 0, "no listening slot 1 in round " + std::to_string(round));
      if (prs_sends(prio, 0))
        h.bench.check(first_prs - kGap + 2 * kSlotCycles == backoff_start,
                      "round " + std::to_string(round) + ": slot 1 ends " +
                          std::to_string(int64_t(backoff_start - first_prs)) + " cycles after the slot-0 PRS");
    }
    int attempts = 0;
    int count = 0;
    const int window = default_window(prio, 0);
    int mask = 0;
    while (mask < window) mask = mask * 2 + 1;
    do {
      ++attempts;
      count = lfsr.step() & 0xFF & mask;
    } while (count > window);
    const uint64_t counted = backoff_start + attempts;
    expected.push_back({backoff_start - kGuard, counted - 1});
    for (int slot = 1; slot <= count; ++slot)
      expected.push_back({counted + slot * kSlotCycles - kGuard, counted + slot * kSlotCycles - 1});
    sizings.push_back(counted + count * kSlotCycles);
    round_from = command.first;
    ++round;
  }
  h.bench.check(round == rounds, "found " + std::to_string(round) + " rounds");

  for (size_t i = 0; i < std::max(seen.size(), expected.size()); ++i) {
    const std::string got = i < seen.size() ? std::to_string(seen[i].first) + ".." + std::to_string(seen[i].second)
                                            : "none";
    const std::string want = i < expected.size()
                                 ? std::to_string(expected[i].first) + ".." + std::to_string(expected[i].second)
                                 : "none";
    h.bench.check(got == want, "fft_guard interval " + std::to_string(i) + " is " + got + ", expected " + want);
  }
  h.bench.check(h.final_size_cycles.size() == static_cast<size_t>(rounds), "final sizings missing");
  for (int r = 0; r < rounds; ++r)
    h.bench.check(h.final_size_cycles[r] == sizings[r], "round " + std::to_string(r) + " sized at " +
                                                            std::to_string(h.final_size_cycles[r]) + ", expected " +
                                                            std::to_string(sizings[r]));
  h.check_statuses();
  h.detail = "intervals=" + std::to_string(seen.size());
}

// A back-off that reaches a period boundary ends there. A CSMA region fills the
// whole period, and a priority-3 round opens about 60,000 cycles before the
// period ends with a count of at least 8, so its back-off runs into the cycle
// between two periods. The engine must leave back-off there and probe the
// frame again at the start of the next period.
void test_backoff_boundary(Harness& h) {
  const uint64_t line = 100000;
  const uint64_t length = 2 * line;
  h.line_cfg = static_cast<uint32_t>(line);
  h.access[0] = {true, kKindCsma, 0, 0};
  h.maps[1] = {2176, 0, 0, 2};
  h.backoff[3 * 4 + 0] = 255 | default_deferral(0) << 8;
  uint16_t seed = 1;
  for (;; ++seed) {
    Lfsr lfsr;
    lfsr.state = seed;
    if (lfsr.draw(255) >= 8) break;
  }
  h.lfsr_seed = seed;
  h.reset();
  h.bench.check(h.run_until([&] { return h.bp_valid; }, 2 * line), "no beacon period");
  const uint64_t period = h.bp_starts.front();
  h.bench.check(h.bp_lengths.front() == length, "first period lasts " + std::to_string(h.bp_lengths.front()));

  Desc desc;
  desc.tag = 1;
  desc.map = 1;
  desc.prio = 3;
  h.run(period + length - 2 * kSlotCycles - 60000 - h.now());
  h.to_send.push_back(desc);

  // State in the last cycle of the period and the first cycles of the next
  h.bench.check(h.run_until([&] { return h.now() + 1 == period + length; }, length), "test setup: period end");
  const int last_state = h.dut.engine_state;
  h.bench.check(h.tokens.empty() && last_state == kStateBackoff,
                "test setup: not in back-off in the last cycle of the period, state " + std::to_string(last_state));
  std::vector<int> states;
  for (int i = 0; i < 4; ++i) {
    h.run(1);
    states.push_back(h.dut.engine_state);
  }
  h.bench.check(h.bp_starts.size() == 2 && h.bp_starts[1] == period + length, "test setup: second period start");
  h.detail = "seed=" + std::to_string(seed) + " states from cycle 0 of the next period:";
  for (int state : states) h.detail += " " + std::to_string(state);
  h.bench.check(states[1] != kStateBackoff && states[2] != kStateBackoff,
                "back-off runs on past the period boundary, " + h.detail);
  bool probed = false;
  for (uint64_t cycle : h.size_start_cycles) probed = probed || cycle == period + length + 1;
  h.bench.check(probed, "frame not probed at the start of the next period, " + h.detail);
}

// A count that reaches 0 as the CSMA region ends is kept, and the frame is not
// sized in the TDMA region that follows. A first frame measures the cycles
// from its queueing to its round. The second frame's round is then placed so
// that its back-off count of 7 reaches 0 in the first cycle of the TDMA region.
void test_backoff_region_end(Harness& h) {
  const uint64_t line = 200000;
  const uint64_t length = 2 * line;
  const uint64_t tdma_au = 60;
  h.line_cfg = static_cast<uint32_t>(line);
  h.access[0] = {true, kKindCsma, 0, 0};
  h.access[1] = {true, kKindTdma, 9, static_cast<uint32_t>(tdma_au)};
  h.access[2] = {true, kKindStayOut, 0, static_cast<uint32_t>(tdma_au + 20)};
  h.maps[1] = {2176, 0, 0, 2};
  h.backoff[2 * 4 + 0] = 0 | default_deferral(0) << 8;
  h.backoff[3 * 4 + 0] = 7 | default_deferral(0) << 8;
  uint16_t seed = 1;
  for (;; ++seed) {
    Lfsr lfsr;
    lfsr.state = seed;
    lfsr.draw(0);
    if (lfsr.draw(7) == 7) break;
  }
  h.lfsr_seed = seed;
  h.reset();
  h.bench.check(h.run_until([&] { return h.bp_valid; }, 2 * line), "no beacon period");
  const uint64_t period = h.bp_starts.front();

  // Cycles from queueing to the round, from a freshly drawn 0
  Desc first;
  first.tag = 1;
  first.map = 1;
  first.prio = 2;
  h.run(period + 100000 - h.now());
  const uint64_t queued = h.now();
  h.to_send.push_back(first);
  h.bench.check(h.run_until([&] { return h.statuses.size() == 1; }, length), "frame 1 status missing");
  h.bench.check(!h.final_size_cycles.empty(), "test setup: frame 1 not sized");
  const uint64_t lead = h.final_size_cycles.back() - 2 * kSlotCycles - 2 - queued;

  // The count of 7 reaches 0 in the first cycle of the TDMA region
  const uint64_t tdma_first = period + length + tdma_au * kAuCycles;
  Desc second = first;
  second.tag = 2;
  second.prio = 3;
  h.run(tdma_first - 9 * kSlotCycles - 2 - lead - h.now());
  h.to_send.push_back(second);
  const size_t sized_before = h.final_size_cycles.size();
  h.bench.check(h.run_until([&] { return h.now() > tdma_first + 100; }, length), "test setup: TDMA region");
  h.detail = "seed=" + std::to_string(seed) + " lead=" + std::to_string(lead) + " sizings from the TDMA region start:";
  bool in_tdma = false;
  for (size_t i = sized_before; i < h.final_size_cycles.size(); ++i) {
    const int64_t at = static_cast<int64_t>(h.final_size_cycles[i]) - static_cast<int64_t>(tdma_first);
    h.detail += " " + std::to_string(at);
    in_tdma = in_tdma || at >= 0;
  }
  const bool held = (h.dut.backoff_held >> 3) & 1;
  const int count = int((h.dut.backoff_count >> 24) & 255);
  h.bench.check(h.tokens.size() == 1 && held && count == 0, "test setup: frame 2 sent or no count of 0 kept, " + h.detail);
  h.bench.check(!in_tdma, "CSMA frame sized in a TDMA region at the end of its back-off, " + h.detail);
}

int main(int argc, char** argv) {
  Harness h(argc, argv, 400000000);
  h.trace_state = h.bench.plusarg("trace", 0) != 0;
  const int mode = static_cast<int>(h.bench.plusarg("mode", 0));
  switch (mode) {
    case 0: test_basic(h); break;
    case 1: test_region_end(h); break;
    case 2: test_line_shift(h, true); break;
    case 3: test_line_shift(h, false); break;
    case 4: test_line_lost(h); break;
    case 5: test_oversize(h); break;
    case 6: test_abort(h); break;
    case 7: test_priority(h); break;
    case 8: test_backoff(h); break;
    case 9: test_tdma_beacon(h); break;
    case 10: test_sack(h); break;
    case 11: test_reset(h); break;
    case 12: test_random(h); break;
    case 13: test_region_map(h); break;
    case 14: test_preamble(h); break;
    case 15: test_sound(h); break;
    case 16: test_refused(h); break;
    case 17: test_sack_owed(h); break;
    case 18: test_abort_backoff(h); break;
    case 19: test_line_phase_step(h, true); break;
    case 20: test_line_phase_step(h, false); break;
    case 21: test_lost_after_sack(h); break;
    case 22:
      switch (h.bench.plusarg("case", 0)) {
        case 0: test_sack_status_held(h); break;
        case 1: test_sack_bits_stalled(h); break;
        default: test_sack_at_sizing(h); break;
      }
      break;
    case 23: test_sack_response_wait(h); break;
    case 26: test_region_map_fit(h); break;
    case 27: test_fft_guard(h); break;
    case 24: test_line_reset(h); break;
    case 25: test_lfsr_load(h); break;
    case 28: test_start_need(h); break;
    case 29: test_try_random(h); break;
    case 30: test_try_room(h); break;
    case 31: test_try_disturb(h); break;
    case 32: test_backoff_boundary(h); break;
    case 33: test_backoff_region_end(h); break;
    case 34: test_try_miss(h); break;
    default: h.bench.fail("unknown mode");
  }
  h.bench.pass("mode=" + std::to_string(mode) + (h.detail.empty() ? "" : " " + h.detail));
}
