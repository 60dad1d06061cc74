// =============================================================================
// vgm_warp_double.cpp : double-precision warp model and accuracy measure
// =============================================================================
#include "vgm_warp_double.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <stdexcept>

namespace vgm {

// -----------------------------------------------------------------------------
// Coordinates
// -----------------------------------------------------------------------------
void real_homography(const Homography& hom, double h[9]) {
  for (int i = 0; i < 9; ++i) h[i] = std::ldexp(double(hom.h[i]), -kCoeffFractionBits[i]);
}

// The 36-bit coefficients of 16 H_line convert without loss
void real_homography(const LineHomography& hom, double h[9]) {
  for (int i = 0; i < 9; ++i) h[i] = std::ldexp(double(hom.h[i]), -kCoeffFractionBits[i] - 4);
}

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

Point3 column_transform(const Mesh& mesh, const double h[9], int r, int c, int a, int channel) {
  double x0, y0, x1, y1;
  channel_position(mesh.at(r, c), channel, x0, y0);
  channel_position(mesh.at(r + 1, c), channel, x1, y1);
  double qx = ((32 - a) * x0 + a * x1) / 32.0;
  double qy = ((32 - a) * y0 + a * y1) / 32.0;
  return Point3{h[0] * qx + h[1] * qy + h[2], h[3] * qx + h[4] * qy + h[5],
                h[6] * qx + h[7] * qy + h[8]};
}

}  // namespace

RealCoord warp_coord_double(const Mesh& mesh, const double h[9], int x, int y, int channel,
                            uint32_t w_min) {
  int r = y / 32, a = y % 32, c = x / 32, b = x % 32;
  if (r + 1 >= mesh.rows || c + 1 >= mesh.cols)
    throw std::out_of_range("warp_coord_double: pixel outside the mesh");

  Point3 left = column_transform(mesh, h, r, c, a, channel);
  Point3 right = column_transform(mesh, h, r, c + 1, a, channel);
  double u = ((32 - b) * left.u + b * right.u) / 32.0;
  double v = ((32 - b) * left.v + b * right.v) / 32.0;
  double w = ((32 - b) * left.w + b * right.w) / 32.0;

  RealCoord coord{false, 0.0, 0.0};
  bool      mesh_error = !mesh.row_error.empty() && (mesh.row_error[r] || mesh.row_error[r + 1]);
  if (!(w > 0.0) || w < w_min / 65536.0 || mesh_error) return coord;
  coord.valid = true;
  coord.u = u / w;
  coord.v = v / w;
  return coord;
}

RealCoord warp_coord_double(const Mesh& mesh, const Homography& hom, int x, int y, int channel,
                            uint32_t w_min) {
  double h[9];
  real_homography(hom, h);
  return warp_coord_double(mesh, h, x, y, channel, w_min);
}

Coord round_to_code(const RealCoord& coord) {
  auto code = [](double value) {
    double rounded = std::floor(256.0 * value + 0.5);
    return int32_t(std::min(8388607.0, std::max(-8388608.0, rounded)));
  };
  if (!coord.valid) return Coord{false, 0, 0};
  return Coord{true, code(coord.u), code(coord.v)};
}

// -----------------------------------------------------------------------------
// Filter and frames
// -----------------------------------------------------------------------------
double sample_channel_double(const SrcImage& image, int channel, const RealCoord& coord,
                             bool border_mode, uint32_t border_rgb30, bool* inside) {
  int border = component(border_rgb30, channel);
  if (inside) *inside = false;
  if (!coord.valid) return border;

  // Far positions are pulled in to keep the texel index in range. Beyond
  // 2^30 texels every texel of the footprint is clamped or border alike.
  double u = std::min(1073741824.0, std::max(-1073741824.0, coord.u));
  double v = std::min(1073741824.0, std::max(-1073741824.0, coord.v));
  double left = std::floor(u), top = std::floor(v);
  double fx = u - left, fy = v - top;
  int    x0 = int(left), y0 = int(top);

  auto texel = [&](int x, int y) {
    if (border_mode) {
      if (x < 0 || y < 0 || x >= image.width || y >= image.height) return double(border);
    } else {
      x = std::min(image.width - 1, std::max(0, x));
      y = std::min(image.height - 1, std::max(0, y));
    }
    return double(component(image.at(x, y), channel));
  };

  if (inside) *inside = x0 >= 0 && y0 >= 0 && x0 + 1 < image.width && y0 + 1 < image.height;
  return (1.0 - fx) * (1.0 - fy) * texel(x0, y0) + fx * (1.0 - fy) * texel(x0 + 1, y0) +
         (1.0 - fx) * fy * texel(x0, y0 + 1) + fx * fy * texel(x0 + 1, y0 + 1);
}

