#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace nks {

// BIT VECTORS

// One bit per element (0 or 1), first bit on air first.
using Bits = std::vector<uint8_t>;

Bits bits_from_octets(const std::vector<uint8_t> &octets);
std::vector<uint8_t> octets_from_bits(const Bits &bits);
Bits bits_from_words(const std::vector<uint32_t> &words, int octets);
uint64_t bits_field(const Bits &bits, int first, int width);
void set_bits_field(Bits &bits, int first, int width, uint64_t value);

// MODES

// Encodings follow the FC fields and the register map.
enum class PbSize : uint8_t { none = 0, small = 1, large = 2, fc = 3 };
enum class CodeRate : uint8_t { half = 0, r16_21 = 1, r8_9 = 2 };
enum class Robo : uint8_t { off = 0, mini = 1, standard = 2, high_speed = 3 };
enum class Band : uint8_t { mhz30 = 0, mhz50 = 1 };
enum class FrameType : uint8_t { data = 0, sack = 1, sound = 2, beacon = 3 };

// Tone-map codes 0 to 8. Codes 9 to 15 are reserved and load no bits.
enum class ToneCode : uint8_t {
  unloaded = 0,
  bpsk = 1,
  qpsk = 2,
  qam8 = 3,
  qam16 = 4,
  qam64 = 5,
  qam256 = 6,
  qam1024 = 7,
  qam4096 = 8,
};

bool is_reserved(uint8_t code);
int code_bits(uint8_t code);

constexpr int kFftSize = 4096;
constexpr int kCarriers = 2048;        // carrier index 0 to 2047
constexpr int kFirstCarrier = 74;
constexpr int kLastCarrier30 = 1228;
constexpr int kLastCarrier50 = 2047;
constexpr int kRolloff = 496;
constexpr int kMaxGi = 4712;
constexpr int kShortSymbol = 512;
constexpr int kCyclesPerSample = 4;
constexpr int kMaxPbCount = 32;

// BLOCK GEOMETRY

struct BlockGeometry {
  int octets;       // block octets with checksum (16, 136, 520)
  int host_octets;  // 13, 132, 516
  int symbols;      // N
  int info_bits;    // K = 2N
  int parity_bits;  // P, kept after puncturing
  int coded_bits;   // L = K + P
  int info_rows;    // Ri
  int parity_rows;  // Rp
  int step;
  int offset;
};

BlockGeometry geometry(PbSize size, CodeRate rate);
int robo_copies(Robo robo);
PbSize robo_pb_size(Robo robo);

// FIXED POINT

int64_t saturate(int64_t value, int bits);
int64_t wrap(int64_t value, int bits);
bool fits(int64_t value, int bits);

// Adds half an LSB and shifts right arithmetically (round half up).
int64_t round_shift(int64_t value, int shift);

struct Cint {
  int32_t re = 0;
  int32_t im = 0;
  bool operator==(const Cint &other) const { return re == other.re && im == other.im; }
  bool operator!=(const Cint &other) const { return !(*this == other); }
};

// CHECKSUMS

uint32_t crc24(const Bits &bits);
uint32_t crc32(const Bits &bits);

// The checksum goes on air highest-order bit first.
Bits crc24_append(const Bits &bits);
Bits crc32_append(const Bits &bits);

// SCRAMBLER

// x^10 + x^3 + 1, all ones at the start of the block.
Bits scramble(const Bits &bits);

// TURBO ENCODER

uint32_t turbo_interleave(int symbols, uint32_t step);
std::vector<uint32_t> turbo_interleaver(int symbols);
int circulation_state(int symbols, int zero_end_state);

// One constituent step. Returns the parity bit and updates the state.
int rsc_step(int &state, int a, int b);

struct TurboCode {
  Bits info;       // K = 2N input bits
  Bits parity1;    // Y1_j, N bits
  Bits parity2;    // Y2_j, N bits
  int zero_end1 = 0;
  int zero_end2 = 0;
  int circulation1 = 0;
  int circulation2 = 0;
  int end1 = 0;    // state after the encoding pass
  int end2 = 0;
};

TurboCode turbo_encode(const Bits &block);

// PUNCTURING

bool parity_kept(CodeRate rate, int position);

// Kept parity bits in order. Position 2j is Y1_j and 2j+1 is Y2_j.
Bits puncture(const TurboCode &code, CodeRate rate);

// CHANNEL INTERLEAVER

struct InterleavedRow {
  bool parity;
  int row;
};

std::vector<int> row_order(int rows, int step, int offset);
std::vector<InterleavedRow> interlaced_rows(const BlockGeometry &geometry);

// Source of coded bit t: index into info (below K) or K + kept parity index.
std::vector<uint32_t> channel_interleaver_map(PbSize size, CodeRate rate);

Bits channel_interleave(const Bits &info, const Bits &parity, PbSize size, CodeRate rate);

// Checksum, scrambler, encoder, puncturing and interleaver for one block of
// host octets. The FC is never scrambled.
Bits encode_block(const Bits &host_bits, PbSize size, CodeRate rate);

// ROBO AND FC COPIERS

