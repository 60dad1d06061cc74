// =============================================================================
// vgm_warp.h : bit-exact fixed-point warp reference model
// =============================================================================
#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace vgm {

// -----------------------------------------------------------------------------
// Formats
// -----------------------------------------------------------------------------
// Homography coefficient i = 3 row + column, the word order of pose_coeff.
// h00 h01 h10 h11 h22 carry 28 fraction bits, h02 h12 16, h20 h21 40.
struct Homography {
  int32_t h[9];
  static Homography identity();
  bool operator==(const Homography& other) const;
};

extern const int kCoeffFractionBits[9];

// Homography of one line with four extra fraction bits, so each coefficient
// holds 16 times the value of the matching Homography coefficient
struct LineHomography {
  int64_t h[9];
  static LineHomography from(const Homography& hom);
  bool operator==(const LineHomography& other) const;
};

// Line l of a band: 16 H_line = 16 H_prev + (H_b - H_prev)(l + 1), exact
LineHomography interpolate_line(const Homography& previous, const Homography& band, int line_in_band);

// u, v in s15.16 texels, offsets in s7.8 texels
struct MeshVertex {
  int32_t u, v;
  int16_t du_r, dv_r, du_b, dv_b;
};

// Vertex (r, c) belongs to output position (32c, 32r)
struct Mesh {
  int                     rows = 0, cols = 0;
  std::vector<MeshVertex> v;          // row major, rows x cols
  std::vector<uint8_t>    row_error;  // optional, nonzero marks a mesh row read with an error
  const MeshVertex& at(int r, int c) const { return v[size_t(r) * cols + c]; }
  MeshVertex&       at(int r, int c) { return v[size_t(r) * cols + c]; }
};

int mesh_columns(int h_active);  // ceil(h_active / 32) + 1
int mesh_rows(int v_active);

// Row-major RGB10A2 texels, R in 9:0
struct SrcImage {
  int                   width = 0, height = 0;
  std::vector<uint32_t> texel;
  uint32_t at(int x, int y) const { return texel[size_t(y) * width + x]; }
};

// Poisoned tiles of the source, tile (tx, ty) at ty x columns + tx. A channel
// whose footprint reads a texel of a poisoned tile gives the border color.
struct PoisonMap {
  int                  columns = 0, rows = 0;
  std::vector<uint8_t> tile;
  bool                 zero_weight_reads = true;  // a texel of weight zero still poisons
  bool                 count_channels = false;    // count channels instead of pixels
  bool empty() const { return tile.empty(); }
  bool at(int x, int y) const {
    int tx = x >> 2, ty = y >> 2;
    return tx >= 0 && ty >= 0 && tx < columns && ty < rows && tile[size_t(ty) * columns + tx];
  }
};

enum Channel { kRed = 0, kGreen = 1, kBlue = 2 };

inline int component(uint32_t rgb30, int channel) { return int((rgb30 >> (10 * channel)) & 1023u); }

// -----------------------------------------------------------------------------
// Memory images
// -----------------------------------------------------------------------------
// Byte offset of texel (x, y) from the buffer base, pitch in tiles
size_t texel_offset(int x, int y, uint32_t pitch_tiles);
// Buffer of 64 x pitch x ceil(height / 4) bytes, unused texels zero
std::vector<uint8_t> tile_image(const SrcImage& image, uint32_t pitch_tiles);
SrcImage             untile_image(const uint8_t* bytes, size_t size, int width, int height,
                                  uint32_t pitch_tiles);
// 16-byte little-endian vertices, row r at byte r x pitch_bytes
std::vector<uint8_t> serialize_mesh(const Mesh& mesh, uint32_t pitch_bytes);
Mesh                 parse_mesh(const uint8_t* bytes, size_t size, int rows, int cols,
                                uint32_t pitch_bytes);

// -----------------------------------------------------------------------------
// Coordinates
// -----------------------------------------------------------------------------
// Homogeneous (U, V, W) of one pixel and channel as exact integers. U and V
// are in units of 2^-54 texel, W in units of 2^-66. Magnitudes stay below
// 2^76 for any register and mesh contents.
struct Homogeneous {
  __int128 u, v, w;
};

Homogeneous warp_homogeneous(const Mesh& mesh, const Homography& hom, int x, int y, int channel);
// Same with a line homography, U and V in units of 2^-58 texel and W of 2^-70
Homogeneous warp_homogeneous(const Mesh& mesh, const LineHomography& hom, int x, int y, int channel);

// Signed 16.8 texel codes, saturated to 24 bits
struct Coord {
  bool    valid;
  int32_t cu, cv;
};

// w_min is W_MIN in unsigned 16.16
Coord warp_coord(const Mesh& mesh, const Homography& hom, int x, int y, int channel,
                 uint32_t w_min);
Coord warp_coord(const Mesh& mesh, const LineHomography& hom, int x, int y, int channel,
                 uint32_t w_min);

// -----------------------------------------------------------------------------
// Sampling and filter
// -----------------------------------------------------------------------------
int filter_channel(int t00, int t01, int t10, int t11, int fx, int fy);

// Filtered component of one valid coordinate
int sample_channel(const SrcImage& image, int channel, const Coord& coord, bool border_mode,
                   uint32_t border_rgb30);
// Same, with poisoned tiles; sets *poisoned when the footprint read one
int sample_channel(const SrcImage& image, int channel, const Coord& coord, bool border_mode,
                   uint32_t border_rgb30, const PoisonMap* poison, bool* poisoned);

uint32_t warp_pixel(const SrcImage& image, const Mesh& mesh, const Homography& hom, int x, int y,
                    uint32_t w_min, bool border_mode, uint32_t border_rgb30);

// -----------------------------------------------------------------------------
// Lines and frames
// -----------------------------------------------------------------------------
struct WarpConfig {
  int              h_active = 256, v_active = 256;
  uint32_t         w_min = 0x1000;
  bool             border_mode = false;
  uint32_t         border_rgb30 = 0;
  const PoisonMap* poison = nullptr;
};

constexpr int kBandLines = 16;

// Line y with its band's homography
std::vector<uint32_t> warp_line(const SrcImage& image, const Mesh& mesh, const Homography& hom,
                                int y, const WarpConfig& config);
// Line y with a line homography; *poisoned_pixels counts the pixels with a
// poisoned channel, or the channels where the map says so
std::vector<uint32_t> warp_line(const SrcImage& image, const Mesh& mesh, const LineHomography& hom,
                                int y, const WarpConfig& config, int* poisoned_pixels = nullptr);
// Whole frame with per-line interpolation, restarting at band 0 and at every
// band whose restart flag is set (a flip band)
std::vector<uint32_t> warp_frame_lines(const SrcImage& image, const Mesh& mesh,
                                       const std::vector<Homography>& per_band,
                                       const std::vector<uint8_t>& restart, const WarpConfig& config);
// Whole frame, band b = y / 16 uses per_band[b], row-major RGB30 output
std::vector<uint32_t> warp_frame(const SrcImage& image, const Mesh& mesh,
                                 const std::vector<Homography>& per_band, const WarpConfig& config);

}  // namespace vgm
