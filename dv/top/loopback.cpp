#include "loopback.h"

#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vnks_loopback_tb_top__Dpi.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace nks::top {

namespace {

bool chance(Random &random, double probability) {
  if (probability >= 1.0) return true;
  if (probability <= 0.0) return false;
  return random.uniform() < probability;
}

}  // namespace

// TX SOURCE

void TxSource::push(const HostFrame &frame) {
  for (int k = 0; k < 3; ++k) descriptor_words_.push_back({frame.descriptor[k], k == 2});
  push_bodies(frame);
}

void TxSource::push_bodies(const HostFrame &frame) {
  for (const auto &body : frame.bodies) {
    for (size_t k = 0; k < body.size(); ++k) body_words_.push_back({body[k], k + 1 == body.size()});
  }
}

void TxSource::push_descriptor_words(const std::vector<uint32_t> &words) {
  for (size_t k = 0; k < words.size(); ++k) descriptor_words_.push_back({words[k], k + 1 == words.size()});
}

void TxSource::clear() {
  descriptor_words_.clear();
  body_words_.clear();
  descriptor_valid_ = false;
  body_valid_ = false;
  first_descriptor_cycle = -1;
  first_body_cycle = -1;
}

void TxSource::drive(Pins &pins, Random &random, bool enabled) {
  if (!enabled) {
    descriptor_valid_ = false;
    body_valid_ = false;
  } else {
    if (!descriptor_valid_ && !descriptor_words_.empty()) descriptor_valid_ = !chance(random, gap);
    if (!body_valid_ && !body_words_.empty()) body_valid_ = !chance(random, gap);
  }
  pins.s_axis_txfc_tvalid(descriptor_valid_);
  pins.s_axis_txfc_tdata(descriptor_valid_ ? descriptor_words_.front().data : 0);
  pins.s_axis_txfc_tlast(descriptor_valid_ ? descriptor_words_.front().last : 0);
  pins.s_axis_txpb_tvalid(body_valid_);
  pins.s_axis_txpb_tdata(body_valid_ ? body_words_.front().data : 0);
  pins.s_axis_txpb_tlast(body_valid_ ? body_words_.front().last : 0);
}

void TxSource::observe(const Pins &pins, long cycle) {
  if (descriptor_valid_ && pins.s_axis_txfc_tready()) {
    descriptor_words_.pop_front();
    descriptor_valid_ = false;
    ++descriptor_beats;
    if (first_descriptor_cycle < 0) first_descriptor_cycle = cycle;
  }
  if (body_valid_ && pins.s_axis_txpb_tready()) {
    body_words_.pop_front();
    body_valid_ = false;
    ++body_beats;
    if (first_body_cycle < 0) first_body_cycle = cycle;
  }
}

// PB ORDER

void PbOrder::fc_record(const std::vector<uint32_t> &words, long cycle) {
  const bool passed = (words[0] >> 4) & 1;
  const bool admitted = (words[0] >> 5) & 1;
  if ((words[0] & 0xf) != kRecordFc || !passed || !admitted || words.size() != 5) return;
  std::vector<uint8_t> octets;
  for (int k = 0; k < 13; ++k) octets.push_back(uint8_t(words[size_t(1 + k / 4)] >> (8 * (k % 4))));
  const Bits bits = bits_from_octets(octets);
  const int type = int(bits_field(bits, 0, 2));
  const int count = int(bits_field(bits, 12, 6));
  const bool carries_pbs = type == int(FrameType::data) || type == int(FrameType::beacon);
  if (!carries_pbs || count == 0) return;
  open_.push_back({int(bits_field(bits, 48, 8)), count, 0, cycle});
}

