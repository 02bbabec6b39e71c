#include "nks_model_rx.h"

#include <cstdio>
#include <cstdlib>

namespace nks::rx {

DecodeResult turbo_decode(const DecoderInput &, int, const Verdict &, const Widths &) {
  std::fprintf(stderr, "turbo_decode: not implemented\n");
  std::abort();
}

DecodeResult turbo_decode(const DecoderInput &, int, CrcKind, const Widths &) {
  std::fprintf(stderr, "turbo_decode: not implemented\n");
  std::abort();
}

}  // namespace nks::rx
