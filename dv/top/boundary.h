#pragma once

#include <array>
#include <map>
#include <string>
#include <tuple>
#include <vector>

#include "loopback.h"
#include "nks_model_chest.h"
#include "nks_model_rx.h"
#include "nks_model_sync.h"

namespace nks::top {

// The receive units of one or both stations against the bit-true models. Each
// model takes the RTL's own input at its unit's boundary, so a difference is
// pinned to one unit: the synchronizer (optional) on every block it sends to
// the FFT, the FFT on every receive block, the channel estimator on every
// equalized carrier, the demapper on every LLR row, the decoder on every
// hard-decision stream and done token.
class BoundaryCheck : public BoundaryTap {
 public:
  BoundaryCheck(Bench &bench, unsigned stations, bool synchronizer);
  ~BoundaryCheck() override;

  void tables(int station, const ToneMap &map, const CarrierMask &mask) override;
  // ROBO_GI written to a station, for the synchronizer model
  void robo_gi(int station, int gi) { stations_[size_t(station)].synchronizer.set_fc_gi(gi); }
  // RX_CFG of a station, for the decoder model. Without a call the model
  // runs to 16 iterations with early stop.
  void rx_cfg(int station, int iteration_limit, bool early_stop) {
    stations_[size_t(station)].iteration_limit = iteration_limit;
    stations_[size_t(station)].early_stop = early_stop;
  }
  void sample(int station, int code, bool prs_slot, bool reset) override;
  void fft_in(int station, Cint sample, bool last, int exponent, const SymFields &sym) override;
  void fft_out(int station, int bin, Cint sample, bool last, bool sat, int exponent) override;
  void sco(int station, int q) override;
  void frame(int station, const FrameFields &frame) override;
  void reenc(int station, int data, int count, bool last, int frame_id) override;
  void eq(int station, const chest::Beat &beat, const SymFields &sym) override;
  void row(int station, const RowFields &row) override;
  void hd(int station, uint32_t data, bool last, int frame_id, int pb_idx, bool is_fc, int half_iter) override;
  void done(int station, int frame_id, int pb_idx, bool is_fc, bool fail, int iterations, int mean_llr) override;

  // One line per station: transfers compared and differences at each
  // boundary. Blocks and symbols that a model sent and the unit did not fail.
  void report();

  // The model's decoding of each PB that got a done token at `station`, in
  // token order, from the RTL's rows at the limit and early stop of rx_cfg.
  // Not decoded when the rows never completed (a short PB).
  struct PbVerdict {
    bool decoded = false;
    rx::DecodeResult result;
  };
  const std::vector<PbVerdict> &pb_verdicts(int station) const { return stations_[size_t(station)].verdicts; }

  // Cycles in which a complete block of `station` waited for or was in the
  // decoder, and the information bits of the PBs it finished in them.
  long decoder_busy_cycles(int station) const;
  long decoded_bits(int station) const;

  // Payload PBs of `station` in done order, with the cycle of the last row and
  // of the done token, and the RTL's and the model's iteration counts
  struct PbTiming {
    int frame_id = 0;
    int pb_idx = 0;
    long complete = -1;
    long done = -1;
    int iterations = 0;
    int model_iterations = 0;
  };
  std::vector<PbTiming> pb_timing(int station) const;

 private:
  using BlockKey = std::tuple<int, int, bool>;  // frame ID, PB index, FC
  using RowKey = std::pair<int, bool>;          // frame ID, FC

  struct Counts {
    long compared = 0;
    long differ = 0;
  };

  struct FftBlockIn {
    SymFields sym;
    int exponent = 0;
    std::vector<Cint> samples;
  };

  struct Decode {
    rx::DecodeResult result;
    bool decoded = false;
    bool is_fc = false;
    int bits = 0;
    int streams = 0;    // RTL streams seen
    long complete = -1; // cycle of the last row
    long done = -1;
    int iterations = 0; // the RTL's
  };

  struct Station {
    bool enabled = false;
    sync::Synchronizer synchronizer;
    size_t sync_next = 0;  // the model's next block to compare
    bool in_reset = true;
    int iteration_limit = 16;
    bool early_stop = true;
    chest::ChannelEstimator estimator;
    // FFT
    FftBlockIn filling;
    std::vector<FftBlockIn> pending;
    std::vector<Cint> out_bins;
    std::vector<uint8_t> out_sat;
    int out_count = 0;
    // Estimator
    std::map<int, FrameFields> frames;
    std::map<int, Bits> reenc_bits;
    std::vector<chest::Beat> eq_beats;
    // Demapper
    std::map<int, std::vector<int32_t>> streams;
    std::map<RowKey, std::vector<rx::RowBeat>> model_rows;
    std::map<RowKey, std::vector<rx::RowBeat>> rtl_rows;
    std::map<RowKey, size_t> rows_compared;
    // Decoder
    std::map<BlockKey, rx::InputBuffer> buffers;
    std::map<BlockKey, Decode> decodes;
    std::vector<uint32_t> hd_words;
    Counts sync, fft, eq, rows, hd, done;
    long capped = 0;  // blocks the RTL ended before the model's verdict
    std::vector<PbVerdict> verdicts;
  };

  void differ(int station, Counts &counts, const std::string &unit, const std::string &what);
  void compare_rows(int station, const RowKey &key);
  chest::SymToken token(const SymFields &sym) const;
  const FrameFields *frame_of(int station, int frame_id) const;

  Bench &bench_;
  bool synchronizer_;
  std::array<Station, kStations> stations_;
};

}  // namespace nks::top
