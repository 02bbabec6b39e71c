#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "nks_model.h"

namespace nks::rx {

// CONFIGURATION

// Receive datapath widths and sizes, named as in the configuration struct.
struct RxConfig {
  int eq_width = 14;           // equalized I and Q, signed
  int snr_width = 8;           // SNR weight, 4-bit mantissa below the exponent
  int llr_width = 6;           // channel LLR
  int llr_acc_width = 8;       // combined LLR in the decoder buffer (C)
  int ext_width = 7;           // extrinsic value (E)
  int metric_width = 12;       // state metric, modulo arithmetic (M)
  int status_fifo_depth = 32;  // PB status records
  int body_buffer_pbs = 4;
};

// DEMAPPER

struct Carrier {
  int32_t i = 0;
  int32_t q = 0;
  uint32_t weight = 0;  // 0 means no information
  uint8_t code = 0;     // tone-map code, ignored for QPSK symbols
};

// LLRs of one carrier loaded with `code`, c[0] first, llr_width values.
std::vector<int32_t> demap_carrier(const Carrier &carrier, uint8_t code,
                                   const RxConfig &config = RxConfig{});

// LLRs of one symbol in stream order. `qpsk` loads every carrier with QPSK
// (FC symbol and ROBO payload). An erased symbol gives zeros in place.
std::vector<int32_t> demap_symbol(const std::vector<Carrier> &carriers, bool qpsk, bool erased,
                                  const RxConfig &config = RxConfig{});

// LLR ROWS

// One beat of the LLR row interface. llr[c] is table column c, sign-extended
// to llr_acc_width.
struct RowBeat {
  int pb_idx = 0;
  bool is_fc = false;
  bool pb_last = false;  // the frame's last PB (token field)
  bool fail = false;     // the PB could not be completed
  bool parity = false;   // ROW_PARITY, else ROW_INFO
  int row = 0;
  bool accumulate = false;
  bool last = false;     // last beat of the PB
  std::array<int32_t, 4> llr{};
};

// The 64 rows of an FC block from the 2U LLRs of the FC symbol.
std::vector<RowBeat> fc_rows(const std::vector<int32_t> &llrs, const RxConfig &config = RxConfig{});

struct FrameFormat {
  PbSize pb_size = PbSize::small;  // ignored in ROBO frames
  CodeRate rate = CodeRate::half;  // ignored in ROBO frames
  Robo robo = Robo::off;
  int pb_count = 1;
  int used_carriers = 0;
};

// Row beats of a frame's payload from its LLR stream (every payload symbol's
// LLRs in order, PN fill included). PBs that the stream does not complete end
// with a fail beat.
std::vector<RowBeat> payload_rows(const std::vector<int32_t> &stream, const FrameFormat &format,
                                  const RxConfig &config = RxConfig{});

// DECODER INPUT

// Combined and depunctured channel LLRs of one block.
struct BlockLlrs {
  int symbols = 0;                 // N
  std::vector<int32_t> la, lb;     // systematic A and B, by symbol
  std::vector<int32_t> l1, l2;     // parity of decoder 1 and 2, by step
};

// The decoder's input buffer for one block. Never cleared, as in the RTL.
class InputBuffer {
 public:
  InputBuffer(PbSize size, CodeRate rate, const RxConfig &config = RxConfig{});
  void write(const RowBeat &beat);
  BlockLlrs llrs() const;

