// =============================================================================
// vgm_content.h : lavfi test content through ffmpeg
// =============================================================================
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace vgm {

struct ContentItem {
  std::string name;
  std::string graph;  // lavfi graph with {W} and {H} placeholders
};

// Reads a content list, one "name graph" per line, # starts a comment.
// Throws when the file is missing or holds no item.
std::vector<ContentItem> load_content_list(const std::string& path);

// Renders the first frame of an item at width x height through ffmpeg as
// rgb48le into work_dir and returns RGB30 pixels (R in 9:0), row major.
// Each 16-bit component keeps its top 10 bits. Throws when ffmpeg is
// missing or fails, or the frame has the wrong size.
std::vector<uint32_t> render_content(const ContentItem& item, int width, int height,
                                     const std::string& work_dir);

}  // namespace vgm
