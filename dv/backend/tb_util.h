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
// Bit fields of packed vectors, bit 0 is the least significant
// -----------------------------------------------------------------------------
template <typename Words>
inline uint64_t get_bits(const Words &words, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    uint64_t b = (uint64_t(words[bit / 32]) >> (bit % 32)) & 1u;
    value |= b << i;
  }
  return value;
}

template <typename Words>
inline void set_bits(Words &words, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    uint32_t mask = uint32_t(1) << (bit % 32);
    if ((value >> i) & 1u) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

inline uint64_t get_bits64(uint64_t word, unsigned lsb, unsigned width) {
  uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (word >> lsb) & mask;
}

// Field layout of a packed struct, first field most significant
struct FieldLayout {
  std::vector<std::string> names;
  std::vector<unsigned> widths;
  std::vector<unsigned> lsbs;
  unsigned total = 0;

  void build(const std::vector<std::pair<std::string, unsigned>> &fields) {
    total = 0;
    for (auto &f : fields) total += f.second;
    unsigned top = total;
    for (auto &f : fields) {
      top -= f.second;
      names.push_back(f.first);
      widths.push_back(f.second);
      lsbs.push_back(top);
    }
  }
  unsigned index(const std::string &name) const {
    for (unsigned i = 0; i < names.size(); ++i) {
      if (names[i] == name) return i;
    }
    std::fprintf(stderr, "unknown field %s\n", name.c_str());
    std::exit(2);
  }
  unsigned lsb(const std::string &name) const { return lsbs[index(name)]; }
  unsigned width(const std::string &name) const { return widths[index(name)]; }
};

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
