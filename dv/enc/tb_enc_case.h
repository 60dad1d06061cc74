// =============================================================================
// tb_enc_case.h : slice encoder test case description
// =============================================================================
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace tb {

enum class PackerMode { kEager, kRandom, kStall };

// A forced copy-above or reset position, frame and line
struct LinePoint {
  int frame;
  int line;
};

struct EncCase {
  std::string              name;
  std::vector<int>         widths;        // slice width per frame, repeating
  std::vector<int>         bpps;          // 8 or 10 per frame, repeating
  std::vector<std::string> contents;      // content item or "random" per frame
  int                      slice = 0;     // slice of the eye frame to code
  int                      lines = 16;    // lines per frame
  int                      frames = 1;
  int                      h_total = 0;   // cycles per line, 0 for W x gap + h_extra
  int                      h_extra = 64;
  int                      pix_gap_min = 2;
  int                      pix_gap_max = 2;
  double                   copy_rate = 0.0;
  std::vector<LinePoint>   copy_lines;
  std::vector<LinePoint>   resets;        // reset asserted in mid-line
  PackerMode               packer = PackerMode::kEager;
  double                   packer_start = 1.0;  // chance per cycle to start a chunk
  double                   packer_read = 1.0;   // chance per cycle to read a word
  int                      stall_min = 0;
  int                      stall_max = 0;
  double                   stall_rate = 0.0;    // chance per cycle to begin a stall
  bool                     check_rate = false;  // chunk done within the bound after the last pixel
  bool                     all_slices = false;  // four frames per content item, one per slice
  bool                     psnr = false;        // decode the chunks and report PSNR per item
  bool                     require_coverage = false;  // every mode and qp must occur
  std::vector<int>         require_rate_qp;     // rate-control qp values that must occur
  uint64_t                 seed = 1;
  std::vector<std::string> content_lists;
};

// Parses "key value..." lines, # starts a comment. Throws on an unknown key,
// a malformed value or a missing file.
EncCase load_enc_case(const std::string& path);

}  // namespace tb
