#include <cstdio>
#include <cstdlib>

#include "nks_model_rx.h"

namespace nks::rx {

[[noreturn]] static void missing(const char *name) {
  std::fprintf(stderr, "nks model: %s is not implemented yet\n", name);
  std::abort();
}

std::vector<int32_t> demap_carrier(const Carrier &, uint8_t, const RxConfig &) { missing("demap_carrier"); }
std::vector<int32_t> demap_symbol(const std::vector<Carrier> &, bool, bool, const RxConfig &) { missing("demap_symbol"); }
std::vector<RowBeat> fc_rows(const std::vector<int32_t> &, const RxConfig &) { missing("fc_rows"); }
std::vector<RowBeat> payload_rows(const std::vector<int32_t> &, const FrameFormat &, const RxConfig &) { missing("payload_rows"); }
InputBuffer::InputBuffer(PbSize, CodeRate, const RxConfig &) { missing("InputBuffer"); }
void InputBuffer::write(const RowBeat &) { missing("InputBuffer::write"); }
BlockLlrs InputBuffer::llrs() const { missing("InputBuffer::llrs"); }
PbSize block_size(const FrameFormat &) { missing("block_size"); }
CodeRate block_rate(const FrameFormat &) { missing("block_rate"); }
DecodeResult turbo_decode(const BlockLlrs &, int, const Verdict &, const RxConfig &) { missing("turbo_decode"); }
DecodeResult turbo_decode(const BlockLlrs &, int, bool, const RxConfig &) { missing("turbo_decode"); }
int mean_llr(const BlockLlrs &) { missing("mean_llr"); }
Bits descramble(const Bits &) { missing("descramble"); }
bool stream_passes(const Bits &, bool) { missing("stream_passes"); }
std::vector<uint32_t> body_words(const Bits &) { missing("body_words"); }
uint32_t status_word(int, int, PbResult, int, int) { missing("status_word"); }
BackEnd::BackEnd(const RxConfig &) { missing("BackEnd"); }
BackEnd::FcOutcome BackEnd::fc_done(int, const Bits &, const MapInfo &, int) { missing("BackEnd::fc_done"); }
bool BackEnd::pb_stream(int, int, const Bits &) { missing("BackEnd::pb_stream"); }
BackEnd::Record BackEnd::pb_done(int, int, bool, int, int) { missing("BackEnd::pb_done"); }
void BackEnd::host_took() { missing("BackEnd::host_took"); }
int BackEnd::free_slots() const { missing("BackEnd::free_slots"); }

}  // namespace nks::rx
