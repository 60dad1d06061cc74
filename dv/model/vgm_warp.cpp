// =============================================================================
// vgm_warp.cpp : bit-exact fixed-point warp reference model
// =============================================================================
#include "vgm_warp.h"

#include <algorithm>
#include <cstring>
#include <stdexcept>

namespace vgm {

const int kCoeffFractionBits[9] = {28, 28, 16, 28, 28, 16, 40, 40, 28};

Homography Homography::identity() {
  Homography hom{};
  hom.h[0] = hom.h[4] = hom.h[8] = 0x10000000;
  return hom;
}

bool Homography::operator==(const Homography& other) const {
  return std::memcmp(h, other.h, sizeof(h)) == 0;
}

LineHomography LineHomography::from(const Homography& hom) {
  LineHomography line;
  for (int i = 0; i < 9; ++i) line.h[i] = int64_t(hom.h[i]) * 16;
  return line;
}

bool LineHomography::operator==(const LineHomography& other) const {
  return std::memcmp(h, other.h, sizeof(h)) == 0;
}

LineHomography interpolate_line(const Homography& previous, const Homography& band, int line_in_band) {
  LineHomography line;
  for (int i = 0; i < 9; ++i)
    line.h[i] = int64_t(previous.h[i]) * 16 + (int64_t(band.h[i]) - int64_t(previous.h[i])) * (line_in_band + 1);
  return line;
}

int mesh_columns(int h_active) { return (h_active + 31) / 32 + 1; }
int mesh_rows(int v_active) { return (v_active + 31) / 32 + 1; }

// -----------------------------------------------------------------------------
// Memory images
// -----------------------------------------------------------------------------
size_t texel_offset(int x, int y, uint32_t pitch_tiles) {
  size_t tile = size_t(y / 4) * pitch_tiles + size_t(x / 4);
  return 64 * tile + 4 * size_t(4 * (y % 4) + (x % 4));
}

std::vector<uint8_t> tile_image(const SrcImage& image, uint32_t pitch_tiles) {
  if (pitch_tiles < uint32_t((image.width + 3) / 4))
    throw std::invalid_argument("tile_image: pitch below ceil(width / 4)");
  std::vector<uint8_t> bytes(64 * size_t(pitch_tiles) * size_t((image.height + 3) / 4), 0);
  for (int y = 0; y < image.height; ++y)
    for (int x = 0; x < image.width; ++x) {
      uint32_t word = image.at(x, y);
      size_t   at = texel_offset(x, y, pitch_tiles);
      for (int i = 0; i < 4; ++i) bytes[at + i] = uint8_t(word >> (8 * i));
    }
  return bytes;
}

SrcImage untile_image(const uint8_t* bytes, size_t size, int width, int height,
                      uint32_t pitch_tiles) {
  SrcImage image;
  image.width = width;
  image.height = height;
  image.texel.resize(size_t(width) * height);
  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x) {
      size_t at = texel_offset(x, y, pitch_tiles);
      if (at + 4 > size) throw std::out_of_range("untile_image: buffer too small");
      uint32_t word = 0;
      for (int i = 0; i < 4; ++i) word |= uint32_t(bytes[at + i]) << (8 * i);
      image.texel[size_t(y) * width + x] = word;
    }
  return image;
}

namespace {

void put_le(uint8_t* at, uint32_t value, int bytes) {
  for (int i = 0; i < bytes; ++i) at[i] = uint8_t(value >> (8 * i));
}

uint32_t get_le(const uint8_t* at, int bytes) {
  uint32_t value = 0;
  for (int i = 0; i < bytes; ++i) value |= uint32_t(at[i]) << (8 * i);
  return value;
}

}  // namespace

std::vector<uint8_t> serialize_mesh(const Mesh& mesh, uint32_t pitch_bytes) {
  if (pitch_bytes < uint32_t(16 * mesh.cols))
    throw std::invalid_argument("serialize_mesh: pitch below 16 x columns");
  std::vector<uint8_t> bytes(size_t(pitch_bytes) * mesh.rows, 0);
  for (int r = 0; r < mesh.rows; ++r)
    for (int c = 0; c < mesh.cols; ++c) {
      const MeshVertex& vertex = mesh.at(r, c);
      uint8_t*          at = &bytes[size_t(r) * pitch_bytes + 16 * size_t(c)];
      put_le(at + 0, uint32_t(vertex.u), 4);
      put_le(at + 4, uint32_t(vertex.v), 4);
      put_le(at + 8, uint16_t(vertex.du_r), 2);
      put_le(at + 10, uint16_t(vertex.dv_r), 2);
      put_le(at + 12, uint16_t(vertex.du_b), 2);
      put_le(at + 14, uint16_t(vertex.dv_b), 2);
    }
  return bytes;
}

