#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "nks_model.h"

namespace nks::chest {

// CONFIGURATION

struct ChestConfig {
  int fft_width = 16;
  int eq_width = 14;
  int snr_width = 8;
};

// SYMBOL TOKEN

enum class SymKind : uint8_t { fc, payload, sound, preamble, prs };

// The fields of the symbol token that the receive units use.
struct SymToken {
  int frame_id = 0;
  SymKind kind = SymKind::fc;
  int sym_idx = 0;
  int map_slot = 0;
  Robo robo = Robo::off;
  Band band = Band::mhz30;
  int gi = 0;
  bool last = false;
  bool erased = false;
  int sample_offset = 0;  // signed 13 bits
  bool operator==(const SymToken &other) const;
  bool operator!=(const SymToken &other) const { return !(*this == other); }
};

// One receive block as it leaves the FFT: the token, the output exponent and
// the bins in natural order (at least bins 0 to 2,047; more are ignored).
struct FftOut {
  SymToken token;
  int exponent = 0;
  std::vector<Cint> bins;
};

// Collects the bit-reversed output stream of one block (sample j holds bin
// out_bin[j]) into natural order.
FftOut collect_block(const SymToken &token, int exponent, const std::vector<Cint> &samples,
                     const std::vector<int> &out_bin);

// OUTPUTS

struct Beat {
  int32_t point_i = 0;
  int32_t point_q = 0;
  uint32_t weight = 0;
  uint8_t code = 0;
  int carrier = 0;  // not a port, for messages
  bool last = false;
};

struct SoundBeat {
  int carrier = 0;
  uint8_t error = 0;
  bool last = false;
};

// Everything one equalized symbol produces. The token goes with every beat.
struct SymbolOut {
  SymToken token;
  std::vector<Beat> beats;       // out_* stream, one per used carrier
  std::vector<SoundBeat> sound;  // sound_* stream, sound symbols only
};

// HELPERS

// Rh(v, s), round half up.
int64_t rh(int64_t value, int shift);

// F(v) as mantissa (16 to 31) and exponent. F(0) has mantissa 0.
struct Float5 {
  int f = 0;
  int x = 0;
  bool zero() const { return f == 0; }
};
Float5 float5(uint64_t value);

// Ramp table entry for angle index a (0 to 4,095): round(16384 cos), round(16384 sin).
Cint ramp_entry(int angle);

// The weight from a numerator, a denominator and t0.
uint32_t snr_weight(Float5 numerator, Float5 denominator, int t0);

// 1/G as stored: coefficient mantissas, p and the power float.
struct Coefficient {
  int32_t cr = 0;
  int32_t ci = 0;
  int p = 0;
  int h = 0;
  Float5 power;
  bool zero = true;
};
Coefficient reciprocal(Cint g);

// G = H exp(j phi pi / 4), rounded and saturated as the estimator does.
Cint reference_turn(Cint h, int phi);

// Channel of carrier 8m from a preamble block bin (Hp[m]).
Cint preamble_channel(Cint bin, int m, int gi);

// Angle of (re, im) in 2^-20 turns by the estimator's CORDIC, 0 for (0, 0).
int cordic_angle(int64_t re, int64_t im);

// Preamble preparation: the delay D_p (2^-20 samples) from the phase slope
// of the estimates on unmasked SYNCP carriers, and the estimates with that
// slope removed and masked carriers filled in (index m = 10 to 153).
struct PreparedPreamble {
  int64_t delay = 0;
  std::array<Cint, 154> estimate{};
};
PreparedPreamble prepare_preamble(const std::array<Cint, 154> &hp, const std::array<bool, 154> &valid);

// UNIT MODEL

// Transaction model of nks_chest. Blocks, frame-info tokens and re-encode
// items are given in the order they reach the unit. The model queues them as
// the banks do and appends every processed symbol's outputs to `outputs`.
class ChannelEstimator {
 public:
  explicit ChannelEstimator(const ChestConfig &config = ChestConfig{});

  void reset();

  // Host tables read through the tone-map and notch-mask ports. The mask's
  // band is ignored, the tokens give it.
  void set_mask(const CarrierMask &mask);
  void set_map(int slot, const ToneMap &map);

  // sco_valid pulse with sco_q.
  void sco(int q);

  // A receive block leaves the FFT (preamble, FC, payload or sound).
  // Blocks of kind prs are ignored.
  void fft_block(const FftOut &block);

  // frame_valid pulse. Fields used: frame_id, band, fc_fail.
  void frame_info(int frame_id, Band band, bool fc_fail);

  // The whole re-encode item of a frame (2U bits), as on reenc_beat.
  void reencode(int frame_id, const Bits &item);

  std::deque<SymbolOut> outputs;

  // Timing drift D (2^-20 samples) and slope eps (2^-32 samples a sample).
  int64_t drift() const { return drift_; }
  int64_t slope() const { return slope_; }
  bool idle() const { return queue_.empty(); }
  // Delay D_p of the last prepared preamble (2^-20 samples).
  int64_t preamble_delay() const { return prepared_.delay; }

  // Coefficient store and group noise as the last refinement left them.
  // Entries that no refinement has written since construction are zero.
  const Coefficient &coefficient(int carrier) const { return coefficients_.at(carrier); }
  Float5 group_noise(int group) const { return noise_.at(group); }

 private:
  struct Preamble {
    int frame_id = -1;
    std::array<Cint, 154> hp{};  // m = 10 to 153
    Float5 power;
    int64_t slope = 0;
    int exponent = 0;
  };
  struct Pending {
    FftOut block;
    bool equalized = false;  // FC symbol sent, waiting for its refinement
    int preamble_exponent = 0;  // E_H of the latest preamble when the block arrived
  };
  struct FrameNote {
    bool seen = false;
    Band band = Band::mhz30;
    bool fc_fail = false;
    bool has_item = false;
    Bits item;
  };

  void advance();
  const Preamble *find_preamble(int frame_id) const;
  Cint interpolated(int carrier, Band band, bool &has) const;
  std::vector<Cint> ramp(const FftOut &block) const;
  SymbolOut equalize_fc(const FftOut &block, const std::vector<Cint> &rotated);
  SymbolOut equalize_payload(const FftOut &block, const std::vector<Cint> &rotated, int preamble_exponent);
  void refine(const FftOut &block, const std::vector<Cint> &rotated, Band band, const Bits &item);
  void track(const SymbolOut &out, const FftOut &block);
  bool used(int carrier, Band band) const;

  ChestConfig config_;
  CarrierMask mask_;
  std::map<int, ToneMap> maps_;
  int64_t sco_slope_ = 0;
  std::array<Preamble, 2> preambles_;
  int preamble_next_ = 0;
  std::deque<Pending> queue_;
  std::map<int, FrameNote> frames_;
  int64_t drift_ = 0;
  int64_t slope_ = 0;
  std::vector<Cint> fc_rotated_;
  std::array<Coefficient, kCarriers> coefficients_{};
  std::array<Float5, 256> noise_{};
  int fc_exponent_ = 0;
  PnGenerator pn_;
  PreparedPreamble prepared_;
};

}  // namespace nks::chest
