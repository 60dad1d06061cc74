// =============================================================================
// tb_common.h : packed fields and helpers of the unit testbenches
// =============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <initializer_list>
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
