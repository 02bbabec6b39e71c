#include "nks_model.h"
#include "tx_internal.h"

namespace nks {

std::vector<int32_t> preamble_samples() { model_fail("preamble_samples", "not implemented"); }

std::vector<int32_t> shape(const std::vector<ShapedSymbol> &) {
  model_fail("shape", "not implemented");
}

TxResult transmit(const TxFrame &) { model_fail("transmit", "not implemented"); }

}  // namespace nks
