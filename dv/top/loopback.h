#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vnks_loopback_tb_top.h"
#include "afe_model.h"
#include "channel_model.h"
#include "nks_model.h"
#include "nks_model_chest.h"
#include "tx_selftest.h"

namespace nks::top {

using nks::selftest::Random;

constexpr int kStations = 2;
constexpr int kStationA = 0;
constexpr int kStationB = 1;

// REGISTER MAP

enum Register : uint32_t {
  kRegId = 0x0000,
  kRegCtrl = 0x0004,
  kRegStatus = 0x0008,
  kRegIrqStatus = 0x000C,
  kRegIrqEnable = 0x0010,
  kRegStation = 0x0014,
  kRegRxCfg = 0x0018,
  kRegRoboGi = 0x001C,
  kRegTxAbort = 0x0020,
  kRegTxQueue = 0x0024,
  kRegMissedCount = 0x0030,
  kRegDroppedCount = 0x0034,
  kRegFcFailCount = 0x0038,
  kRegPbLenErrCount = 0x003C,
  kRegOrphanCount = 0x0040,
  kRegRifs = 0x0100,
  kRegCifs = 0x0104,
  kRegEifs = 0x0108,
  kRegBifs = 0x010C,
  kRegRespWait = 0x0110,
  kRegLfsrSeed = 0x0114,
  kRegLineCfg = 0x0118,
  kRegLinePeriod = 0x011C,
  kRegBackoff = 0x0140,
  kRegBackoffState = 0x0180,
  kRegAccessRegion = 0x0200,
  kRegTmRegion = 0x0280,
  kRegTmCommit = 0x0300,
  kRegTmStageCfg = 0x0304,
  kRegBandStage = 0x0308,
  kRegMaskInfo = 0x030C,
  kRegMapInfoA = 0x0400,
  kRegMapInfoB = 0x0404,
  kRegTmStage = 0x1000,
  kRegMaskStage = 0x1400,
};

constexpr uint32_t kBlockId = 0x4E4B5301;
constexpr uint32_t kRespOkay = 0;
constexpr uint32_t kRespSlvErr = 2;
constexpr int kResetGain = 32;
constexpr int kRxEnableGuard = 16;  // cycles of afe_rx_en low around afe_tx_en

// Record kinds and results of the RX FC stream
constexpr uint32_t kRecordFc = 1;
constexpr uint32_t kRecordTxStatus = 2;
enum class TxResultCode : uint32_t { sent = 0, underrun = 1, rejected = 2, aborted = 3 };

// PIN ACCESS

// One station's slice of the wrapper's station-indexed ports.
class Pins {
 public:
  Pins() = default;
  Pins(Vnks_loopback_tb_top *top, int station) : top_(top), station_(station) {}

#define NKS_PIN_IN(name, width) \
  void name(uint64_t value) { put(top_->name, width, value); }
#define NKS_PIN_OUT(name, width) \
  uint64_t name() const { return get(top_->name, width); }

  NKS_PIN_IN(rst_n, 1)
  NKS_PIN_IN(s_axil_awvalid, 1)
  NKS_PIN_OUT(s_axil_awready, 1)
  NKS_PIN_IN(s_axil_awaddr, 16)
  NKS_PIN_IN(s_axil_wvalid, 1)
  NKS_PIN_OUT(s_axil_wready, 1)
  NKS_PIN_IN(s_axil_wdata, 32)
  NKS_PIN_IN(s_axil_wstrb, 4)
  NKS_PIN_OUT(s_axil_bvalid, 1)
  NKS_PIN_IN(s_axil_bready, 1)
  NKS_PIN_OUT(s_axil_bresp, 2)
  NKS_PIN_IN(s_axil_arvalid, 1)
  NKS_PIN_OUT(s_axil_arready, 1)
  NKS_PIN_IN(s_axil_araddr, 16)
  NKS_PIN_OUT(s_axil_rvalid, 1)
  NKS_PIN_IN(s_axil_rready, 1)
  NKS_PIN_OUT(s_axil_rdata, 32)
  NKS_PIN_OUT(s_axil_rresp, 2)
  NKS_PIN_IN(s_axis_txfc_tvalid, 1)
  NKS_PIN_OUT(s_axis_txfc_tready, 1)
  NKS_PIN_IN(s_axis_txfc_tdata, 32)
  NKS_PIN_IN(s_axis_txfc_tlast, 1)
  NKS_PIN_IN(s_axis_txpb_tvalid, 1)
  NKS_PIN_OUT(s_axis_txpb_tready, 1)
  NKS_PIN_IN(s_axis_txpb_tdata, 32)
  NKS_PIN_IN(s_axis_txpb_tlast, 1)
  NKS_PIN_OUT(m_axis_rxfc_tvalid, 1)
  NKS_PIN_IN(m_axis_rxfc_tready, 1)
  NKS_PIN_OUT(m_axis_rxfc_tdata, 32)
  NKS_PIN_OUT(m_axis_rxfc_tuser, 1)
  NKS_PIN_OUT(m_axis_rxfc_tlast, 1)
  NKS_PIN_OUT(m_axis_rxpb_tvalid, 1)
  NKS_PIN_IN(m_axis_rxpb_tready, 1)
  NKS_PIN_OUT(m_axis_rxpb_tdata, 32)
  NKS_PIN_OUT(m_axis_rxpb_tuser, 1)
  NKS_PIN_OUT(m_axis_rxpb_tlast, 1)
  NKS_PIN_IN(afe_tick, 1)
  NKS_PIN_IN(adc_data, 12)
  NKS_PIN_OUT(dac_data, 12)
  NKS_PIN_OUT(afe_gain, 6)
  NKS_PIN_OUT(afe_tx_en, 1)
  NKS_PIN_OUT(afe_rx_en, 1)
  NKS_PIN_IN(mains_zc, 1)
  NKS_PIN_OUT(irq, 1)

#undef NKS_PIN_IN
#undef NKS_PIN_OUT

