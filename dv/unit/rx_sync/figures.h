#pragma once

#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "nks_model.h"

constexpr double kSyncpRms = 0.1875;  // full scale, the SYNCP of the reset mask at DAC code 384 RMS

// A +name=value argument, or the fallback
inline double argument(int argc, char **argv, const char *name, double fallback) {
  const std::string prefix = std::string("+") + name + "=";
  for (int k = 1; k < argc; ++k) {
    if (std::strncmp(argv[k], prefix.c_str(), prefix.size()) == 0) return std::atof(argv[k] + prefix.size());
  }
  return fallback;
}

// A one-symbol sound PPDU on the 30 MHz band at GI 756, in full-scale units
inline std::vector<double> sound_ppdu() {
  nks::TxFrame frame;
  frame.fc.type = nks::FrameType::sound;
  frame.fc.symbols = 1;
  frame.map.gi = 756;
  frame.robo_gi = 756;
  frame.mask.band = nks::Band::mhz30;
  const nks::TxResult result = nks::transmit(frame);
  std::vector<double> out(result.dac.size());
  for (size_t i = 0; i < out.size(); ++i) out[i] = result.dac[i] / 2048.0;
  return out;
}
