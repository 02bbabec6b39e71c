#include "boundary.h"

#include <algorithm>
#include <cstdio>

namespace nks::top {

namespace {

constexpr int kKindPreamble = 0;
constexpr int kKindFc = 1;
constexpr int kKindPayload = 2;
constexpr int kKindSound = 3;
constexpr int kKindPrs = 4;

chest::SymKind model_kind(int kind) {
  switch (kind) {
    case kKindPreamble: return chest::SymKind::preamble;
    case kKindFc: return chest::SymKind::fc;
    case kKindPayload: return chest::SymKind::payload;
    case kKindSound: return chest::SymKind::sound;
    default: return chest::SymKind::prs;
  }
}

const char *kind_name(int kind) {
  static const char *names[] = {"preamble", "FC", "payload", "sound", "PRS"};
  return kind >= 0 && kind <= kKindPrs ? names[kind] : "unknown";
}

std::string symbol_name(const SymFields &sym) {
  return std::string("frame ") + std::to_string(sym.frame_id) + " " + kind_name(sym.kind) + " symbol " +
         std::to_string(sym.sym_idx);
}

std::string block_name(int frame_id, int pb_idx, bool is_fc) {
  return "frame " + std::to_string(frame_id) + (is_fc ? " FC block" : " PB " + std::to_string(pb_idx));
}

std::string cint_text(Cint value) {
  return "(" + std::to_string(value.re) + ", " + std::to_string(value.im) + ")";
}

std::string row_text(const rx::RowBeat &row) {
  std::string text = std::string(row.parity ? "parity" : "info") + " row " + std::to_string(row.row) + " PB " +
                     std::to_string(row.pb_idx) + (row.is_fc ? " FC" : "") + (row.fail ? " fail" : "") +
                     (row.accumulate ? " acc" : "") + (row.last ? " last" : "") + (row.pb_last ? " pb_last" : "") +
                     " LLRs";
  for (int32_t llr : row.llr) text += " " + std::to_string(llr);
  return text;
}

bool same_row(const rx::RowBeat &a, const rx::RowBeat &b) {
  return a.pb_idx == b.pb_idx && a.is_fc == b.is_fc && a.pb_last == b.pb_last && a.fail == b.fail &&
         a.parity == b.parity && a.row == b.row && a.accumulate == b.accumulate && a.last == b.last && a.llr == b.llr;
}

rx::FrameFormat frame_format(const FrameFields &frame) {
  rx::FrameFormat format;
  format.pb_size = PbSize(frame.pb_size);
  format.rate = CodeRate(frame.rate);
  format.robo = Robo(frame.robo);
  format.pb_count = frame.pb_count;
  format.used_carriers = frame.used_carriers;
  return format;
}

}  // namespace

BoundaryCheck::BoundaryCheck(Bench &bench, unsigned stations, bool synchronizer)
    : bench_(bench), synchronizer_(synchronizer) {
  for (int s = 0; s < kStations; ++s) stations_[size_t(s)].enabled = (stations >> s) & 1;
  boundary_tap = this;
}

BoundaryCheck::~BoundaryCheck() {
  if (boundary_tap == this) boundary_tap = nullptr;
}

void BoundaryCheck::differ(int station, Counts &counts, const std::string &unit, const std::string &what) {
  ++counts.compared;
  ++counts.differ;
  if (counts.differ == 1) {
    std::fprintf(stderr, "  station %d, %s differs from the model at cycle %ld: %s\n", station, unit.c_str(),
                 bench_.now(), what.c_str());
  }
  bench_.check(false, "station " + std::to_string(station) + " " + unit + ": " + what);
}

chest::SymToken BoundaryCheck::token(const SymFields &sym) const {
  chest::SymToken token;
  token.frame_id = sym.frame_id;
  token.kind = model_kind(sym.kind);
  token.sym_idx = sym.sym_idx;
  token.map_slot = sym.map_slot;
  token.robo = Robo(sym.robo);
  token.band = Band(sym.band);
  token.gi = sym.gi;
  token.last = sym.last;
  token.erased = sym.erased;
  token.sample_offset = sym.sample_offset;
  return token;
}

const FrameFields *BoundaryCheck::frame_of(int station, int frame_id) const {
  const auto &frames = stations_[size_t(station)].frames;
  const auto found = frames.find(frame_id);
  return found == frames.end() ? nullptr : &found->second;
}

// TABLES AND TOKENS

void BoundaryCheck::tables(int station, const ToneMap &map, const CarrierMask &mask) {
  Station &st = stations_[size_t(station)];
  st.estimator.set_mask(mask);
  for (int slot = 0; slot < 32; ++slot) st.estimator.set_map(slot, map);
}

// The caller swaps the model's copies some samples after the unit, once the
// host reads the commit done. That can change only a frame being heard, and a
// commit waits until no frame is in flight.
void BoundaryCheck::mask_commit(int station, const ToneMap &map, const CarrierMask &mask) {
  tables(station, map, mask);
  Station &st = stations_[size_t(station)];
  const std::vector<int32_t> period = syncp_period(mask);
  for (int k = 0; k < kShortSymbol; ++k) st.synchronizer.period_write(false, k, period[size_t(k)]);
  st.synchronizer.set_staged_mask(mask);
  st.synchronizer.set_staged_level(sync::syncp_level(mask));
  st.synchronizer.mask_swap();
}

// The synchronizer model takes every sample that the unit takes, from the
// first tick after its reset
void BoundaryCheck::sample(int station, int code, bool prs_slot, bool reset) {
  Station &st = stations_[size_t(station)];
  if (!st.enabled || !synchronizer_) return;
  if (reset) {
    if (!st.in_reset) {
      st.synchronizer.reset();
      st.sync_next = 0;
    }
    st.in_reset = true;
    return;
  }
  st.in_reset = false;
  st.synchronizer.sample(code, prs_slot);
}

void BoundaryCheck::sco(int station, int q) {
  Station &st = stations_[size_t(station)];
  if (st.enabled) st.estimator.sco(q);
}

void BoundaryCheck::frame(int station, const FrameFields &frame) {
  Station &st = stations_[size_t(station)];
  if (!st.enabled) return;
  st.frames[frame.frame_id] = frame;
  st.streams.erase(frame.frame_id);
  if (synchronizer_) {
    st.synchronizer.frame_info(frame.frame_id, frame.frame_type, frame.fc_fail, frame.sym_count, frame.gi,
                               frame.map_slot, Robo(frame.robo), Band(frame.band));
  }
  st.estimator.frame_info(frame.frame_id, Band(frame.band), frame.fc_fail);
}

void BoundaryCheck::reenc(int station, int data, int count, bool last, int frame_id) {
  Station &st = stations_[size_t(station)];
  if (!st.enabled) return;
  Bits &bits = st.reenc_bits[frame_id];
  for (int k = 0; k < count; ++k) bits.push_back(uint8_t((data >> k) & 1));
  if (last) {
    st.estimator.reencode(frame_id, bits);
    st.reenc_bits.erase(frame_id);
  }
}

// FFT

void BoundaryCheck::fft_in(int station, Cint sample, bool last, int exponent, const SymFields &sym) {
  Station &st = stations_[size_t(station)];
  if (!st.enabled) return;
  if (st.filling.samples.empty()) {
    st.filling.sym = sym;
    st.filling.exponent = exponent;
  }
  st.filling.samples.push_back(sample);
  if (!last) return;
  st.pending.push_back(st.filling);
  const FftBlockIn in = st.filling;
  st.filling = FftBlockIn{};
  if (!synchronizer_) return;

  // The synchronizer model's next block, fed with the same ADC samples
  const std::string name = symbol_name(in.sym);
  if (st.sync_next >= st.synchronizer.blocks.size()) {
    differ(station, st.sync, "synchronizer", name + ": a block that the model has not sent");
    return;
  }
  const sync::FftInput &model = st.synchronizer.blocks[st.sync_next++];
  const chest::SymToken expected = token(in.sym);
  const chest::SymToken &t = model.token;
  const bool same_token = t.frame_id == expected.frame_id && t.kind == expected.kind &&
                          (t.kind == chest::SymKind::prs || t.kind == chest::SymKind::preamble ||
                           (t.sym_idx == expected.sym_idx && t.sample_offset == expected.sample_offset &&
                            t.erased == expected.erased && t.last == expected.last && t.gi == expected.gi));
  int wrong = 0;
  int first = -1;
  for (size_t k = 0; k < in.samples.size() && k < model.re.size(); ++k) {
    if (in.samples[k].re != model.re[k] || in.samples[k].im != model.im[k]) {
      if (first < 0) first = int(k);
      ++wrong;
    }
  }
  if (!same_token) {
    differ(station, st.sync, "synchronizer",
           name + " offset " + std::to_string(in.sym.sample_offset) + ": the model's next block is frame " +
               std::to_string(t.frame_id) + " kind " + std::to_string(int(t.kind)) + " symbol " +
               std::to_string(t.sym_idx) + " offset " + std::to_string(t.sample_offset) + " from sample " +
               std::to_string(model.start));
  } else if (in.exponent != model.exponent || in.samples.size() != model.re.size() || wrong > 0) {
    differ(station, st.sync, "synchronizer",
           name + ": exponent " + std::to_string(in.exponent) + " against " + std::to_string(model.exponent) + ", " +
               std::to_string(wrong) + " samples differ, first " + std::to_string(first));
  } else {
    ++st.sync.compared;
  }
}

void BoundaryCheck::fft_out(int station, int bin, Cint sample, bool last, bool sat, int exponent) {
  Station &st = stations_[size_t(station)];
  if (!st.enabled) return;
  if (st.out_bins.empty()) {
    st.out_bins.assign(kFftSize, Cint{});
    st.out_sat.assign(kFftSize, 0);
  }
  st.out_bins[size_t(bin & (kFftSize - 1))] = sample;
  st.out_sat[size_t(bin & (kFftSize - 1))] = sat;
  ++st.out_count;
  if (!last) return;

  std::vector<Cint> bins;
  bins.swap(st.out_bins);
  std::vector<uint8_t> flags;
  flags.swap(st.out_sat);
  const int count = st.out_count;
  st.out_count = 0;
  if (st.pending.empty()) {
    differ(station, st.fft, "FFT", "an output block with no receive block taken at the input");
    return;
  }
  const FftBlockIn in = st.pending.front();
  st.pending.erase(st.pending.begin());
  const std::string name = symbol_name(in.sym);

  // The model's transform of the RTL's own input block
  FftBlock block{in.samples, std::vector<uint8_t>(in.samples.size(), 0), in.exponent};
  if (in.samples.size() != size_t(kFftSize) || count != kFftSize) {
    differ(station, st.fft, "FFT", name + ": " + std::to_string(in.samples.size()) + " samples in, " +
                                       std::to_string(count) + " out");
    return;
  }
  const FftBlock model = fft(block);
  int first = -1;
  int wrong = 0;
  for (int k = 0; k < kFftSize; ++k) {
    if (model.x[size_t(k)] != bins[size_t(k)] || model.sat[size_t(k)] != flags[size_t(k)]) {
      if (first < 0) first = k;
      ++wrong;
    }
  }
  if (model.exponent != exponent || wrong > 0) {
    const int k = std::max(first, 0);
    differ(station, st.fft, "FFT",
           name + ": exponent " + std::to_string(exponent) + " against " + std::to_string(model.exponent) + ", " +
               std::to_string(wrong) + " bins differ, first bin " + std::to_string(k) + " " +
               cint_text(bins[size_t(k)]) + " against " + cint_text(model.x[size_t(k)]));
  } else {
    ++st.fft.compared;
  }

  if (in.sym.erased) std::fprintf(stderr, "  station %d: %s erased at cycle %ld\n", station, name.c_str(), bench_.now());

  // The estimator model takes the RTL's output block, as the unit does
  if (in.sym.kind != kKindPrs) st.estimator.fft_block(chest::FftOut{token(in.sym), exponent, bins});
}

// CHANNEL ESTIMATOR AND DEMAPPER

void BoundaryCheck::eq(int station, const chest::Beat &beat, const SymFields &sym) {
  Station &st = stations_[size_t(station)];
  if (!st.enabled) return;
  st.eq_beats.push_back(beat);
  if (!beat.last) return;
  std::vector<chest::Beat> beats;
  beats.swap(st.eq_beats);
  const std::string name = symbol_name(sym);

  if (st.estimator.outputs.empty()) {
    differ(station, st.eq, "estimator", name + ": " + std::to_string(beats.size()) +
                                            " carriers out, the model has no symbol waiting");
  } else {
    const chest::SymbolOut model = st.estimator.outputs.front();
    st.estimator.outputs.pop_front();
    const chest::SymToken &t = model.token;
    if (t.frame_id != sym.frame_id || t.kind != model_kind(sym.kind) || t.sym_idx != sym.sym_idx ||
        t.erased != sym.erased || t.last != sym.last) {
      differ(station, st.eq, "estimator", name + ": the model's next symbol is frame " + std::to_string(t.frame_id) +
                                              " kind " + std::to_string(int(t.kind)) + " symbol " +
                                              std::to_string(t.sym_idx));
    } else if (model.beats.size() != beats.size()) {
      differ(station, st.eq, "estimator", name + ": " + std::to_string(beats.size()) + " carriers against " +
                                              std::to_string(model.beats.size()));
    } else {
      int wrong = 0;
      size_t first = 0;
      std::string carriers;
      for (size_t k = 0; k < beats.size(); ++k) {
        const chest::Beat &a = beats[k];
        const chest::Beat &b = model.beats[k];
        if (a.point_i != b.point_i || a.point_q != b.point_q || a.weight != b.weight || a.code != b.code) {
          if (wrong == 0) first = k;
          if (wrong < 8) carriers += " " + std::to_string(b.carrier);
          ++wrong;
        }
      }
      if (wrong > 0) {
        const chest::Beat &a = beats[first];
        const chest::Beat &b = model.beats[first];
        differ(station, st.eq, "estimator",
               name + (sym.erased ? " (erased)" : "") + ": " + std::to_string(wrong) + " carriers differ (" +
                   carriers.substr(1) + (wrong > 8 ? " ..." : "") + "), first carrier " + std::to_string(b.carrier) +
                   " point (" + std::to_string(a.point_i) + ", " + std::to_string(a.point_q) + ") weight " +
                   std::to_string(a.weight) + " against (" + std::to_string(b.point_i) + ", " +
                   std::to_string(b.point_q) + ") weight " + std::to_string(b.weight));
      } else {
        ++st.eq.compared;
      }
    }
  }

  // The demapper model takes the RTL's equalized carriers
  std::vector<rx::Carrier> carriers;
  for (const chest::Beat &b : beats) carriers.push_back({b.point_i, b.point_q, b.weight, b.code});
  if (sym.kind == kKindFc) {
    const RowKey key{sym.frame_id, true};
    st.model_rows[key] = rx::fc_rows(rx::demap_symbol(carriers, true, sym.erased));
    compare_rows(station, key);
    return;
  }
  if (sym.kind != kKindPayload) return;
  const FrameFields *frame = frame_of(station, sym.frame_id);
  if (!frame) {
    differ(station, st.rows, "demapper", name + ": no frame information for its frame");
    return;
  }
  std::vector<int32_t> &stream = st.streams[sym.frame_id];
  const std::vector<int32_t> llrs = rx::demap_symbol(carriers, frame->robo != int(Robo::off), sym.erased);
  stream.insert(stream.end(), llrs.begin(), llrs.end());
  if (sym.last) {
    const RowKey key{sym.frame_id, false};
    st.model_rows[key] = rx::payload_rows(stream, frame_format(*frame));
    st.streams.erase(sym.frame_id);
    compare_rows(station, key);
  }
}

void BoundaryCheck::compare_rows(int station, const RowKey &key) {
  Station &st = stations_[size_t(station)];
  const auto model = st.model_rows.find(key);
  const auto rtl = st.rtl_rows.find(key);
  if (model == st.model_rows.end() || rtl == st.rtl_rows.end()) return;
  size_t &next = st.rows_compared[key];
  const std::string name = "frame " + std::to_string(key.first) + (key.second ? " FC" : " payload");
  for (; next < rtl->second.size(); ++next) {
    if (next >= model->second.size()) {
      differ(station, st.rows, "demapper", name + ": row beat " + std::to_string(next) + " (" +
                                               row_text(rtl->second[next]) + ") past the model's " +
                                               std::to_string(model->second.size()));
      next = rtl->second.size();
      return;
    }
    if (!same_row(rtl->second[next], model->second[next])) {
      differ(station, st.rows, "demapper", name + ": row beat " + std::to_string(next) + " " +
                                               row_text(rtl->second[next]) + " against " +
                                               row_text(model->second[next]));
      next = rtl->second.size();
      return;
    }
    ++st.rows.compared;
  }
}

// DECODER

void BoundaryCheck::row(int station, const RowFields &fields) {
  Station &st = stations_[size_t(station)];
  if (!st.enabled) return;
  rx::RowBeat beat;
  beat.pb_idx = fields.pb_idx;
  beat.is_fc = fields.is_fc;
  beat.pb_last = fields.pb_last;
  beat.fail = fields.fail;
  beat.parity = fields.parity;
  beat.row = fields.row;
  beat.accumulate = fields.accumulate;
  beat.last = fields.last;
  beat.llr = fields.llr;
  const RowKey key{fields.frame_id, fields.is_fc};
  st.rtl_rows[key].push_back(beat);
  compare_rows(station, key);

  // The decoder model's input buffer, from the RTL's rows
  const BlockKey block{fields.frame_id, fields.is_fc ? 0 : fields.pb_idx, fields.is_fc};
  auto buffer = st.buffers.find(block);
  if (buffer == st.buffers.end()) {
    PbSize size = PbSize::fc;
    CodeRate rate = CodeRate::half;
    if (!fields.is_fc) {
      const FrameFields *frame = frame_of(station, fields.frame_id);
      if (!frame) {
        differ(station, st.hd, "decoder", block_name(fields.frame_id, fields.pb_idx, false) +
                                              ": rows with no frame information");
        return;
      }
      const rx::FrameFormat format = frame_format(*frame);
      size = rx::block_size(format);
      rate = rx::block_rate(format);
    }
    buffer = st.buffers.emplace(block, rx::InputBuffer(size, rate)).first;
    st.decodes.erase(block);
  }
  buffer->second.write(beat);
  if (!fields.last) return;

  Decode &decode = st.decodes[block];
  decode.is_fc = fields.is_fc;
  decode.complete = bench_.now();
  if (!fields.fail) {
    const rx::BlockLlrs llrs = buffer->second.llrs();
    decode.bits = 2 * llrs.symbols;
    decode.result = rx::turbo_decode_crc(llrs, st.iteration_limit, fields.is_fc, rx::RxConfig{}, st.early_stop);
    decode.decoded = true;
  }
  st.buffers.erase(buffer);
}

void BoundaryCheck::hd(int station, uint32_t data, bool last, int frame_id, int pb_idx, bool is_fc, int half_iter) {
  Station &st = stations_[size_t(station)];
  if (!st.enabled) return;
  st.hd_words.push_back(data);
  if (!last) return;
  std::vector<uint32_t> words;
  words.swap(st.hd_words);
  const BlockKey key{frame_id, is_fc ? 0 : pb_idx, is_fc};
  const std::string name = block_name(frame_id, pb_idx, is_fc) + " iteration " + std::to_string(half_iter);
  const auto found = st.decodes.find(key);
  if (found == st.decodes.end() || !found->second.decoded) {
    differ(station, st.hd, "decoder", name + ": a stream for a block the model did not decode");
    return;
  }
  Decode &decode = found->second;
  ++decode.streams;
  const std::vector<Bits> &streams = decode.result.streams;
  if (half_iter < 1 || half_iter > int(streams.size())) {
    differ(station, st.hd, "decoder", name + ": the model's verdict came after " + std::to_string(streams.size()) +
                                          " iterations");
    return;
  }
  const Bits &expected = streams[size_t(half_iter - 1)];
  int wrong = 0;
  int first = -1;
  for (size_t k = 0; k < expected.size(); ++k) {
    const size_t word = k / 32;
    const int bit = word < words.size() ? int((words[word] >> (k % 32)) & 1) : -1;
    if (bit != int(expected[k])) {
      if (first < 0) first = int(k);
      ++wrong;
    }
  }
  if (words.size() * 32 != expected.size() || wrong > 0) {
    differ(station, st.hd, "decoder", name + ": " + std::to_string(words.size()) + " words, " +
                                          std::to_string(wrong) + " of " + std::to_string(expected.size()) +
                                          " decisions differ, first bit " + std::to_string(first));
  } else {
    ++st.hd.compared;
  }
}

void BoundaryCheck::done(int station, int frame_id, int pb_idx, bool is_fc, bool fail, int iterations, int mean_llr) {
  Station &st = stations_[size_t(station)];
  if (!st.enabled) return;
  const BlockKey key{frame_id, is_fc ? 0 : pb_idx, is_fc};
  const std::string name = block_name(frame_id, pb_idx, is_fc);
  const auto found = st.decodes.find(key);
  if (!is_fc) {
    st.verdicts.emplace_back();
    if (found != st.decodes.end() && found->second.decoded) {
      st.verdicts.back().decoded = true;
      st.verdicts.back().result = found->second.result;
    }
  }
  if (found == st.decodes.end()) {
    differ(station, st.done, "decoder", name + ": a done token for a block that never completed its rows");
    return;
  }
  Decode &decode = found->second;
  decode.done = bench_.now();
  decode.iterations = iterations;
  if (!decode.decoded) {
    if (fail) {
      ++st.done.compared;
    } else {
      differ(station, st.done, "decoder", name + ": a short block done without its fail flag");
    }
    return;
  }
  const int model_iterations = decode.result.iterations;
  if (iterations != decode.streams || mean_llr != decode.result.mean_llr ||
      (decode.result.passed && iterations > model_iterations)) {
    differ(station, st.done, "decoder", name + ": done with " + std::to_string(iterations) + " iterations after " +
                                            std::to_string(decode.streams) + " streams, mean LLR " +
                                            std::to_string(mean_llr) + "; the model passes after " +
                                            std::to_string(model_iterations) + " with mean LLR " +
                                            std::to_string(decode.result.mean_llr));
  } else {
    ++st.done.compared;
  }
  if (iterations < model_iterations) ++st.capped;
}

// SUMMARY

void BoundaryCheck::report() {
  for (int s = 0; s < kStations; ++s) {
    Station &st = stations_[size_t(s)];
    if (!st.enabled) continue;
    const size_t blocks = st.synchronizer.blocks.size();
    const size_t unsent = synchronizer_ ? blocks - std::min(st.sync_next, blocks) : 0;
    if (unsent > 0) {
      differ(s, st.sync, "synchronizer", std::to_string(unsent) + " blocks of the model never left the unit");
    }
    if (!st.estimator.outputs.empty()) {
      differ(s, st.eq, "estimator", std::to_string(st.estimator.outputs.size()) +
                                         " symbols of the model never left the unit");
    }
    std::fprintf(stderr,
                 "  station %d against the models: synchronizer %ld blocks (%ld differ), FFT %ld blocks (%ld), "
                 "estimator %ld symbols (%ld), demapper %ld row beats (%ld), decoder %ld streams (%ld) and "
                 "%ld done tokens (%ld), %ld blocks ended before the model's verdict\n",
                 s, st.sync.compared, st.sync.differ, st.fft.compared, st.fft.differ, st.eq.compared, st.eq.differ,
                 st.rows.compared, st.rows.differ,
                 st.hd.compared, st.hd.differ, st.done.compared, st.done.differ, st.capped);
  }
}

long BoundaryCheck::decoder_busy_cycles(int station) const {
  std::vector<std::pair<long, long>> spans;
  for (const auto &entry : stations_[size_t(station)].decodes) {
    const Decode &decode = entry.second;
    if (!decode.is_fc && decode.decoded && decode.done >= decode.complete) {
      spans.push_back({decode.complete, decode.done});
    }
  }
  std::sort(spans.begin(), spans.end());
  long busy = 0;
  long reach = -1;
  for (const auto &span : spans) {
    const long from = std::max(span.first, reach);
    if (span.second > from) busy += span.second - from;
    reach = std::max(reach, span.second);
  }
  return busy;
}

long BoundaryCheck::decoded_bits(int station) const {
  long bits = 0;
  for (const auto &entry : stations_[size_t(station)].decodes) {
    const Decode &decode = entry.second;
    if (!decode.is_fc && decode.decoded && decode.done >= 0) bits += decode.bits;
  }
  return bits;
}

std::vector<BoundaryCheck::PbTiming> BoundaryCheck::pb_timing(int station) const {
  std::vector<PbTiming> list;
  for (const auto &entry : stations_[size_t(station)].decodes) {
    const Decode &decode = entry.second;
    if (decode.is_fc || !decode.decoded || decode.done < 0) continue;
    PbTiming pb;
    pb.frame_id = std::get<0>(entry.first);
    pb.pb_idx = std::get<1>(entry.first);
    pb.complete = decode.complete;
    pb.done = decode.done;
    pb.iterations = decode.iterations;
    pb.model_iterations = decode.result.iterations;
    list.push_back(pb);
  }
  std::sort(list.begin(), list.end(), [](const PbTiming &a, const PbTiming &b) { return a.done < b.done; });
  return list;
}

}  // namespace nks::top
