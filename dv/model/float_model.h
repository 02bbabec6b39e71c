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

// FRONT END

// The channel estimator's steps without rounding: the preamble estimate on
// carriers 8m, its linear interpolation, the FC refinement and the group
// noise. Timing is ideal, so there is no drift or tracking.
using Complex = std::complex<double>;

// Forward transform of 4,096 samples, natural order, no scaling.
std::vector<Complex> fft(const std::vector<double> &samples);

// Bins turned by exp(j 2 pi k tau / 4096), tau in samples.
std::vector<Complex> turn(const std::vector<Complex> &bins, double tau);

struct Equalized {
  Complex point;        // unity average power
  double noise = 0.0;   // complex noise variance of the point, 0 for no information
};

class ChannelEstimate {
 public:
  // Preamble block bins, the FC guard interval and the delay in samples that
  // the estimate is turned by, as the fixed estimator's preparation removes it.
  void preamble(const std::vector<Complex> &bins, int gi, double delay = 0.0);

  // The turned FC bins and the FC re-encode item, two bits per used carrier.
  void refine(const std::vector<Complex> &turned, const std::vector<int> &carriers, const Bits &item,
              Band band);

  Equalized equalize(const Complex &turned, int carrier) const;

 private:
  Complex interpolated(int carrier, Band band, bool &has) const;

  std::vector<Complex> preamble_ = std::vector<Complex>(154);
  std::vector<Complex> channel_ = std::vector<Complex>(kCarriers);  // G, reference phase included
  std::vector<double> noise_ = std::vector<double>(256);
};

}  // namespace nks::flt
