// =============================================================================
// tb_util.h : testbench logging, random numbers and case files
// =============================================================================
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

namespace tb {

// -----------------------------------------------------------------------------
// Error log
// -----------------------------------------------------------------------------
class Log {
 public:
  static Log& get() {
    static Log log;
    return log;
  }

  // Repeated errors of one kind pass quiet = true after their first few, so
  // that later summary errors still reach the log
  void error(uint64_t cycle, bool quiet, const char* format, ...) __attribute__((format(printf, 4, 5))) {
    ++errors_;
    char    text[1024];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof(text), format, args);
    va_end(args);
    if (kept_.size() < 10000) kept_.push_back(text);
    // Only the first few of each message are printed, so that one flood
    // does not hide the other kinds
    if (++per_format_[format] > kPerFormat) quiet = true;
    if (quiet) {
      ++quiet_;
      return;
    }
    if (++printed_ > max_printed_) return;
    std::fprintf(stdout, "ERROR @%llu: %s\n", (unsigned long long)cycle, text);
    if (printed_ == max_printed_) std::fprintf(stdout, "ERROR: further errors not printed\n");
  }

  // Errors whose text contains the given words, for harness self-tests
  uint64_t count(const std::string& words) const {
    uint64_t found = 0;
    for (const std::string& text : kept_)
      if (text.find(words) != std::string::npos) ++found;
    return found;
  }
  void clear() {
    errors_ = quiet_ = printed_ = 0;
    kept_.clear();
    per_format_.clear();
  }

  void info(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, format);
    std::vfprintf(stdout, format, args);
    std::fprintf(stdout, "\n");
    va_end(args);
    std::fflush(stdout);
  }

  uint64_t errors() const { return errors_; }
  uint64_t quiet() const { return quiet_; }
  void     set_max_printed(uint64_t count) { max_printed_ = count; }

 private:
  uint64_t                 errors_      = 0;
  uint64_t                 quiet_       = 0;
  uint64_t                 printed_     = 0;
  uint64_t                 max_printed_ = 100;
  std::vector<std::string> kept_;
  static constexpr int     kPerFormat = 8;
  std::map<const char*, int> per_format_;
};

#define TB_ERROR(cycle, ...)              ::tb::Log::get().error((cycle), false, __VA_ARGS__)
#define TB_ERROR_QUIET(cycle, quiet, ...) ::tb::Log::get().error((cycle), (quiet), __VA_ARGS__)
#define TB_INFO(...)         ::tb::Log::get().info(__VA_ARGS__)

// -----------------------------------------------------------------------------
// Seeded random numbers
// -----------------------------------------------------------------------------
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}

  void     seed(uint64_t value) { engine_.seed(value); }
  uint64_t next() { return engine_(); }
  // Uniform in [low, high]
  int64_t range(int64_t low, int64_t high) {
    if (high <= low) return low;
    return low + int64_t(engine_() % uint64_t(high - low + 1));
  }
  bool   chance(double probability) { return unit() < probability; }
  double unit() { return double(engine_() >> 11) * (1.0 / 9007199254740992.0); }

 private:
  std::mt19937_64 engine_;
};

// -----------------------------------------------------------------------------
// Case file: "key value..." lines, # starts a comment
// -----------------------------------------------------------------------------
class CaseFile {
 public:
  bool load(const std::string& path);

  bool        has(const std::string& key) const { return values_.count(key) != 0; }
  std::string text(const std::string& key, const std::string& fallback = "") const;
  int64_t     number(const std::string& key, int64_t fallback) const;
  double      real(const std::string& key, double fallback) const;
  // Whitespace-separated numbers of one key
  std::vector<double> list(const std::string& key) const;
  const std::string&  path() const { return path_; }

 private:
  std::string                        path_;
  std::map<std::string, std::string> values_;
};

// Plusargs of the form +name=value
std::string plusarg(int argc, char** argv, const std::string& name, const std::string& fallback);
bool        has_plusarg(int argc, char** argv, const std::string& name);

}  // namespace tb
