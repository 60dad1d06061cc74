// =============================================================================
// vgm_warp_double.h : double-precision warp model and accuracy measure
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "vgm_warp.h"

namespace vgm {

// Same chain as warp_coord in double precision, rounded to 16.8 at the end
Coord warp_coord_double(const Mesh& mesh, const Homography& hom, int x, int y, int channel,
                        uint32_t w_min);

uint32_t warp_pixel_double(const SrcImage& image, const Mesh& mesh, const Homography& hom, int x,
                           int y, uint32_t w_min, bool border_mode, uint32_t border_rgb30);

std::vector<uint32_t> warp_frame_double(const SrcImage& image, const Mesh& mesh,
                                        const std::vector<Homography>& per_band,
                                        const WarpConfig& config);

// -----------------------------------------------------------------------------
// Accuracy
// -----------------------------------------------------------------------------
// bins[k][d] counts components of channel k that differ by d LSB. The last
// bin collects every difference of kAccuracyBins - 1 and more.
constexpr int kAccuracyBins = 8;

struct AccuracyHistogram {
  std::array<std::array<uint64_t, kAccuracyBins>, 3> bins{};
  uint64_t components = 0;
  int      max_difference = 0;

  void     add(uint32_t fixed_rgb30, uint32_t double_rgb30);
  void     merge(const AccuracyHistogram& other);
  uint64_t within(int lsb) const;  // components with difference <= lsb
  std::string format() const;
};

AccuracyHistogram compare_frames(const std::vector<uint32_t>& fixed_frame,
                                 const std::vector<uint32_t>& double_frame);

// Warps one frame with both models and compares them
AccuracyHistogram measure_accuracy(const SrcImage& image, const Mesh& mesh,
                                   const std::vector<Homography>& per_band,
                                   const WarpConfig& config);

}  // namespace vgm
