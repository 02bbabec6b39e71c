#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "nks_model_rx.h"
#include "rx_trellis.h"

namespace nks::rx {

namespace {

constexpr int kSubWindow = 32;

// MODULO METRICS

class Metrics {
 public:
  explicit Metrics(int width) : width_(width), mask_((int64_t(1) << width) - 1) {}

  int64_t wrap(int64_t x) const { return x & mask_; }

  int64_t to_signed(int64_t x) const {
    int64_t v = wrap(x);
    return (v >> (width_ - 1)) ? v - (mask_ + 1) : v;
  }

  bool at_least(int64_t x, int64_t y) const { return ((wrap(x - y) >> (width_ - 1)) & 1) == 0; }

  int64_t max2(int64_t x, int64_t y) const { return at_least(x, y) ? x : y; }

  int64_t max4(const int64_t c[4]) const { return max2(max2(c[0], c[1]), max2(c[2], c[3])); }

 private:
  int width_;
  int64_t mask_;
};

using StateVector = std::array<int64_t, kStates>;

struct StepInput {
  int32_t la;
  int32_t lb;
  int32_t ly;
  std::array<int32_t, 4> apr;  // apr[0] is 0
};

struct StepOutput {
  std::array<int32_t, 4> extrinsic;  // e(ab), e[0] = 0
  int decision;                      // 2a + b
};

// Boundary metrics of one constituent decoder, kept across its half-iterations.
struct Boundaries {
  std::array<StateVector, 8> forward{};
  std::vector<std::array<StateVector, 8>> backward;  // [sub-window][window]
};

int64_t branch(const StepInput &in, int ab, int parity) {
  int a = ab >> 1;
  int b = ab & 1;
  return int64_t(in.apr[ab]) - a * in.la - b * in.lb - parity * in.ly;
}

// One half-iteration of one constituent decoder over the eight windows.
void half_iteration(const std::vector<StepInput> &inputs, Boundaries &bounds, const Metrics &metric,
                    int extrinsic_max, std::vector<StepOutput> &outputs) {
  const Trellis &trellis = trellis_table();
  int symbols = int(inputs.size());
  int window = symbols / 8;
  int sub_windows = (window + kSubWindow - 1) / kSubWindow;
  Boundaries next = bounds;
  outputs.assign(symbols, StepOutput{});
  std::vector<StateVector> alpha(window + 1);

  for (int w = 0; w < 8; ++w) {
    // FORWARD
    alpha[0] = bounds.forward[(w + 7) % 8];
    for (int t = 0; t < window; ++t) {
      const StepInput &in = inputs[w * window + t];
      for (int s = 0; s < kStates; ++s) {
        int64_t candidate[4];
        for (int ab = 0; ab < 4; ++ab) {
          int from = trellis.previous[s][ab];
          candidate[ab] = metric.wrap(alpha[t][from] + branch(in, ab, trellis.parity[from][ab]));
        }
        alpha[t + 1][s] = metric.max4(candidate);
      }
    }
    next.forward[w] = alpha[window];

    // BACKWARD AND EXTRINSIC
    for (int m = 0; m < sub_windows; ++m) {
      int first = m * kSubWindow;
      int end = std::min(first + kSubWindow, window);
      StateVector beta =
          m + 1 < sub_windows ? bounds.backward[m + 1][w] : bounds.backward[0][(w + 1) % 8];
      for (int t = end - 1; t >= first; --t) {
        const StepInput &in = inputs[w * window + t];

        int64_t a_rel[kStates];
        int64_t b_rel[kStates];
        for (int s = 0; s < kStates; ++s) {
          a_rel[s] = metric.to_signed(alpha[t][s] - alpha[t][0]);
          b_rel[s] = metric.to_signed(beta[s] - beta[0]);
        }
        int64_t best[4];
        for (int ab = 0; ab < 4; ++ab) {
          for (int s = 0; s < kStates; ++s) {
            int y = trellis.parity[s][ab];
            int64_t value = a_rel[s] - y * in.ly + b_rel[trellis.next[s][ab]];
            if (s == 0 || value > best[ab]) best[ab] = value;
          }
        }
        StepOutput &out = outputs[w * window + t];
        int decision = 0;
        int64_t decision_value = 0;
        for (int ab = 0; ab < 4; ++ab) {
          int64_t raw = best[ab] - best[0];
          int64_t scaled = (raw + 2 * raw) >> 2;
          out.extrinsic[ab] = int32_t(std::clamp<int64_t>(scaled, -extrinsic_max, extrinsic_max));
          int64_t posterior = raw + in.apr[ab] - (ab >> 1) * in.la - (ab & 1) * in.lb;
          if (ab == 0 || posterior > decision_value) {
            decision = ab;
            decision_value = posterior;
          }
        }
        out.decision = decision;

        StateVector previous_beta;
        for (int s = 0; s < kStates; ++s) {
          int64_t candidate[4];
          for (int ab = 0; ab < 4; ++ab) {
            candidate[ab] = metric.wrap(beta[trellis.next[s][ab]] + branch(in, ab, trellis.parity[s][ab]));
          }
          previous_beta[s] = metric.max4(candidate);
        }
        beta = previous_beta;
      }
      next.backward[m][w] = beta;
    }
  }
  bounds = next;
}

int swap_ab(int ab) { return ((ab & 1) << 1) | (ab >> 1); }

}  // namespace

int mean_llr(const BlockLlrs &llrs) {
  int64_t sum = 0;
  for (int i = 0; i < llrs.symbols; ++i) sum += std::abs(llrs.la[i]) + std::abs(llrs.lb[i]);
  int64_t scale = llrs.symbols == 64 ? 8192 : llrs.symbols == 544 ? 964 : 252;
  int64_t mean = (sum * scale + (int64_t(1) << 19)) >> 20;
  return int(std::min<int64_t>(255, mean));
}

DecodeResult turbo_decode(const BlockLlrs &llrs, int iteration_limit, const Verdict &verdict,
                          const RxConfig &config, DecodeTrace *trace, bool early_stop) {
  int symbols = llrs.symbols;
  if (symbols != 64 && symbols != 544 && symbols != 2080) {
    std::fprintf(stderr, "nks model: turbo_decode: block of %d symbols\n", symbols);
    std::abort();
  }
  int limit = std::clamp(iteration_limit, 1, 16);
  int window = symbols / 8;
  int sub_windows = (window + kSubWindow - 1) / kSubWindow;
  Metrics metric(config.metric_width);
  int extrinsic_max = (1 << (config.ext_width - 1)) - 1;
  std::vector<uint32_t> pi = turbo_interleaver(symbols);

  Boundaries bounds[2];
  for (Boundaries &b : bounds) b.backward.assign(sub_windows, std::array<StateVector, 8>{});
  std::vector<std::array<int32_t, 4>> extrinsic(symbols, std::array<int32_t, 4>{});
  std::vector<StepInput> inputs(symbols);
  std::vector<StepOutput> outputs;

  auto record = [&]() {
    if (!trace) return;
    std::vector<std::array<int32_t, 3>> snapshot(symbols);
    for (int i = 0; i < symbols; ++i) snapshot[i] = {extrinsic[i][1], extrinsic[i][2], extrinsic[i][3]};
    trace->extrinsic.push_back(snapshot);
  };

  DecodeResult result;
  result.mean_llr = mean_llr(llrs);
  for (int n = 1;; ++n) {
    // NATURAL HALF
    for (int j = 0; j < symbols; ++j) {
      StepInput &in = inputs[j];
      in.la = llrs.la[j];
      in.lb = llrs.lb[j];
      in.ly = llrs.l1[j];
      for (int ab = 0; ab < 4; ++ab) in.apr[ab] = n == 1 ? 0 : extrinsic[j][ab];
    }
    half_iteration(inputs, bounds[0], metric, extrinsic_max, outputs);
    Bits decisions(2 * symbols);
    for (int j = 0; j < symbols; ++j) {
      extrinsic[j] = outputs[j].extrinsic;
      decisions[2 * j] = outputs[j].decision >> 1;
      decisions[2 * j + 1] = outputs[j].decision & 1;
    }
    record();
    result.streams.push_back(decisions);
    bool pass = verdict(decisions);
    if ((pass && early_stop) || n == limit) {
      result.bits = decisions;
      result.iterations = n;
      result.passed = pass;
      return result;
    }

    // INTERLEAVED HALF
    for (int j = 0; j < symbols; ++j) {
      int s = int(pi[j]);
      bool swap = j & 1;
      StepInput &in = inputs[j];
      in.la = swap ? llrs.lb[s] : llrs.la[s];
      in.lb = swap ? llrs.la[s] : llrs.lb[s];
      in.ly = llrs.l2[j];
      for (int ab = 0; ab < 4; ++ab) in.apr[ab] = extrinsic[s][swap ? swap_ab(ab) : ab];
    }
    half_iteration(inputs, bounds[1], metric, extrinsic_max, outputs);
    for (int j = 0; j < symbols; ++j) {
      int s = int(pi[j]);
      bool swap = j & 1;
      for (int ab = 0; ab < 4; ++ab) extrinsic[s][swap ? swap_ab(ab) : ab] = outputs[j].extrinsic[ab];
    }
    record();
  }
}

DecodeResult turbo_decode_crc(const BlockLlrs &llrs, int iteration_limit, bool is_fc,
                              const RxConfig &config, bool early_stop) {
  return turbo_decode(
      llrs, iteration_limit, [is_fc](const Bits &decisions) { return stream_passes(decisions, is_fc); },
      config, nullptr, early_stop || is_fc);
}

}  // namespace nks::rx
