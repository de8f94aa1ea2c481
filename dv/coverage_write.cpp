#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// one file per model, named by process and count, so parallel cases never
// share one. A model that is deleted leaves its points in the context, where
// they would be read from freed memory, so the points are cleared once written.
// A harness that writes again after the final block has nothing to add, and
// its default file is set to /dev/null, away from the working folder.
extern "C" void mth_coverage_write() {
  static int models = 0;
  const char *folder = std::getenv("COVERAGE_DATA");
  if (!folder) return;
  const std::string name =
      std::string(folder) + "/" + std::to_string(getpid()) + "_" + std::to_string(models++) + ".dat";
  VerilatedContext *context = Verilated::threadContextp();
  context->coveragep()->write(name);
  context->coveragep()->clear();
  context->coverageFilename("/dev/null");
  std::printf("coverage data: %s\n", name.c_str());
  std::fflush(stdout);
}
