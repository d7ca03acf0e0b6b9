// Coverage data dump for the unit benches

#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// Write the counts of the model that is finishing, one file per model
extern "C" void mw_cov_write() {
  static unsigned serial = 0;
  const char *dir = std::getenv("MW_COV_DIR");
  if (dir == nullptr || *dir == '\0') return;
  std::string name = std::string(dir) + "/unit-" + std::to_string(getpid()) + "-" + std::to_string(serial++) + ".dat";
  Verilated::threadContextp()->coveragep()->write(name);
}