int robo_start(int copy, int copies, int coded_bits, int used_carriers);
Bits robo_copy(const Bits &interleaved, Robo robo, int used_carriers);

// Two bits per used carrier, I then Q.
Bits fc_copy(const Bits &interleaved, int used_carriers);

// FRAME CONTROL

struct FcFields {
  FrameType type = FrameType::data;
  PbSize pb_size = PbSize::none;
  CodeRate rate = CodeRate::half;
  Robo robo = Robo::off;
  int tone_map = 0;
  int pb_count = 0;
  int symbols = 0;
  int gi = 0;
  bool response = false;
  Band band = Band::mhz30;
  int frame_id = 0;
  int source = 0;
  int destination = 0;
  uint32_t host = 0;
};

Bits fc_field_bits(const FcFields &fields);   // 104 bits
Bits fc_block(const FcFields &fields);        // 128 bits with CRC-24
FcFields parse_fc_fields(const Bits &block);

// The FC item of the mapper stream for a 128-bit FC block.
Bits fc_item(const Bits &block, int used_carriers);

// The payload item: every PB coded, in PB order, with ROBO copies.
// Each PB is its host bits (132 or 516 octets).
Bits payload_item(const std::vector<Bits> &pbs, PbSize size, CodeRate rate, Robo robo,
                  int used_carriers);

int pb_coded_bits(PbSize size, CodeRate rate, Robo robo);

// Least S with S * bits_per_symbol >= pb_count * pb_coded_bits.
int symbol_count(int pb_count, int pb_coded_bits, int bits_per_symbol);

// Beats of the mapper stream, four bits each, bit 0 first.
struct BitsBeat {
  uint8_t data = 0;
  uint8_t count = 0;
  bool last = false;
};

std::vector<BitsBeat> to_beats(const Bits &item);

// TONE MAPS AND CARRIERS

struct ToneMap {
  std::array<uint8_t, kCarriers> code{};  // 4-bit code per carrier
  CodeRate rate = CodeRate::half;
  int gi = 556;
};

struct CarrierMask {
  std::array<uint8_t, kCarriers> notched{};  // 1 means notched
  Band band = Band::mhz30;
};

bool carrier_used(const CarrierMask &mask, int carrier);
std::vector<int> used_carriers(const CarrierMask &mask);

// Per used carrier, ascending: its index and its bits (0 means PN fill,
// which reserved codes also give).
struct Loading {
  std::vector<int> carrier;
  std::vector<uint8_t> bits;
  int total = 0;  // bits per symbol
};

Loading payload_loading(const ToneMap &map, const CarrierMask &mask);

// The totals a commit computes for MAP_INFO_A, over the used carriers.
struct MapTotals {
  int bits_per_symbol = 0;
  int loaded_carriers = 0;  // codes 1 to 8
  bool reserved = false;    // a code of 9 to 15
};

MapTotals map_totals(const ToneMap &map, const CarrierMask &mask);
Loading qpsk_loading(const CarrierMask &mask);
Loading sound_loading(const CarrierMask &mask);

// MAPPER

// The PN fill generator, x^10 + x^3 + 1 on r[1..10], all ones after reset().
// next() returns r[1] and then advances the register once.
class PnGenerator {
 public:
  void reset();
  int next();
  uint16_t state() const { return state_; }  // bit k-1 holds r[k]

 private:
  uint16_t state_ = 0x3ff;
};

// Rail levels of a carrier of `width` bits (1 for BPSK and PN fill), bit
// c[0] (first on air) in bit 0 of `bits`. Odd integers, Q is 0 for BPSK.
struct Levels {
  int i = 0;
  int q = 0;
};

Levels rail_levels(uint32_t bits, int width);
int level_power(int width);     // P, mean power of the levels
uint32_t scale_a(int width);    // round(2^21 / sqrt(P))
uint32_t scale_b(int width);    // round(2^21 / sqrt(2P))
int reference_phase(int carrier);  // phi in 0..7, phase phi * pi / 4

// Scaled and rotated point of a carrier, 8,192 per rail for unity power.
Cint carrier_point(Levels levels, int width, int carrier);

// The 4,096 IFFT input bins of one symbol, natural order. Reads the bits
// of the data carriers from `item` at `position` and advances it. Past the
// end of the item the rest of the symbol is pad (PN fill), and a carrier cut
// by the end takes zeros for its missing bits. Used carriers from index
// `pn_from` on are PN carriers (an underrun), and none of their bits is read.
std::vector<Cint> map_symbol(const Bits &item, size_t &position, const Loading &loading,
                             PnGenerator &pn, int pn_from = -1);

// Where a frame went into underrun: the symbol (0 the FC symbol, 1 + i
// payload symbol i) and the first used carrier index that was PN-filled.
struct Underrun {
  int symbol = -1;
  int carrier = 0;
};

// Bins of every symbol of a frame, FC symbol first. An empty payload loading
// total (sound frames) makes every payload carrier a PN carrier.
std::vector<std::vector<Cint>> map_frame(const Bits &fc_item, const Bits &payload_item,
                                         const Loading &fc_loading,
                                         const Loading &payload_loading, int payload_symbols,
                                         Underrun underrun = Underrun{});