void PbOrder::status(uint32_t status, long cycle, std::vector<std::string> &errors) {
  ++statuses;
  const int tag = int(status & 0xff);
  const int index = int((status >> 8) & 0x1f);
  const std::string pb = "status " + hex(status) + " (frame " + std::to_string(tag) + " PB " +
                         std::to_string(index) + ") at cycle " + std::to_string(cycle);
  if (open_.empty()) {
    errors.push_back(pb + " with no admitted frame waiting for PBs: reported twice or never announced");
    return;
  }
  Frame &head = open_.front();
  if (tag != head.tag) {
    errors.push_back(pb + " while frame " + std::to_string(head.tag) + " still misses PBs " +
                     std::to_string(head.next) + " to " + std::to_string(head.count - 1));
    open_.pop_front();
    return;
  }
  if (index < head.next) {
    errors.push_back(pb + " after PB " + std::to_string(head.next - 1) + " of that frame: duplicated or out of order");
    return;
  }
  if (index >= head.count) {
    errors.push_back(pb + " past the frame's " + std::to_string(head.count) + " PBs");
    return;
  }
  if (index > head.next) {
    errors.push_back(pb + " skips PBs " + std::to_string(head.next) + " to " + std::to_string(index - 1));
  }
  head.next = index + 1;
  if (head.next == head.count) open_.pop_front();
}

std::string PbOrder::incomplete() const {
  std::string text;
  for (const Frame &frame : open_) {
    text += (text.empty() ? "" : ", ") + std::string("frame ") + std::to_string(frame.tag) + " (FC record at cycle " +
            std::to_string(frame.cycle) + ") without PBs " + std::to_string(frame.next) + " to " +
            std::to_string(frame.count - 1);
  }
  return text;
}

// RX SINK

void RxSink::drive(Pins &pins, Random &random) {
  fc_ready_ = chance(random, ready) && !fc_held;
  pb_ready_ = chance(random, ready);
  pins.m_axis_rxfc_tready(fc_ready_);
  pins.m_axis_rxpb_tready(pb_ready_);
}

void RxSink::clear() {
  order.clear();
  fc_held_ = Held{};
  pb_held_ = Held{};
  fc_partial_ = RxRecord{};
  pb_partial_ = RxPacket{};
}

// A source holds tvalid and its data until the beat moves.
void RxSink::check_hold(const char *name, Held &held, bool valid, bool ready_now, uint32_t data,
                        bool user, bool last, std::vector<std::string> &errors) {
  if (held.valid && (!valid || held.data != data || held.user != user || held.last != last)) {
    errors.push_back(std::string(name) + " changed or dropped a beat that was not taken");
  }
  held.valid = valid && !ready_now;
  held.data = data;
  held.user = user;
  held.last = last;
}

void RxSink::observe(const Pins &pins, long cycle, std::vector<std::string> &errors) {
  const bool fc_valid = pins.m_axis_rxfc_tvalid();
  const uint32_t fc_data = uint32_t(pins.m_axis_rxfc_tdata());
  const bool fc_user = pins.m_axis_rxfc_tuser();
  const bool fc_last = pins.m_axis_rxfc_tlast();
  check_hold("m_axis_rxfc", fc_held_, fc_valid, fc_ready_, fc_data, fc_user, fc_last, errors);
  if (fc_valid && fc_ready_) {
    if (fc_user) errors.push_back("m_axis_rxfc tuser is 1");
    fc_partial_.words.push_back(fc_data);
    if (fc_last) {
      fc_partial_.cycle = cycle;
      if (check_order) order.fc_record(fc_partial_.words, cycle);
      records.push_back(fc_partial_);
      fc_partial_ = RxRecord{};
    } else if (fc_partial_.words.size() >= 5) {
      errors.push_back("m_axis_rxfc record longer than five words");
    }
  }

  const bool pb_valid = pins.m_axis_rxpb_tvalid();
  const uint32_t pb_data = uint32_t(pins.m_axis_rxpb_tdata());
  const bool pb_user = pins.m_axis_rxpb_tuser();
  const bool pb_last = pins.m_axis_rxpb_tlast();
  check_hold("m_axis_rxpb", pb_held_, pb_valid, pb_ready_, pb_data, pb_user, pb_last, errors);
  if (pb_valid && pb_ready_) {
    if (pb_user) {
      if (!pb_last) errors.push_back("m_axis_rxpb status beat without tlast");
      pb_partial_.status = pb_data;
      pb_partial_.cycle = cycle;
      if (check_order) order.status(pb_data, cycle, errors);
      packets.push_back(pb_partial_);
      pb_partial_ = RxPacket{};
    } else {
      if (pb_last) errors.push_back("m_axis_rxpb tlast on a body beat");
      pb_partial_.body.push_back(pb_data);
      if (pb_partial_.body.size() > 129) errors.push_back("m_axis_rxpb body longer than 129 words");
    }
  }
}

// BENCH

