// Top-level tests of the use cases at every ring degree
#include <random>

#include "top_util.h"

namespace gbtb {

const std::vector<TestDef>& uc_tests() {
  static const std::vector<TestDef> tests = {};
  return tests;
}

}  // namespace gbtb
