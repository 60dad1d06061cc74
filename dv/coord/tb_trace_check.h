// =============================================================================
// tb_trace_check.h : footprint tile ranges of prefetch trace segments
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <set>
#include <utility>
#include <vector>

#include "tb_common.h"
#include "tb_coord_ref.h"

// -----------------------------------------------------------------------------
// Trace segments
// -----------------------------------------------------------------------------
struct TraceSeg {
  int  tag, line, segment;
  bool flip, restart, last;
  bool valid[3];
  int  lo_x[3], lo_y[3], hi_x[3], hi_y[3];
};

template <typename Words>
TraceSeg decode_trace(const Words& words) {
  const FieldMap& map = trace_seg_map();
  TraceSeg        seg;
  seg.tag = int(map.get(words, "frame_tag"));
  seg.flip = map.get(words, "flip") != 0;
  seg.restart = map.get(words, "restart") != 0;
  seg.line = int(map.get(words, "line"));
  seg.segment = int(map.get(words, "segment"));
  seg.last = map.get(words, "last_segment") != 0;
  for (int c = 0; c < 3; c++) {
    const std::string index = std::to_string(c);
    seg.valid[c] = ((map.get(words, "chan_valid") >> c) & 1) != 0;
    seg.hi_y[c] = int(map.get(words, "hi_ty" + index));
    seg.hi_x[c] = int(map.get(words, "hi_tx" + index));
    seg.lo_y[c] = int(map.get(words, "lo_ty" + index));
    seg.lo_x[c] = int(map.get(words, "lo_tx" + index));
  }
  return seg;
}

// -----------------------------------------------------------------------------
// Independent footprint ranges
// -----------------------------------------------------------------------------
struct TraceBuffer {
  int  width, height;
  bool border;
};

struct TraceLineRef {
  const vgm::Mesh* mesh;
  LineHom          hom;
  int              y, h_active, seg_pixels;
  uint32_t         w_min;
  TraceBuffer      buffer;
};

struct ChannelNeed {
  bool any = false;       // some pixel reads a texel of the buffer
  int  lo_x = 0, lo_y = 0, hi_x = 0, hi_y = 0;
  bool ends_valid = true; // both end points valid and W not near W_MIN
  bool accurate = true;   // W at least 1/4 at both ends, no mesh error
};

inline int floor_div4(int value) { return value >= 0 ? value / 4 : -((-value + 3) / 4); }

inline bool mesh_error_at(const vgm::Mesh& mesh, int y) {
  int r = y >> 5;
  return !mesh.row_error.empty() && (mesh.row_error[r] || mesh.row_error[r + 1]);
}

// Tiles that the pixels of segment k of channel c read, by the footprint and
// clamp or border rule of the interface specification, section 5.4
inline ChannelNeed channel_need(const TraceLineRef& ref, int k, int channel) {
  ChannelNeed need;
  const int   x_first = ref.seg_pixels * k;
  const int   x_end = std::min(x_first + ref.seg_pixels, ref.h_active);
  for (int x = x_first; x < x_end; x++) {
    RefCoord coord = ref_coord(*ref.mesh, ref.hom, x, ref.y, channel, ref.w_min);
    if (!coord.valid) continue;
    int x0 = coord.cu >> 8, y0 = coord.cv >> 8;
    int tx_lo, tx_hi, ty_lo, ty_hi;
    if (ref.buffer.border) {
      int xa = std::max(x0, 0), xb = std::min(x0 + 1, ref.buffer.width - 1);
      int ya = std::max(y0, 0), yb = std::min(y0 + 1, ref.buffer.height - 1);
      if (xa > xb || ya > yb) continue;
      tx_lo = xa / 4, tx_hi = xb / 4, ty_lo = ya / 4, ty_hi = yb / 4;
    } else {
      auto clamp = [](int value, int limit) { return std::min(std::max(value, 0), limit - 1); };
      tx_lo = clamp(x0, ref.buffer.width) / 4;
      tx_hi = clamp(x0 + 1, ref.buffer.width) / 4;
      ty_lo = clamp(y0, ref.buffer.height) / 4;
      ty_hi = clamp(y0 + 1, ref.buffer.height) / 4;
    }
    if (!need.any) {
      need.any = true;
      need.lo_x = tx_lo, need.hi_x = tx_hi, need.lo_y = ty_lo, need.hi_y = ty_hi;
    } else {
      need.lo_x = std::min(need.lo_x, tx_lo), need.hi_x = std::max(need.hi_x, tx_hi);
      need.lo_y = std::min(need.lo_y, ty_lo), need.hi_y = std::max(need.hi_y, ty_hi);
    }
  }
  // The segment's end points are x_first and x_first + seg_pixels
  for (int x : {x_first, std::min(x_first + ref.seg_pixels, ref.h_active)}) {
    RefCoord coord = ref_coord(*ref.mesh, ref.hom, x, ref.y, channel, ref.w_min);
    Wide     w_min = Wide(ref.w_min) << 54;
    Wide     margin = (w_min >> 10) + (Wide(1) << 56);
    if (!coord.valid || coord.w - w_min < margin) need.ends_valid = false;
    if (coord.w < (Wide(1) << 68)) need.accurate = false;
  }
  if (mesh_error_at(*ref.mesh, ref.y)) need.accurate = false;
  return need;
}

enum class TraceVerdict { kPass, kFail, kOutsideAccuracy };

