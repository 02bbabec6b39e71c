#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>

#include "float_model.h"
#include "rx_trellis.h"

namespace nks::flt {

namespace {

constexpr int kSubWindow = 32;
constexpr double kExtrinsicScale = 0.75;

using StateVector = std::array<double, rx::kStates>;

struct StepInput {
  double la;
  double lb;
  double ly;
  std::array<double, 4> apr;
};

struct StepOutput {
  std::array<double, 4> extrinsic;
  int decision;
};

struct Boundaries {
  std::array<StateVector, 8> forward{};
  std::vector<std::array<StateVector, 8>> backward;
};

double branch(const StepInput &in, int ab, int parity) {
  return in.apr[ab] - (ab >> 1) * in.la - (ab & 1) * in.lb - parity * in.ly;
}

// Metrics are kept relative to state 0, which changes no decision.
void normalize(StateVector &v) {
  double base = v[0];
  for (double &x : v) x -= base;
}

void half_iteration(const std::vector<StepInput> &inputs, Boundaries &bounds,
                    std::vector<StepOutput> &outputs) {
  const rx::Trellis &trellis = rx::trellis_table();
  int symbols = int(inputs.size());
  int window = symbols / 8;
  int sub_windows = (window + kSubWindow - 1) / kSubWindow;
  Boundaries next = bounds;
  outputs.assign(symbols, StepOutput{});
  std::vector<StateVector> alpha(window + 1);

  for (int w = 0; w < 8; ++w) {
    alpha[0] = bounds.forward[(w + 7) % 8];
    for (int t = 0; t < window; ++t) {
      const StepInput &in = inputs[w * window + t];
      for (int s = 0; s < rx::kStates; ++s) {
        double best = -1e300;
        for (int ab = 0; ab < 4; ++ab) {
          int from = trellis.previous[s][ab];
          best = std::max(best, alpha[t][from] + branch(in, ab, trellis.parity[from][ab]));
        }
        alpha[t + 1][s] = best;
      }
      normalize(alpha[t + 1]);
    }
    next.forward[w] = alpha[window];

    for (int m = 0; m < sub_windows; ++m) {
      int first = m * kSubWindow;
      int end = std::min(first + kSubWindow, window);
      StateVector beta =
          m + 1 < sub_windows ? bounds.backward[m + 1][w] : bounds.backward[0][(w + 1) % 8];
      for (int t = end - 1; t >= first; --t) {
        const StepInput &in = inputs[w * window + t];
        double best[4];
        for (int ab = 0; ab < 4; ++ab) {
          best[ab] = -1e300;
          for (int s = 0; s < rx::kStates; ++s) {
            int y = trellis.parity[s][ab];
            best[ab] = std::max(best[ab], alpha[t][s] - y * in.ly + beta[trellis.next[s][ab]]);
          }
        }
        StepOutput &out = outputs[w * window + t];
        double decision_value = 0;
        for (int ab = 0; ab < 4; ++ab) {
          double raw = best[ab] - best[0];
          out.extrinsic[ab] = kExtrinsicScale * raw;
          double posterior = raw + in.apr[ab] - (ab >> 1) * in.la - (ab & 1) * in.lb;
          if (ab == 0 || posterior > decision_value) {
            out.decision = ab;
            decision_value = posterior;
          }
        }
        StateVector previous;
        for (int s = 0; s < rx::kStates; ++s) {
          double value = -1e300;
          for (int ab = 0; ab < 4; ++ab) {
            value = std::max(value, beta[trellis.next[s][ab]] + branch(in, ab, trellis.parity[s][ab]));
          }
          previous[s] = value;
        }
        normalize(previous);
        beta = previous;
      }
      next.backward[m][w] = beta;
    }
  }
  bounds = next;
}

int swap_ab(int ab) { return ((ab & 1) << 1) | (ab >> 1); }

}  // namespace

DecodeResult turbo_decode(const BlockLlrs &llrs, int iteration_limit,
                          const std::function<bool(const Bits &)> &verdict) {
  int symbols = llrs.symbols;
  int limit = std::clamp(iteration_limit, 1, 16);
  int window = symbols / 8;
  int sub_windows = (window + kSubWindow - 1) / kSubWindow;
  std::vector<uint32_t> pi = turbo_interleaver(symbols);

  Boundaries bounds[2];
  for (Boundaries &b : bounds) b.backward.assign(sub_windows, std::array<StateVector, 8>{});
  std::vector<std::array<double, 4>> extrinsic(symbols, std::array<double, 4>{});
  std::vector<StepInput> inputs(symbols);
  std::vector<StepOutput> outputs;

  DecodeResult result;
  for (int n = 1;; ++n) {
    for (int j = 0; j < symbols; ++j) {
      inputs[j] = {llrs.la[j], llrs.lb[j], llrs.l1[j], n == 1 ? std::array<double, 4>{} : extrinsic[j]};
    }
    half_iteration(inputs, bounds[0], outputs);
    Bits decisions(2 * symbols);
    for (int j = 0; j < symbols; ++j) {
      extrinsic[j] = outputs[j].extrinsic;
      decisions[2 * j] = outputs[j].decision >> 1;
      decisions[2 * j + 1] = outputs[j].decision & 1;
    }
    result.streams.push_back(decisions);
    bool pass = verdict(decisions);
    if (pass || n == limit) {
      result.bits = decisions;
      result.iterations = n;
      result.passed = pass;
      return result;
    }

    for (int j = 0; j < symbols; ++j) {
      int s = int(pi[j]);
      bool swap = j & 1;
      StepInput &in = inputs[j];
      in.la = swap ? llrs.lb[s] : llrs.la[s];
      in.lb = swap ? llrs.la[s] : llrs.lb[s];
      in.ly = llrs.l2[j];
      for (int ab = 0; ab < 4; ++ab) in.apr[ab] = extrinsic[s][swap ? swap_ab(ab) : ab];
    }
    half_iteration(inputs, bounds[1], outputs);
    for (int j = 0; j < symbols; ++j) {
      int s = int(pi[j]);
      bool swap = j & 1;
      for (int ab = 0; ab < 4; ++ab) extrinsic[s][swap ? swap_ab(ab) : ab] = outputs[j].extrinsic[ab];
    }
  }
}

}  // namespace nks::flt