Bench::Bench(int argc, char **argv, const char *name, const BenchConfig &config)
    : context_(new VerilatedContext), random(selftest::seed_from_args(argc, argv)), name_(name),
      config_(config) {
  // Plusargs such as +verilator+rand+reset+2 must be seen before the model exists
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top_.reset(new Vnks_loopback_tb_top(context_.get()));
  seed = selftest::seed_from_args(argc, argv);

  for (int s = 0; s < kStations; ++s) {
    pins[s] = Pins(top_.get(), s);
    AfeConfig afe;
    afe.tick_phase = config_.tick_phase[s];
    afe.seed = seed * 16 + uint64_t(s);
    afe_[s].reset(new Afe(afe));
    ChannelConfig channel = config_.channel;
    channel.impulses.mains_period = config_.mains_period;
    channel.mains_phase = config_.mains_phase;
    channel.seed = seed * 16 + 8 + uint64_t(s);
    channel_[s].reset(new Channel(channel));
  }

  // rst_n falls before the first edge
  top_->clk = 0;
  for (int s = 0; s < kStations; ++s) pins[s].rst_n(1);
  top_->eval();
  for (int s = 0; s < kStations; ++s) pins[s].rst_n(0);
  top_->eval();
}

Bench::~Bench() {
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
}

void Bench::set_mains_period(double period) {
  for (int s = 0; s < kStations; ++s) channel_[s]->set_mains_period(period);
}

void Bench::shift_mains_phase(double turns) {
  for (int s = 0; s < kStations; ++s) channel_[s]->shift_mains_phase(turns);
}

void Bench::set_reset(int station, bool asserted) {
  if (asserted && rst_n_[station]) {
    tx[station].clear();
    rx[station].clear();
    pending_write[station] = PendingAccess{};
    pending_read[station] = PendingAccess{};
    burst_open_[station] = false;
  }
  if (!asserted && !rst_n_[station]) release_cycle[station] = cycle_;
  rst_n_[station] = !asserted;
}

// Register port: AW and W offered together, B and R always ready.
void Bench::drive_register_port(int s) {
  Pins &p = pins[s];
  PendingAccess &w = pending_write[s];
  PendingAccess &r = pending_read[s];
  const bool live = rst_n_[s];
  p.s_axil_awvalid(live && w.active && w.address_cycle < 0);
  p.s_axil_awaddr(w.active ? w.address : 0);
  p.s_axil_wvalid(live && w.active && w.data_cycle < 0);
  p.s_axil_wdata(w.active ? w.data : 0);
  p.s_axil_wstrb(w.active ? w.strobe : 0);
  p.s_axil_bready(1);
  p.s_axil_arvalid(live && r.active && r.address_cycle < 0);
  p.s_axil_araddr(r.active ? r.address : 0);
  p.s_axil_rready(1);
}

void Bench::observe_register_port(int s) {
  const Pins &p = pins[s];
  PendingAccess &w = pending_write[s];
  PendingAccess &r = pending_read[s];
  const bool live = rst_n_[s];
  const bool aw = live && w.active && w.address_cycle < 0 && p.s_axil_awready();
  const bool wd = live && w.active && w.data_cycle < 0 && p.s_axil_wready();
  if (p.s_axil_bvalid()) {
    if (!w.active || w.done || w.address_cycle < 0 || w.data_cycle < 0) {
      protocol_errors.push_back("bvalid without a write in progress on station " + std::to_string(s));
    } else {
      w.result.resp = uint32_t(p.s_axil_bresp());
      w.response_cycle = cycle_;
      w.done = true;
    }
  }
  if (aw) w.address_cycle = cycle_;
  if (wd) w.data_cycle = cycle_;

  const bool ar = live && r.active && r.address_cycle < 0 && p.s_axil_arready();
  if (p.s_axil_rvalid()) {
    if (!r.active || r.done || r.address_cycle < 0) {
      protocol_errors.push_back("rvalid without a read in progress on station " + std::to_string(s));
    } else {
      r.result.data = uint32_t(p.s_axil_rdata());
      r.result.resp = uint32_t(p.s_axil_rresp());
      r.response_cycle = cycle_;
      r.done = true;
    }
  }
  if (ar) r.address_cycle = cycle_;
}

