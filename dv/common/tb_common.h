// =============================================================================
// tb_common.h : packed fields and helpers of the unit testbenches
// =============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <initializer_list>
#include <map>
#include <sstream>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

// -----------------------------------------------------------------------------
// Bit fields of packed signals
// -----------------------------------------------------------------------------
// Words is either a Verilator scalar port (CData to QData) or anything indexed
// by 32-bit words with bit 0 in word 0 (VlWide, an array or a pointer).
inline uint64_t field_mask(int width) {
  return width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1;
}

template <typename Words>
inline uint64_t get_bits(const Words& words, int lsb, int width) {
  if constexpr (std::is_integral<Words>::value) {
    return (uint64_t(words) >> lsb) & field_mask(width);
  } else {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      const int bit = lsb + i;
      value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1u) << i;
    }
    return value;
  }
}

template <typename Words>
inline void put_bits(Words& words, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral<Words>::value) {
    const uint64_t mask = field_mask(width) << lsb;
    words = Words((uint64_t(words) & ~mask) | ((value << lsb) & mask));
  } else {
    for (int i = 0; i < width; i++) {
      const int bit = lsb + i;
      const uint32_t mask = uint32_t(1) << (bit % 32);
      if ((value >> i) & 1u) {
        words[bit / 32] |= mask;
      } else {
        words[bit / 32] &= ~mask;
      }
    }
  }
}

inline int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = uint64_t(1) << (width - 1);
  return int64_t(((value & field_mask(width)) ^ sign) - sign);
}

// -----------------------------------------------------------------------------
// Packed structs by field name
// -----------------------------------------------------------------------------
// Fields are listed most significant first, as in the SystemVerilog
// declaration. Element e of a packed array of the struct starts at bit
// e * width().
class FieldMap {
 public:
  FieldMap(std::initializer_list<std::pair<const char*, int>> fields) {
    for (const auto& field : fields) width_ += field.second;
    int top = width_;
    for (const auto& field : fields) {
      top -= field.second;
      names_.push_back(field.first);
      lsbs_.push_back(top);
      widths_.push_back(field.second);
    }
  }

  int width() const { return width_; }
  int width(const std::string& name) const { return widths_[find(name)]; }
  int lsb(const std::string& name) const { return lsbs_[find(name)]; }

  template <typename Words>
  uint64_t get(const Words& words, const std::string& name) const {
    return get(words, 0, name);
  }

  template <typename Words>
  uint64_t get(const Words& words, int element, const std::string& name) const {
    const size_t index = find(name);
    return get_bits(words, element * width_ + lsbs_[index], widths_[index]);
  }

  template <typename Words>
  void set(Words& words, const std::string& name, uint64_t value) const {
    set(words, 0, name, value);
  }

  template <typename Words>
  void set(Words& words, int element, const std::string& name, uint64_t value) const {
    const size_t index = find(name);
    put_bits(words, element * width_ + lsbs_[index], widths_[index], value);
  }

 private:
  size_t find(const std::string& name) const {
    for (size_t index = 0; index < names_.size(); ++index) {
      if (names_[index] == name) return index;
    }
    std::fprintf(stderr, "FieldMap: no field %s\n", name.c_str());
    std::exit(2);
  }

  int width_ = 0;
  std::vector<std::string> names_;
  std::vector<int> lsbs_;
  std::vector<int> widths_;
};

// -----------------------------------------------------------------------------
// Configuration structs of vgm_pkg
// -----------------------------------------------------------------------------
inline const FieldMap& eye_cfg_map() {
  static const FieldMap map({{"enable", 1},        {"border_mode", 1}, {"bpp10", 1},
                             {"refresh72", 1},     {"h_total", 12},    {"v_total_90", 12},
                             {"v_total_72", 12},   {"h_active", 12},   {"v_active", 12},
                             {"job_lead", 16},     {"flip_lead", 24},  {"lookahead_lines", 4},
                             {"src_width", 12},    {"src_height", 12}, {"src_pitch", 16},
                             {"buf_base", 34},     {"mesh_base", 35},  {"mesh_pitch", 16},
                             {"border_color", 30}, {"w_min", 32},      {"epoch", 4}});
  return map;
}

