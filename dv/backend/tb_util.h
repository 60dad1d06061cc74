// =============================================================================
// tb_util.h : shared helpers for the back-end and register testbenches
// =============================================================================
#ifndef TB_UTIL_H
#define TB_UTIL_H

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "tb_common.h"

// -----------------------------------------------------------------------------
// Failure accounting
// -----------------------------------------------------------------------------
struct TbErrors {
  long count = 0;
  long limit = 20;
  void fail(const char *fmt, ...) __attribute__((format(printf, 2, 3)));
};

inline void TbErrors::fail(const char *fmt, ...) {
  ++count;
  if (count > limit) return;
  va_list args;
  va_start(args, fmt);
  std::fputs("ERROR: ", stdout);
  std::vprintf(fmt, args);
  std::fputs("\n", stdout);
  va_end(args);
}

// -----------------------------------------------------------------------------
// Test case files: one case per line, '#' starts a comment
// -----------------------------------------------------------------------------
struct TestCase {
  std::string name;
  std::vector<long> args;
};

inline std::vector<TestCase> read_cases(const char *path) {
  std::vector<TestCase> cases;
  std::ifstream in(path);
  if (!in) {
    std::fprintf(stderr, "cannot open case file %s\n", path);
    std::exit(2);
  }
  std::string line;
  while (std::getline(in, line)) {
    auto hash = line.find('#');
    if (hash != std::string::npos) line = line.substr(0, hash);
    std::istringstream words(line);
    TestCase tc;
    if (!(words >> tc.name)) continue;
    std::string word;
    while (words >> word) {
      char *end = nullptr;
      long value = std::strtol(word.c_str(), &end, 0);
      if (end == word.c_str() || *end != '\0') {
        std::fprintf(stderr, "bad number '%s' in case %s\n", word.c_str(), tc.name.c_str());
        std::exit(2);
      }
      tc.args.push_back(value);
    }
    cases.push_back(tc);
  }
  if (cases.empty()) {
    std::fprintf(stderr, "no cases in %s\n", path);
    std::exit(2);
  }
  return cases;
}

inline long case_arg(const TestCase &tc, unsigned i) {
  if (i >= tc.args.size()) {
    std::fprintf(stderr, "case %s needs argument %u\n", tc.name.c_str(), i);
    std::exit(2);
  }
  return tc.args[i];
}

#endif  // TB_UTIL_H