void Bench::check_reset_outputs(int s) {
  const Pins &p = pins[s];
  const bool quiet = !p.s_axil_awready() && !p.s_axil_wready() && !p.s_axil_arready() &&
                     !p.s_axil_bvalid() && !p.s_axil_rvalid() && !p.s_axis_txfc_tready() &&
                     !p.s_axis_txpb_tready() && !p.m_axis_rxfc_tvalid() && !p.m_axis_rxpb_tvalid() &&
                     !p.irq() && !p.afe_tx_en() && !p.afe_rx_en() && p.dac_data() == 0 &&
                     p.afe_gain() == kResetGain;
  if (!quiet) {
    const std::string outputs = std::string(p.s_axil_awready() ? " awready" : "") + (p.s_axil_wready() ? " wready" : "") +
                                (p.s_axil_arready() ? " arready" : "") + (p.s_axil_bvalid() ? " bvalid" : "") +
                                (p.s_axil_rvalid() ? " rvalid" : "") + (p.s_axis_txfc_tready() ? " txfc_tready" : "") +
                                (p.s_axis_txpb_tready() ? " txpb_tready" : "") +
                                (p.m_axis_rxfc_tvalid() ? " rxfc_tvalid" : "") +
                                (p.m_axis_rxpb_tvalid() ? " rxpb_tvalid" : "") + (p.irq() ? " irq" : "") +
                                (p.afe_tx_en() ? " afe_tx_en" : "") + (p.afe_rx_en() ? " afe_rx_en" : "") +
                                (p.dac_data() ? " dac_data" : "") + (p.afe_gain() != kResetGain ? " afe_gain" : "");
    check(false, "station " + std::to_string(s) + " outputs not at their reset values while rst_n is low (" +
                     outputs.substr(1) + "), cycle " + std::to_string(cycle_));
  }
}

void Bench::check_enables(int s) {
  const Pins &p = pins[s];
  const bool tx_en = p.afe_tx_en();
  const bool rx_en = p.afe_rx_en();
  if (tx_en) last_tx_high_[s] = cycle_;
  if (rx_en) last_rx_high_[s] = cycle_;
  if ((tx_en && cycle_ - last_rx_high_[s] <= kRxEnableGuard) ||
      (rx_en && cycle_ - last_tx_high_[s] <= kRxEnableGuard)) {
    check(false, "station " + std::to_string(s) + " afe_rx_en high within 16 cycles of afe_tx_en, cycle " +
                     std::to_string(cycle_));
  }
}

// A burst starts when afe_tx_en rises. A sample is taken in every cycle that
// follows an afe_tick, where dac_data has just moved.
void Bench::watch_dac(int s) {
  const Pins &p = pins[s];
  const bool tx_en = p.afe_tx_en();
  DacBurst &burst = open_burst_[s];
  if (tx_en && !burst_open_[s]) {
    burst = DacBurst{};
    burst.start = cycle_;
    burst.after_tick = previous_tick_[s];
    burst_open_[s] = true;
  }
  if (burst_open_[s] && !tx_en) {
    bursts[s].push_back(burst);
    burst_open_[s] = false;
  }
  if (burst_open_[s]) {
    ++burst.cycles;
    if (previous_tick_[s]) burst.samples.push_back(p.dac_sample());
  }
}