inline const FieldMap& src_desc_map() {
  static const FieldMap map({{"base", 34},        {"pitch", 16},      {"width", 12},
                             {"height", 12},      {"border_mode", 1}, {"border_color", 30}});
  return map;
}

// The src_desc_t fields of the job are flattened into it
inline const FieldMap& band_job_map() {
  static const FieldMap map({{"band", 8},          {"last_band", 1},   {"frame_tag", 2},
                             {"epoch", 4},         {"flip", 1},        {"h_active", 12},
                             {"v_active", 12},     {"w_min", 32},      {"base", 34},
                             {"pitch", 16},        {"width", 12},      {"height", 12},
                             {"border_mode", 1},   {"border_color", 30}});
  return map;
}

inline const FieldMap& frame_cfg_map() {
  static const FieldMap map({{"w_min", 32},       {"frame_tag", 2},   {"epoch", 4},       {"h_active", 12},
                             {"v_active", 12},    {"mesh_base", 35},  {"mesh_pitch", 16}});
  return map;
}

inline const FieldMap& encode_slot_map() {
  static const FieldMap map({{"line", 12},        {"first_line", 1},  {"last_line", 1},
                             {"frame_tag", 2},    {"bpp10", 1},       {"epoch", 4},
                             {"h_active", 12}});
  return map;
}

inline const FieldMap& line_cmd_map() {
  static const FieldMap map({{"line", 12},        {"first_line", 1},  {"last_line", 1},
                             {"frame_tag", 2},    {"copy_above", 1},  {"bpp10", 1},
                             {"epoch", 4},        {"slice_width", 12}});
  return map;
}

// Pose unit to coordinate generator, band_job_t flattened as above and the
// per-line coefficients named hom8 down to hom0
inline const FieldMap& coord_line_map() {
  static const FieldMap map({{"band", 8},          {"last_band", 1},   {"frame_tag", 2},
                             {"epoch", 4},         {"flip", 1},        {"h_active", 12},
                             {"v_active", 12},     {"w_min", 32},      {"base", 34},
                             {"pitch", 16},        {"width", 12},      {"height", 12},
                             {"border_mode", 1},   {"border_color", 30}, {"line_in_band", 4},
                             {"hom8", 36},         {"hom7", 36},       {"hom6", 36},
                             {"hom5", 36},         {"hom4", 36},       {"hom3", 36},
                             {"hom2", 36},         {"hom1", 36},       {"hom0", 36}});
  return map;
}

// Coordinate generator to texel cache, footprint f as the fields uf and vf
inline const FieldMap& coord_pair_map() {
  static const FieldMap map({{"line", 12},        {"x", 12},          {"epoch", 4},
                             {"frame_tag", 2},    {"last_in_line", 1}, {"base", 34},
                             {"pitch", 16},       {"width", 12},      {"height", 12},
                             {"border_mode", 1},  {"border_color", 30}, {"chan_valid", 6},
                             {"u5", 24},          {"v5", 24},         {"u4", 24},
                             {"v4", 24},          {"u3", 24},         {"v3", 24},
                             {"u2", 24},          {"v2", 24},         {"u1", 24},
                             {"v1", 24},          {"u0", 24},         {"v0", 24}});
  return map;
}

// -----------------------------------------------------------------------------
// Mesh, fill and trace structs of vgm_pkg
// -----------------------------------------------------------------------------
inline const FieldMap& mesh_vertex_map() {
  static const FieldMap map({{"dv_blue", 16},     {"du_blue", 16},    {"dv_red", 16},
                             {"du_red", 16},      {"v", 32},          {"u", 32}});
  return map;
}

inline const FieldMap& mesh_req_map() {
  static const FieldMap map({{"addr", 40},        {"len", 4},         {"tag", 4}});
  return map;
}

inline const FieldMap& mesh_beat_map() {
  static const FieldMap map({{"tag", 4},          {"last", 1},        {"error", 1},
                             {"data", 256}});
  return map;
}

