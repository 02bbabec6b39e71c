#pragma once

#include <cstdlib>
#include <cstring>
#include <vector>

#include "nks_model.h"
#include "nks_model_chest.h"
#include "nks_model_rx.h"
#include "nks_model_sync.h"

namespace nks::chain {

// FFT of one synchronizer block, as the shared FFT gives it to the estimator
inline chest::FftOut transform(const sync::FftInput &block) {
  FftBlock in{std::vector<Cint>(kFftSize), std::vector<uint8_t>(kFftSize), block.exponent};
  for (int t = 0; t < kFftSize; ++t) in.x[size_t(t)] = {block.re[size_t(t)], block.im[size_t(t)]};
  const FftBlock out = fft(in);
  return chest::FftOut{block.token, out.exponent, out.x};
}

// Estimator beats as the demapper's input symbol
inline rx::RxSymbol rx_symbol(const chest::SymbolOut &out) {
  rx::RxSymbol symbol;
  symbol.erased = out.token.erased;
  for (const chest::Beat &beat : out.beats) {
    symbol.carriers.push_back({beat.point_i, beat.point_q, beat.weight, beat.code});
  }
  return symbol;
}

// Value of +NAME=VALUE on the command line, or the fallback
inline long arg(int argc, char **argv, const char *name, long fallback) {
  const size_t length = std::strlen(name);
  for (int k = 1; k < argc; ++k) {
    if (argv[k][0] == '+' && std::strncmp(argv[k] + 1, name, length) == 0 && argv[k][1 + length] == '=') {
      return std::strtol(argv[k] + 2 + length, nullptr, 0);
    }
  }
  return fallback;
}

}  // namespace nks::chain