void Bench::cycle() {
  // AFE ticks and the medium, one sample a receiver tick
  for (int s = 0; s < kStations; ++s) {
    tick_[s] = afe_[s]->clock();
    pins[s].afe_tick(tick_[s]);
    pins[s].rst_n(rst_n_[s]);
  }
  for (int s = 0; s < kStations; ++s) {
    const int other = 1 - s;
    const bool mains = channel_[other]->mains_high();
    if (mains && !previous_mains_[s]) mains_rise[s] = cycle_;
    previous_mains_[s] = mains;
    pins[s].mains_zc(mains);
    if (!tick_[s]) continue;
    const double sent = afe_[other]->dac(pins[other].dac_sample(), pins[other].afe_tx_en());
    double heard = channel_[other]->step(sent);
    if (!remote[s].empty()) {
      heard += afe_[s]->dac(remote[s].front(), true);
      remote[s].pop_front();
    }
    const int code = afe_[s]->adc(heard, int(pins[s].afe_gain()), pins[s].afe_rx_en());
    if (afe_[s]->clipped()) clipped[s].push_back(cycle_);
    pins[s].adc_data(uint64_t(code) & 0xfff);
  }

  // Host side
  for (int s = 0; s < kStations; ++s) {
    tx[s].drive(pins[s], random, rst_n_[s]);
    rx[s].drive(pins[s], random);
    drive_register_port(s);
  }

  top_->clk = 0;
  top_->eval();

  // Outputs as the rising edge sees them
  for (int s = 0; s < kStations; ++s) {
    // Before the first clock edge the internal reset may not have changed
    // at all, and the simulator then leaves reset flops untouched until an
    // edge, so the outputs are checked from the first edge on.
    if (!rst_n_[s] && cycle_ > 0) check_reset_outputs(s);
    if (rst_n_[s]) {
      tx[s].observe(pins[s], cycle_);
      rx[s].observe(pins[s], cycle_, protocol_errors);
      observe_register_port(s);
    }
    if (cycle_ > 0) {
      check_enables(s);
      watch_dac(s);
    }
    previous_tick_[s] = tick_[s];
  }

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;

  if (!protocol_errors.empty()) fail(protocol_errors.front());
  if (context_->gotError()) fail("an assertion fired in the design, cycle " + std::to_string(cycle_));
  if (context_->gotFinish()) fail("the design called $finish or $stop, cycle " + std::to_string(cycle_));
  if (cycle_ >= config_.max_cycles) fail("cycle watchdog at " + std::to_string(cycle_) + " cycles");
}

void Bench::run(long cycles) {
  for (long k = 0; k < cycles; ++k) cycle();
}

void Bench::start_write(int station, uint32_t address, uint32_t data, uint32_t strobe) {
  PendingAccess &w = pending_write[station];
  w = PendingAccess{};
  w.active = true;
  w.address = address;
  w.data = data;
  w.strobe = strobe;
}

void Bench::start_read(int station, uint32_t address) {
  PendingAccess &r = pending_read[station];
  r = PendingAccess{};
  r.active = true;
  r.address = address;
}

constexpr long kAccessTimeout = 2000;

Access Bench::write(int station, uint32_t address, uint32_t data, uint32_t strobe) {
  start_write(station, address, data, strobe);
  PendingAccess &w = pending_write[station];
  if (!run_until([&] { return w.done; }, kAccessTimeout)) {
    fail("register write to " + hex(address) + " on station " + std::to_string(station) + " never answered");
  }
  w.active = false;
  return w.result;
}

Access Bench::read(int station, uint32_t address) {
  start_read(station, address);
  PendingAccess &r = pending_read[station];
  if (!run_until([&] { return r.done; }, kAccessTimeout)) {
    fail("register read of " + hex(address) + " on station " + std::to_string(station) + " never answered");
  }
  r.active = false;
  return r.result;
}

void Bench::write_ok(int station, uint32_t address, uint32_t data) {
  const Access access = write(station, address, data);
  check(access.resp == kRespOkay, "write of " + hex(data) + " to " + hex(address) + " answered " + hex(access.resp));
}

uint32_t Bench::read_ok(int station, uint32_t address) {
  const Access access = read(station, address);
  check(access.resp == kRespOkay, "read of " + hex(address) + " answered " + hex(access.resp));
  return access.data;
}

// Waits out a TM_COMMIT request and checks that it took effect.
void Bench::commit(int station, uint32_t request) {
  write_ok(station, kRegTmCommit, request);
  uint32_t state = 0;
  const long start = cycle_;
  do {
    state = read_ok(station, kRegTmCommit);
    if (cycle_ - start > 20000) fail("commit " + hex(request) + " still pending after 20,000 cycles");
  } while (state & (1u << 31));
  check((state & 0x10f) == request, "TM_COMMIT reads back " + hex(state) + " after request " + hex(request));
  check(!(state & (1u << 30)), "commit " + hex(request) + " refused");
  const uint32_t causes = read_ok(station, kRegIrqStatus);
  check(causes & (1u << 3), "IRQ_STATUS[3] not set by a commit");
  write_ok(station, kRegIrqStatus, 1u << 3);
}