 private:
  CodeRate rate_;
  int limit_;
  int symbols_;
  int info_rows_;
  int parity_rows_;
  std::vector<int32_t> info_;    // Ri rows x 4
  std::vector<int32_t> parity_;  // Rp rows x 4
};

// Geometry of a decoded block. ROBO blocks use the mode's size at rate 1/2.
PbSize block_size(const FrameFormat &format);
CodeRate block_rate(const FrameFormat &format);

// TURBO DECODER

// Verdict on the hard decisions of one natural-order half-iteration.
using Verdict = std::function<bool(const Bits &decisions)>;

struct DecodeResult {
  std::vector<Bits> streams;  // decisions after each natural half, K bits each
  Bits bits;                  // the last stream (the block's output)
  int iterations = 0;
  bool passed = false;
  int mean_llr = 0;
};

// The extrinsic memory X after every half-iteration, values for 01, 10, 11.
struct DecodeTrace {
  std::vector<std::vector<std::array<int32_t, 3>>> extrinsic;
};

// Iteration limits 0 and above 16 are taken as 1 and 16. Without early stop
// the block runs to its limit whatever the verdicts say, and `passed` is the
// last verdict.
DecodeResult turbo_decode(const BlockLlrs &llrs, int iteration_limit, const Verdict &verdict,
                          const RxConfig &config = RxConfig{}, DecodeTrace *trace = nullptr,
                          bool early_stop = true);

// The back end's checksum verdict (descrambled first unless is_fc). An FC
// block always stops at its first pass.
DecodeResult turbo_decode_crc(const BlockLlrs &llrs, int iteration_limit, bool is_fc,
                              const RxConfig &config = RxConfig{}, bool early_stop = true);

int mean_llr(const BlockLlrs &llrs);

// BACK END

Bits descramble(const Bits &bits);

// Checksum of a decision stream: CRC-24 over bits 0 to 103 for the FC,
// CRC-32 after descrambling for a PB.
bool stream_passes(const Bits &decisions, bool is_fc);

// The RX PB body: descrambled decisions without the CRC-32, octet 0 in bits 7:0.
std::vector<uint32_t> body_words(const Bits &decisions);

// The map query answer of the host.
struct MapInfo {
  int slot = 0;
  int bits_per_sym = 0;
  int used_carriers = 0;
};

// The frame-info token broadcast at FC parse.
struct FrameInfo {
  int frame_id = 0;
  int frame_type = 0;
  PbSize pb_size = PbSize::none;
  CodeRate rate = CodeRate::half;
  Robo robo = Robo::off;
  int band = 0;
  int map_slot = 0;
  int gi = 0;
  int pb_count = 0;
  int sym_count = 0;
  int bits_per_sym = 0;
  int used_carriers = 0;
  int iter_limit = 0;
  bool resp_req = false;
  bool fc_fail = false;
  bool refused = false;
  int tone_map = 0;         // FC bits 11:8, the logical map of the query
  bool fields_bad = false;  // refused for undecodable fields, not counted
};

enum class PbResult : uint8_t { pass = 0, fail = 1, dropped = 2, short_pb = 3 };

uint32_t status_word(int frame_id, int pb_idx, PbResult result, int iterations, int mean_llr);

// Transaction-level back end: admission, body buffer and status records. The
// caller reports the host's progress with host_took(), so drops follow the
// host's stalls.
class BackEnd {
 public:
  explicit BackEnd(const RxConfig &config = RxConfig{});

  struct FcOutcome {
    FrameInfo info;
    std::vector<uint32_t> record;  // RX FC stream words
    bool missed = false;
  };

  // An FC block ended with its last stream `decisions`.
  FcOutcome fc_done(int frame_id, const Bits &decisions, const MapInfo &map, int rx_iter_limit);

  // A PB stream starts; returns its verdict. Takes a body slot if it can.
  bool pb_stream(int frame_id, int pb_idx, const Bits &decisions);

  // The decoder's done token for a PB.
  struct Record {
    uint32_t status = 0;
    std::vector<uint32_t> body;  // empty without a body
  };
  Record pb_done(int frame_id, int pb_idx, bool short_pb, int iterations, int mean_llr);

  // The host has read the oldest record (body and status beat).
  void host_took();

  int occupancy() const { return int(fifo_.size()); }
  int reserved() const { return reserved_; }
  int free_slots() const;

 private:
  struct Slot {
    int id;
    int frame_id;
    int pb_idx;
    bool done;    // its record is written, the body waits for the host
    bool passed;  // verdict of the latest stored stream
    std::vector<uint32_t> body;
  };
  RxConfig config_;
  int reserved_ = 0;
  int next_id_ = 0;
  int tags_[4] = {0, 0, 0, 0};  // FC frame ID by the receiver's frame ID, low two bits
  std::deque<Record> fifo_;
  std::deque<int> fifo_slots_;  // slot per record, -1 without a body
  std::vector<Slot> slots_;
};

// WHOLE RECEIVE CHAIN

struct RxSymbol {
  std::vector<Carrier> carriers;  // every used carrier, ascending
  bool erased = false;
};

struct RxFrame {
  BackEnd::FcOutcome fc;
  DecodeResult fc_decode;
  std::vector<RowBeat> rows;            // payload row beats
  std::vector<DecodeResult> decodes;    // per PB, empty for a short PB
  std::vector<BackEnd::Record> records; // per PB, in PB order
};

// One frame from equalized carriers to the back end's records, with the
// decoder running to its verdicts (no backlog cap or deadline). The caller
// owns `back`, and reports the host's reads on it.
RxFrame receive_frame(BackEnd &back, int frame_id, const RxSymbol &fc_symbol,
                      const std::vector<RxSymbol> &payload, const MapInfo &map, int rx_iter_limit,
                      int fc_iter_limit, const RxConfig &config = RxConfig{});

}  // namespace nks::rx