inline const FieldMap& fill_req_map() {
  static const FieldMap map({{"flip", 1},         {"line_addr", 34},  {"rid", 7}});
  return map;
}

inline const FieldMap& fill_beat_map() {
  static const FieldMap map({{"rid", 7},          {"beat", 1},        {"error", 1},
                             {"data", 256}});
  return map;
}

// Channel c's tile range as the fields lo_tx<c>, lo_ty<c>, hi_tx<c> and hi_ty<c>
inline const FieldMap& trace_seg_map() {
  static const FieldMap map({{"frame_tag", 2},    {"flip", 1},        {"restart", 1},
                             {"line", 12},        {"segment", 9},     {"last_segment", 1},
                             {"chan_valid", 3},   {"lo_tx2", 10},     {"lo_ty2", 10},
                             {"hi_tx2", 10},      {"hi_ty2", 10},     {"lo_tx1", 10},
                             {"lo_ty1", 10},      {"hi_tx1", 10},     {"hi_ty1", 10},
                             {"lo_tx0", 10},      {"lo_ty0", 10},     {"hi_tx0", 10},
                             {"hi_ty0", 10}});
  return map;
}

// One beat of a mesh burst, data byte k in bits 8k+7:8k
template <typename Words>
inline void put_mesh_beat(Words& words, const uint8_t* bytes, bool error, bool last, int tag) {
  const FieldMap& map = mesh_beat_map();
  for (int k = 0; k < map.width("data") / 8; k++) put_bits(words, map.lsb("data") + 8 * k, 8, bytes[k]);
  map.set(words, "error", error);
  map.set(words, "last", last);
  map.set(words, "tag", uint64_t(tag));
}

// Mesh fields of frame_cfg_t, the rest left as they are
template <typename Words>
inline void put_mesh_frame(Words& words, int frame_tag, int h_active, int v_active, uint64_t base,
                           uint32_t pitch) {
  const FieldMap& map = frame_cfg_map();
  map.set(words, "mesh_pitch", pitch);
  map.set(words, "mesh_base", base >> 5);
  map.set(words, "v_active", uint64_t(v_active));
  map.set(words, "h_active", uint64_t(h_active));
  map.set(words, "frame_tag", uint64_t(frame_tag));
}

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
// Xorshift rather than a library engine, so a seed gives the same stimulus
// with every compiler
class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed * 0x9E3779B97F4A7C15ull + 1) {}

  uint64_t next() {
    state_ ^= state_ << 13;
    state_ ^= state_ >> 7;
    state_ ^= state_ << 17;
    return state_;
  }

  uint64_t below(uint64_t bound) { return bound ? next() % bound : 0; }
  bool chance(int percent) { return below(100) < uint64_t(percent); }

 private:
  uint64_t state_;
};

// -----------------------------------------------------------------------------
// Failure accounting
// -----------------------------------------------------------------------------
struct Checker {
  long errors = 0;
  long checks = 0;

  template <typename Got, typename Want>
  void expect(const Got& got, const Want& want, const char* what, uint64_t cycle) {
    ++checks;
    if (uint64_t(got) == uint64_t(want)) return;
    if (errors < 20) {
      std::fprintf(stderr, "MISMATCH cycle %llu %s: got 0x%llx want 0x%llx\n",
                   (unsigned long long)cycle, what, (unsigned long long)got,
                   (unsigned long long)want);
    }
    ++errors;
  }
};

// -----------------------------------------------------------------------------
// Case files
// -----------------------------------------------------------------------------
// One entry per line, keyword first, and '#' starts a comment. parse(keyword,
// words) reads the rest of the line and returns false if it cannot, which
// stops the run with the file, line number and text.
template <typename Parse>
inline void read_case_lines(const char* bench, const char* path, Parse parse) {
  std::ifstream file(path);
  if (!file) {
    std::fprintf(stderr, "%s: cannot open %s\n", bench, path);
    std::exit(2);
  }
  std::string line;
  for (int number = 1; std::getline(file, line); ++number) {
    std::istringstream words(line.substr(0, line.find('#')));
    std::string keyword;
    if (!(words >> keyword)) continue;
    if (!parse(keyword, words)) {
      std::fprintf(stderr, "%s: %s:%d: cannot parse '%s'\n", bench, path, number, line.c_str());
      std::exit(2);
    }
  }
}

