// =============================================================================
// model_check.h : pass and fail bookkeeping for model self-tests
// =============================================================================
#pragma once

#include <cstdio>
#include <string>

namespace vgm {

class CheckLog {
 public:
  explicit CheckLog(std::string test) : test_(std::move(test)) {}

  // Records one named check and prints its result line
  bool check(bool ok, const std::string& name, const std::string& detail = "") {
    ++checks_;
    if (!ok) ++failures_;
    std::printf("%s %s: %s%s%s\n", ok ? "PASS" : "FAIL", test_.c_str(), name.c_str(),
                detail.empty() ? "" : " : ", detail.c_str());
    return ok;
  }

  // Final verdict line and process exit status
  int finish() const {
    if (checks_ == 0) {
      std::printf("FAIL %s: no checks ran\n", test_.c_str());
      return 1;
    }
    std::printf("%s %s: %d checks, %d failed\n", failures_ ? "FAIL" : "PASS", test_.c_str(),
                checks_, failures_);
    return failures_ ? 1 : 0;
  }

 private:
  std::string test_;
  int         checks_ = 0;
  int         failures_ = 0;
};

}  // namespace vgm
