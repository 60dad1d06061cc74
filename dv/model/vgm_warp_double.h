// =============================================================================
// vgm_warp_double.h : double-precision warp model and accuracy measure
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "vgm_warp.h"

namespace vgm {

// -----------------------------------------------------------------------------
// Coordinates
// -----------------------------------------------------------------------------
// Source position of one channel in texels, never rounded to a 16.8 code
struct RealCoord {
  bool   valid;
  double u, v;
};

// Real coefficients of a homography and of a line homography
void real_homography(const Homography& hom, double h[9]);
void real_homography(const LineHomography& hom, double h[9]);

RealCoord warp_coord_double(const Mesh& mesh, const double h[9], int x, int y, int channel,
                            uint32_t w_min);
RealCoord warp_coord_double(const Mesh& mesh, const Homography& hom, int x, int y, int channel,
                            uint32_t w_min);

// 16.8 code nearest to a real coordinate, for comparisons of the coordinate
// path only. The warp below samples the unrounded position.
Coord round_to_code(const RealCoord& coord);

// -----------------------------------------------------------------------------
// Filter and frames
// -----------------------------------------------------------------------------
// Bilinear filter in double with the clamp and border rules of the fixed
// model, unrounded. *inside is set when the channel is valid and its four
// texels lie in the buffer.
double sample_channel_double(const SrcImage& image, int channel, const RealCoord& coord,
                             bool border_mode, uint32_t border_rgb30, bool* inside = nullptr);

// Each component rounded once, to nearest with halves up
uint32_t warp_pixel_double(const SrcImage& image, const Mesh& mesh, const double h[9], int x,
                           int y, const WarpConfig& config, bool* inside = nullptr);

// Same homography schedule as warp_frame_lines. inside, when given, gets one
// flag per pixel that is set when all three channels are inside.
std::vector<uint32_t> warp_frame_lines_double(const SrcImage& image, const Mesh& mesh,
                                              const std::vector<Homography>& per_band,
                                              const std::vector<uint8_t>& restart,
                                              const WarpConfig& config,
                                              std::vector<uint8_t>* inside = nullptr);

// -----------------------------------------------------------------------------
// Accuracy
// -----------------------------------------------------------------------------
// Counts of absolute differences in LSB, per pixel (its worst channel) and
// per component. The last bin collects every difference of kAccuracyBins - 1
// and more.
constexpr int kAccuracyBins = 8;

struct AccuracyCount {
  std::array<uint64_t, kAccuracyBins> bins{};
  uint64_t                            total = 0;
  int                                 worst = 0;

  void     add(int difference);
  void     merge(const AccuracyCount& other);
  uint64_t within(int lsb) const;
  uint64_t over(int lsb) const { return total - within(lsb); }
  double   share_within(int lsb) const;
};

struct WarpAccuracy {
  AccuracyCount pixels, components;
  int64_t       signed_sum = 0;  // fixed minus reference over the components

  void add(uint32_t fixed_rgb30, uint32_t reference_rgb30);
  void merge(const WarpAccuracy& other);
};

}  // namespace vgm
