// Coverage data writer

#include <cstdio>
#include <cstdlib>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void wk_coverage_write() {
  // Write to the file the runner names, and nowhere without one
  const char* path = std::getenv("WK_COVERAGE_FILE");
  if (path == nullptr || *path == '\0') return;
  VerilatedContext* context = Verilated::threadContextp();
  context->coveragep()->write(path);
  std::printf("coverage: counts written to %s\n", path);
  std::fflush(stdout);
}
