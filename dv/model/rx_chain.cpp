#include "nks_model_rx.h"

namespace nks::rx {

RxFrame receive_frame(BackEnd &back, int frame_id, const RxSymbol &fc_symbol,
                      const std::vector<RxSymbol> &payload, const MapInfo &map, int rx_iter_limit,
                      int fc_iter_limit, const RxConfig &config) {
  RxFrame frame;

  // FC
  std::vector<int32_t> fc_llrs = demap_symbol(fc_symbol.carriers, true, fc_symbol.erased, config);
  InputBuffer fc_buffer(PbSize::fc, CodeRate::half, config);
  for (const RowBeat &row : fc_rows(fc_llrs, config)) fc_buffer.write(row);
  frame.fc_decode = turbo_decode_crc(fc_buffer.llrs(), fc_iter_limit, true, config);
  frame.fc = back.fc_done(frame_id, frame.fc_decode.bits, map, rx_iter_limit);
  const FrameInfo &info = frame.fc.info;
  bool carries_pbs = info.frame_type == 0 || info.frame_type == 3;
  if (info.fc_fail || info.refused || !carries_pbs || info.pb_count == 0) return frame;

  // PAYLOAD
  std::vector<int32_t> stream;
  for (const RxSymbol &symbol : payload) {
    std::vector<int32_t> llrs = demap_symbol(symbol.carriers, info.robo != Robo::off, symbol.erased, config);
    stream.insert(stream.end(), llrs.begin(), llrs.end());
  }
  FrameFormat format{info.pb_size, info.rate, info.robo, info.pb_count, info.used_carriers};
  frame.rows = payload_rows(stream, format, config);

  size_t next = 0;
  for (int pb = 0; pb < info.pb_count; ++pb) {
    InputBuffer buffer(block_size(format), block_rate(format), config);
    bool short_pb = false;
    while (next < frame.rows.size()) {
      const RowBeat &row = frame.rows[next++];
      short_pb = row.fail;
      buffer.write(row);
      if (row.last) break;
    }
    if (short_pb) {
      frame.decodes.emplace_back();
      frame.records.push_back(back.pb_done(frame_id, pb, true, 0, 0));
      continue;
    }
    Verdict verdict = [&](const Bits &decisions) { return back.pb_stream(frame_id, pb, decisions); };
    DecodeResult result = turbo_decode(buffer.llrs(), info.iter_limit, verdict, config);
    frame.records.push_back(back.pb_done(frame_id, pb, false, result.iterations, result.mean_llr));
    frame.decodes.push_back(result);
  }
  return frame;
}

}  // namespace nks::rx
