// =============================================================================
// tb_enc_case.cpp : slice encoder test case parser
// =============================================================================
#include "tb_enc_case.h"

#include <sstream>
#include <stdexcept>

#include "tb_common.h"

namespace tb {

namespace {

std::vector<std::string> words_of(std::istringstream& fields) {
  std::vector<std::string> words;
  std::string              word;
  while (fields >> word) words.push_back(word);
  return words;
}

int to_int(const std::string& text, const std::string& key) {
  size_t used = 0;
  int    value = std::stoi(text, &used, 0);
  if (used != text.size()) throw std::runtime_error("bad integer for " + key + ": " + text);
  return value;
}

double to_double(const std::string& text, const std::string& key) {
  size_t used = 0;
  double value = std::stod(text, &used);
  if (used != text.size()) throw std::runtime_error("bad number for " + key + ": " + text);
  return value;
}

LinePoint to_point(const std::string& text, const std::string& key) {
  size_t colon = text.find(':');
  if (colon == std::string::npos) throw std::runtime_error("expected frame:line for " + key);
  return LinePoint{to_int(text.substr(0, colon), key), to_int(text.substr(colon + 1), key)};
}

}  // namespace

EncCase load_enc_case(const std::string& path) {
  EncCase c;
  c.name = path.substr(path.find_last_of('/') + 1);
  read_case_lines("tb_slice_enc", path.c_str(), [&](const std::string& key, std::istringstream& fields) {
    std::vector<std::string> v = words_of(fields);
    if (v.empty()) throw std::runtime_error("no value for " + key);

    if (key == "width") {
      c.widths.clear();
      for (auto& w : v) c.widths.push_back(to_int(w, key));
    } else if (key == "bpp") {
      c.bpps.clear();
      for (auto& w : v) c.bpps.push_back(to_int(w, key));
    } else if (key == "content") {
      c.contents = v;
    } else if (key == "slice") {
      c.slice = to_int(v[0], key);
    } else if (key == "lines") {
      c.lines = to_int(v[0], key);
    } else if (key == "frames") {
      c.frames = to_int(v[0], key);
    } else if (key == "h_total") {
      c.h_total = to_int(v[0], key);
    } else if (key == "h_extra") {
      c.h_extra = to_int(v[0], key);
    } else if (key == "pix_gap") {
      c.pix_gap_min = to_int(v[0], key);
      c.pix_gap_max = to_int(v.size() > 1 ? v[1] : v[0], key);
    } else if (key == "copy_rate") {
      c.copy_rate = to_double(v[0], key);
    } else if (key == "copy_lines") {
      for (auto& w : v) c.copy_lines.push_back(to_point(w, key));
    } else if (key == "reset") {
      for (auto& w : v) c.resets.push_back(to_point(w, key));
    } else if (key == "packer") {
      if (v[0] == "eager")
        c.packer = PackerMode::kEager;
      else if (v[0] == "random")
        c.packer = PackerMode::kRandom;
      else if (v[0] == "stall")
        c.packer = PackerMode::kStall;
      else
        throw std::runtime_error("unknown packer mode " + v[0]);
    } else if (key == "packer_start") {
      c.packer_start = to_double(v[0], key);
    } else if (key == "packer_read") {
      c.packer_read = to_double(v[0], key);
    } else if (key == "stall") {
      if (v.size() != 3) throw std::runtime_error("stall needs rate, min and max");
      c.stall_rate = to_double(v[0], key);
      c.stall_min = to_int(v[1], key);
      c.stall_max = to_int(v[2], key);
    } else if (key == "all_slices") {
      c.all_slices = to_int(v[0], key) != 0;
    } else if (key == "psnr") {
      c.psnr = to_int(v[0], key) != 0;
    } else if (key == "require_coverage") {
      c.require_coverage = to_int(v[0], key) != 0;
    } else if (key == "require_rate_qp") {
      for (const std::string& item : v) c.require_rate_qp.push_back(to_int(item, key));
    } else if (key == "check_rate") {
      c.check_rate = to_int(v[0], key) != 0;
    } else if (key == "seed") {
      c.seed = uint64_t(std::stoull(v[0], nullptr, 0));
    } else if (key == "content_list") {
      c.content_lists = v;
    } else {
      throw std::runtime_error("unknown key " + key + " in " + path);
    }
    return true;
  });

  if (c.widths.empty() || c.bpps.empty() || c.contents.empty())
    throw std::runtime_error(path + ": width, bpp and content are required");
  for (int bpp : c.bpps)
    if (bpp != 8 && bpp != 10) throw std::runtime_error(path + ": bpp must be 8 or 10");
  for (int w : c.widths)
    if (w < 12 || w > 540 || w % 4 != 0)
      throw std::runtime_error(path + ": slice width must be a multiple of 4 in [12, 540]");
  for (int qp : c.require_rate_qp)
    if (qp < 0 || qp > 12) throw std::runtime_error(path + ": required qp must be in [0, 12]");
  if (c.pix_gap_min < 2 || c.pix_gap_max < c.pix_gap_min)
    throw std::runtime_error(path + ": pixel gap must be at least 2 cycles");
  return c;
}

}  // namespace tb
