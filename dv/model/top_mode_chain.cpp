#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "afe_model.h"
#include "chain_steps.h"
#include "channel_model.h"
#include "nks_model.h"
#include "nks_model_chest.h"
#include "nks_model_rx.h"
#include "nks_model_sync.h"
#include "tx_selftest.h"

using namespace nks;
using nks::chain::rx_symbol;
using nks::chain::transform;
using nks::chain::arg;
using nks::selftest::Random;

namespace {

constexpr int kPbs = 32;
constexpr int kIterationLimit = 16;
constexpr long kLead = 4000;       // idle samples ahead of the PPDU
constexpr long kTail = 16000;
constexpr long kInfoDelay = 2000;  // FC block to frame information, in samples

enum class Medium { ideal, taps, fast, slow };

const char *medium_name(Medium medium) {
  switch (medium) {
    case Medium::ideal: return "ideal";
    case Medium::taps: return "three taps";
    case Medium::fast: return "+150 ppm";
    case Medium::slow: return "-150 ppm";
  }
  return "";
}

struct Case {
  Band band = Band::mhz50;
  int gi = 556;
  Medium medium = Medium::ideal;
};

struct Outcome {
  bool received = false;
  std::string why;
  int passed = 0;
  int fc_iterations = 0;
  std::vector<int> iterations;
  std::vector<bool> pb_passed;
  std::vector<double> evm;        // payload symbols, every used carrier
  std::vector<double> evm_low;    // carriers up to 1,228
  std::vector<double> evm_high;   // carriers above 1,228
  std::vector<std::vector<double>> evm_range;  // payload symbols by carrier range, kRanges
  std::vector<int> offsets;
  std::vector<double> wrong_signs;  // share of payload LLRs against the sent bit
  double fc_evm = 0;
  long start_error = 0;
  double preamble_dbfs = 0;  // RMS at the DAC
  double payload_dbfs = 0;
  int clipped = 0;
  int fc_clipped = 0;
};

double db(double ratio) { return 10.0 * std::log10(std::max(ratio, 1e-30)); }

// EQUALIZED POINTS

// The sent point of a carrier in the estimator's scale (2,048 for unit
// power), with the reference phase taken out.
std::complex<double> sent_point(const Cint &bin, int carrier) {
  const double angle = -M_PI / 4.0 * reference_phase(carrier);
  return std::complex<double>(bin.re, bin.im) * std::polar(0.25, angle);
}

// Carrier ranges of the payload EVM by range (lowest carrier of each)
constexpr int kRangeStart[] = {74, 512, 1024, 1229, 1536, 1984};
constexpr int kRanges = 6;

int range_of(int carrier) {
  int range = 0;
  while (range + 1 < kRanges && carrier >= kRangeStart[range + 1]) ++range;
  return range;
}

struct Evm {
  double all = 0;
  double low = 0;
  double high = 0;
  double range[kRanges] = {};
};

Evm symbol_evm(const chest::SymbolOut &out, const std::vector<Cint> &bins) {
  double error[2] = {0, 0};
  double power[2] = {0, 0};
  double range_error[kRanges] = {};
  double range_power[kRanges] = {};
  for (const chest::Beat &beat : out.beats) {
    const std::complex<double> expected = sent_point(bins[size_t(beat.carrier)], beat.carrier);
    const std::complex<double> seen(beat.point_i, beat.point_q);
    const int part = beat.carrier > kLastCarrier30 ? 1 : 0;
    error[part] += std::norm(seen - expected);
    power[part] += std::norm(expected);
    range_error[range_of(beat.carrier)] += std::norm(seen - expected);
    range_power[range_of(beat.carrier)] += std::norm(expected);
  }
  Evm evm;
  for (int r = 0; r < kRanges; ++r) evm.range[r] = range_power[r] > 0 ? db(range_error[r] / range_power[r]) : 0;
  evm.all = db((error[0] + error[1]) / std::max(power[0] + power[1], 1.0));
  evm.low = power[0] > 0 ? db(error[0] / power[0]) : 0;
  evm.high = power[1] > 0 ? db(error[1] / power[1]) : 0;
  return evm;
}

// ONE FRAME

Outcome run_case(const Case &test, uint64_t seed, bool interpolate, bool detaper, int reach, int exact_reach) {
  Outcome outcome;
  Random random(seed);

  // Transmitter
  ToneMap map;
  map.rate = CodeRate::r8_9;
  map.gi = test.gi;
  map.code.fill(uint8_t(ToneCode::qam4096));
  CarrierMask mask;
  mask.band = test.band;
  TxFrame frame;
  frame.fc.type = FrameType::data;
  frame.fc.frame_id = 0x61;
  frame.fc.source = 0x11;
  frame.fc.destination = 0x22;
  frame.fc.response = true;
  frame.pb_size = PbSize::large;
  frame.map = map;
  frame.mask = mask;
  frame.robo_gi = 756;
  const int host_octets = geometry(PbSize::large, CodeRate::r8_9).host_octets;
  for (int p = 0; p < kPbs; ++p) {
    std::vector<uint8_t> octets(static_cast<size_t>(host_octets));
    for (auto &octet : octets) octet = uint8_t(random.next() >> 56);
    frame.pbs.push_back(bits_from_octets(octets));
  }
  const TxResult tx = transmit(frame);
  const Loading loading = payload_loading(map, mask);
  const int used = int(used_carriers(mask).size());
  const long payload_start = kPreambleLength + kFftSize + frame.robo_gi;
  double preamble_power = 0;
  double payload_power = 0;
  for (size_t n = 0; n < tx.dac.size(); ++n) {
    const double power = double(tx.dac[n]) * tx.dac[n] / (2048.0 * 2048.0);
    if (long(n) < kPreambleLength) preamble_power += power;
    if (long(n) >= payload_start) payload_power += power;
  }
  outcome.preamble_dbfs = db(preamble_power / kPreambleLength);
  outcome.payload_dbfs = db(payload_power / double(long(tx.dac.size()) - payload_start));

  // Medium and converter
  top::ChannelConfig channel_config;
  if (test.medium == Medium::taps) channel_config.taps = {{0, 1.0}, {9, 0.3}, {23, -0.12}};
  if (test.medium == Medium::fast) channel_config.clock_offset_ppm = 150;
  if (test.medium == Medium::slow) channel_config.clock_offset_ppm = -150;
  channel_config.seed = seed;
  if (reach > 0) {
    channel_config.resampler_reach = reach;
    channel_config.latency = std::max(channel_config.latency, reach + 64);
  }
  top::Channel channel(channel_config);
  top::Afe afe;

  sync::SyncConfig sync_config;
  sync_config.interpolate = interpolate;
  sync_config.detaper = detaper;
  sync_config.exact_reach = exact_reach;
  sync::Synchronizer synchronizer(sync_config);
  chest::ChannelEstimator estimator;
  estimator.set_mask(mask);
  estimator.set_map(0, map);
  rx::RxConfig rx_config;
  rx_config.body_buffer_pbs = kPbs;  // the host takes every record at once
  rx::BackEnd back(rx_config);
  const rx::MapInfo map_info{0, loading.total, used};

  const long total = kLead + long(tx.dac.size()) + kTail;
  size_t handled = 0;
  long info_due = -1;
  bool fc_decoded = false;
  rx::FrameInfo info;
  chest::SymbolOut fc_out;
  std::vector<chest::SymbolOut> payload_out;
  for (long n = 0; n < total; ++n) {
    const long k = n - kLead;
    const int code = k >= 0 && k < long(tx.dac.size()) ? tx.dac[size_t(k)] : 0;
    const double analog = channel.step(afe.dac(code, true));
    const int sample = afe.adc(analog, synchronizer.gain(), true);
    const long heard = k - channel_config.latency;
    outcome.fc_clipped += afe.clipped() && heard >= kPreambleLength && heard < payload_start ? 1 : 0;
    outcome.clipped += afe.clipped() && heard >= payload_start && heard < long(tx.dac.size()) ? 1 : 0;
    synchronizer.sample(sample);

    for (; handled < synchronizer.blocks.size(); ++handled) {
      const sync::FftInput &block = synchronizer.blocks[handled];
      if (block.token.kind == chest::SymKind::prs) continue;
      if (block.token.kind == chest::SymKind::preamble) {
        estimator.sco(synchronizer.frames.back().sco_q);
      }
      if (block.token.kind == chest::SymKind::payload) outcome.offsets.push_back(block.token.sample_offset);
      estimator.fft_block(transform(block));
      if (block.token.kind == chest::SymKind::fc) info_due = n + kInfoDelay;
    }
    while (!estimator.outputs.empty()) {
      chest::SymbolOut out = estimator.outputs.front();
      estimator.outputs.pop_front();
      if (out.token.kind == chest::SymKind::fc) {
        fc_out = out;
      } else if (out.token.kind == chest::SymKind::payload) {
        payload_out.push_back(out);
      }
    }

    // FC decoding, then the frame information to both units
    if (info_due >= 0 && n >= info_due && !fc_decoded && !fc_out.beats.empty()) {
      fc_decoded = true;
      const int frame_id = fc_out.token.frame_id;
      const std::vector<int32_t> llrs = rx::demap_symbol(rx_symbol(fc_out).carriers, true, fc_out.token.erased);
      rx::InputBuffer buffer(PbSize::fc, CodeRate::half);
      for (const rx::RowBeat &row : rx::fc_rows(llrs)) buffer.write(row);
      const rx::DecodeResult fc_decode = rx::turbo_decode_crc(buffer.llrs(), kIterationLimit, true);
      outcome.fc_iterations = fc_decode.iterations;
      rx::BackEnd probe;
      info = probe.fc_done(frame_id, fc_decode.bits, map_info, kIterationLimit).info;
      synchronizer.frame_info(frame_id, info.frame_type, info.fc_fail, info.sym_count, info.gi, info.map_slot,
                              info.robo, Band(info.band));
      estimator.frame_info(frame_id, Band(info.band), info.fc_fail);
      if (!info.fc_fail) {
        Bits block(fc_decode.bits.begin(), fc_decode.bits.begin() + 128);
        estimator.reencode(frame_id, fc_item(block, used));
      }
    }
  }

  if (synchronizer.frames.empty()) {
    outcome.why = "no frame detected";
    return outcome;
  }
  outcome.start_error = synchronizer.frames.front().start - kLead - channel_config.latency;
  if (fc_out.beats.empty()) {
    outcome.why = "no FC symbol equalized";
    return outcome;
  }
  outcome.fc_evm = symbol_evm(fc_out, tx.bins[0]).all;
  if (info.fc_fail) {
    outcome.why = "FC failed";
    return outcome;
  }
  if (int(payload_out.size()) != tx.fc.symbols) {
    outcome.why = std::to_string(payload_out.size()) + " of " + std::to_string(tx.fc.symbols) +
                  " payload symbols equalized";
    return outcome;
  }
  outcome.received = true;

  std::vector<rx::RxSymbol> payload;
  for (size_t s = 0; s < payload_out.size(); ++s) {
    const Evm evm = symbol_evm(payload_out[s], tx.bins[s + 1]);
    outcome.evm.push_back(evm.all);
    outcome.evm_low.push_back(evm.low);
    outcome.evm_high.push_back(evm.high);
    outcome.evm_range.resize(kRanges);
    for (int r = 0; r < kRanges; ++r) outcome.evm_range[size_t(r)].push_back(evm.range[r]);
    payload.push_back(rx_symbol(payload_out[s]));
  }

  // Sign errors of the payload LLRs against the sent item
  size_t position = 0;
  for (const rx::RxSymbol &symbol : payload) {
    const std::vector<int32_t> llrs = rx::demap_symbol(symbol.carriers, false, symbol.erased);
    long wrong = 0;
    long count = 0;
    for (size_t b = 0; b < llrs.size() && position + b < tx.payload_item.size(); ++b) {
      const bool one = tx.payload_item[position + b] != 0;
      wrong += llrs[b] == 0 || (llrs[b] > 0) == one ? 1 : 0;  // positive favours 0
      ++count;
    }
    position += llrs.size();
    outcome.wrong_signs.push_back(count > 0 ? double(wrong) / double(count) : 0);
  }

  const rx::RxFrame received =
      rx::receive_frame(back, fc_out.token.frame_id, rx_symbol(fc_out), payload, map_info, kIterationLimit,
                        kIterationLimit, rx_config);
  for (size_t p = 0; p < received.records.size(); ++p) {
    const uint32_t status = received.records[p].status;
    const bool pass = ((status >> 13) & 3) == uint32_t(rx::PbResult::pass) &&
                      received.records[p].body.size() * 32 >= size_t(host_octets) * 8 &&
                      bits_from_words(received.records[p].body, host_octets) == frame.pbs[p];
    outcome.pb_passed.push_back(pass);
    outcome.iterations.push_back(int((status >> 15) & 0x1f));
    outcome.passed += pass ? 1 : 0;
  }
  return outcome;
}

std::string range_text(const std::vector<double> &values) {
  if (values.empty()) return "-";
  const auto range = std::minmax_element(values.begin(), values.end());
  char text[64];
  std::snprintf(text, sizeof text, "%.1f to %.1f", *range.first, *range.second);
  return text;
}

}  // namespace

