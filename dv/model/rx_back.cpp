#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "nks_model_rx.h"

namespace nks::rx {

namespace {

// CHECKSUMS

uint32_t checksum(const Bits &bits, size_t count, int width, uint32_t polynomial) {
  uint32_t mask = width == 32 ? 0xffffffffu : (1u << width) - 1;
  uint32_t reg = mask;
  for (size_t k = 0; k < count; ++k) {
    uint32_t feedback = ((reg >> (width - 1)) ^ bits[k]) & 1;
    reg = (reg << 1) & mask;
    if (feedback) reg ^= polynomial & mask;
  }
  return ~reg & mask;
}

bool checksum_matches(const Bits &bits, size_t count, int width, uint32_t polynomial) {
  if (bits.size() < count + width) return false;
  uint32_t c = checksum(bits, count, width, polynomial);
  for (int m = 0; m < width; ++m) {
    if (bits[count + m] != ((c >> (width - 1 - m)) & 1)) return false;
  }
  return true;
}

uint32_t field(const Bits &bits, int first, int width) {
  uint32_t value = 0;
  for (int k = 0; k < width; ++k) value |= uint32_t(bits[first + k] & 1) << k;
  return value;
}

std::vector<uint32_t> pack_words(const Bits &bits, size_t count) {
  std::vector<uint32_t> words((count + 31) / 32, 0);
  for (size_t k = 0; k < count; ++k) words[k / 32] |= uint32_t(bits[k] & 1) << (k % 32);
  return words;
}

}  // namespace

Bits descramble(const Bits &bits) {
  uint32_t reg = 0x3ff;  // r[1] in bit 0
  Bits out(bits.size());
  for (size_t k = 0; k < bits.size(); ++k) {
    uint32_t f = ((reg >> 9) ^ (reg >> 2)) & 1;
    out[k] = bits[k] ^ f;
    reg = ((reg << 1) | f) & 0x3ff;
  }
  return out;
}

bool stream_passes(const Bits &decisions, bool is_fc) {
  if (is_fc) return decisions.size() == 128 && checksum_matches(decisions, 104, 24, 0x800063);
  if (decisions.size() != 1088 && decisions.size() != 4160) return false;
  return checksum_matches(descramble(decisions), decisions.size() - 32, 32, 0x04c11db7);
}

std::vector<uint32_t> body_words(const Bits &decisions) {
  return pack_words(descramble(decisions), decisions.size() - 32);
}

uint32_t status_word(int frame_id, int pb_idx, PbResult result, int iterations, int mean_llr) {
  return uint32_t(frame_id & 0xff) | uint32_t(pb_idx & 0x1f) << 8 | uint32_t(result) << 13 |
         uint32_t(iterations & 0x1f) << 15 | uint32_t(mean_llr & 0xff) << 20;
}

// BACK END

BackEnd::BackEnd(const RxConfig &config) : config_(config) {}

int BackEnd::free_slots() const { return config_.body_buffer_pbs - int(slots_.size()); }

BackEnd::FcOutcome BackEnd::fc_done(int frame_id, const Bits &decisions, const MapInfo &map,
                                    int rx_iter_limit) {
  FcOutcome out;
  FrameInfo &info = out.info;
  info.frame_id = frame_id;
  bool passed = stream_passes(decisions, true);
  if (!passed) {
    info.fc_fail = true;
    out.record.push_back(1);
    return out;
  }

  info.frame_type = int(field(decisions, 0, 2));
  int size_field = int(field(decisions, 2, 2));
  int rate_field = int(field(decisions, 4, 2));
  info.robo = Robo(field(decisions, 6, 2));
  info.tone_map = int(field(decisions, 8, 4));
  info.pb_count = int(field(decisions, 12, 6));
  info.sym_count = int(field(decisions, 18, 12));
  info.gi = int(field(decisions, 30, 13));
  info.resp_req = field(decisions, 43, 1);
  info.band = int(field(decisions, 44, 1));
  info.map_slot = map.slot;
  info.used_carriers = map.used_carriers;
  info.iter_limit = rx_iter_limit & 0x1f;
  if (info.robo == Robo::off) {
    info.pb_size = PbSize(size_field);
    info.rate = CodeRate(rate_field & 3);
    info.bits_per_sym = map.bits_per_sym;
  } else {
    info.pb_size = info.robo == Robo::mini ? PbSize::small : PbSize::large;
    info.rate = CodeRate::half;
    info.bits_per_sym = 2 * map.used_carriers;
  }
  bool carries_pbs = info.frame_type == 0 || info.frame_type == 3;
  if (!carries_pbs) info.bits_per_sym = 0;

  // Undecodable fields are judged on the raw FC bits.
  info.fields_bad = carries_pbs && (((size_field == 0 || size_field == 3) && info.pb_count > 0) ||
                                    rate_field == 3 || info.pb_count > kMaxPbCount);
  bool admitted = false;
  if (info.fields_bad) {
    info.refused = true;
  } else if (info.pb_count == 0 || !carries_pbs) {
    admitted = true;
  } else if (occupancy() + reserved_ + info.pb_count <= config_.status_fifo_depth) {
    admitted = true;
    reserved_ += info.pb_count;
    tags_[frame_id & 3] = int(field(decisions, 48, 8));
  } else {
    info.refused = true;
    out.missed = true;
  }

  out.record.push_back(1u | 1u << 4 | uint32_t(admitted) << 5 | uint32_t(out.missed) << 6);
  std::vector<uint32_t> fields = pack_words(decisions, 104);
  out.record.insert(out.record.end(), fields.begin(), fields.end());
  return out;
}

bool BackEnd::pb_stream(int frame_id, int pb_idx, const Bits &decisions) {
  bool pass = stream_passes(decisions, false);
  auto owner = std::find_if(slots_.begin(), slots_.end(), [&](const Slot &slot) {
    return !slot.done && slot.frame_id == frame_id && slot.pb_idx == pb_idx;
  });
  if (owner == slots_.end()) {
    if (free_slots() == 0) return pass;
    slots_.push_back({next_id_++, frame_id, pb_idx, false, pass, {}});
    owner = slots_.end() - 1;
  }
  owner->body = body_words(decisions);
  owner->passed = pass;
  return pass;
}

BackEnd::Record BackEnd::pb_done(int frame_id, int pb_idx, bool short_pb, int iterations,
                                 int mean_llr) {
  Record record;
  auto owner = std::find_if(slots_.begin(), slots_.end(), [&](const Slot &slot) {
    return !slot.done && slot.frame_id == frame_id && slot.pb_idx == pb_idx;
  });
  int id = -1;
  int tag = tags_[frame_id & 3];
  if (short_pb) {
    record.status = status_word(tag, pb_idx, PbResult::short_pb, 0, 0);
  } else if (owner == slots_.end()) {
    record.status = status_word(tag, pb_idx, PbResult::dropped, 0, mean_llr);
  } else {
    owner->done = true;
    id = owner->id;
    record.body = owner->body;
    record.status = status_word(tag, pb_idx, owner->passed ? PbResult::pass : PbResult::fail,
                                iterations, mean_llr);
  }
  if (reserved_ > 0) --reserved_;
  fifo_.push_back(record);
  fifo_slots_.push_back(id);
  return record;
}

void BackEnd::host_took() {
  if (fifo_.empty()) {
    std::fprintf(stderr, "nks model: BackEnd::host_took with no record\n");
    std::abort();
  }
  int id = fifo_slots_.front();
  fifo_.pop_front();
  fifo_slots_.pop_front();
  slots_.erase(std::remove_if(slots_.begin(), slots_.end(), [id](const Slot &s) { return s.id == id; }),
               slots_.end());
}

}  // namespace nks::rx