void Bench::setup(int station, const StationSetup &setup) {
  const int s = station;
  if (boundary_tap) boundary_tap->tables(s, setup.map, setup.mask);
  check(read_ok(s, kRegId) == kBlockId, "ID register");
  write_ok(s, kRegStation, uint32_t(setup.station_number));
  write_ok(s, kRegLineCfg, uint32_t(setup.line_cycles));
  write_ok(s, kRegRoboGi, uint32_t(setup.robo_gi));
  write_ok(s, kRegRxCfg, uint32_t(setup.iteration_limit) | (setup.early_stop ? 1u << 8 : 0u));

  // One region over the whole beacon period, and the map over every line cycle
  write_ok(s, kRegAccessRegion, setup.access_region);
  write_ok(s, kRegTmRegion, (1u << 31) | (uint32_t(setup.tone_map) << 16));

  // Mask and band first, so the map's totals are counted over them
  if (setup.commit_mask) {
    for (int w = 0; w < kCarriers / 32; ++w) {
      uint32_t word = 0;
      for (int k = 0; k < 32; ++k) word |= uint32_t(setup.mask.notched[32 * w + k] & 1) << k;
      write_ok(s, kRegMaskStage + 4 * w, word);
    }
    write_ok(s, kRegBandStage, uint32_t(setup.mask.band));
    commit(s, 1u << 8);
  }
  const uint32_t used = uint32_t(used_carriers(setup.mask).size());
  check(read_ok(s, kRegMaskInfo) == (used | (uint32_t(setup.mask.band) << 16)), "MASK_INFO after setup");

  for (int w = 0; w < kCarriers / 8; ++w) {
    uint32_t word = 0;
    for (int k = 0; k < 8; ++k) word |= uint32_t(setup.map.code[8 * w + k] & 0xf) << (4 * k);
    write_ok(s, kRegTmStage + 4 * w, word);
  }
  write_ok(s, kRegTmStageCfg, uint32_t(setup.map.rate) | (uint32_t(setup.map.gi) << 16));
  commit(s, uint32_t(setup.tone_map));

  const MapTotals totals = map_totals(setup.map, setup.mask);
  const uint32_t info_a = uint32_t(totals.bits_per_symbol) | (uint32_t(totals.reserved) << 15) |
                          (uint32_t(totals.loaded_carriers) << 16);
  const uint32_t info_b = uint32_t(setup.map.rate) | (uint32_t(setup.map.gi) << 16) | (1u << 31);
  const uint32_t seen_a = read_ok(s, kRegMapInfoA + 8 * uint32_t(setup.tone_map));
  const uint32_t seen_b = read_ok(s, kRegMapInfoB + 8 * uint32_t(setup.tone_map));
  check(seen_a == info_a, "MAP_INFO_A reads " + hex(seen_a) + ", model totals give " + hex(info_a));
  check(seen_b == info_b, "MAP_INFO_B reads " + hex(seen_b) + ", expected " + hex(info_b));

  write_ok(s, kRegIrqStatus, 0x1ff);
  write_ok(s, kRegIrqEnable, 0x1ff);
  write_ok(s, kRegCtrl, 0x3 | (setup.auto_sack ? 0x4u : 0u));
}

bool Bench::check(bool condition, const std::string &what) {
  ++checks_;
  if (!condition) {
    if (failures_ < 40) std::fprintf(stderr, "  check failed: %s\n", what.c_str());
    if (failures_ == 0) first_failure_ = what;
    ++failures_;
  }
  return condition;
}

void Bench::fail(const std::string &what) {
  ++checks_;
  if (failures_ == 0) first_failure_ = what;
  ++failures_;
  std::fprintf(stderr, "  stopped: %s\n", what.c_str());
  throw Failure{what};
}

int Bench::finish() {
  std::fprintf(stderr, "  %ld cycles\n", cycle_);
  for (int s = 0; s < kStations; ++s) {
    const std::string missing = rx[s].order.incomplete();
    check(missing.empty(), "station " + std::to_string(s) + " ended with " + missing);
    if (rx[s].order.statuses > 0) {
      std::fprintf(stderr, "  station %d: %ld PB statuses, each once and in order\n", s, rx[s].order.statuses);
    }
  }
  if (failures_ == 0 && checks_ > 0) {
    std::printf("PASS %s seed %llu (%ld checks, %ld cycles)\n", name_,
                static_cast<unsigned long long>(seed), checks_, cycle_);
    return 0;
  }
  if (checks_ == 0) {
    std::printf("FAIL %s: no checks ran\n", name_);
  } else {
    std::printf("FAIL %s: %ld of %ld checks failed, first: %s\n", name_, failures_, checks_,
                first_failure_.c_str());
  }
  return 1;
}

