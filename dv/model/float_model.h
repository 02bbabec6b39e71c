#pragma once

#include <complex>
#include <functional>
#include <vector>

#include "nks_model.h"

namespace nks::flt {

// LLRs here are exact max-log values in natural-log units, positive for 0.
// The decoder keeps the fixed-point window schedule and the 3/4 extrinsic
// scale but drops every quantization, saturation and modulo step.

// LLRs of one carrier point (unity average power) for a tone-map code, c[0]
// first, with complex noise variance `noise`.
std::vector<double> demap_carrier(std::complex<double> point, int code, double noise);

// Combined and depunctured channel LLRs of one block, punctured parity as 0.
struct BlockLlrs {
  int symbols = 0;
  std::vector<double> la, lb, l1, l2;
};

// Splits a frame's payload LLR stream into its PBs, adding the ROBO copies.
// Returns the complete PBs only.
std::vector<BlockLlrs> deinterleave(const std::vector<double> &stream, PbSize size, CodeRate rate,
                                    Robo robo, int pb_count, int used_carriers);

// The FC block from the 2U LLRs of the FC symbol.
BlockLlrs fc_block_llrs(const std::vector<double> &llrs);

struct DecodeResult {
  std::vector<Bits> streams;
  Bits bits;
  int iterations = 0;
  bool passed = false;
};

// Same iteration control as the fixed-point decoder, extrinsic scaled by 3/4.
DecodeResult turbo_decode(const BlockLlrs &llrs, int iteration_limit,
                          const std::function<bool(const Bits &)> &verdict);

}  // namespace nks::flt
