// =============================================================================
// vgm_gen.cpp : mesh and homography generators for tests
// =============================================================================
#include "vgm_gen.h"

#include <algorithm>
#include <cmath>

namespace vgm {

namespace {

constexpr double kPi = 3.14159265358979323846;

int32_t to_fixed(double value, int fraction_bits) {
  double scaled = std::nearbyint(std::ldexp(value, fraction_bits));
  scaled = std::min(2147483647.0, std::max(-2147483648.0, scaled));
  return int32_t(scaled);
}

int16_t to_s7_8(double value) {
  double scaled = std::nearbyint(value * 256.0);
  return int16_t(std::min(32767.0, std::max(-32768.0, scaled)));
}

double uniform(std::mt19937_64& random, double low, double high) {
  return std::uniform_real_distribution<double>(low, high)(random);
}

}  // namespace

// -----------------------------------------------------------------------------
// Homographies
// -----------------------------------------------------------------------------
Homography homography_from_real(const double m[9]) {
  Homography hom;
  for (int i = 0; i < 9; ++i) hom.h[i] = to_fixed(m[i], kCoeffFractionBits[i]);
  return hom;
}

void homography_to_real(const Homography& hom, double m[9]) {
  for (int i = 0; i < 9; ++i) m[i] = std::ldexp(double(hom.h[i]), -kCoeffFractionBits[i]);
}

Homography perspective_homography(double degrees, double cx, double cy, double p20, double p21) {
  double angle = degrees * kPi / 180.0;
  double c = std::cos(angle), s = std::sin(angle);
  double m[9] = {c,   -s,  cx - c * cx + s * cy,
                 s,   c,   cy - s * cx - c * cy,
                 p20, p21, 1.0 - p20 * cx - p21 * cy};
  return homography_from_real(m);
}

Homography rotation_homography(double degrees, double cx, double cy) {
  return perspective_homography(degrees, cx, cy, 0.0, 0.0);
}

Homography shifted_homography(double degrees, double cx, double cy, double p20, double p21, double shift_x,
                              double shift_y) {
  double m[9];
  homography_to_real(perspective_homography(degrees, cx, cy, p20, p21), m);
  m[2] += shift_x;
  m[5] += shift_y;
  return homography_from_real(m);
}

Homography random_homography(std::mt19937_64& random, double max_degrees, double max_shift,
                             double max_perspective, double cx, double cy) {
  double degrees = uniform(random, -max_degrees, max_degrees);
  double p20 = uniform(random, -max_perspective, max_perspective);
  double p21 = uniform(random, -max_perspective, max_perspective);
  double shift_x = uniform(random, -max_shift, max_shift);
  double shift_y = uniform(random, -max_shift, max_shift);
  return shifted_homography(degrees, cx, cy, p20, p21, shift_x, shift_y);
}

// -----------------------------------------------------------------------------
// Meshes
// -----------------------------------------------------------------------------
Mesh identity_mesh(int h_active, int v_active, double scale) {
  Mesh mesh;
  mesh.rows = mesh_rows(v_active);
  mesh.cols = mesh_columns(h_active);
  mesh.v.resize(size_t(mesh.rows) * mesh.cols);
  for (int r = 0; r < mesh.rows; ++r)
    for (int c = 0; c < mesh.cols; ++c) {
      MeshVertex& vertex = mesh.at(r, c);
      vertex = MeshVertex{};
      vertex.u = to_fixed(scale * 32.0 * c, 16);
      vertex.v = to_fixed(scale * 32.0 * r, 16);
    }
  return mesh;
}

Mesh barrel_mesh(int h_active, int v_active, int src_width, int src_height,
                 const BarrelParams& params) {
  Mesh mesh;
  mesh.rows = mesh_rows(v_active);
  mesh.cols = mesh_columns(h_active);
  mesh.v.resize(size_t(mesh.rows) * mesh.cols);

  double out_cx = h_active / 2.0, out_cy = v_active / 2.0;
  double src_cx = src_width / 2.0, src_cy = src_height / 2.0;
  double edge_gain = 1.0 + params.k1 + params.k2;

  for (int r = 0; r < mesh.rows; ++r)
    for (int c = 0; c < mesh.cols; ++c) {
      double nx = (32.0 * c - out_cx) / out_cx;
      double ny = (32.0 * r - out_cy) / out_cy;
      double r2 = nx * nx + ny * ny;
      double gain = (1.0 + params.k1 * r2 + params.k2 * r2 * r2) / edge_gain;
      double dx = nx * gain * src_cx;
      double dy = ny * gain * src_cy;

      MeshVertex& vertex = mesh.at(r, c);
      vertex.u = to_fixed(src_cx + dx, 16);
      vertex.v = to_fixed(src_cy + dy, 16);
      vertex.du_r = to_s7_8(params.chroma_red * dx);
      vertex.dv_r = to_s7_8(params.chroma_red * dy);
      vertex.du_b = to_s7_8(params.chroma_blue * dx);
      vertex.dv_b = to_s7_8(params.chroma_blue * dy);
    }
  return mesh;
}

Mesh chromatic_mesh(int h_active, int v_active, int src_width, int src_height,
                    double min_separation) {
  BarrelParams params;
  double       edge = std::min(src_width, src_height) / 2.0;
  double       spread = params.chroma_blue - params.chroma_red;
  if (spread * edge < min_separation) {
    double scale = min_separation / (spread * edge) * 1.05;
    params.chroma_red *= scale;
    params.chroma_blue *= scale;
  }
  return barrel_mesh(h_active, v_active, src_width, src_height, params);
}

double chromatic_separation(const Mesh& mesh) {
  double widest = 0.0;
  for (const MeshVertex& vertex : mesh.v) {
    double dx = (int(vertex.du_b) - int(vertex.du_r)) / 256.0;
    double dy = (int(vertex.dv_b) - int(vertex.dv_r)) / 256.0;
    widest = std::max(widest, std::sqrt(dx * dx + dy * dy));
  }
  return widest;
}

Mesh random_mesh(std::mt19937_64& random, int h_active, int v_active, double range) {
  Mesh mesh;
  mesh.rows = mesh_rows(v_active);
  mesh.cols = mesh_columns(h_active);
  mesh.v.resize(size_t(mesh.rows) * mesh.cols);
  for (auto& vertex : mesh.v) {
    vertex.u = to_fixed(uniform(random, -range, range), 16);
    vertex.v = to_fixed(uniform(random, -range, range), 16);
    vertex.du_r = int16_t(random());
    vertex.dv_r = int16_t(random());
    vertex.du_b = int16_t(random());
    vertex.dv_b = int16_t(random());
  }
  return mesh;
}

}  // namespace vgm
