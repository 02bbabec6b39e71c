#include "nks_model.h"
#include "tx_internal.h"

namespace nks {

void PnGenerator::reset() { state_ = 0x3ff; }

int PnGenerator::next() { model_fail("PnGenerator::next", "not implemented"); }

Cint constellation_point(uint32_t, int) { model_fail("constellation_point", "not implemented"); }

Cint rotate_reference(Cint, int) { model_fail("rotate_reference", "not implemented"); }

std::vector<Cint> map_symbol(const Bits &, size_t &, const Loading &, PnGenerator &) {
  model_fail("map_symbol", "not implemented");
}

}  // namespace nks
