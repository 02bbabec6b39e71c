#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <mutex>
#include <string>
#include <thread>
#include <vector>

#include "afe_model.h"
#include "chain_steps.h"
#include "channel_model.h"
#include "nks_model.h"
#include "nks_model_chest.h"
#include "nks_model_rx.h"
#include "nks_model_sync.h"
#include "nks_model_tonemap.h"
#include "tx_selftest.h"

using namespace nks;
using nks::chain::rx_symbol;
using nks::chain::transform;
using nks::chain::arg;
using nks::selftest::Random;

namespace {

constexpr int kIterations = 4;
constexpr double kTargetPer = 1e-2;
constexpr long kLead = 4000;       // idle samples ahead of the PPDU
constexpr long kTail = 12000;
constexpr long kInfoDelay = 2000;  // FC block to frame information, in samples
constexpr int kRegions = 4;
constexpr int kImpulseRegion = 1;
constexpr int kRegionUnits = 24;        // allocation units a region, as in top_tonemap
constexpr long kUnitSamples = 1024;     // 4,096 cycles
constexpr double kMainsPeriod = 100000;  // samples

// The reset thresholds, rate offsets and margin of the interface chapter
const std::array<int, 8> kResetThreshold = {43, 55, 64, 68, 86, 113, 142, 171};
const std::array<int, 2> kResetOffset = {27, 44};

struct Options {
  int average_log2 = 3;
  int sound_symbols = 2;  // a sound frame
  int estimates = 16;     // loading loops a region and seed
  int seeds = 3;
  int frames = 4;         // data frames a loop
  int pbs = 8;            // PBs a data frame, fewer where the region is short
  int margin = 0;
  int threads = 2;
  uint64_t seed = 1;
};

long region_start(int r) { return long(r) * kRegionUnits * kUnitSamples; }
long region_end(int r) { return r + 1 < kRegions ? region_start(r + 1) : long(kMainsPeriod); }

// The channel of top_tonemap: multipath, coloured noise, a tone, and bursts
// locked to the mains phase late in region 1
top::ChannelConfig channel_config(double start_phase, uint64_t seed) {
  top::ChannelConfig config;
  config.taps = {{0, 1.0}, {7, 0.35}, {19, -0.15}, {41, 0.06}};
  config.noise_rms = 0.003;
  config.noise_filter = {1.0, 0.7, 0.3};
  config.interferers = {{9.765625e6, 0.01, 0.3}};
  config.impulses.enabled = true;
  config.impulses.mains_period = kMainsPeriod;
  config.impulses.window_start = 0.38;
  config.impulses.window_end = 0.48;
  config.impulses.bursts_per_cycle = 4;
  config.impulses.burst_length = 300;
  config.impulses.amplitude = 0.3;
  // The PPDU's first sample reaches the receiver kLead + latency samples in
  const double phase = start_phase - double(kLead + config.latency) / kMainsPeriod;
  config.mains_phase = phase - std::floor(phase);
  config.seed = seed;
  return config;
}

// RECEPTION

struct Reception {
  bool received = false;
  rx::FrameInfo info;
  chest::SymbolOut fc_out;
  std::vector<chest::SymbolOut> symbols;  // payload or sound symbols
  bool hit = false;                       // an impulse fell inside the PPDU
  int erased = 0;                         // payload or sound symbols erased
};

// One PPDU from the transmit model through the channel, the converter and
// the receive models up to the channel estimator, with the FC decoded as
// the receiver decodes it.
Reception receive(const TxResult &tx, const ToneMap &map, double start_phase, uint64_t seed) {
  Reception reception;
  const top::ChannelConfig config = channel_config(start_phase, seed);
  top::Channel channel(config);
  top::AfeConfig afe_config;
  afe_config.seed = seed ^ 0x5a5a;
  top::Afe afe(afe_config);
  sync::Synchronizer synchronizer{sync::SyncConfig{}};
  chest::ChannelEstimator estimator;
  const CarrierMask mask;
  estimator.set_mask(mask);
  estimator.set_map(0, map);
  const Loading loading = payload_loading(map, mask);
  const int used = int(used_carriers(mask).size());
  const rx::MapInfo map_info{0, loading.total, used};

  const long total = kLead + long(tx.dac.size()) + kTail;
  size_t handled = 0;
  long info_due = -1;
  bool fc_decoded = false;
  for (long n = 0; n < total; ++n) {
    const long k = n - kLead;
    const int code = k >= 0 && k < long(tx.dac.size()) ? tx.dac[size_t(k)] : 0;
    const double analog = channel.step(afe.dac(code, true));
    const long heard = k - config.latency;
    if (channel.in_burst() && heard >= 0 && heard < long(tx.dac.size())) reception.hit = true;
    synchronizer.sample(afe.adc(analog, synchronizer.gain(), true));

    for (; handled < synchronizer.blocks.size(); ++handled) {
      const sync::FftInput &block = synchronizer.blocks[handled];
      if (block.token.kind == chest::SymKind::prs) continue;
      if (block.token.kind == chest::SymKind::preamble) estimator.sco(synchronizer.frames.back().sco_q);
      estimator.fft_block(transform(block));
      if (block.token.kind == chest::SymKind::fc) info_due = n + kInfoDelay;
    }
    while (!estimator.outputs.empty()) {
      chest::SymbolOut out = estimator.outputs.front();
      estimator.outputs.pop_front();
      if (out.token.kind == chest::SymKind::fc) {
        reception.fc_out = out;
      } else if (out.token.kind == chest::SymKind::payload || out.token.kind == chest::SymKind::sound) {
        reception.symbols.push_back(out);
      }
    }

    if (info_due >= 0 && n >= info_due && !fc_decoded && !reception.fc_out.beats.empty()) {
      fc_decoded = true;
      const int frame_id = reception.fc_out.token.frame_id;
      const std::vector<int32_t> llrs =
          rx::demap_symbol(rx_symbol(reception.fc_out).carriers, true, reception.fc_out.token.erased);
      rx::InputBuffer buffer(PbSize::fc, CodeRate::half);
      for (const rx::RowBeat &row : rx::fc_rows(llrs)) buffer.write(row);
      const rx::DecodeResult decode = rx::turbo_decode_crc(buffer.llrs(), kIterations, true);
      rx::BackEnd probe;
      reception.info = probe.fc_done(frame_id, decode.bits, map_info, kIterations).info;
      synchronizer.frame_info(frame_id, reception.info.frame_type, reception.info.fc_fail, reception.info.sym_count,
                              reception.info.gi, reception.info.map_slot, reception.info.robo,
                              Band(reception.info.band));
      estimator.frame_info(frame_id, Band(reception.info.band), reception.info.fc_fail);
      if (!reception.info.fc_fail) {
        Bits block(decode.bits.begin(), decode.bits.begin() + 128);
        estimator.reencode(frame_id, fc_item(block, used));
      }
    }
  }
  for (const chest::SymbolOut &out : reception.symbols) reception.erased += out.token.erased ? 1 : 0;
  reception.received = fc_decoded && !reception.info.fc_fail && int(reception.symbols.size()) == tx.fc.symbols;
  return reception;
}

// A start phase that puts the whole PPDU inside region r
double placement(Random &random, int r, long samples) {
  const long room = region_end(r) - region_start(r) - samples;
  const long start = region_start(r) + (room > 0 ? long(random.below(uint32_t(room))) : 0);
  return double(start) / kMainsPeriod;
}

// SOUNDING

struct Estimate {
  ToneMap map;
  int rate = 0;
  int bits = 0;
  int sound_frames = 0;
  int hit_frames = 0;
  int erased_symbols = 0;  // sound symbols skipped as erased
  bool full = false;
};

Estimate sound_region(const Options &options, uint64_t seed, int r, int loop) {
  Random random(seed * 1000003ull + uint64_t(r) * 7919ull + uint64_t(loop) * 104729ull);
  tonemap::Config config;
  config.average_log2 = options.average_log2;
  config.margin = options.margin;
  config.threshold = kResetThreshold;
  config.rate_offset = kResetOffset;
  tonemap::Estimator estimator;
  estimator.set_config(config);
  Estimate estimate;
  for (int attempt = 0; attempt < 4 * (1 << options.average_log2) && !estimator.region(r).full; ++attempt) {
    TxFrame frame;
    frame.fc.type = FrameType::sound;
    frame.fc.symbols = options.sound_symbols;
    frame.fc.frame_id = int(random.below(256));
    frame.map.gi = 756;
    const TxResult tx = transmit(frame);
    const Reception reception = receive(tx, frame.map, placement(random, r, long(tx.dac.size())), random.next());
    ++estimate.sound_frames;
    estimate.hit_frames += reception.hit ? 1 : 0;
    estimate.erased_symbols += reception.erased;
    if (!reception.received) continue;
    for (const chest::SymbolOut &out : reception.symbols) {
      for (const chest::SoundBeat &beat : out.sound) {
        estimator.beat(beat.carrier, beat.error, beat.last, out.token.frame_id, out.token.sym_idx,
                       out.token.kind == chest::SymKind::sound, out.token.erased, true, r, false, 0,
                       int(out.token.band));
      }
    }
  }
  estimator.evaluate(1 << r);
  const tonemap::RegionResult result = estimator.region(r);
  estimate.full = result.full;
  estimate.rate = result.rate;
  estimate.bits = result.bits;
  estimate.map.rate = CodeRate(result.rate);
  estimate.map.gi = 756;
  for (int g = 0; g < tonemap::kCarriers / 4; ++g) {
    const tonemap::ReadResponse response = estimator.read(r, g);
    for (int k = 0; k < 4; ++k) estimate.map.code[size_t(4 * g + k)] = uint8_t(response.lane[size_t(k)].code);
  }
  return estimate;
}

// DATA

struct Tally {
  long frames = 0;
  long pbs = 0;
  long failed = 0;
  long hit_pbs = 0;     // PBs of frames that an impulse fell in
  long hit_failed = 0;
  long missed = 0;      // frames not received, every PB counted failed
  long erased_symbols = 0;  // payload symbols erased
  long erased_pbs = 0;      // PBs of frames with an erased symbol
  long erased_failed = 0;
  long bits = 0;        // coded bits a symbol, summed over the estimates
  long estimates = 0;
  long sound_frames = 0;
  long sound_hit = 0;
  long short_estimates = 0;  // estimates that did not fill their average
};

TxFrame data_frame(Random &random, const ToneMap &map, int pbs) {
  TxFrame frame;
  frame.fc.type = FrameType::data;
  frame.fc.frame_id = int(random.below(256));
  frame.fc.source = 0x11;
  frame.fc.destination = 0x22;
  frame.pb_size = PbSize::small;
  frame.map = map;
  frame.robo_gi = 756;
  const int host_octets = geometry(PbSize::small, map.rate).host_octets;
  for (int p = 0; p < pbs; ++p) {
    std::vector<uint8_t> octets(size_t(host_octets), 0);
    for (auto &octet : octets) octet = uint8_t(random.next() >> 56);
    frame.pbs.push_back(bits_from_octets(octets));
  }
  return frame;
}

void send_data(const Options &options, uint64_t seed, int r, int loop, const Estimate &estimate, Tally &tally) {
  Random random(seed * 2000003ull + uint64_t(r) * 6151ull + uint64_t(loop) * 49157ull);
  const CarrierMask mask;
  const Loading loading = payload_loading(estimate.map, mask);
  const int used = int(used_carriers(mask).size());
  const rx::MapInfo map_info{0, loading.total, used};
  const int host_octets = geometry(PbSize::small, estimate.map.rate).host_octets;
  rx::RxConfig config;
  config.body_buffer_pbs = 32;
  for (int f = 0; f < options.frames; ++f) {
    // As many PBs as fit the region, up to the frame's own count
    int pbs = options.pbs;
    TxFrame frame = data_frame(random, estimate.map, pbs);
    TxResult tx = transmit(frame);
    while (pbs > 1 && long(tx.dac.size()) > region_end(r) - region_start(r)) {
      --pbs;
      frame.pbs.pop_back();
      tx = transmit(frame);
    }
    const Reception reception = receive(tx, frame.map, placement(random, r, long(tx.dac.size())), random.next());
    ++tally.frames;
    tally.pbs += pbs;
    if (reception.hit) tally.hit_pbs += pbs;
    tally.erased_symbols += reception.erased;
    if (reception.erased > 0) tally.erased_pbs += pbs;
    if (!reception.received) {
      ++tally.missed;
      tally.failed += pbs;
      if (reception.hit) tally.hit_failed += pbs;
      continue;
    }
    std::vector<rx::RxSymbol> payload;
    for (const chest::SymbolOut &out : reception.symbols) payload.push_back(rx_symbol(out));
    rx::BackEnd back(config);
    const rx::RxFrame received = rx::receive_frame(back, reception.fc_out.token.frame_id, rx_symbol(reception.fc_out),
                                                   payload, map_info, kIterations, kIterations, config);
    for (int p = 0; p < pbs; ++p) {
      bool pass = false;
      if (size_t(p) < received.records.size()) {
        const rx::BackEnd::Record &record = received.records[size_t(p)];
        pass = ((record.status >> 13) & 3) == uint32_t(rx::PbResult::pass) &&
               record.body.size() * 32 >= size_t(host_octets) * 8 &&
               bits_from_words(record.body, host_octets) == frame.pbs[size_t(p)];
      }
      if (!pass) {
        ++tally.failed;
        if (reception.hit) ++tally.hit_failed;
        if (reception.erased > 0) ++tally.erased_failed;
      }
    }
  }
}

}  // namespace