// RECEIVE BOUNDARIES

BoundaryTap *boundary_tap = nullptr;

// LOG HELPERS

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string words_text(const std::vector<uint32_t> &words) {
  std::string text;
  for (uint32_t word : words) text += (text.empty() ? "" : " ") + hex(word);
  return text;
}

long plusarg(int argc, char **argv, const char *name, long fallback) {
  const size_t length = std::strlen(name);
  for (int k = 1; k < argc; ++k) {
    if (argv[k][0] == '+' && std::strncmp(argv[k] + 1, name, length) == 0 && argv[k][1 + length] == '=') {
      return std::strtol(argv[k] + 2 + length, nullptr, 0);
    }
  }
  return fallback;
}

std::string test_name(int argc, char **argv, const char *fallback) {
  for (int k = 1; k < argc; ++k) {
    if (std::strncmp(argv[k], "+test=", 6) == 0) return argv[k] + 6;
  }
  return fallback;
}

void dump_state(Bench &bench, int station) {
  const std::pair<const char *, uint32_t> registers[] = {
      {"STATUS", kRegStatus},           {"IRQ_STATUS", kRegIrqStatus},         {"TX_QUEUE", kRegTxQueue},
      {"MISSED_COUNT", kRegMissedCount}, {"DROPPED_COUNT", kRegDroppedCount}, {"FC_FAIL_COUNT", kRegFcFailCount},
      {"PB_LEN_ERR_COUNT", kRegPbLenErrCount}, {"LINE_PERIOD", kRegLinePeriod},
  };
  for (const auto &entry : registers) {
    std::fprintf(stderr, "  station %d %s = %s\n", station, entry.first, hex(bench.read(station, entry.second).data).c_str());
  }
}

// MODEL SIDE

HostFrame random_data_frame(Random &random, int tag, int pb_count, int map, int priority,
                            bool response, int destination) {
  HostFrame frame;
  frame.descriptor[0] = uint32_t(tag & 0xff) | (uint32_t(PbSize::small) << 10) |
                        (uint32_t(map & 0xf) << 14) | (uint32_t(pb_count) << 18) |
                        (uint32_t(priority & 3) << 24) | (uint32_t(response) << 26);
  frame.descriptor[1] = uint32_t(destination & 0xff);
  frame.descriptor[2] = uint32_t(random.next());
  const int words = geometry(PbSize::small, CodeRate::half).host_octets / 4;
  for (int p = 0; p < pb_count; ++p) {
    std::vector<uint32_t> body(static_cast<size_t>(words));
    for (auto &word : body) word = uint32_t(random.next() >> 32);
    frame.bodies.push_back(body);
  }
  return frame;
}

ToneMap qpsk_map(CodeRate rate, int gi) {
  ToneMap map;
  map.rate = rate;
  map.gi = gi;
  map.code.fill(uint8_t(ToneCode::qpsk));
  return map;
}

TxResult model_ppdu(const HostFrame &frame, int station, const StationSetup &setup) {
  // The preamble is built from the mask in force, as is the payload
  TxFrame model = frame_from_descriptor(frame.descriptor, frame.bodies, station, setup.map, setup.mask,
                                        setup.robo_gi);
  model.preamble_mask = setup.mask;
  return transmit(model);
}

std::vector<uint32_t> fc_record(const FcFields &fields, bool admitted) {
  const std::vector<uint8_t> octets = octets_from_bits(fc_field_bits(fields));
  std::vector<uint32_t> words(5, 0);
  words[0] = kRecordFc | (1u << 4) | (uint32_t(admitted) << 5);
  for (size_t k = 0; k < octets.size(); ++k) words[1 + k / 4] |= uint32_t(octets[k]) << (8 * (k % 4));
  return words;
}

uint32_t status_low(int frame_id, int pb_index, rx::PbResult result) {
  return rx::status_word(frame_id, pb_index, result, 0, 0) & 0x7fff;
}

}  // namespace nks::top

// DPI calls of the testbench top
using nks::top::boundary_tap;

