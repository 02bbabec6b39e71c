#include "nks_model_rx.h"

#include <cstdio>
#include <cstdlib>

namespace nks::rx {

[[noreturn]] static void missing(const char *name) {
  std::fprintf(stderr, "%s: not implemented\n", name);
  std::abort();
}

std::vector<uint8_t> descramble(const std::vector<uint8_t> &) { missing("descramble"); }
bool crc_check(const std::vector<uint8_t> &, CrcKind) { missing("crc_check"); }
CrcKind crc_for_octets(int octets) { return octets == 16 ? CrcKind::crc24 : CrcKind::crc32; }
FcFields parse_fc(const std::vector<uint8_t> &) { missing("parse_fc"); }

std::vector<StatusRecord> status_records(uint32_t, const std::vector<PbOutcome> &,
                                         const std::vector<int> &) {
  missing("status_records");
}

}  // namespace nks::rx