// The loading loop of top_tonemap_loading through the models: in each
// region, sound frames placed at random in the region fill one average on
// the reset thresholds, the estimator's map and rate carry data frames
// placed at random in the same region, and every PB is counted.
int main(int argc, char **argv) {
  Options options;
  options.average_log2 = int(arg(argc, argv, "average_log2", options.average_log2));
  options.sound_symbols = int(arg(argc, argv, "sound_symbols", options.sound_symbols));
  options.estimates = int(arg(argc, argv, "estimates", options.estimates));
  options.seeds = int(arg(argc, argv, "seeds", options.seeds));
  options.frames = int(arg(argc, argv, "frames", options.frames));
  options.pbs = int(arg(argc, argv, "pbs", options.pbs));
  options.margin = int(arg(argc, argv, "margin", options.margin));
  options.threads = std::clamp(int(arg(argc, argv, "threads", options.threads)), 1, 3);
  options.seed = uint64_t(arg(argc, argv, "seed", 1));

  std::printf("Tone-map loading loop through the models, channel of top_tonemap (four taps, coloured noise,\n");
  std::printf("a tone at 9.765625 MHz, four bursts a line cycle at mains phase 0.38 to 0.48 in region %d)\n",
              kImpulseRegion);
  std::printf("K %d, %d-symbol sound frames, margin %d, reset thresholds; %d estimates a region, %d data frames\n",
              options.average_log2, options.sound_symbols, options.margin, options.estimates, options.frames);
  std::printf("of up to %d 136-octet PBs on each, %d iterations, seeds %llu to %llu\n\n", options.pbs, kIterations,
              (unsigned long long)options.seed, (unsigned long long)(options.seed + uint64_t(options.seeds) - 1));
  std::fflush(stdout);

  std::vector<Tally> tallies(kRegions);
  std::mutex lock;
  std::atomic<int> next{0};
  const int jobs = kRegions * options.estimates * options.seeds;
  auto worker = [&]() {
    for (int job; (job = next++) < jobs;) {
      const int r = job % kRegions;
      const int loop = (job / kRegions) % options.estimates;
      const uint64_t seed = options.seed + uint64_t(job / (kRegions * options.estimates));
      const Estimate estimate = sound_region(options, seed, r, loop);
      Tally tally;
      send_data(options, seed, r, loop, estimate, tally);
      std::lock_guard<std::mutex> guard(lock);
      Tally &total = tallies[size_t(r)];
      total.frames += tally.frames;
      total.pbs += tally.pbs;
      total.failed += tally.failed;
      total.hit_pbs += tally.hit_pbs;
      total.hit_failed += tally.hit_failed;
      total.missed += tally.missed;
      total.erased_symbols += tally.erased_symbols;
      total.erased_pbs += tally.erased_pbs;
      total.erased_failed += tally.erased_failed;
      total.bits += estimate.bits;
      total.estimates += 1;
      total.sound_frames += estimate.sound_frames;
      total.sound_hit += estimate.hit_frames;
      total.short_estimates += estimate.full ? 0 : 1;
      std::printf("seed %llu region %d estimate %d: %d coded bits a symbol at rate %d from %d sound frames (%d with an "
                  "impulse, %d symbols erased)%s, %ld of %ld PBs failed (%ld of %ld in frames with an impulse, "
                  "%ld of %ld in frames with one of %ld erased symbols)\n",
                  (unsigned long long)seed, r, loop, estimate.bits, estimate.rate, estimate.sound_frames, estimate.hit_frames,
                  estimate.erased_symbols, estimate.full ? "" : ", average not full", tally.failed, tally.pbs,
                  tally.hit_failed, tally.hit_pbs, tally.erased_failed, tally.erased_pbs, tally.erased_symbols);
      std::fflush(stdout);
    }
  };
  std::vector<std::thread> pool;
  for (int t = 0; t < options.threads; ++t) pool.emplace_back(worker);
  for (auto &thread : pool) thread.join();

  bool ok = true;
  std::printf("\n%6s %10s %8s %8s %10s %22s %10s\n", "region", "bits/sym", "PBs", "failed", "PER",
              "failed in hit frames", "result");
  for (int r = 0; r < kRegions; ++r) {
    const Tally &t = tallies[size_t(r)];
    const double per = t.pbs > 0 ? double(t.failed) / double(t.pbs) : 1.0;
    const bool pass = t.pbs >= 100 && per <= kTargetPer && t.short_estimates == 0;
    ok = ok && pass;
    std::printf("%6d %10.0f %8ld %8ld %10.4f %11ld of %-8ld %s\n", r, double(t.bits) / double(std::max(1L, t.estimates)),
                t.pbs, t.failed, per, t.hit_failed, t.hit_pbs, pass ? "met" : "above 1e-2 or too few PBs");
  }
  const double hit_bits = double(tallies[kImpulseRegion].bits) / double(std::max(1L, tallies[kImpulseRegion].estimates));
  for (int r = 0; r < kRegions; ++r) {
    if (r == kImpulseRegion) continue;
    const double bits = double(tallies[size_t(r)].bits) / double(std::max(1L, tallies[size_t(r)].estimates));
    if (hit_bits >= bits) {
      ok = false;
      std::printf("region %d with impulses loads %.0f bits a symbol, not below region %d's %.0f\n", kImpulseRegion,
                  hit_bits, r, bits);
    }
  }
  std::printf("%s model_tonemap_loading: %s\n", ok ? "PASS" : "FAIL",
              ok ? "every region at PB error rate 1e-2 or less, the impulse region loaded lowest"
                 : "a region above 1e-2, short of 100 PBs, or the impulse region not loaded lowest");
  return ok ? 0 : 1;
}
