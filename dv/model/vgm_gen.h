// =============================================================================
// vgm_gen.h : mesh and homography generators for tests
// =============================================================================
#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "vgm_warp.h"

namespace vgm {

// -----------------------------------------------------------------------------
// Homographies
// -----------------------------------------------------------------------------
// Row-major real matrix to the coefficient formats, rounded and saturated
Homography homography_from_real(const double m[9]);
void       homography_to_real(const Homography& hom, double m[9]);

// Rotation by degrees about (cx, cy), in source texels
Homography rotation_homography(double degrees, double cx, double cy);

// Rotation with perspective terms h20 = p20 and h21 = p21 per texel. h22 is
// set so that w' = 1 at the center.
Homography perspective_homography(double degrees, double cx, double cy, double p20, double p21);

// Perspective homography moved by (shift_x, shift_y) texels
Homography shifted_homography(double degrees, double cx, double cy, double p20, double p21, double shift_x,
                              double shift_y);

// Rotation in [-max_degrees, max_degrees], translation in [-max_shift,
// max_shift] texels and perspective terms in [-max_perspective, max_perspective]
Homography random_homography(std::mt19937_64& random, double max_degrees, double max_shift,
                             double max_perspective, double cx, double cy);

// -----------------------------------------------------------------------------
// Meshes
// -----------------------------------------------------------------------------
// Source position = scale x output position, no chromatic offsets
Mesh identity_mesh(int h_active, int v_active, double scale = 1.25);

// Radial distortion about the centers of output and source. The normalized
// radius is 1 at the middle of each output edge, where the mesh meets the
// source edge. Red and blue offsets are chroma_red and chroma_blue times the
// green displacement from the source center.
struct BarrelParams {
  double k1 = 0.22;
  double k2 = 0.08;
  double chroma_red = -0.006;
  double chroma_blue = 0.009;
};

Mesh barrel_mesh(int h_active, int v_active, int src_width, int src_height,
                 const BarrelParams& params = BarrelParams());

// Mesh with at least min_separation texels between red and blue at the
// middle of each edge, a stronger lens than the default where needed
Mesh chromatic_mesh(int h_active, int v_active, int src_width, int src_height,
                    double min_separation);

// Largest red-to-blue distance over the vertices, in texels
double chromatic_separation(const Mesh& mesh);

// Any vertex values, u and v in [-range, range] texels and offsets in full s7.8
Mesh random_mesh(std::mt19937_64& random, int h_active, int v_active, double range);

}  // namespace vgm
