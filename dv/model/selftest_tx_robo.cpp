#include <algorithm>
#include <string>
#include <vector>

#include "nks_model.h"
#include "tx_selftest.h"

using namespace nks;
using nks::selftest::Checker;

// Frequency diversity of the ROBO copier, for every used-carrier count from
// 128 to 1,974: the C copies of each coded bit sit on C different used
// carriers, and no two of them closer than U / (3C) carriers. Copy k of the
// block starts s_k bits into it and is placed k L bits after copy 0 in the
// payload item, two bits a carrier.
int main(int argc, char **argv) {
  (void)argc;
  (void)argv;
  Checker checker("selftest_tx_robo");
  const Robo modes[] = {Robo::mini, Robo::standard, Robo::high_speed};
  for (Robo mode : modes) {
    const int copies = robo_copies(mode);
    const int length = geometry(robo_pb_size(mode), CodeRate::half).coded_bits;
    std::string shared;
    std::string close;
    std::string starts;
    for (int used = 128; used <= 1974; ++used) {
      std::vector<int> start(copies);
      for (int k = 0; k < copies; ++k) start[k] = robo_start(k, copies, length, used);
      bool start_ok = start[0] == 0;
      for (int k = 0; k < copies; ++k) start_ok &= start[k] >= 0 && start[k] < length && start[k] % 4 == 0;
      if (!start_ok) starts += " " + std::to_string(used);

      int same = 0;
      int gap = used;
      std::vector<int> carrier(copies);
      for (int x = 0; x < length; ++x) {
        bool hit = false;
        for (int k = 0; k < copies; ++k) {
          const long position = long(k) * length + (x - start[k] + length) % length;
          carrier[k] = int((position / 2) % used);
          for (int j = 0; j < k; ++j) {
            const int d = (carrier[k] - carrier[j] + used) % used;
            hit |= d == 0;
            gap = std::min(gap, std::min(d, used - d));
          }
        }
        same += hit ? 1 : 0;
      }
      if (same > 0) shared += " " + std::to_string(used) + ":" + std::to_string(same);
      if (3 * copies * gap < used) close += " " + std::to_string(used) + ":" + std::to_string(gap);
    }
    const std::string label = std::to_string(copies) + " copies";
    checker.check(starts.empty(), label + ": start bits not whole rows inside the block at U =" + starts);
    checker.check(shared.empty(), label + ": U:bits with two copies on one carrier" + shared);
    checker.check(close.empty(), label + ": U:gap with copies closer than U/(3C) carriers" + close);
  }
  return checker.finish();
}
