// =============================================================================
// tb_tests.h : top-level test registry
// =============================================================================
#pragma once

#include <functional>
#include <map>
#include <string>

#include "tb_env.h"
#include "tb_util.h"

namespace tb {

struct TestContext {
  Env&            env;
  const CaseFile& cases;
  std::string     work_dir;   // generated content
  std::string     root_dir;   // repository root, for relative case paths
  int             lines = 0;  // line count of a partial run, 0 for the case file's
  uint64_t        seed  = 1;  // +seed, else the case file's
  int             count = 0;  // +count, repetitions of a random test, 0 for the case file's
};

using TestFunction = std::function<void(TestContext&)>;

std::map<std::string, TestFunction>& test_registry();

struct TestRegistration {
  TestRegistration(const std::string& name, TestFunction function) { test_registry()[name] = function; }
};

#define TB_TEST(name)                                                        \
  static void test_##name(::tb::TestContext& context);                       \
  static ::tb::TestRegistration registration_##name(#name, test_##name);     \
  static void test_##name(::tb::TestContext& context)

}  // namespace tb
