#pragma once

// Reference of the channel-access rules, written from the access, frame and
// coding chapters: sizing, air time, region schedule and the back-off draw.

#include <algorithm>
#include <cstdint>
#include <vector>

namespace cae_ref {

constexpr int kKindBeacon = 0;
constexpr int kKindCsma = 1;
constexpr int kKindTdma = 2;
constexpr int kKindStayOut = 3;

constexpr uint64_t kAuCycles = 4096;
constexpr uint64_t kSlotCycles = 14336;
constexpr uint64_t kPreambleSamples = 5120;
constexpr uint64_t kTailSamples = 248;
constexpr uint64_t kPrsSamples = 2808;

// Coded bits of one PB with its ROBO copies (coding chapter, "Coded block")
inline uint64_t coded_bits(int pb_size, int rate, int robo) {
  if (robo == 1) return 5 * 2176;
  if (robo == 2) return 4 * 8320;
  if (robo == 3) return 2 * 8320;
  static const uint64_t l136[3] = {2176, 1428, 1224};
  static const uint64_t l520[3] = {8320, 5460, 4680};
  return pb_size == 1 ? l136[rate] : l520[rate];
}

// Least S with S * B >= n * C (frame chapter, "Frame length")
inline uint64_t symbol_count(uint64_t pbs, uint64_t coded, uint64_t bits_per_symbol) {
  if (pbs == 0) return 0;
  if (bits_per_symbol == 0) return UINT64_MAX;
  return (pbs * coded + bits_per_symbol - 1) / bits_per_symbol;
}

inline uint64_t ppdu_samples(uint64_t fc_gi, uint64_t symbols, uint64_t gi) {
  return kPreambleSamples + 4096 + fc_gi + symbols * (4096 + gi) + kTailSamples;
}

// Checked air time in cycles, with RIFS and the SACK when a response is expected
inline uint64_t air_cycles(uint64_t fc_gi, uint64_t symbols, uint64_t gi, bool resp, uint64_t rifs) {
  uint64_t cycles = 4 * ppdu_samples(fc_gi, symbols, gi);
  if (resp) cycles += rifs + 4 * ppdu_samples(fc_gi, 0, 0);
  return cycles;
}

// Virtual carrier sense of a received FC (access chapter, "Carrier sense"):
// the cycle after the last busy one, for a frame-info token in cycle token
inline uint64_t virtual_sense_end(uint64_t token, uint64_t fc_gi, uint64_t symbols, uint64_t gi, bool resp,
                                  uint64_t rifs) {
  uint64_t cycles = 4 * (symbols * (4096 + gi) + kTailSamples);
  if (resp) cycles += rifs + 4 * ppdu_samples(fc_gi, 0, 0);
  return token + 1 + cycles;
}

// An owed SACK is issued RIFS and the switch gap after the received frame's
// last sample, in any contention state, and is dropped when it cannot start
// within 4,096 cycles of that time (access chapter, "Automatic SACK")
constexpr uint64_t kGapCycles = 16;
constexpr uint64_t kSackLate = 4096;

inline uint64_t sack_earliest(uint64_t last_sample_end, uint64_t rifs) {
  return last_sample_end + rifs + kGapCycles;
}

inline uint64_t sack_latest(uint64_t last_sample_end, uint64_t rifs) {
  return last_sample_end + rifs + kGapCycles + kSackLate;
}

// Busy time of the engine's own SACK issued in cycle issue: the window and
// the receive-off gap after it
inline uint64_t sack_busy_end(uint64_t issue, uint64_t fc_gi) {
  return issue + 1 + 4 * ppdu_samples(fc_gi, 0, 0) + 2 * kGapCycles;
}

struct AccessEntry {
  bool valid = false;
  int kind = kKindStayOut;
  int link = 0;
  uint32_t start = 0;  // allocation units
};

struct Segment {
  uint64_t begin = 0;  // first cycle in the period
  uint64_t end = 0;    // first cycle after it
  int kind = kKindStayOut;
  int link = 0;
  int index = -1;  // table entry, -1 before the first region
};

// Region schedule of one period of the given length. Entries count in index
// order up to the first invalid one or the first start that does not
// increase. Cycle 0 is outside every region.
inline std::vector<Segment> schedule(const std::vector<AccessEntry>& table, uint64_t length) {
  std::vector<const AccessEntry*> used;
  std::vector<int> index;
  for (size_t i = 0; i < table.size(); ++i) {
    if (!table[i].valid) break;
    if (!used.empty() && table[i].start <= used.back()->start) break;
    used.push_back(&table[i]);
    index.push_back(static_cast<int>(i));
  }
  std::vector<Segment> segments;
  uint64_t cursor = 0;
  for (size_t k = 0; k < used.size(); ++k) {
    uint64_t begin = std::max<uint64_t>(used[k]->start * kAuCycles, 1);
    if (begin >= length) break;
    if (begin > cursor) segments.push_back({cursor, begin, kKindStayOut, 0, -1});
    uint64_t end = length;
    if (k + 1 < used.size() && used[k + 1]->start * kAuCycles < length) end = used[k + 1]->start * kAuCycles;
    segments.push_back({begin, end, used[k]->kind, used[k]->link, index[k]});
    cursor = end;
  }
  if (cursor < length) segments.push_back({cursor, length, kKindStayOut, 0, -1});
  return segments;
}

inline const Segment* segment_at(const std::vector<Segment>& segments, uint64_t pos) {
  for (const Segment& segment : segments)
    if (pos >= segment.begin && pos < segment.end) return &segment;
  return nullptr;
}

// Longest region of a kind (and link, for TDMA) in one period
inline uint64_t longest(const std::vector<Segment>& segments, int kind, int link) {
  uint64_t best = 0;
  for (const Segment& segment : segments) {
    if (segment.index < 0 || segment.kind != kind) continue;
    if (kind == kKindTdma && segment.link != link) continue;
    best = std::max(best, segment.end - segment.begin);
  }
  return best;
}

// Start need (access chapter, "Sizing"): a frame starts in a region only when
// its checked air time and the start need fit between the earliest cycle it
// can use and the region end. That cycle is the region's first, no earlier
// than the settle cycle of the period, and for a CSMA frame the contention
// lead after it.
constexpr uint64_t kStartNeed = 45;
constexpr uint64_t kSoundStartNeed = 37;
constexpr uint64_t kContendLead = 2 * kSlotCycles + 1;
constexpr uint64_t kSettle = 29;
constexpr uint64_t kSoundSettle = 21;
constexpr uint64_t kWalkSettle = 226;
constexpr uint64_t kSoundWalkSettle = 162;

inline uint64_t start_need(bool sound) { return sound ? kSoundStartNeed : kStartNeed; }

inline uint64_t contend_lead(int kind) { return kind == kKindCsma ? kContendLead : 0; }

inline uint64_t settle_cycle(bool sound, bool walk) {
  if (walk) return sound ? kSoundWalkSettle : kWalkSettle;
  return sound ? kSoundSettle : kSettle;
}

// Longest stretch from the earliest start cycle to the end of a region of a
// kind (and link, for TDMA) in one period
inline uint64_t longest_usable(const std::vector<Segment>& segments, int kind, int link, uint64_t settle) {
  uint64_t best = 0;
  for (const Segment& segment : segments) {
    if (segment.index < 0 || segment.kind != kind) continue;
    if (kind == kKindTdma && segment.link != link) continue;
    const uint64_t from = std::max(segment.begin, settle) + contend_lead(kind);
    if (segment.end > from) best = std::max(best, segment.end - from);
  }
  return best;
}

struct Overlap {
  uint64_t begin = 0;  // first cycle in the period
  uint64_t end = 0;    // first cycle after it
  int region = -1;     // access table entry
  int entry = -1;      // tone-map entry
};

// Every non-empty overlap of a region of a kind (and link, for TDMA) with a
// tone-map region, over both line cycles of one period. The line cycles start
// at 0 and at length / 2, and each has its own tone-map schedule. Entry kind
// and link are unused in the tone-map table, whose `link` holds the map.
inline std::vector<Overlap> region_overlaps(const std::vector<Segment>& access, const std::vector<AccessEntry>& tone,
                                            uint64_t length, int kind, int link) {
  std::vector<Overlap> overlaps;
  const uint64_t half = length / 2;
  const uint64_t bases[2] = {0, half};
  const uint64_t lines[2] = {half, length - half};
  for (int cycle = 0; cycle < 2; ++cycle) {
    for (const Segment& piece : schedule(tone, lines[cycle])) {
      if (piece.index < 0) continue;
      for (const Segment& region : access) {
        if (region.index < 0 || region.kind != kind) continue;
        if (kind == kKindTdma && region.link != link) continue;
        Overlap overlap;
        overlap.begin = std::max(bases[cycle] + piece.begin, region.begin);
        overlap.end = std::min(bases[cycle] + piece.end, region.end);
        overlap.region = region.index;
        overlap.entry = piece.index;
        if (overlap.end > overlap.begin) overlaps.push_back(overlap);
      }
    }
  }
  return overlaps;
}

// Longest overlap of each tone-map entry with a region. With usable set, the
// overlap takes the place of the region in the room rule: it is counted from
// the earliest cycle after the later of the two starts, no earlier than the
// settle cycle, with a CSMA frame's contention lead inside it.
inline std::vector<uint64_t> longest_overlaps(const std::vector<Segment>& access,
                                              const std::vector<AccessEntry>& tone, uint64_t length, int kind,
                                              int link, uint64_t settle = 0, bool usable = false) {
  std::vector<uint64_t> best(tone.size(), 0);
  for (const Overlap& overlap : region_overlaps(access, tone, length, kind, link)) {
    const uint64_t from = usable ? std::max(overlap.begin, settle) + contend_lead(kind) : overlap.begin;
    if (overlap.end > from) best[overlap.entry] = std::max(best[overlap.entry], overlap.end - from);
  }
  return best;
}

// ROOM IN ONE PERIOD
// Every region (or overlap, for a region-map frame) a frame could use, in time
// order, with the spare left once its checked air time and start need are
// taken from the stretch between its earliest cycle and its end. A region has
// room when the spare is not negative.
constexpr uint64_t kNeverTried = UINT64_MAX;

struct Room {
  uint64_t begin = 0;     // first cycle of the region or overlap in the period
  uint64_t earliest = 0;  // earliest cycle of a final sizing
  uint64_t end = 0;       // first cycle after it
  int region = -1;        // access table entry
  int entry = -1;         // tone-map entry, -1 for a fixed-map frame
  int64_t spare = 0;
};

inline int64_t room_spare(uint64_t earliest, uint64_t end, uint64_t checked, uint64_t need) {
  if (checked == kNeverTried) return INT64_MIN;
  return static_cast<int64_t>(end) - static_cast<int64_t>(earliest) - static_cast<int64_t>(checked + need);
}

// Fixed-map frame: one checked air time for every region
inline std::vector<Room> fixed_rooms(const std::vector<Segment>& access, int kind, int link, uint64_t settle,
                                     uint64_t checked, uint64_t need) {
  std::vector<Room> rooms;
  for (const Segment& region : access) {
    if (region.index < 0 || region.kind != kind) continue;
    if (kind == kKindTdma && region.link != link) continue;
    Room room;
    room.begin = region.begin;
    room.earliest = std::max(region.begin, settle) + contend_lead(kind);
    room.end = region.end;
    room.region = region.index;
    room.spare = room.earliest < room.end ? room_spare(room.earliest, room.end, checked, need) : INT64_MIN;
    rooms.push_back(room);
  }
  return rooms;
}

// Region-map frame: the checked air time on each tone-map entry's map
// (kNeverTried where the symbol count exceeds 4,095), over both line cycles
inline std::vector<Room> overlap_rooms(const std::vector<Segment>& access, const std::vector<AccessEntry>& tone,
                                       uint64_t length, int kind, int link, uint64_t settle,
                                       const std::vector<uint64_t>& checked, uint64_t need) {
  std::vector<Room> rooms;
  for (const Overlap& overlap : region_overlaps(access, tone, length, kind, link)) {
    Room room;
    room.begin = overlap.begin;
    room.end = overlap.end;
    room.earliest = std::max(room.begin, settle) + contend_lead(kind);
    room.region = overlap.region;
    room.entry = overlap.entry;
    room.spare = room.earliest < room.end ? room_spare(room.earliest, room.end, checked[overlap.entry], need)
                                          : INT64_MIN;
    rooms.push_back(room);
  }
  std::sort(rooms.begin(), rooms.end(), [](const Room& a, const Room& b) { return a.begin < b.begin; });
  return rooms;
}

// Where a frame queued before a period starts is sent, with the medium idle:
// the first room with no negative spare, in that period or the next. A CSMA
// frame draws its count of 0 afresh in its first round, which takes one
// cycle more, so a spare of 0 there sends it to the next room that has room.
// Returns the room and sets `period` to 0 or 1, or returns nullptr when no
// room has room and the frame is rejected.
inline const Room* first_start(const std::vector<Room>& rooms, int kind, int& period) {
  std::vector<size_t> usable;
  for (size_t i = 0; i < rooms.size(); ++i)
    if (rooms[i].spare >= 0) usable.push_back(i);
  period = 0;
  if (usable.empty()) return nullptr;
  if (kind != kKindCsma || rooms[usable[0]].spare > 0) return &rooms[usable[0]];
  if (usable.size() > 1) return &rooms[usable[1]];
  period = 1;
  return &rooms[usable[0]];
}

// Back-off draw: a 16-bit Galois LFSR, x^16 + x^14 + x^13 + x^11 + 1, steps
// once per attempt. The low byte is masked to the window's width and redrawn
// while it exceeds the window.
struct Lfsr {
  uint16_t state = 0xACE1;
  uint16_t step() {
    const bool out = state & 1;
    state >>= 1;
    if (out) state ^= 0xB400;
    return state;
  }
  int draw(int window) {
    int mask = 0;
    while (mask < window) mask = mask * 2 + 1;
    for (;;) {
      const int candidate = step() & 0xFF & mask;
      if (candidate <= window) return candidate;
    }
  }
};

// Reset defaults of BACKOFF (interface document, "Back-off defaults")
inline int default_window(int priority, int level) {
  static const int low[4] = {7, 15, 31, 63};
  static const int high[4] = {7, 15, 15, 31};
  return priority < 2 ? low[level] : high[level];
}

inline int default_deferral(int level) {
  static const int limit[4] = {0, 1, 3, 15};
  return limit[level];
}

// Priority table (access chapter): does priority p send a PRS in slot s
inline bool prs_sends(int priority, int slot) {
  static const bool table[4][2] = {{false, false}, {false, true}, {true, false}, {true, true}};
  return table[priority][slot];
}

// LINE TIMER
// An interval lies within 1/8 of a reference period
inline bool line_within(int64_t interval, int64_t reference) {
  return interval >= reference - (reference >> 3) && interval <= reference + (reference >> 3);
}

// Line period in force in cycle `last`, from the crossings taken before it.
// A gap longer than the loss limit is a free-run, and the crossing that ends
// it measures nothing.
inline int64_t line_period(const std::vector<uint64_t>& taken, uint64_t last, int64_t line_cfg) {
  int64_t period = line_cfg;
  int64_t previous = -1;
  for (size_t j = 1; j < taken.size() && taken[j] < last; ++j) {
    const int64_t interval = static_cast<int64_t>(taken[j] - taken[j - 1]);
    if (interval > period + (period >> 2) + 2) {
      previous = -1;
      continue;
    }
    if (line_within(interval, period) || (previous >= 0 && line_within(interval, previous))) period = interval;
    previous = interval;
  }
  return period;
}

}  // namespace cae_ref
