// ============================================================================
// hwd_cover_dump.cpp  Writes one coverage database per model
// ============================================================================

#include <limits.h>
#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// A run outside the coverage script writes beside the harness binary, in
// the build folder, and never into the working folder of the caller.
static std::string binary_folder() {
  char buffer[PATH_MAX];
  ssize_t length = readlink("/proc/self/exe", buffer, sizeof(buffer) - 1);
  if (length <= 0) return "/tmp";
  std::string path(buffer, size_t(length));
  size_t slash = path.rfind('/');
  return slash == std::string::npos ? "/tmp" : path.substr(0, slash);
}

extern "C" void hwd_cover_dump_write() {
  static int count = 0;
  const char *folder = std::getenv("HWD_COVERAGE_DIR");
  std::string path   = folder ? folder : binary_folder();
  path += "/" + std::to_string(getpid()) + "_" + std::to_string(count++) + ".dat";
  // Points of a generate loop share one source line, so they are written
  // per instance to keep each loop index apart.
  VerilatedCovContext *coverage = Verilated::threadContextp()->coveragep();
  coverage->forcePerInstance(true);
  coverage->write(path);
}
