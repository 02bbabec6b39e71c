#pragma once

#include <cstdint>
#include <functional>
#include <vector>

namespace nks::rx {

// MODES

enum class CodeRate : uint8_t { half = 0, r16_21 = 1, r8_9 = 2 };
enum class Robo : uint8_t { off = 0, mini = 1, standard = 2, high_speed = 3 };
enum class CrcKind : uint8_t { crc24 = 0, crc32 = 1 };

// FIXED-POINT WIDTHS

// Signed two's complement widths of the receive datapath. The defaults are
// the shipped configuration; the accuracy study sweeps them.
struct Widths {
  int point = 14;       // equalized I and Q
  int snr_weight = 8;   // unsigned carrier weight
  int llr = 6;          // channel LLR after weighting
  int llr_sum = 8;      // accumulated copies in the decoder buffer
  int extrinsic = 7;
  int metric = 10;      // state metrics, modulo arithmetic
};

// DEMAPPER

struct Point {
  int32_t i;
  int32_t q;
};

struct DemapSymbol {
  std::vector<Point> points;        // one per used carrier, ascending
  std::vector<uint16_t> weight;     // SNR weight per used carrier
  std::vector<uint8_t> bits;        // bits per used carrier (0..12)
  bool erased = false;
};

// LLRs of one symbol in carrier order, bits of a carrier LSB first as the
// mapper consumes them. Zero-bit carriers give no entries.
std::vector<int32_t> demap_symbol(const DemapSymbol &symbol,
                                  const Widths &widths = Widths{});

// DEINTERLEAVER

struct PbFormat {
  int octets = 136;                 // 16 (FC), 136 or 520
  CodeRate rate = CodeRate::half;
  Robo robo = Robo::off;
};

// One write into the decoder input buffer. The row index counts info rows
// first and parity rows after them. llr[c] belongs to table column c.
struct LlrRow {
  uint32_t row;
  int32_t llr[4];
  bool accumulate;
};

// Rows for the LLR stream of one PB (every copy, in air order).
std::vector<LlrRow> deinterleave_pb(const std::vector<int32_t> &llrs,
                                    const PbFormat &format,
                                    const Widths &widths = Widths{});

// Channel LLRs of one block in decoder order, punctured parity as zero.
struct DecoderInput {
  int octets = 136;
  CodeRate rate = CodeRate::half;
  std::vector<int32_t> systematic;  // 8 * octets, information bit order
  std::vector<int32_t> parity1;     // one per symbol, natural order
  std::vector<int32_t> parity2;     // one per symbol, interleaved order
};

// Applies a row stream to an empty buffer (saturating adds) and reads it out.
DecoderInput rows_to_block(const std::vector<LlrRow> &rows,
                           const PbFormat &format,
                           const Widths &widths = Widths{});

// TURBO DECODER

// Called with the hard decisions of every natural-order half-iteration;
// returning true ends the decode.
using Verdict = std::function<bool(const std::vector<uint8_t> &bits)>;

struct DecodeResult {
  std::vector<std::vector<uint8_t>> decisions;  // per natural-order half
  std::vector<uint8_t> bits;                    // the decisions returned
  int iterations = 0;
  bool passed = false;
  uint32_t mean_llr_magnitude = 0;
};

DecodeResult turbo_decode(const DecoderInput &input, int max_iterations,
                          const Verdict &verdict,
                          const Widths &widths = Widths{});

// Early stop on the PB checksum of the decisions (descrambled first for
// payload blocks).
DecodeResult turbo_decode(const DecoderInput &input, int max_iterations,
                          CrcKind crc, const Widths &widths = Widths{});

// BACK END

// Bits are one per byte, first transmitted bit first.
std::vector<uint8_t> descramble(const std::vector<uint8_t> &bits);
bool crc_check(const std::vector<uint8_t> &bits, CrcKind kind);
CrcKind crc_for_octets(int octets);

struct FcFields {
  bool valid = false;
  uint32_t raw[4] = {0, 0, 0, 0};
  uint32_t frame_type = 0;
  uint32_t pb_count = 0;
  uint32_t octets = 0;
  CodeRate rate = CodeRate::half;
  Robo robo = Robo::off;
  uint32_t tone_map = 0;
  uint32_t symbols = 0;
};

// Parses the 128 decoded FC bits (checksum included).
FcFields parse_fc(const std::vector<uint8_t> &bits);

enum class PbState : uint8_t { pass = 0, fail = 1, dropped = 2 };

struct PbOutcome {
  bool passed = false;
  int iterations = 0;
  uint32_t mean_llr_magnitude = 0;
};

struct StatusRecord {
  uint32_t frame_id = 0;
  uint32_t pb_index = 0;
  PbState state = PbState::pass;
  uint32_t iterations = 0;
  uint32_t mean_llr_magnitude = 0;
  uint32_t word = 0;  // the status beat as seen on the RX PB stream
};

// Records for one admitted frame. held_bodies[k] is the number of PB bodies
// waiting in the body buffer when PB k finishes decoding (host stalls).
std::vector<StatusRecord> status_records(uint32_t frame_id,
                                         const std::vector<PbOutcome> &pbs,
                                         const std::vector<int> &held_bodies);

}  // namespace nks::rx