Mesh parse_mesh(const uint8_t* bytes, size_t size, int rows, int cols, uint32_t pitch_bytes) {
  Mesh mesh;
  mesh.rows = rows;
  mesh.cols = cols;
  mesh.v.resize(size_t(rows) * cols);
  for (int r = 0; r < rows; ++r)
    for (int c = 0; c < cols; ++c) {
      size_t offset = size_t(r) * pitch_bytes + 16 * size_t(c);
      if (offset + 16 > size) throw std::out_of_range("parse_mesh: buffer too small");
      const uint8_t* at = bytes + offset;
      MeshVertex&    vertex = mesh.at(r, c);
      vertex.u = int32_t(get_le(at + 0, 4));
      vertex.v = int32_t(get_le(at + 4, 4));
      vertex.du_r = int16_t(get_le(at + 8, 2));
      vertex.dv_r = int16_t(get_le(at + 10, 2));
      vertex.du_b = int16_t(get_le(at + 12, 2));
      vertex.dv_b = int16_t(get_le(at + 14, 2));
    }
  return mesh;
}

// -----------------------------------------------------------------------------
// Coordinates
// -----------------------------------------------------------------------------
// Widths in two's complement, from s15.16 positions, s7.8 offsets and 32-bit
// coefficients:
//   channel position P      units 2^-16   33 bits
//   vertical interpolation  units 2^-21   38 bits
//   transform U, V, W       units 2^-49 (U, V) and 2^-61 (W)   71 bits
//   horizontal U, V, W      units 2^-54 (U, V) and 2^-66 (W)   76 bits
//   rounding numerator      U 2^21 + W    97 bits
//   validity bound          W_MIN 2^50    83 bits
// Every step fits a signed 128-bit integer.
namespace {

using Wide = __int128;

void channel_position(const MeshVertex& vertex, int channel, int64_t& px, int64_t& py) {
  px = vertex.u;
  py = vertex.v;
  if (channel == kRed) {
    px += int64_t(vertex.du_r) * 256;
    py += int64_t(vertex.dv_r) * 256;
  } else if (channel == kBlue) {
    px += int64_t(vertex.du_b) * 256;
    py += int64_t(vertex.dv_b) * 256;
  }
}

// Transformed column c at vertical weight a
void column_transform(const Mesh& mesh, const int64_t* h, int r, int c, int a, int channel,
                      Wide& u, Wide& v, Wide& w) {
  int64_t x0, y0, x1, y1;
  channel_position(mesh.at(r, c), channel, x0, y0);
  channel_position(mesh.at(r + 1, c), channel, x1, y1);
  Wide qx = Wide(32 - a) * x0 + Wide(a) * x1;
  Wide qy = Wide(32 - a) * y0 + Wide(a) * y1;

  u = Wide(h[0]) * qx + Wide(h[1]) * qy + Wide(h[2]) * (Wide(1) << 33);
  v = Wide(h[3]) * qx + Wide(h[4]) * qy + Wide(h[5]) * (Wide(1) << 33);
  w = Wide(h[6]) * qx + Wide(h[7]) * qy + Wide(h[8]) * (Wide(1) << 33);
}

Wide floor_divide(Wide numerator, Wide denominator) {
  Wide quotient = numerator / denominator;
  if ((numerator % denominator != 0) && ((numerator < 0) != (denominator < 0))) quotient -= 1;
  return quotient;
}

int32_t round_code(Wide numerator, Wide w) {
  Wide code = floor_divide((numerator << 21) + w, 2 * w);
  const Wide low = -(Wide(1) << 23), high = (Wide(1) << 23) - 1;
  return int32_t(std::min(high, std::max(low, code)));
}

}  // namespace

