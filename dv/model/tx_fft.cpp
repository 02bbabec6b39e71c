#include "nks_model.h"
#include "tx_internal.h"

namespace nks {

uint32_t bit_reverse(uint32_t value, int bits) {
  uint32_t out = 0;
  for (int k = 0; k < bits; ++k) out |= ((value >> k) & 1) << (bits - 1 - k);
  return out;
}

FftBlock fft(const FftBlock &) { model_fail("fft", "not implemented"); }

FftBlock ifft(const FftBlock &) { model_fail("ifft", "not implemented"); }

}  // namespace nks