namespace {

int32_t extend(int value, int width) { return int32_t(nks::wrap(value, width)); }

nks::top::SymFields sym_fields(int frame_id, int kind, int sym_idx, int sample_offset, int erased, int last) {
  nks::top::SymFields sym;
  sym.frame_id = frame_id;
  sym.kind = kind;
  sym.sym_idx = sym_idx;
  sym.sample_offset = sample_offset;
  sym.erased = erased != 0;
  sym.last = last != 0;
  return sym;
}

}  // namespace

void nks_tap_fft_in(int station, int re, int im, int last, int exponent, int frame_id, int kind, int sym_idx,
                    int sample_offset, int erased, int sym_last, int map_slot, int robo, int band, int gi) {
  if (!boundary_tap) return;
  nks::top::SymFields sym = sym_fields(frame_id, kind, sym_idx, sample_offset, erased, sym_last);
  sym.map_slot = map_slot;
  sym.robo = robo;
  sym.band = band;
  sym.gi = gi;
  boundary_tap->fft_in(station, {extend(re, 16), extend(im, 16)}, last != 0, extend(exponent, 5), sym);
}

void nks_tap_fft_out(int station, int bin, int re, int im, int last, int sat, int exponent) {
  if (!boundary_tap) return;
  boundary_tap->fft_out(station, bin, {extend(re, 16), extend(im, 16)}, last != 0, sat != 0, extend(exponent, 5));
}

void nks_tap_sco(int station, int q) {
  if (boundary_tap) boundary_tap->sco(station, extend(q, 16));
}

void nks_tap_frame(int station, int frame_id, int frame_type, int pb_size, int rate, int robo, int band, int map_slot,
                   int pb_count, int used_carriers, int fc_fail, int refused, int sym_count, int gi) {
  if (!boundary_tap) return;
  boundary_tap->frame(station, {frame_id, frame_type, pb_size, rate, robo, band, map_slot, pb_count, used_carriers,
                                fc_fail != 0, refused != 0, sym_count, gi});
}

void nks_tap_sample(int station, int code, int prs_slot, int reset) {
  if (boundary_tap) boundary_tap->sample(station, extend(code, 12), prs_slot != 0, reset != 0);
}

void nks_tap_reenc(int station, int data, int count, int last, int frame_id) {
  if (boundary_tap) boundary_tap->reenc(station, data, count, last != 0, frame_id);
}

void nks_tap_eq(int station, int point_i, int point_q, int weight, int code, int last, int frame_id, int kind,
                int sym_idx, int erased, int sym_last) {
  if (!boundary_tap) return;
  nks::chest::Beat beat;
  beat.point_i = extend(point_i, 14);
  beat.point_q = extend(point_q, 14);
  beat.weight = uint32_t(weight);
  beat.code = uint8_t(code);
  beat.last = last != 0;
  boundary_tap->eq(station, beat, sym_fields(frame_id, kind, sym_idx, 0, erased, sym_last));
}

void nks_tap_row(int station, int llr0, int llr1, int llr2, int llr3, int last, int frame_id, int pb_idx, int is_fc,
                 int pb_last, int fail, int parity, int row, int accumulate) {
  if (!boundary_tap) return;
  nks::top::RowFields fields;
  fields.llr = {llr0, llr1, llr2, llr3};
  fields.last = last != 0;
  fields.frame_id = frame_id;
  fields.pb_idx = pb_idx;
  fields.is_fc = is_fc != 0;
  fields.pb_last = pb_last != 0;
  fields.fail = fail != 0;
  fields.parity = parity != 0;
  fields.row = row;
  fields.accumulate = accumulate != 0;
  boundary_tap->row(station, fields);
}

void nks_tap_hd(int station, int data, int last, int frame_id, int pb_idx, int is_fc, int half_iter) {
  if (boundary_tap) boundary_tap->hd(station, uint32_t(data), last != 0, frame_id, pb_idx, is_fc != 0, half_iter);
}

void nks_tap_done(int station, int frame_id, int pb_idx, int is_fc, int fail, int iterations, int mean_llr) {
  if (boundary_tap) boundary_tap->done(station, frame_id, pb_idx, is_fc != 0, fail != 0, iterations, mean_llr);
}

void nks_tap_mask_swap(int station) {
  if (boundary_tap) boundary_tap->mask_swap(station);
}