  int dac_sample() const { return int(dac_data() ^ 0x800) - 0x800; }

 private:
  template <typename T>
  uint64_t get(const T &port, int width) const {
    return (uint64_t(port) >> (station_ * width)) & ((uint64_t(1) << width) - 1);
  }
  template <typename T>
  void put(T &port, int width, uint64_t value) {
    const uint64_t mask = ((uint64_t(1) << width) - 1) << (station_ * width);
    port = T((uint64_t(port) & ~mask) | ((value << (station_ * width)) & mask));
  }

  Vnks_loopback_tb_top *top_ = nullptr;
  int station_ = 0;
};

// A test stops at the first failure that leaves nothing more to check.
struct Failure {
  std::string what;
};

// STREAM DRIVERS AND MONITORS

// One frame as the host offers it: three descriptor words and its PB bodies.
struct HostFrame {
  std::array<uint32_t, 3> descriptor{};
  std::vector<std::vector<uint32_t>> bodies;
};

// Descriptors on s_axis_txfc and bodies on s_axis_txpb, each stream on its own.
class TxSource {
 public:
  void push(const HostFrame &frame);
  void push_bodies(const HostFrame &frame);
  void push_descriptor_words(const std::vector<uint32_t> &words);
  bool idle() const { return descriptor_words_.empty() && body_words_.empty(); }
  void clear();

  // Nothing is offered while `enabled` is low (the station in reset).
  void drive(Pins &pins, Random &random, bool enabled);
  void observe(const Pins &pins, long cycle);

  double gap = 0.0;  // chance of a cycle without tvalid between beats
  long descriptor_beats = 0;
  long body_beats = 0;
  long first_descriptor_cycle = -1;  // since the last clear()
  long first_body_cycle = -1;

 private:
  struct Word {
    uint32_t data;
    bool last;
  };
  std::deque<Word> descriptor_words_;
  std::deque<Word> body_words_;
  bool descriptor_valid_ = false;
  bool body_valid_ = false;
};

struct RxRecord {
  std::vector<uint32_t> words;
  long cycle = 0;
};

struct RxPacket {
  std::vector<uint32_t> body;
  uint32_t status = 0;
  long cycle = 0;
};

// The PBs that admitted FC records announce, checked against the status
// beats as each one arrives: every (frame ID, PB index) once, in order, and
// none missing when a later one comes.
class PbOrder {
 public:
  void fc_record(const std::vector<uint32_t> &words, long cycle);
  void status(uint32_t status, long cycle, std::vector<std::string> &errors);
  void clear() { open_.clear(); }
  // Frames whose last status has not come, for the end of a test
  std::string incomplete() const;
  long statuses = 0;

 private:
  struct Frame {
    int tag = 0;
    int count = 0;
    int next = 0;
    long cycle = 0;  // of the FC record
  };
  std::deque<Frame> open_;
};

// m_axis_rxfc and m_axis_rxpb with random tready and AXI4-Stream checks.
class RxSink {
 public:
  void drive(Pins &pins, Random &random);
  void observe(const Pins &pins, long cycle, std::vector<std::string> &errors);
  void clear();
  PbOrder order;

  double ready = 1.0;  // chance of tready in a cycle
  bool fc_held = false;     // m_axis_rxfc_tready low, whatever `ready` draws
  bool check_order = true;  // PB statuses against the FC records taken so far
  std::deque<RxRecord> records;
  std::deque<RxPacket> packets;

