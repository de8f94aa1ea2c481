#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// one file per run, named by process, so parallel cases never share one.
// The file also becomes the context's default, so a harness that writes its
// own data writes it there and not into the working folder.
extern "C" void mth_coverage_write() {
  const char *folder = std::getenv("COVERAGE_DATA");
  if (!folder) return;
  const std::string name = std::string(folder) + "/" + std::to_string(getpid()) + ".dat";
  VerilatedContext *context = Verilated::threadContextp();
  context->coverageFilename(name);
  context->coveragep()->write(name);
  std::printf("coverage data: %s\n", name.c_str());
  std::fflush(stdout);
}
