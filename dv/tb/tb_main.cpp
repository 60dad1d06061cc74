// =============================================================================
// tb_main.cpp : top-level testbench entry and test selection
// =============================================================================
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <exception>

#include "tb_device.h"
#include "tb_env.h"
#include "tb_tests.h"
#include "tb_util.h"

namespace tb {

std::map<std::string, TestFunction>& test_registry() {
  static std::map<std::string, TestFunction> registry;
  return registry;
}

}  // namespace tb

int main(int argc, char** argv) {
  using namespace tb;

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  std::string name      = plusarg(argc, argv, "test", "");
  std::string case_path = plusarg(argc, argv, "case", "");
  std::string work_dir  = plusarg(argc, argv, "work", "build/top/work");
  uint64_t    seed      = std::strtoull(plusarg(argc, argv, "seed", "1").c_str(), nullptr, 0);
  uint64_t    watchdog  = std::strtoull(plusarg(argc, argv, "max_cycles", "4000000").c_str(), nullptr, 0);

  auto found = test_registry().find(name);
  if (found == test_registry().end()) {
    std::printf("FAIL %s: unknown test; known:", name.c_str());
    for (auto& entry : test_registry()) std::printf(" %s", entry.first.c_str());
    std::printf("\n");
    return 2;
  }

  CaseFile cases;
  if (!case_path.empty() && !cases.load(case_path)) {
    std::printf("FAIL %s: case file %s not found\n", name.c_str(), case_path.c_str());
    return 2;
  }
  if (cases.has("seed") && !has_plusarg(argc, argv, "seed")) seed = uint64_t(cases.number("seed", 1));
  if (cases.has("max_cycles") && !has_plusarg(argc, argv, "max_cycles"))
    watchdog = uint64_t(cases.number("max_cycles", int64_t(watchdog)));

  VerilatedDevice device(context.get());
  Env             env(device, seed);
  env.set_watchdog(watchdog);
  TestContext test{env,  cases, work_dir, ".", std::atoi(plusarg(argc, argv, "lines", "0").c_str()), seed,
                   std::atoi(plusarg(argc, argv, "count", "0").c_str())};

  TB_INFO("test %s, case %s, seed %llu, watchdog %llu cycles", name.c_str(),
          case_path.empty() ? "none" : case_path.c_str(), (unsigned long long)seed, (unsigned long long)watchdog);
  auto started = std::chrono::steady_clock::now();
  bool threw   = false;
  try {
    found->second(test);
  } catch (const std::exception& error) {
    TB_ERROR(env.cycle(), "exception: %s", error.what());
    threw = true;
  }

  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  uint64_t errors = Log::get().errors();
  if (errors == 0 && !threw && !env.aborted()) {
    std::printf("PASS %s (%llu cycles, %.0f s)\n", name.c_str(), (unsigned long long)env.cycle(), seconds);
    return 0;
  }
  std::printf("FAIL %s (%llu errors, %llu of them not printed, %llu cycles, %.0f s)\n", name.c_str(),
              (unsigned long long)errors, (unsigned long long)Log::get().quiet(), (unsigned long long)env.cycle(),
              seconds);
  return 1;
}
