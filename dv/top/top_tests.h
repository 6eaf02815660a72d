// Top-level tests
#pragma once

#include <vector>

#include "top_env.h"

namespace gbtb {

struct TestDef {
  const char* name;
  void (*run)(Env&);
  bool long_suite;
  bool ksr_only = false;
};

const std::vector<TestDef>& all_tests();

}  // namespace gbtb
