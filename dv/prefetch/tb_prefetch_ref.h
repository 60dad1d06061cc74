// =============================================================================
// tb_prefetch_ref.h : case settings and trace types of the probe reference
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <iterator>
#include <set>
#include <string>
#include <vector>

#include "tb_common.h"

// -----------------------------------------------------------------------------
// Port fields
// -----------------------------------------------------------------------------
inline const FieldMap& trace_map() {
  static const FieldMap map({{"frame_tag", 2},   {"flip", 1},         {"restart", 1},
                             {"line", 12},       {"segment", 9},      {"last_segment", 1},
                             {"chan_valid", 3},  {"range", 120}});
  return map;
}

// Element k of the range field is channel k
inline const FieldMap& range_map() {
  static const FieldMap map({{"lo_tx", 10}, {"lo_ty", 10}, {"hi_tx", 10}, {"hi_ty", 10}});
  return map;
}

inline const FieldMap& pair_map() {
  static const FieldMap map({{"line", 12},      {"x", 12},           {"epoch", 4},
                             {"frame_tag", 2},  {"last_in_line", 1}});
  return map;
}

// A probe is one window of up to four tiles, one per bank, above next_buffer
// and pin
inline const FieldMap& probe_flag_map() {
  static const FieldMap map({{"next_buffer", 1}, {"pin", 1}});
  return map;
}

inline const FieldMap& window_map() {
  static const FieldMap map({{"need", 4}, {"tx3", 10}, {"ty3", 10}, {"tx2", 10}, {"ty2", 10},
                             {"tx1", 10}, {"ty1", 10}, {"tx0", 10}, {"ty0", 10}});
  return map;
}

inline constexpr int kProbeFlags = 2;
inline constexpr int kBanks      = 4;
inline constexpr int kProbeBits  = 86;

struct Probe {
  bool next_buffer = false;
  bool pin         = false;
  int  extra_bits  = 0;  // set bits above the probe layout
  struct Tile {
    int tx = 0;
    int ty = 0;
    int bank = 0;
  };
  std::vector<Tile> tiles;
};

// The port is read in whole words, so a wider probe than the layout shows
// up as set bits above it
template <typename Words>
Probe decode_probe(const Words& words, int word_count) {
  Probe probe;
  probe.next_buffer = probe_flag_map().get(words, "next_buffer") != 0;
  probe.pin = probe_flag_map().get(words, "pin") != 0;
  const FieldMap& map = window_map();
  const uint64_t need = get_bits(words, kProbeFlags + map.lsb("need"), 4);
  for (int b = 0; b < kBanks; ++b) {
    if (!((need >> b) & 1)) continue;
    Probe::Tile tile;
    tile.tx = int(get_bits(words, kProbeFlags + map.lsb("tx" + std::to_string(b)), 10));
    tile.ty = int(get_bits(words, kProbeFlags + map.lsb("ty" + std::to_string(b)), 10));
    tile.bank = b;
    probe.tiles.push_back(tile);
  }
  for (int bit = kProbeBits; bit < 32 * word_count; ++bit) {
    probe.extra_bits += int(get_bits(words, bit, 1));
  }
  return probe;
}

inline constexpr int kChannels     = 3;
inline constexpr int kStoreEntries = 512;
inline constexpr int kFrameTags    = 4;
inline constexpr int kBandLines    = 16;

// -----------------------------------------------------------------------------
// Case file
// -----------------------------------------------------------------------------
struct Config {
  std::string name;
  std::string mode       = "geometry";
  uint64_t    seed       = 1;
  int frames             = 3;
  int v_active           = 64;
  int blank_lines        = 4;
  int h_active           = 2160;
  int segment_pixels     = 16;
  int src_width          = 2700;
  int src_height         = 2700;
  int first_line         = 1000;
  double angle_min       = 0.0;
  double angle_max       = 20.0;
  double drift           = 0.2;
  double chroma          = 8.0;
  int widen_percent      = 10;
  int lookahead          = 3;
  int line_cycles        = 1665;
  int job_lead           = 2500;
  int probe_ready        = 50;
  int probe_wait         = 0;
  int probe_wait_max     = 0;
  int trace_valid        = 90;
  int pair_gap           = 5;
  int flip_percent       = 0;
  int flip_drop          = 0;
  int flip_repose        = 0;
  int flip_replace       = 0;
  int flip_overlap       = 0;
  double flip_angle      = 2.0;
  double flip_shift      = 20.0;
  int resets             = 0;
  int restart_percent    = 0;
  int shape_percent      = 0;
  int chan_drop          = 0;
  int trace_behind       = 0;
  int on_time            = 1;
  int port_limited       = 0;
  int late_slack         = 16;
  int turn_run           = 4;
  int flip_window        = 20;
  int drain_cycles       = 20000;
};

// -----------------------------------------------------------------------------
// Trace segments and tile sets
// -----------------------------------------------------------------------------
struct Rect {
  int lo_x = 0;
  int lo_y = 0;
  int hi_x = 0;
  int hi_y = 0;
};

struct TraceSegment {
  int  frame_tag  = 0;
  bool flip       = false;
  bool restart    = false;
  int  line       = 0;
  int  segment    = 0;
  bool last       = false;
  int  chan_valid = 0;
  Rect range[kChannels];
};

using TileSet = std::set<uint32_t>;

inline uint32_t tile_key(int tx, int ty) { return (uint32_t(ty) << 10) | uint32_t(tx); }
inline int key_tx(uint32_t key) { return int(key & 0x3FF); }
inline int key_ty(uint32_t key) { return int(key >> 10); }

inline void add_rect(TileSet& set, const Rect& rect) {
  for (int ty = rect.lo_y; ty <= rect.hi_y; ++ty) {
    for (int tx = rect.lo_x; tx <= rect.hi_x; ++tx) set.insert(tile_key(tx, ty));
  }
}

inline TileSet minus(const TileSet& left, const TileSet& right) {
  TileSet result;
  std::set_difference(left.begin(), left.end(), right.begin(), right.end(),
                      std::inserter(result, result.end()));
  return result;
}

struct PairTag {
  bool valid     = false;
  int  line      = 0;
  int  frame_tag = 0;
  bool last      = false;
};

// A pair at or past the segment's line, or of the following frame, reaches it
inline bool line_reached(const PairTag& pair, int frame_tag, int line) {
  if (!pair.valid) return false;
  if (pair.frame_tag == frame_tag) return pair.line >= line;
  return pair.frame_tag == (frame_tag + 1) % kFrameTags;
}

