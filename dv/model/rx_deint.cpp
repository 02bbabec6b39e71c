#include "nks_model_rx.h"

#include <cstdio>
#include <cstdlib>

namespace nks::rx {

std::vector<LlrRow> deinterleave_pb(const std::vector<int32_t> &, const PbFormat &, const Widths &) {
  std::fprintf(stderr, "deinterleave_pb: not implemented\n");
  std::abort();
}

DecoderInput rows_to_block(const std::vector<LlrRow> &, const PbFormat &, const Widths &) {
  std::fprintf(stderr, "rows_to_block: not implemented\n");
  std::abort();
}

}  // namespace nks::rx
