#include <string>
#include <vector>

#include "nks_model.h"
#include "tx_selftest.h"

using namespace nks;
using nks::selftest::Checker;

// Frequency diversity of the ROBO copier: for every used-carrier count from
// 128 to 1,974, the C copies of each coded bit should sit on C different
// used carriers. Copy k of the block starts s_k bits into it and is placed
// k L bits after copy 0 in the payload item, two bits a carrier.
int main(int argc, char **argv) {
  (void)argc;
  (void)argv;
  Checker checker("selftest_tx_robo");
  const Robo modes[] = {Robo::mini, Robo::standard, Robo::high_speed};
  for (Robo mode : modes) {
    const int copies = robo_copies(mode);
    const int length = geometry(robo_pb_size(mode), CodeRate::half).coded_bits;
    std::string counts;
    for (int used = 128; used <= 1974; ++used) {
      std::vector<int> start(copies);
      for (int k = 0; k < copies; ++k) start[k] = robo_start(k, copies, length, used);
      int shared = 0;
      std::vector<int> carrier(copies);
      for (int x = 0; x < length; ++x) {
        bool same = false;
        for (int k = 0; k < copies; ++k) {
          const long position = long(k) * length + (x - start[k] + length) % length;
          carrier[k] = int((position / 2) % used);
          for (int j = 0; j < k; ++j) same |= carrier[j] == carrier[k];
        }
        shared += same ? 1 : 0;
      }
      if (shared > 0) counts += " " + std::to_string(used) + ":" + std::to_string(shared);
    }
    checker.check(counts.empty(), std::to_string(copies) + " copies: U:bits with two copies on one carrier" + counts);
  }
  return checker.finish();
}
