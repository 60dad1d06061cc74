// =============================================================================
// tb_coord_ref.h : exact rational reference for the coordinate generator
// =============================================================================
#pragma once

#include <cstdint>

#include "vgm_warp.h"

using Wide = __int128;

// -----------------------------------------------------------------------------
// Independent exact reference
// -----------------------------------------------------------------------------
// Bilinear position first, then one transform: by linearity this equals the
// specified order. The line homography is L = 16 H_line with 36-bit
// coefficients, so U, V (2^-58 texel) and W (2^-70) are 16 times the values of
// H_line and the ratios are the specified ones.
struct LineHom {
  int64_t l[9];
};

// H_line = H_prev + (H_b - H_prev)(l + 1) / 16, times 16
inline LineHom line_hom(const vgm::Homography& prev, const vgm::Homography& cur, int index) {
  LineHom out;
  for (int i = 0; i < 9; i++)
    out.l[i] = 16 * int64_t(prev.h[i]) + (int64_t(cur.h[i]) - int64_t(prev.h[i])) * (index + 1);
  return out;
}

// The same line as a pose-port homography, when it is one (L = 16 H)
inline bool as_homography(const LineHom& line, vgm::Homography& hom) {
  for (int i = 0; i < 9; i++) {
    if (line.l[i] % 16 != 0) return false;
    int64_t value = line.l[i] / 16;
    if (value < INT32_MIN || value > INT32_MAX) return false;
    hom.h[i] = int32_t(value);
  }
  return true;
}

struct RefCoord {
  bool    valid;
  int32_t cu, cv;
  Wide    u, v, w;
};

inline void ref_position(const vgm::MeshVertex& vertex, int channel, Wide& px, Wide& py) {
  px = vertex.u;
  py = vertex.v;
  if (channel == 0) {
    px += Wide(vertex.du_r) * 256;
    py += Wide(vertex.dv_r) * 256;
  } else if (channel == 2) {
    px += Wide(vertex.du_b) * 256;
    py += Wide(vertex.dv_b) * 256;
  }
}

inline int32_t ref_round(Wide u, Wide w) {
  Wide num = u * (Wide(1) << 21) + w, den = 2 * w, code;
  if (num >= 0)
    code = num / den;
  else
    code = -((-num + den - 1) / den);
  const Wide high = (Wide(1) << 23) - 1, low = -(Wide(1) << 23);
  if (code > high) code = high;
  if (code < low) code = low;
  return int32_t(code);
}

inline RefCoord ref_coord(const vgm::Mesh& mesh, const LineHom& hom, int x, int y, int channel,
                   uint32_t w_min) {
  int  r = y >> 5, a = y & 31, c = x >> 5, b = x & 31;
  Wide px[2][2], py[2][2];
  for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++) ref_position(mesh.at(r + i, c + j), channel, px[i][j], py[i][j]);
  Wide wx[2] = {Wide(32 - a), Wide(a)}, wy[2] = {Wide(32 - b), Wide(b)};
  Wide sx = 0, sy = 0;
  for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++) {
      sx += wx[i] * wy[j] * px[i][j];
      sy += wx[i] * wy[j] * py[i][j];
    }
  const int64_t* h = hom.l;
  RefCoord out{false, 0, 0, 0, 0, 0};
  out.u = Wide(h[0]) * sx + Wide(h[1]) * sy + (Wide(h[2]) << 38);
  out.v = Wide(h[3]) * sx + Wide(h[4]) * sy + (Wide(h[5]) << 38);
  out.w = Wide(h[6]) * sx + Wide(h[7]) * sy + (Wide(h[8]) << 38);
  bool err = !mesh.row_error.empty() && (mesh.row_error[r] || mesh.row_error[r + 1]);
  if (out.w <= 0 || out.w < (Wide(w_min) << 54) || err) return out;
  out.valid = true;
  out.cu = ref_round(out.u, out.w);
  out.cv = ref_round(out.v, out.w);
  return out;
}
