#include <cstdint>
#include <string>

#include "Vnks_top_tx_status_tb_top.h"
#include "nks_tb.h"

// TX status records from random status words and late cuts, with random
// backpressure and resets between records. Every beat is checked against the
// record format of the interface chapter, and bit 20 of word 0 against the
// late cut of the symbol chapter: set only in the record of the cut frame.
namespace {

constexpr uint32_t kKindTxStatus = 2;

struct Status {
  uint32_t tag = 0;
  uint32_t result = 0;
  bool resp_ok = false;
  bool collision = false;
  uint32_t pb_results = 0;
  bool cut = false;
};

uint32_t first_word(const Status& status) {
  return kKindTxStatus | status.tag << 8 | status.result << 16 | uint32_t(status.resp_ok) << 18 |
         uint32_t(status.collision) << 19 | uint32_t(status.cut) << 20;
}

class TxStatusBench {
 public:
  TxStatusBench(int argc, char** argv) : bench_(argc, argv, 2000000), dut_(bench_.dut()) {
    records_ = int(bench_.plusarg("records", 2000));
  }

  void run() {
    idle();
    bench_.reset();
    bool after_reset = true;
    int held_tag = -1;  // frame of a cut the bench has strobed and not yet seen reported
    uint32_t previous_tag = 0;
    for (int record = 0; record < records_; ++record) {
      // Resets between records, some with a cut strobed and its record not yet offered
      if (record > 0 && bench_.chance(0.03)) {
        if (bench_.chance(0.5)) {
          strobe_cut(uint32_t(bench_.uniform(0, 255)));
          gap(int(bench_.uniform(0, 3)));
        }
        bench_.reset(unsigned(bench_.uniform(1, 4)));
        held_tag = -1;
        after_reset = true;
        resets_++;
      }

      Status status;
      status.tag = uint32_t(bench_.uniform(0, 255));
      if (after_reset || bench_.chance(0.15)) status.tag = 0;
      if (bench_.chance(0.25)) status.tag = previous_tag;
      status.result = uint32_t(bench_.uniform(0, 3));
      status.resp_ok = bench_.chance(0.5);
      status.collision = !status.resp_ok && bench_.chance(0.5);
      status.pb_results = uint32_t(bench_.uniform(0, 0xffffffffu));
      if (!after_reset && bench_.chance(0.4)) {
        strobe_cut(status.tag);
        held_tag = int(status.tag);
      }
      status.cut = held_tag == int(status.tag);
      gap(int(bench_.uniform(0, 4)));

      send(status);
      if (status.cut) {
        held_tag = -1;
        cuts_++;
      }
      previous_tag = status.tag;
      after_reset = false;
      gap(int(bench_.uniform(0, 3)));
    }
    bench_.pass("records=" + std::to_string(records_) + " cuts=" + std::to_string(cuts_) +
                " resets=" + std::to_string(resets_));
  }

 private:
  void idle() {
    dut_.status_valid = 0;
    dut_.status_tag = 0;
    dut_.status_result = 0;
    dut_.status_resp_ok = 0;
    dut_.status_collision = 0;
    dut_.status_pb_results = 0;
    dut_.late_cut = 0;
    dut_.late_frame_id = 0;
    dut_.record_ready = 0;
  }

  // Idle cycles, in which no record may be offered
  void gap(int cycles) {
    for (int i = 0; i < cycles; ++i) {
      dut_.record_ready = bench_.chance(0.5);
      dut_.eval();
      bench_.check(!dut_.record_valid, "record offered without a status");
      bench_.tick();
    }
  }

  void strobe_cut(uint32_t frame_id) {
    dut_.late_cut = 1;
    dut_.late_frame_id = frame_id;
    gap(1);
    dut_.late_cut = 0;
    dut_.late_frame_id = uint32_t(bench_.uniform(0, 255));
  }

  // The status is held until it is taken, as the engine holds it
  void send(const Status& status) {
    dut_.status_valid = 1;
    dut_.status_tag = status.tag;
    dut_.status_result = status.result;
    dut_.status_resp_ok = status.resp_ok;
    dut_.status_collision = status.collision;
    dut_.status_pb_results = status.pb_results;
    const std::string where = "record of tag " + std::to_string(status.tag);
    int word = 0;
    while (word < 2) {
      dut_.record_ready = bench_.chance(0.6);
      dut_.eval();
      bench_.check(dut_.record_valid, where + ": no word offered while the status is valid");
      const bool beat = dut_.record_ready;
      bench_.check(dut_.status_ready == (beat && word == 1), where + ": status taken at the wrong beat");
      if (beat) {
        const uint32_t expected = word == 0 ? first_word(status) : status.pb_results;
        bench_.check(dut_.record_data == expected,
                     where + ": word " + std::to_string(word) + " is " + hex(dut_.record_data) + ", expected " +
                         hex(expected));
        bench_.check(dut_.record_last == (word == 1), where + ": tlast on word " + std::to_string(word));
        bench_.check(!dut_.record_user, where + ": tuser set");
        word++;
      }
      bench_.tick();
    }
    dut_.status_valid = 0;
    dut_.status_tag = uint32_t(bench_.uniform(0, 255));
    dut_.status_pb_results = uint32_t(bench_.uniform(0, 0xffffffffu));
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof(text), "0x%08x", value);
    return text;
  }

  nks::Bench<Vnks_top_tx_status_tb_top> bench_;
  Vnks_top_tx_status_tb_top& dut_;
  int records_ = 0;
  int cuts_ = 0;
  int resets_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  TxStatusBench bench(argc, argv);
  bench.run();
  return 0;
}
