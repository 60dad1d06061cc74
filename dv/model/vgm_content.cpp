// =============================================================================
// vgm_content.cpp : lavfi test content through ffmpeg
// =============================================================================
#include "vgm_content.h"

#include <cstdlib>
#include <fstream>
#include <iterator>
#include <sstream>
#include <stdexcept>

#include "vgm_codec.h"

namespace vgm {

namespace {

std::string replace_all(std::string text, const std::string& from, const std::string& to) {
  for (size_t at = text.find(from); at != std::string::npos; at = text.find(from, at + to.size()))
    text.replace(at, from.size(), to);
  return text;
}

// Single quotes for the shell, with embedded quotes escaped
std::string shell_quote(const std::string& text) {
  return "'" + replace_all(text, "'", "'\\''") + "'";
}

}  // namespace

std::vector<ContentItem> load_content_list(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("content list not found: " + path);

  std::vector<ContentItem> items;
  std::string              line;
  while (std::getline(file, line)) {
    size_t start = line.find_first_not_of(" \t");
    if (start == std::string::npos || line[start] == '#') continue;
    std::istringstream fields(line);
    ContentItem        item;
    fields >> item.name;
    std::getline(fields >> std::ws, item.graph);
    if (item.graph.empty()) throw std::runtime_error("content list line without a graph: " + line);
    items.push_back(item);
  }
  if (items.empty()) throw std::runtime_error("content list is empty: " + path);
  return items;
}

std::vector<uint32_t> render_content(const ContentItem& item, int width, int height,
                                     const std::string& work_dir) {
  std::string graph = replace_all(item.graph, "{W}", std::to_string(width));
  graph = replace_all(graph, "{H}", std::to_string(height));
  std::string raw = work_dir + "/" + item.name + "_" + std::to_string(width) + "x" +
                    std::to_string(height) + ".rgb48";

  std::string command = "mkdir -p " + shell_quote(work_dir) +
                        " && ffmpeg -hide_banner -loglevel error -nostdin -y -f lavfi -i " +
                        shell_quote(graph) + " -frames:v 1 -pix_fmt rgb48le -f rawvideo " +
                        shell_quote(raw);
  int status = std::system(command.c_str());
  if (status != 0)
    throw std::runtime_error("ffmpeg failed (status " + std::to_string(status) + ") on " + item.name);

  std::ifstream file(raw, std::ios::binary);
  std::vector<uint8_t> bytes((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  size_t pixels = size_t(width) * size_t(height);
  if (bytes.size() != pixels * 6)
    throw std::runtime_error("ffmpeg frame of " + item.name + " has " + std::to_string(bytes.size()) +
                             " bytes, expected " + std::to_string(pixels * 6));

  std::vector<uint32_t> rgb30(pixels);
  for (size_t i = 0; i < pixels; ++i) {
    const uint8_t* p = &bytes[6 * i];
    int r = (p[0] | (p[1] << 8)) >> 6;
    int g = (p[2] | (p[3] << 8)) >> 6;
    int b = (p[4] | (p[5] << 8)) >> 6;
    rgb30[i] = pack_rgb30(r, g, b);
  }
  return rgb30;
}

}  // namespace vgm