 private:
  struct Held {
    bool valid = false;
    uint32_t data = 0;
    bool user = false;
    bool last = false;
  };
  void check_hold(const char *name, Held &held, bool valid, bool ready, uint32_t data, bool user,
                  bool last, std::vector<std::string> &errors);

  bool fc_ready_ = true;
  bool pb_ready_ = true;
  Held fc_held_;
  Held pb_held_;
  RxRecord fc_partial_;
  RxPacket pb_partial_;
};

// Bursts of afe_tx_en with the DAC samples sent in them.
struct DacBurst {
  long start = 0;             // cycle in which afe_tx_en rose
  long cycles = 0;            // cycles high
  bool after_tick = false;    // rose in the cycle after afe_tick
  std::vector<int32_t> samples;
};

// AXI4-LITE

struct Access {
  uint32_t data = 0;
  uint32_t resp = 0;
};

// One write or one read in progress, with the cycle of each handshake.
struct PendingAccess {
  bool active = false;
  bool done = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t strobe = 0xf;
  long address_cycle = -1;  // AW or AR
  long data_cycle = -1;     // W
  long response_cycle = -1; // B or R
  Access result;
};

// STATION CONFIGURATION

struct StationSetup {
  int station_number = 0;
  int line_cycles = 0;        // LINE_CFG
  int iteration_limit = 8;    // RX_CFG
  bool early_stop = true;     // RX_CFG bit 8
  int robo_gi = 756;
  bool auto_sack = true;
  int tone_map = 0;           // logical map committed
  ToneMap map;
  bool commit_mask = false;
  CarrierMask mask;
  uint32_t access_region = (1u << 31) | (1u << 12);  // ACCESS_REGION[0], CSMA over the whole period
};

// THE BENCH

struct BenchConfig {
  long max_cycles = 10000000;  // watchdog
  double mains_period = 200000;  // samples
  double mains_phase = 0.995;    // at sample 0, so the first crossing comes early
  ChannelConfig channel;         // both directions, each with its own seed
  int tick_phase[kStations] = {0, 2};
};

class Bench {
 public:
  Bench(int argc, char **argv, const char *name, const BenchConfig &config);
  ~Bench();

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vnks_loopback_tb_top> top_;

 public:

  // One clk cycle: inputs, AFE and channel, rising edge, monitors.
  void cycle();
  void run(long cycles);
  template <typename Done>
  bool run_until(Done done, long limit) {
    for (long k = 0; k < limit; ++k) {
      if (done()) return true;
      cycle();
    }
    return done();
  }
  long now() const { return cycle_; }

  // Register port, one access at a time.
  Access write(int station, uint32_t address, uint32_t data, uint32_t strobe = 0xf);
  Access read(int station, uint32_t address);
  void write_ok(int station, uint32_t address, uint32_t data);
  uint32_t read_ok(int station, uint32_t address);
  void start_write(int station, uint32_t address, uint32_t data, uint32_t strobe = 0xf);
  void start_read(int station, uint32_t address);
  PendingAccess pending_write[kStations];
  PendingAccess pending_read[kStations];

  // rst_n of one station. The release cycle is the first with rst_n high.
  void set_reset(int station, bool asserted);
  // Both stations' mains from the next sample on, in samples a period
  void set_mains_period(double period);
  // Both stations' mains phase moved by `turns` of a period
  void shift_mains_phase(double turns);
  bool in_reset(int station) const { return !rst_n_[station]; }
  long release_cycle[kStations] = {-1, -1};
  long mains_rise[kStations] = {-1, -1};  // cycle of the latest mains_zc rise

  // The interface chapter's setup, and a commit waited out.
  void setup(int station, const StationSetup &setup);
  void commit(int station, uint32_t request);

  // The medium that carries station s's DAC.
  Channel &channel(int station) { return *channel_[station]; }

  // Checks that do not stop the test, and the final result line.
  bool check(bool condition, const std::string &what);
  [[noreturn]] void fail(const std::string &what);
  int finish();
  long failures() const { return failures_; }

  Random random;
  uint64_t seed = 1;
  Pins pins[kStations];
  TxSource tx[kStations];
  RxSink rx[kStations];
  std::deque<DacBurst> bursts[kStations];
  std::vector<long> clipped[kStations];  // cycles of ADC conversions at the rails
  std::vector<std::string> protocol_errors;
  // DAC codes of a third station, heard by station s from its next tick on
  // over an ideal channel and added to what the other station sends
  std::deque<int32_t> remote[kStations];

