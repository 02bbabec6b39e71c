#pragma once

#include <string>

namespace nks {

// Prints the reason and aborts. The model stops on any input outside the
// specification instead of guessing.
[[noreturn]] void model_fail(const char *where, const std::string &what);

}  // namespace nks