namespace {

Homogeneous homogeneous(const Mesh& mesh, const int64_t* h, int x, int y, int channel) {
  int r = y / 32, a = y % 32, c = x / 32, b = x % 32;
  if (r + 1 >= mesh.rows || c + 1 >= mesh.cols)
    throw std::out_of_range("warp_homogeneous: pixel outside the mesh");

  Wide u0, v0, w0, u1, v1, w1;
  column_transform(mesh, h, r, c, a, channel, u0, v0, w0);
  column_transform(mesh, h, r, c + 1, a, channel, u1, v1, w1);

  Homogeneous result;
  result.u = Wide(32 - b) * u0 + Wide(b) * u1;
  result.v = Wide(32 - b) * v0 + Wide(b) * v1;
  result.w = Wide(32 - b) * w0 + Wide(b) * w1;
  return result;
}

// extra_bits is 4 for a line homography, whose W is 16 times larger
Coord coordinate(const Mesh& mesh, const int64_t* h, int extra_bits, int x, int y, int channel,
                 uint32_t w_min) {
  Homogeneous point = homogeneous(mesh, h, x, y, channel);

  // Validity, W >= w_min 2^-16 in units of 2^-66 (2^-70 with the extra bits)
  Coord coord{false, 0, 0};
  int   r = y / 32;
  bool  mesh_error = !mesh.row_error.empty() && (mesh.row_error[r] || mesh.row_error[r + 1]);
  if (point.w <= 0 || point.w < (Wide(w_min) << (50 + extra_bits)) || mesh_error) return coord;

  // 256 U / W = U 2^20 / W, so floor(256 U / W + 1/2) = floor((U 2^21 + W) / 2W)
  coord.valid = true;
  coord.cu = round_code(point.u, point.w);
  coord.cv = round_code(point.v, point.w);
  return coord;
}

void widen(const Homography& hom, int64_t* h) {
  for (int i = 0; i < 9; ++i) h[i] = hom.h[i];
}

}  // namespace

Homogeneous warp_homogeneous(const Mesh& mesh, const Homography& hom, int x, int y, int channel) {
  int64_t h[9];
  widen(hom, h);
  return homogeneous(mesh, h, x, y, channel);
}

Homogeneous warp_homogeneous(const Mesh& mesh, const LineHomography& hom, int x, int y, int channel) {
  return homogeneous(mesh, hom.h, x, y, channel);
}

Coord warp_coord(const Mesh& mesh, const Homography& hom, int x, int y, int channel,
                 uint32_t w_min) {
  int64_t h[9];
  widen(hom, h);
  return coordinate(mesh, h, 0, x, y, channel, w_min);
}

Coord warp_coord(const Mesh& mesh, const LineHomography& hom, int x, int y, int channel,
                 uint32_t w_min) {
  return coordinate(mesh, hom.h, 4, x, y, channel, w_min);
}

// -----------------------------------------------------------------------------
// Sampling and filter
// -----------------------------------------------------------------------------
int filter_channel(int t00, int t01, int t10, int t11, int fx, int fy) {
  uint32_t sum = uint32_t((256 - fx) * (256 - fy)) * uint32_t(t00) +
                 uint32_t(fx * (256 - fy)) * uint32_t(t01) +
                 uint32_t((256 - fx) * fy) * uint32_t(t10) + uint32_t(fx * fy) * uint32_t(t11) +
                 32768u;
  return int(sum >> 16);
}

int sample_channel(const SrcImage& image, int channel, const Coord& coord, bool border_mode,
                   uint32_t border_rgb30) {
  return sample_channel(image, channel, coord, border_mode, border_rgb30, nullptr, nullptr);
}

int sample_channel(const SrcImage& image, int channel, const Coord& coord, bool border_mode,
                   uint32_t border_rgb30, const PoisonMap* poison, bool* poisoned) {
  int border = component(border_rgb30, channel);
  if (!coord.valid) return border;

  int  x0 = coord.cu >> 8, fx = coord.cu & 255;
  int  y0 = coord.cv >> 8, fy = coord.cv & 255;
  bool hit = false;

  // Every texel of the footprint is read, by default whatever its weight
  auto texel = [&](int x, int y, int weight) {
    if (border_mode) {
      if (x < 0 || y < 0 || x >= image.width || y >= image.height) return border;
    } else {
      x = std::min(image.width - 1, std::max(0, x));
      y = std::min(image.height - 1, std::max(0, y));
    }
    if (poison && poison->at(x, y) && (weight > 0 || poison->zero_weight_reads)) hit = true;
    return component(image.at(x, y), channel);
  };

  int value = filter_channel(texel(x0, y0, (256 - fx) * (256 - fy)), texel(x0 + 1, y0, fx * (256 - fy)),
                             texel(x0, y0 + 1, (256 - fx) * fy), texel(x0 + 1, y0 + 1, fx * fy), fx, fy);
  if (poisoned) *poisoned = hit;
  return hit ? border : value;
}