// Every case of the top mode, or those picked by +band, +gi (any guard
// interval) and +medium (0 ideal, 1 three taps, 2 +150 ppm, 3 -150 ppm).
// +interp=0 reads the windows without the interpolator, and +detaper=0 leaves
// the ramps in the windows below GI 744. +exact=R reads the FC and payload
// windows through an exact real interpolator of reach R instead
// (SyncConfig::exact_reach). +reach sets the channel resampler's reach, 6,144
// to resample up to carrier 2,047 (the channel latency follows it).
int main(int argc, char **argv) {
  const uint64_t seed = uint64_t(arg(argc, argv, "seed", 1));
  const long band_pick = arg(argc, argv, "band", -1);
  const long gi_pick = arg(argc, argv, "gi", -1);
  const long medium_pick = arg(argc, argv, "medium", -1);
  const bool interpolate = arg(argc, argv, "interp", 1) != 0;
  const bool detaper = arg(argc, argv, "detaper", 1) != 0;
  const int reach = int(arg(argc, argv, "reach", 0));
  const int exact_reach = int(arg(argc, argv, "exact", 0));
  int cases = 0;
  int exact = 0;
  for (Band band : {Band::mhz30, Band::mhz50}) {
    const std::vector<int> gis = gi_pick > 0 ? std::vector<int>{int(gi_pick)} : std::vector<int>{556, 756, 4712};
    for (int gi : gis) {
      for (Medium medium : {Medium::ideal, Medium::taps, Medium::fast, Medium::slow}) {
        if (band_pick >= 0 && band_pick != long(band)) continue;
        if (medium_pick >= 0 && medium_pick != long(medium)) continue;
        const Outcome outcome = run_case({band, gi, medium}, seed, interpolate, detaper, reach, exact_reach);
        ++cases;
        exact += outcome.passed == kPbs ? 1 : 0;
        std::printf("%s band, GI %d, %s: ", band == Band::mhz50 ? "50 MHz" : "30 MHz", gi, medium_name(medium));
        if (!outcome.received) {
          std::printf("not received (%s), frame start %+ld\n", outcome.why.c_str(), outcome.start_error);
          continue;
        }
        int most = 0;
        double mean = 0;
        for (int i : outcome.iterations) {
          most = std::max(most, i);
          mean += i;
        }
        mean /= std::max<size_t>(1, outcome.iterations.size());
        std::printf("%d of %d PBs, iterations mean %.1f most %d, FC EVM %.1f dB (%d iterations), payload EVM %s dB",
                    outcome.passed, kPbs, mean, most, outcome.fc_evm, outcome.fc_iterations,
                    range_text(outcome.evm).c_str());
        if (band == Band::mhz50) {
          std::printf(" (%s up to carrier 1,228, %s above)", range_text(outcome.evm_low).c_str(),
                      range_text(outcome.evm_high).c_str());
        }
        std::vector<double> percent;
        for (double w : outcome.wrong_signs) percent.push_back(100.0 * w);
        std::printf(", wrong LLR signs %s%%, frame start %+ld, offsets %d to %d, %d FC and %d payload samples clipped\n",
                    range_text(percent).c_str(), outcome.start_error,
                    outcome.offsets.empty() ? 0 : *std::min_element(outcome.offsets.begin(), outcome.offsets.end()),
                    outcome.offsets.empty() ? 0 : *std::max_element(outcome.offsets.begin(), outcome.offsets.end()),
                    outcome.fc_clipped, outcome.clipped);
        std::printf("  DAC RMS %.1f dBFS over the preamble, %.1f dBFS over the payload\n", outcome.preamble_dbfs,
                    outcome.payload_dbfs);
        std::printf("  payload EVM by carriers (worst symbol):");
        for (int r = 0; r < kRanges; ++r) {
          if (outcome.evm_range[size_t(r)].empty() || (band == Band::mhz30 && kRangeStart[r] > kLastCarrier30)) continue;
          const int end = r + 1 < kRanges ? kRangeStart[r + 1] - 1 : kLastCarrier50;
          std::printf(" %d-%d %.1f dB%s", kRangeStart[r], band == Band::mhz30 ? std::min(end, kLastCarrier30) : end,
                      *std::max_element(outcome.evm_range[size_t(r)].begin(), outcome.evm_range[size_t(r)].end()),
                      r + 1 < kRanges ? "," : "");
        }
        std::printf("\n");
        std::printf("  iterations by PB:");
        for (size_t p = 0; p < outcome.iterations.size(); ++p) {
          std::printf(" %d%s", outcome.iterations[p], outcome.pb_passed[p] ? "" : "x");
        }
        std::printf("\n");
        std::fflush(stdout);
      }
    }
  }
  std::printf("%d of %d cases received every PB exact\n", exact, cases);
  return 0;
}
