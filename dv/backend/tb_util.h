// =============================================================================
// tb_util.h : shared helpers for the back-end and register testbenches
// =============================================================================
#ifndef TB_UTIL_H
#define TB_UTIL_H

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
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

#endif  // TB_UTIL_H