// The file named by +cases=, or the default
inline const char* case_path(int argc, char** argv, const char* fallback) {
  const char* path = fallback;
  for (int index = 1; index < argc; ++index) {
    if (std::string(argv[index]).rfind("+cases=", 0) == 0) path = argv[index] + 7;
  }
  return path;
}

// A case name and its numbers
struct TestCase {
  std::string name;
  std::vector<long> args;
};

inline std::vector<TestCase> read_cases(const char* path) {
  std::vector<TestCase> cases;
  read_case_lines("case file", path, [&cases](const std::string& name, std::istringstream& words) {
    TestCase tc;
    tc.name = name;
    std::string word;
    while (words >> word) {
      char* end = nullptr;
      const long value = std::strtol(word.c_str(), &end, 0);
      if (end == word.c_str() || *end != '\0') return false;
      tc.args.push_back(value);
    }
    cases.push_back(tc);
    return true;
  });
  if (cases.empty()) {
    std::fprintf(stderr, "no cases in %s\n", path);
    std::exit(2);
  }
  return cases;
}

inline long case_arg(const TestCase& tc, unsigned i) {
  if (i >= tc.args.size()) {
    std::fprintf(stderr, "case %s needs argument %u\n", tc.name.c_str(), i);
    std::exit(2);
  }
  return tc.args[i];
}

[[noreturn]] inline void unknown_case(const TestCase& tc) {
  std::fprintf(stderr, "unknown case %s\n", tc.name.c_str());
  std::exit(2);
}

// Runs every case of the file named on the command line. run_case returns
// the errors of its case.
template <typename RunCase>
inline int run_case_file(int argc, char** argv, const char* bench, RunCase run_case) {
  const char* path = nullptr;
  for (int i = 1; i < argc; ++i) {
    if (argv[i][0] != '+') path = argv[i];
  }
  if (!path) {
    std::fprintf(stderr, "usage: %s CASE_FILE [+verilator+...]\n", argv[0]);
    return 2;
  }
  long errors = 0;
  for (const TestCase& tc : read_cases(path)) errors += run_case(tc);
  if (errors) {
    std::printf("FAIL: %s, %ld errors\n", bench, errors);
    return 1;
  }
  std::printf("PASS: %s\n", bench);
  return 0;
}

// key = value lines, '#' starts a comment
class CaseSettings {
 public:
  bool load(const std::string& path) {
    std::ifstream in(path);
    if (!in) return false;
    std::string line;
    while (std::getline(in, line)) {
      line = line.substr(0, line.find('#'));
      const size_t equals = line.find('=');
      if (equals == std::string::npos) {
        if (!trim(line).empty()) {
          std::printf("FAIL unparsed line: %s\n", line.c_str());
          return false;
        }
        continue;
      }
      values_[trim(line.substr(0, equals))] = trim(line.substr(equals + 1));
    }
    return true;
  }

  double num(const std::string& key, double fallback) const {
    auto it = values_.find(key);
    return it == values_.end() ? fallback : std::stod(it->second);
  }

  std::string str(const std::string& key, const std::string& fallback) const {
    auto it = values_.find(key);
    return it == values_.end() ? fallback : it->second;
  }

  // A misspelt key would silently leave its default in place
  bool unknown_keys(std::initializer_list<const char*> known) const {
    bool bad = false;
    for (const auto& entry : values_) {
      bool found = false;
      for (const char* key : known) found = found || entry.first == key;
      if (!found) {
        std::printf("FAIL unknown key %s\n", entry.first.c_str());
        bad = true;
      }
    }
    return bad;
  }

 private:
  static std::string trim(const std::string& text) {
    const size_t first = text.find_first_not_of(" \t\r");
    const size_t last = text.find_last_not_of(" \t\r");
    return first == std::string::npos ? std::string() : text.substr(first, last - first + 1);
  }

  std::map<std::string, std::string> values_;
};