 private:
  void check_reset_outputs(int station);
  void check_enables(int station);
  void watch_dac(int station);
  void drive_register_port(int station);
  void observe_register_port(int station);

  const char *name_;
  BenchConfig config_;
  std::unique_ptr<Afe> afe_[kStations];
  std::unique_ptr<Channel> channel_[kStations];  // channel_[s] carries station s's DAC
  bool rst_n_[kStations] = {false, false};
  bool tick_[kStations] = {false, false};
  bool previous_tick_[kStations] = {false, false};
  bool previous_mains_[kStations] = {false, false};
  long cycle_ = 0;
  long checks_ = 0;
  long failures_ = 0;
  std::string first_failure_;
  DacBurst open_burst_[kStations];
  bool burst_open_[kStations] = {false, false};
  long last_tx_high_[kStations] = {-1000, -1000};
  long last_rx_high_[kStations] = {-1000, -1000};
};

// RECEIVE BOUNDARIES

// Transfers at the receive units' boundaries, as the testbench top reports
// them through DPI. Fields follow the RTL's token encodings.
struct SymFields {
  int frame_id = 0;
  int kind = 0;  // 0 preamble, 1 FC, 2 payload, 3 sound, 4 PRS
  int sym_idx = 0;
  int sample_offset = 0;
  bool erased = false;
  bool last = false;
  int map_slot = 0;
  int robo = 0;
  int band = 0;
  int gi = 0;
};

struct FrameFields {
  int frame_id = 0;
  int frame_type = 0;
  int pb_size = 0;
  int rate = 0;
  int robo = 0;
  int band = 0;
  int map_slot = 0;
  int pb_count = 0;
  int used_carriers = 0;
  bool fc_fail = false;
  bool refused = false;
  int sym_count = 0;
  int gi = 0;
};

struct RowFields {
  std::array<int32_t, 4> llr{};
  bool last = false;
  int frame_id = 0;
  int pb_idx = 0;
  bool is_fc = false;
  bool pb_last = false;
  bool fail = false;
  bool parity = false;
  int row = 0;
  bool accumulate = false;
};

class BoundaryTap {
 public:
  virtual ~BoundaryTap() = default;
  virtual void tables(int station, const ToneMap &map, const CarrierMask &mask) = 0;
  virtual void sample(int station, int code, bool prs_slot, bool reset) = 0;
  virtual void fft_in(int station, Cint sample, bool last, int exponent, const SymFields &sym) = 0;
  virtual void fft_out(int station, int bin, Cint sample, bool last, bool sat, int exponent) = 0;
  virtual void sco(int station, int q) = 0;
  virtual void frame(int station, const FrameFields &frame) = 0;
  virtual void reenc(int station, int data, int count, bool last, int frame_id) = 0;
  virtual void eq(int station, const chest::Beat &beat, const SymFields &sym) = 0;
  virtual void row(int station, const RowFields &row) = 0;
  virtual void hd(int station, uint32_t data, bool last, int frame_id, int pb_idx, bool is_fc, int half_iter) = 0;
  virtual void done(int station, int frame_id, int pb_idx, bool is_fc, bool fail, int iterations, int mean_llr) = 0;
  // A mask commit took effect at the station (its mask_swap was high)
  virtual void mask_swap(int /*station*/) {}
};

// The tap that the DPI calls reach, none when null.
extern BoundaryTap *boundary_tap;

// LOG HELPERS

std::string hex(uint64_t value);
std::string words_text(const std::vector<uint32_t> &words);

// The value of +NAME=value on the command line, or `fallback`.
long plusarg(int argc, char **argv, const char *name, long fallback);

// The sequence named by +test=NAME on the command line, or `fallback`.
std::string test_name(int argc, char **argv, const char *fallback);

// Counters and state of a station that failed to send or report, for the log
void dump_state(Bench &bench, int station);

// MODEL SIDE

// A random data frame of 136-octet PBs on logical map `map`.
HostFrame random_data_frame(Random &random, int tag, int pb_count, int map, int priority,
                            bool response, int destination);

// A map with QPSK on every carrier at the given rate and GI.
ToneMap qpsk_map(CodeRate rate, int gi);

// The model's PPDU for a frame from station `station` with the committed
// map, mask and ROBO GI.
TxResult model_ppdu(const HostFrame &frame, int station, const StationSetup &setup);

// Expected words of the RX FC record for a received FC that passed.
std::vector<uint32_t> fc_record(const FcFields &fields, bool admitted);

// Expected PB status bits that the model fixes: frame ID, index and result.
uint32_t status_low(int frame_id, int pb_index, rx::PbResult result);

}  // namespace nks::top