// FFT

// 4,096 complex mantissas worth x * 2^exponent, with a saturation flag per
// element. Inputs and outputs are in natural order (time index or bin).
struct FftBlock {
  std::vector<Cint> x;
  std::vector<uint8_t> sat;
  int exponent = 0;
};

constexpr int kFftShiftSum = 9;
constexpr int kIfftShiftSum = 6;

int32_t convergent_round(int64_t value, int shift);   // R(v, k)
int32_t saturate16(int64_t value);                    // S(v)
Cint twiddle(int t);                                  // T[t] = (c, d)
uint32_t bit_reverse(uint32_t value, int bits);

FftBlock fft(const FftBlock &in);
FftBlock ifft(const FftBlock &in);

// The order the unit emits: sample j holds natural index bit_reverse(j, 12).
std::vector<Cint> output_order(const std::vector<Cint> &natural);

// SYMBOL SHAPER

// Block exponent of the mapper's points at the IFFT input (8,192 is 1.0).
constexpr int kMapperExponent = -13;

constexpr int kPreambleLength = 5120;
constexpr int kRampTail = 248;
constexpr int kPrsLength = 2808;

constexpr int kFirstSyncpM = 10;  // SYNCP carriers 8m
constexpr int kLastSyncpM = 153;
constexpr int kCosFraction = 12;  // fractional bits of the period builder's cosine table

std::vector<int32_t> window_table();  // W[0..495]

// The SYNCP period R[0..511] in the pre-window domain, built from the SYNCP
// carriers that the mask leaves. syncp_table() is the reset mask's period.
bool syncp_carrier_kept(const CarrierMask &mask, int m);
std::vector<int32_t> syncp_period(const CarrierMask &mask);
std::vector<int32_t> syncp_table();

// Pre-window levels u[n] of a symbol body from the IFFT output.
std::vector<int32_t> body_levels(const FftBlock &ifft_out);

struct ShapedSymbol {
  std::vector<int32_t> body;  // u[0..4095]
  int gi = 556;
};

// The receiver's FFT window starts this many samples after the symbol's
// extended start, and carrier k comes out of it turned by
// exp(-j 2 pi k turn / 4096).
int fft_window_offset(int gi);
int fft_window_turn(int gi);

// Length of a PPDU in samples: preamble, FC symbol, payload symbols and the
// falling tail of the last symbol.
long ppdu_samples(int fc_gi, int payload_symbols, int gi);

// Air time in cycles that a frame is checked against at sizing. With a
// response it includes RIFS and a SACK of a preamble and an FC symbol at
// the same FC guard interval.
long air_time_cycles(int fc_gi, int payload_symbols, int gi, bool response, long rifs_cycles);

// DAC codes of a PPDU: the preamble, then symbols[0] (the FC symbol) and
// the payload symbols.
std::vector<int32_t> shape_ppdu(const std::vector<ShapedSymbol> &symbols);

// The same with the period `syncp`. A late symbol (index, FC symbol 0) is
// not sent, and the PPDU ends with the falling tail of the segment before it.
std::vector<int32_t> shape_ppdu(const std::vector<ShapedSymbol> &symbols, const std::vector<int32_t> &syncp,
                                int late_symbol = -1);

// DAC codes of a priority-resolution signal.
std::vector<int32_t> shape_prs();
std::vector<int32_t> shape_prs(const std::vector<int32_t> &syncp);

// WHOLE TRANSMITTER

// The transmitter sizes the frame itself: the FC's PB size, rate, ROBO mode,
// PB count, symbol count, GI and band are filled in from the frame, the tone
// map and the mask. A sound frame takes its symbol count from fc.symbols.
struct TxFrame {
  FcFields fc;            // type, tone map number, IDs, response and host field
  std::vector<Bits> pbs;  // host bits of each PB (132 or 516 octets)
  PbSize pb_size = PbSize::small;
  Robo robo = Robo::off;
  ToneMap map;            // the map named by fc.tone_map
  CarrierMask mask;
  int robo_gi = 756;      // FC symbol and ROBO payload symbols
  Underrun underrun;
  CarrierMask preamble_mask;  // the mask of the shaper's active period, the reset mask until a commit swaps it
};

struct TxResult {
  FcFields fc;
  Bits fc_block;
  Bits fc_item;
  Bits payload_item;
  std::vector<std::vector<Cint>> bins;  // IFFT inputs, FC symbol first
  std::vector<FftBlock> bodies;         // IFFT outputs
  std::vector<ShapedSymbol> symbols;
  std::vector<int32_t> dac;             // the whole PPDU
};

TxResult transmit(const TxFrame &frame);

// A frame from the three descriptor words and the PB bodies of the TX
// streams (33 or 129 words each).
TxFrame frame_from_descriptor(const std::array<uint32_t, 3> &descriptor,
                              const std::vector<std::vector<uint32_t>> &bodies, int station,
                              const ToneMap &map, const CarrierMask &mask, int robo_gi);

}  // namespace nks

#include "nks_model_rx.h"