uint32_t warp_pixel_double(const SrcImage& image, const Mesh& mesh, const double h[9], int x,
                           int y, const WarpConfig& config, bool* inside) {
  uint32_t pixel = 0;
  bool     all_inside = true;
  for (int channel = kRed; channel <= kBlue; ++channel) {
    RealCoord coord = warp_coord_double(mesh, h, x, y, channel, config.w_min);
    bool      channel_inside = false;
    double    value = sample_channel_double(image, channel, coord, config.border_mode,
                                            config.border_rgb30, &channel_inside);
    int       rounded = int(std::min(1023.0, std::max(0.0, std::floor(value + 0.5))));
    all_inside &= channel_inside;
    pixel |= uint32_t(rounded) << (10 * channel);
  }
  if (inside) *inside = all_inside;
  return pixel;
}

std::vector<uint32_t> warp_frame_lines_double(const SrcImage& image, const Mesh& mesh,
                                              const std::vector<Homography>& per_band,
                                              const std::vector<uint8_t>& restart,
                                              const WarpConfig& config,
                                              std::vector<uint8_t>* inside) {
  if (per_band.size() < size_t(config.v_active / kBandLines))
    throw std::invalid_argument("warp_frame_lines_double: one homography per band needed");
  size_t                pixels = size_t(config.h_active) * config.v_active;
  std::vector<uint32_t> frame(pixels);
  if (inside) inside->assign(pixels, 0);

  for (int y = 0; y < config.v_active; ++y) {
    int  band = y / kBandLines;
    bool fresh = band == 0 || (size_t(band) < restart.size() && restart[size_t(band)]);
    const Homography& previous = fresh ? per_band[size_t(band)] : per_band[size_t(band) - 1];
    double            h[9];
    real_homography(interpolate_line(previous, per_band[size_t(band)], y % kBandLines), h);

    for (int x = 0; x < config.h_active; ++x) {
      size_t at = size_t(y) * config.h_active + x;
      bool   pixel_inside = false;
      frame[at] = warp_pixel_double(image, mesh, h, x, y, config, &pixel_inside);
      if (inside) (*inside)[at] = pixel_inside;
    }
  }
  return frame;
}

// -----------------------------------------------------------------------------
// Accuracy
// -----------------------------------------------------------------------------
void AccuracyCount::add(int difference) {
  ++bins[std::min(difference, kAccuracyBins - 1)];
  ++total;
  worst = std::max(worst, difference);
}

void AccuracyCount::merge(const AccuracyCount& other) {
  for (int d = 0; d < kAccuracyBins; ++d) bins[d] += other.bins[d];
  total += other.total;
  worst = std::max(worst, other.worst);
}

uint64_t AccuracyCount::within(int lsb) const {
  uint64_t count = 0;
  for (int d = 0; d <= std::min(lsb, kAccuracyBins - 1); ++d) count += bins[d];
  return count;
}

double AccuracyCount::share_within(int lsb) const {
  return total ? double(within(lsb)) / double(total) : 0.0;
}

void WarpAccuracy::add(uint32_t fixed_rgb30, uint32_t reference_rgb30) {
  int worst = 0;
  for (int channel = kRed; channel <= kBlue; ++channel) {
    int difference = component(fixed_rgb30, channel) - component(reference_rgb30, channel);
    signed_sum += difference;
    difference = std::abs(difference);
    components.add(difference);
    worst = std::max(worst, difference);
  }
  pixels.add(worst);
}

void WarpAccuracy::merge(const WarpAccuracy& other) {
  pixels.merge(other.pixels);
  components.merge(other.components);
  signed_sum += other.signed_sum;
}

}  // namespace vgm
