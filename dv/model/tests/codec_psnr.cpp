// =============================================================================
// codec_psnr.cpp : decode a chunk stream and report its PSNR
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <fstream>
#include <iterator>
#include <string>
#include <vector>

#include "vgm_codec.h"
#include "vgm_content.h"

namespace {

void usage() {
  std::fprintf(stderr,
               "usage: vgm_codec_psnr --stream FILE --width W --height H --bpp 8|10\n"
               "                      (--source FILE.rgb48 | --cases LIST --item NAME [--work DIR])\n");
  std::exit(2);
}

std::vector<uint8_t> read_file(const std::string& path) {
  std::ifstream file(path, std::ios::binary);
  if (!file) throw std::runtime_error("cannot read " + path);
  return std::vector<uint8_t>((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
}

// rgb48le as ffmpeg writes it, top 10 bits of each component kept
std::vector<uint32_t> read_rgb48(const std::string& path) {
  std::vector<uint8_t>  bytes = read_file(path);
  std::vector<uint32_t> pixels(bytes.size() / 6);
  for (size_t i = 0; i < pixels.size(); ++i) {
    const uint8_t* p = &bytes[6 * i];
    pixels[i] = vgm::pack_rgb30((p[0] | (p[1] << 8)) >> 6, (p[2] | (p[3] << 8)) >> 6, (p[4] | (p[5] << 8)) >> 6);
  }
  return pixels;
}

}  // namespace

int main(int argc, char** argv) {
  std::string stream, source, cases, item_name, work = "build/model/content";
  int         width = 0, height = 0, bpp = 0;
  for (int i = 1; i < argc; ++i) {
    std::string option = argv[i];
    if (i + 1 >= argc) usage();
    std::string value = argv[++i];
    if (option == "--stream") stream = value;
    else if (option == "--source") source = value;
    else if (option == "--cases") cases = value;
    else if (option == "--item") item_name = value;
    else if (option == "--work") work = value;
    else if (option == "--width") width = std::atoi(value.c_str());
    else if (option == "--height") height = std::atoi(value.c_str());
    else if (option == "--bpp") bpp = std::atoi(value.c_str());
    else usage();
  }
  if (stream.empty() || width <= 0 || width % 16 != 0 || height <= 0 || (bpp != 8 && bpp != 10) ||
      (source.empty() == (cases.empty() || item_name.empty())))
    usage();

  try {
    // Source image
    std::vector<uint32_t> image;
    std::string           name = item_name;
    if (!source.empty()) {
      image = read_rgb48(source);
      name = source.substr(source.find_last_of('/') + 1);
    } else {
      bool found = false;
      for (const vgm::ContentItem& item : vgm::load_content_list(cases))
        if (item.name == item_name) {
          image = vgm::render_content(item, width, height, work);
          found = true;
        }
      if (!found) throw std::runtime_error("no item " + item_name + " in " + cases);
    }

    // Chunks in stream order
    bool                              bpp10 = bpp == 10;
    size_t                            size = vgm::chunk_bytes(width / 4, bpp10);
    std::vector<uint8_t>              bytes = read_file(stream);
    std::vector<std::vector<uint8_t>> chunks;
    for (size_t at = 0; at + size <= bytes.size(); at += size)
      chunks.emplace_back(bytes.begin() + std::ptrdiff_t(at), bytes.begin() + std::ptrdiff_t(at + size));
    if (bytes.size() % size != 0)
      throw std::runtime_error("stream of " + std::to_string(bytes.size()) + " bytes is not whole chunks of " +
                               std::to_string(size));

    vgm::FramePsnr result = vgm::decode_frame_psnr(chunks, image, width, height, bpp10);
    if (!result.error.empty()) throw std::runtime_error(result.error);
    std::printf("PSNR %s %dx%d %d bpp %.2f dB, %d coded lines, %d copy-above lines, %d framing errors\n",
                name.c_str(), width, height, bpp, result.psnr, result.coded_lines, result.copy_lines,
                result.framing_errors);
    return result.framing_errors == 0 ? 0 : 1;
  } catch (const std::exception& error) {
    std::printf("FAIL vgm_codec_psnr: %s\n", error.what());
    return 1;
  }
}