struct TraceTally {
  uint64_t segments = 0, channels = 0, valid_channels = 0, dropped_channels = 0;
  uint64_t outside_accuracy = 0, failures = 0, ranges = 0;
  double   reported_tiles = 0, exact_tiles = 0;
  uint64_t cover_lines = 0, named_tiles = 0, touched_tiles = 0;
};

// -----------------------------------------------------------------------------
// Cover of a whole line
// -----------------------------------------------------------------------------
// A line traced in full names the tiles of the union of its segments' ranges.
// The cover factor compares that with the tiles the line's footprints touch.
using TileKey = std::pair<int, int>;

inline void add_footprint_tiles(const TraceLineRef& ref, std::set<TileKey>& touched) {
  for (int x = 0; x < ref.h_active; x++) {
    for (int channel = 0; channel < 3; channel++) {
      RefCoord coord = ref_coord(*ref.mesh, ref.hom, x, ref.y, channel, ref.w_min);
      if (!coord.valid) continue;
      const int x0 = coord.cu >> 8, y0 = coord.cv >> 8;
      for (int dy = 0; dy < 2; dy++) {
        for (int dx = 0; dx < 2; dx++) {
          int tx = x0 + dx, ty = y0 + dy;
          if (ref.buffer.border) {
            if (tx < 0 || ty < 0 || tx >= ref.buffer.width || ty >= ref.buffer.height) continue;
          } else {
            tx = std::min(std::max(tx, 0), ref.buffer.width - 1);
            ty = std::min(std::max(ty, 0), ref.buffer.height - 1);
          }
          touched.insert({tx / 4, ty / 4});
        }
      }
    }
  }
}

inline void add_range_tiles(const TraceSeg& seg, std::set<TileKey>& named) {
  for (int c = 0; c < 3; c++) {
    if (!seg.valid[c]) continue;
    for (int ty = seg.lo_y[c]; ty <= seg.hi_y[c]; ty++)
      for (int tx = seg.lo_x[c]; tx <= seg.hi_x[c]; tx++) named.insert({tx, ty});
  }
}

// One channel of one segment against one homography
inline TraceVerdict check_channel(const TraceLineRef& ref, const TraceSeg& seg, int channel,
                                  double& reported, double& exact) {
  ChannelNeed need = channel_need(ref, seg.segment, channel);
  const int   tiles_x = (ref.buffer.width + 3) / 4, tiles_y = (ref.buffer.height + 3) / 4;
  reported = exact = 0;
  if (seg.valid[channel]) {
    bool ordered = seg.lo_x[channel] <= seg.hi_x[channel] && seg.lo_y[channel] <= seg.hi_y[channel];
    bool in_buffer = seg.hi_x[channel] < tiles_x && seg.hi_y[channel] < tiles_y;
    bool covers = !need.any || (seg.lo_x[channel] <= need.lo_x && need.hi_x <= seg.hi_x[channel] &&
                                seg.lo_y[channel] <= need.lo_y && need.hi_y <= seg.hi_y[channel]);
    if (!ordered || !in_buffer) return TraceVerdict::kFail;
    if (!covers) return need.accurate ? TraceVerdict::kFail : TraceVerdict::kOutsideAccuracy;
    if (need.any) {
      reported = double(seg.hi_x[channel] - seg.lo_x[channel] + 1) *
                 double(seg.hi_y[channel] - seg.lo_y[channel] + 1);
      exact = double(need.hi_x - need.lo_x + 1) * double(need.hi_y - need.lo_y + 1);
    }
    return TraceVerdict::kPass;
  }
  // A dropped channel reads nothing, or has an end point that is invalid or
  // too close to W_MIN for the short divide to decide
  if (!need.any || !need.ends_valid) return TraceVerdict::kPass;
  return need.accurate ? TraceVerdict::kFail : TraceVerdict::kOutsideAccuracy;
}

// Every channel of a segment against the first homography that fits
inline TraceVerdict check_segment(const std::vector<TraceLineRef>& candidates, const TraceSeg& seg,
                                  TraceTally& tally) {
  TraceVerdict best = TraceVerdict::kFail;
  double       best_reported = 0, best_exact = 0;
  int          best_valid = 0, best_dropped = 0, best_ranges = 0;
  for (const TraceLineRef& ref : candidates) {
    TraceVerdict verdict = TraceVerdict::kPass;
    double       reported = 0, exact = 0;
    int          valid = 0, dropped = 0, ranges = 0;
    for (int c = 0; c < 3; c++) {
      double       r, e;
      TraceVerdict one = check_channel(ref, seg, c, r, e);
      if (one == TraceVerdict::kFail) verdict = TraceVerdict::kFail;
      if (one == TraceVerdict::kOutsideAccuracy && verdict == TraceVerdict::kPass)
        verdict = TraceVerdict::kOutsideAccuracy;
      if (seg.valid[c]) valid++;
      else dropped++;
      if (e > 0) ranges++, reported += r, exact += e;
    }
    if (verdict != TraceVerdict::kFail) {
      best = verdict, best_reported = reported, best_exact = exact;
      best_valid = valid, best_dropped = dropped, best_ranges = ranges;
      if (verdict == TraceVerdict::kPass) break;
    }
  }
  tally.segments++;
  tally.channels += 3;
  if (best == TraceVerdict::kFail) {
    tally.failures++;
    return best;
  }
  if (best == TraceVerdict::kOutsideAccuracy) tally.outside_accuracy++;
  tally.valid_channels += best_valid;
  tally.dropped_channels += best_dropped;
  tally.ranges += best_ranges;
  tally.reported_tiles += best_reported;
  tally.exact_tiles += best_exact;
  return best;
}