uint32_t warp_pixel(const SrcImage& image, const Mesh& mesh, const Homography& hom, int x, int y,
                    uint32_t w_min, bool border_mode, uint32_t border_rgb30) {
  uint32_t pixel = 0;
  for (int channel = kRed; channel <= kBlue; ++channel) {
    Coord coord = warp_coord(mesh, hom, x, y, channel, w_min);
    pixel |= uint32_t(sample_channel(image, channel, coord, border_mode, border_rgb30))
             << (10 * channel);
  }
  return pixel;
}

// -----------------------------------------------------------------------------
// Lines and frames
// -----------------------------------------------------------------------------
std::vector<uint32_t> warp_line(const SrcImage& image, const Mesh& mesh, const Homography& hom,
                                int y, const WarpConfig& config) {
  return warp_line(image, mesh, LineHomography::from(hom), y, config);
}

std::vector<uint32_t> warp_line(const SrcImage& image, const Mesh& mesh, const LineHomography& hom,
                                int y, const WarpConfig& config, int* poisoned_pixels) {
  std::vector<uint32_t> line(config.h_active);
  int                   count = 0;
  for (int x = 0; x < config.h_active; ++x) {
    uint32_t pixel = 0;
    bool     any = false;
    for (int channel = kRed; channel <= kBlue; ++channel) {
      Coord coord = warp_coord(mesh, hom, x, y, channel, config.w_min);
      bool  poisoned = false;
      int   value = sample_channel(image, channel, coord, config.border_mode, config.border_rgb30,
                                   config.poison, &poisoned);
      any |= poisoned;
      if (poisoned && config.poison->count_channels) ++count;
      pixel |= uint32_t(value) << (10 * channel);
    }
    line[x] = pixel;
    if (any && !config.poison->count_channels) ++count;
  }
  if (poisoned_pixels) *poisoned_pixels = count;
  return line;
}

std::vector<uint32_t> warp_frame_lines(const SrcImage& image, const Mesh& mesh,
                                       const std::vector<Homography>& per_band,
                                       const std::vector<uint8_t>& restart, const WarpConfig& config) {
  if (per_band.size() < size_t(config.v_active / kBandLines))
    throw std::invalid_argument("warp_frame_lines: one homography per band needed");
  std::vector<uint32_t> frame(size_t(config.h_active) * config.v_active);
  for (int y = 0; y < config.v_active; ++y) {
    int  band = y / kBandLines;
    bool fresh = band == 0 || (size_t(band) < restart.size() && restart[size_t(band)]);
    const Homography& previous = fresh ? per_band[size_t(band)] : per_band[size_t(band) - 1];
    LineHomography    hom = interpolate_line(previous, per_band[size_t(band)], y % kBandLines);
    std::vector<uint32_t> line = warp_line(image, mesh, hom, y, config);
    std::copy(line.begin(), line.end(), frame.begin() + size_t(y) * config.h_active);
  }
  return frame;
}

std::vector<uint32_t> warp_frame(const SrcImage& image, const Mesh& mesh,
                                 const std::vector<Homography>& per_band,
                                 const WarpConfig& config) {
  if (per_band.size() < size_t(config.v_active / kBandLines))
    throw std::invalid_argument("warp_frame: one homography per band needed");
  std::vector<uint32_t> frame(size_t(config.h_active) * config.v_active);
  for (int y = 0; y < config.v_active; ++y) {
    std::vector<uint32_t> line = warp_line(image, mesh, per_band[y / kBandLines], y, config);
    std::copy(line.begin(), line.end(), frame.begin() + size_t(y) * config.h_active);
  }
  return frame;
}

}  // namespace vgm
