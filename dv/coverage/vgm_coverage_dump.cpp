// =============================================================================
// vgm_coverage_dump.cpp : per-model coverage file for Verilator builds
// =============================================================================
#include <unistd.h>

#include <algorithm>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// One file per model and process, because the testbenches build several
// models in one context and run the same binary in parallel. The counters are
// cleared after the write, since they live in the model that is about to be
// deleted and a later write would read freed memory.
extern "C" void vgm_coverage_dump_write() {
  static int sequence = 0;
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());

  // Only the instance on the top writes (TOP.<top>.u_coverage_dump)
  const std::string path = svGetNameFromScope(svGetScope());
  if (std::count(path.begin(), path.end(), '.') != 2) return;

  VerilatedContext* context = scope->contextp();

  std::string base = context->coverageFilename();
  const std::string suffix = ".dat";
  if (base.size() > suffix.size() && base.compare(base.size() - suffix.size(), suffix.size(), suffix) == 0)
    base.resize(base.size() - suffix.size());
  base += "_" + std::to_string(getpid()) + "_";

  // A process id can come back in a later run of the same folder
  std::string name;
  do {
    name = base + std::to_string(sequence++) + suffix;
  } while (access(name.c_str(), F_OK) == 0);

  // Per instance, because every cover point is the one statement of
  // vgm_cover_points and only the instance name tells them apart
  context->coveragep()->forcePerInstance(true);
  context->coveragep()->write(name);
  context->coveragep()->clear();
}
