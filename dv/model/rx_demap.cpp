#include "nks_model_rx.h"

#include <cstdio>
#include <cstdlib>

namespace nks::rx {

std::vector<int32_t> demap_symbol(const DemapSymbol &, const Widths &) {
  std::fprintf(stderr, "demap_symbol: not implemented\n");
  std::abort();
}

}  // namespace nks::rx
