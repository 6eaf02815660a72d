// Coverage dump hook
#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// Write one file per process, so several runs of one testbench keep their own data
extern "C" void gb_cov_write() {
  const char* dir = std::getenv("GB_COV_DIR");
  std::string path = std::string(dir ? dir : ".") + "/cov-" + std::to_string(getpid()) + ".dat";
  Verilated::threadContextp()->coveragep()->write(path.c_str());
}
