// =============================================================================
// vgm_warp_double.cpp : double-precision warp model and accuracy measure
// =============================================================================
#include "vgm_warp_double.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <stdexcept>

namespace vgm {

namespace {

struct Point3 {
  double u, v, w;
};

void channel_position(const MeshVertex& vertex, int channel, double& px, double& py) {
  px = vertex.u / 65536.0;
  py = vertex.v / 65536.0;
  if (channel == kRed) {
    px += vertex.du_r / 256.0;
    py += vertex.dv_r / 256.0;
  } else if (channel == kBlue) {
    px += vertex.du_b / 256.0;
    py += vertex.dv_b / 256.0;
  }
}

Point3 column_transform(const Mesh& mesh, const Homography& hom, int r, int c, int a, int channel) {
  double x0, y0, x1, y1;
  channel_position(mesh.at(r, c), channel, x0, y0);
  channel_position(mesh.at(r + 1, c), channel, x1, y1);
  double qx = ((32 - a) * x0 + a * x1) / 32.0;
  double qy = ((32 - a) * y0 + a * y1) / 32.0;

  double h[9];
  for (int i = 0; i < 9; ++i) h[i] = std::ldexp(double(hom.h[i]), -kCoeffFractionBits[i]);
  return Point3{h[0] * qx + h[1] * qy + h[2], h[3] * qx + h[4] * qy + h[5],
                h[6] * qx + h[7] * qy + h[8]};
}

int32_t round_code(double value) {
  double code = std::floor(256.0 * value + 0.5);
  code = std::min(8388607.0, std::max(-8388608.0, code));
  return int32_t(code);
}

}  // namespace

Coord warp_coord_double(const Mesh& mesh, const Homography& hom, int x, int y, int channel,
                        uint32_t w_min) {
  int r = y / 32, a = y % 32, c = x / 32, b = x % 32;
  if (r + 1 >= mesh.rows || c + 1 >= mesh.cols)
    throw std::out_of_range("warp_coord_double: pixel outside the mesh");

  Point3 left = column_transform(mesh, hom, r, c, a, channel);
  Point3 right = column_transform(mesh, hom, r, c + 1, a, channel);
  double u = ((32 - b) * left.u + b * right.u) / 32.0;
  double v = ((32 - b) * left.v + b * right.v) / 32.0;
  double w = ((32 - b) * left.w + b * right.w) / 32.0;

  Coord coord{false, 0, 0};
  bool  mesh_error = !mesh.row_error.empty() && (mesh.row_error[r] || mesh.row_error[r + 1]);
  if (!(w > 0.0) || w < w_min / 65536.0 || mesh_error) return coord;
  coord.valid = true;
  coord.cu = round_code(u / w);
  coord.cv = round_code(v / w);
  return coord;
}

uint32_t warp_pixel_double(const SrcImage& image, const Mesh& mesh, const Homography& hom, int x,
                           int y, uint32_t w_min, bool border_mode, uint32_t border_rgb30) {
  uint32_t pixel = 0;
  for (int channel = kRed; channel <= kBlue; ++channel) {
    Coord coord = warp_coord_double(mesh, hom, x, y, channel, w_min);
    pixel |= uint32_t(sample_channel(image, channel, coord, border_mode, border_rgb30))
             << (10 * channel);
  }
  return pixel;
}

std::vector<uint32_t> warp_frame_double(const SrcImage& image, const Mesh& mesh,
                                        const std::vector<Homography>& per_band,
                                        const WarpConfig& config) {
  if (per_band.size() < size_t(config.v_active / kBandLines))
    throw std::invalid_argument("warp_frame_double: one homography per band needed");
  std::vector<uint32_t> frame(size_t(config.h_active) * config.v_active);
  for (int y = 0; y < config.v_active; ++y)
    for (int x = 0; x < config.h_active; ++x)
      frame[size_t(y) * config.h_active + x] =
          warp_pixel_double(image, mesh, per_band[y / kBandLines], x, y, config.w_min,
                            config.border_mode, config.border_rgb30);
  return frame;
}

// -----------------------------------------------------------------------------
// Accuracy
// -----------------------------------------------------------------------------
void AccuracyHistogram::add(uint32_t fixed_rgb30, uint32_t double_rgb30) {
  for (int channel = kRed; channel <= kBlue; ++channel) {
    int difference = std::abs(component(fixed_rgb30, channel) - component(double_rgb30, channel));
    ++bins[channel][std::min(difference, kAccuracyBins - 1)];
    max_difference = std::max(max_difference, difference);
    ++components;
  }
}

void AccuracyHistogram::merge(const AccuracyHistogram& other) {
  for (int channel = 0; channel < 3; ++channel)
    for (int d = 0; d < kAccuracyBins; ++d) bins[channel][d] += other.bins[channel][d];
  components += other.components;
  max_difference = std::max(max_difference, other.max_difference);
}

uint64_t AccuracyHistogram::within(int lsb) const {
  uint64_t count = 0;
  for (int channel = 0; channel < 3; ++channel)
    for (int d = 0; d <= std::min(lsb, kAccuracyBins - 1); ++d) count += bins[channel][d];
  return count;
}

std::string AccuracyHistogram::format() const {
  std::string text = "  LSB ";
  char        cell[32];
  for (int d = 0; d < kAccuracyBins; ++d) {
    std::snprintf(cell, sizeof(cell), d == kAccuracyBins - 1 ? "  >=%-6d" : "  %-8d", d);
    text += cell;
  }
  const char* names[3] = {"R", "G", "B"};
  for (int channel = 0; channel < 3; ++channel) {
    text += std::string("\n  ") + names[channel] + "   ";
    for (int d = 0; d < kAccuracyBins; ++d) {
      std::snprintf(cell, sizeof(cell), "  %-8llu", (unsigned long long)bins[channel][d]);
      text += cell;
    }
  }
  return text;
}

AccuracyHistogram compare_frames(const std::vector<uint32_t>& fixed_frame,
                                 const std::vector<uint32_t>& double_frame) {
  if (fixed_frame.size() != double_frame.size())
    throw std::invalid_argument("compare_frames: frame sizes differ");
  AccuracyHistogram histogram;
  for (size_t i = 0; i < fixed_frame.size(); ++i) histogram.add(fixed_frame[i], double_frame[i]);
  return histogram;
}

AccuracyHistogram measure_accuracy(const SrcImage& image, const Mesh& mesh,
                                   const std::vector<Homography>& per_band,
                                   const WarpConfig& config) {
  return compare_frames(warp_frame(image, mesh, per_band, config),
                        warp_frame_double(image, mesh, per_band, config));
}

}  // namespace vgm
