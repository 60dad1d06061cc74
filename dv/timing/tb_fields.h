// =============================================================================
// tb_fields.h : packed-struct field access for Verilator signals
// =============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <utility>
#include <vector>

// A packed struct described by its fields, most significant first, as in the
// SystemVerilog declaration.
class FieldMap {
 public:
  FieldMap(std::initializer_list<std::pair<const char*, int>> fields) {
    int total = 0;
    for (const auto& field : fields) total += field.second;
    width_ = total;
    int top = total;
    for (const auto& field : fields) {
      top -= field.second;
      names_.push_back(field.first);
      offsets_.push_back(top);
      widths_.push_back(field.second);
    }
  }

  int width() const { return width_; }

  uint64_t get(const uint32_t* words, const char* name) const {
    int index = find(name);
    return get_bits(words, offsets_[index], widths_[index]);
  }

  // Field of element `element` of a packed array of this struct
  uint64_t get(const uint32_t* words, int element, const char* name) const {
    int index = find(name);
    return get_bits(words, element * width_ + offsets_[index], widths_[index]);
  }

  void set(uint32_t* words, const char* name, uint64_t value) const {
    int index = find(name);
    set_bits(words, offsets_[index], widths_[index], value);
  }

  static uint64_t get_bits(const uint32_t* words, int low, int width) {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
      int position = low + bit;
      if ((words[position / 32] >> (position % 32)) & 1u) value |= uint64_t(1) << bit;
    }
    return value;
  }

  static void set_bits(uint32_t* words, int low, int width, uint64_t value) {
    for (int bit = 0; bit < width; ++bit) {
      int position = low + bit;
      uint32_t mask = 1u << (position % 32);
      if ((value >> bit) & 1u) {
        words[position / 32] |= mask;
      } else {
        words[position / 32] &= ~mask;
      }
    }
  }

 private:
  int find(const char* name) const {
    for (size_t index = 0; index < names_.size(); ++index) {
      if (names_[index] == name) return int(index);
    }
    std::fprintf(stderr, "tb_fields: no field %s\n", name);
    std::exit(2);
  }

  int width_ = 0;
  std::vector<std::string> names_;
  std::vector<int> offsets_;
  std::vector<int> widths_;
};

// Structures of the shared package
inline const FieldMap& eye_cfg_map() {
  static const FieldMap map({{"enable", 1},       {"border_mode", 1},  {"bpp10", 1},
                             {"refresh72", 1},    {"h_total", 12},     {"v_total_90", 12},
                             {"v_total_72", 12},  {"h_active", 12},    {"v_active", 12},
                             {"job_lead", 16},    {"flip_lead", 24},   {"lookahead_lines", 4},
                             {"src_width", 12},   {"src_height", 12},  {"src_pitch", 16},
                             {"buf_base", 34},    {"mesh_base", 35},   {"mesh_pitch", 16},
                             {"border_color", 30}, {"w_min", 32},     {"epoch", 4}});
  return map;
}

inline const FieldMap& band_job_map() {
  static const FieldMap map({{"band", 8},          {"last_band", 1},    {"frame_tag", 2},
                             {"epoch", 4},         {"flip", 1},         {"h_active", 12},
                             {"v_active", 12},     {"w_min", 32},       {"base", 34},
                             {"pitch", 16},        {"width", 12},       {"height", 12},
                             {"border_mode", 1},   {"border_color", 30}});
  return map;
}

inline const FieldMap& frame_cfg_map() {
  static const FieldMap map({{"frame_tag", 2},    {"epoch", 4},       {"h_active", 12},
                             {"v_active", 12},    {"mesh_base", 35},  {"mesh_pitch", 16}});
  return map;
}

inline const FieldMap& encode_slot_map() {
  static const FieldMap map({{"line", 12},        {"first_line", 1},  {"last_line", 1},
                             {"frame_tag", 2},    {"bpp10", 1},       {"epoch", 4},
                             {"h_active", 12}});
  return map;
}

inline const FieldMap& src_desc_map() {
  static const FieldMap map({{"base", 34},        {"pitch", 16},      {"width", 12},
                             {"height", 12},      {"border_mode", 1}, {"border_color", 30}});
  return map;
}

// Small deterministic generator, so runs repeat across compilers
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

// Failure accounting shared by the unit testbenches
struct Checker {
  long errors = 0;
  long checks = 0;
  template <typename A, typename B>
  void expect(const A& got, const B& want, const char* what, uint64_t cycle) {
    ++checks;
    if (uint64_t(got) != uint64_t(want)) {
      if (errors < 20) {
        std::fprintf(stderr, "MISMATCH cycle %llu %s: got 0x%llx want 0x%llx\n",
                     (unsigned long long)cycle, what, (unsigned long long)got,
                     (unsigned long long)want);
      }
      ++errors;
    }
  }
};
