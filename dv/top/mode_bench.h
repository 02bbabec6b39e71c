// Loopback helpers shared by the mode and host error tests.
#pragma once

#include <string>

#include "loopback.h"
#include "mode_plan.h"

namespace nks::modes {

using nks::top::Bench;
using nks::top::BenchConfig;
using nks::top::HostFrame;
using nks::top::RxRecord;
using nks::top::StationSetup;

constexpr int kStationNumber[nks::top::kStations] = {0x11, 0x22};
constexpr long kFrameWait = 400000;   // descriptor to the first sample of its PPDU
constexpr long kRecordWait = 400000;  // end of a PPDU to its last record
constexpr int kMapSlot = 1;

StationSetup base_setup(int station, const BenchConfig &config, const CarrierMask &mask);
void commit_map(Bench &bench, int station, int slot, const ToneMap &map, const CarrierMask &mask);
HostFrame mode_frame(Random &random, int tag, const FrameSetting &setting, int destination);
bool heartbeat(Bench &bench);
void check_ppdu(Bench &bench, int station, const TxResult &model, const std::string &what);
RxRecord next_record(Bench &bench, int station, const std::string &what);
void send_exact(Bench &bench, const StationSetup (&setup)[nks::top::kStations], const HostFrame &frame,
                const std::string &what);
void check_drained(Bench &bench);

// The host error sequences of dv/top/error_tests.cpp
int error_test(int argc, char **argv, const std::string &name, const BenchConfig &config);

}  // namespace nks::modes
