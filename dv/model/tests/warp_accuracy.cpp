// =============================================================================
// warp_accuracy.cpp : fixed-point warp against the double-precision model
// =============================================================================
#include <algorithm>
#include <atomic>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <map>
#include <string>
#include <thread>
#include <vector>

#include "vgm_content.h"
#include "vgm_gen.h"
#include "vgm_warp.h"
#include "vgm_warp_double.h"

using namespace vgm;

namespace {

// Accuracy target
constexpr double kShareWithin1 = 0.999;
constexpr int    kMostLsb = 2;

const char* const kKinds[] = {"gradient", "noise", "text", "zone"};

struct Options {
  std::string cases = "dv/tests/cases/warp_content.txt";
  std::string work = "build/model/warp-content";
  int         output = 2160;
  int         source = 2700;
  double      separation = 16.0;
  int         jobs = 2;
};

struct Motion {
  std::string             name;
  std::vector<Homography> bands;
  bool                    border_mode;
};

// Pixels whose channels all sample inside the buffer are judged. Every
// output pixel is reported beside them.
struct Result {
  WarpAccuracy inside, all;
  std::string  error;
};

std::string kind_of(const std::string& name) { return name.substr(0, name.find('_')); }

// -----------------------------------------------------------------------------
// Motions
// -----------------------------------------------------------------------------
// A rotation sweep from -20 to 20 degrees down the frame in clamp mode, and a
// sweep back with perspective and a shift in border mode. Lines between band
// homographies are interpolated as in the design.
std::vector<Motion> make_motions(int output, int source) {
  int                 bands = output / kBandLines;
  double              center = source / 2.0;
  std::vector<Motion> motions(2);
  motions[0].name = "rotation -20 to 20 deg, clamp";
  motions[0].border_mode = false;
  motions[1].name = "rotation 20 to -20 deg, perspective, border";
  motions[1].border_mode = true;
  for (int band = 0; band < bands; ++band) {
    double t = bands > 1 ? double(band) / (bands - 1) : 0.0;
    motions[0].bands.push_back(rotation_homography(-20.0 + 40.0 * t, center, center));
    motions[1].bands.push_back(shifted_homography(20.0 - 40.0 * t, center, center, 1e-4 * (1.0 - 2.0 * t),
                                                  5e-5, 8.0 * (1.0 - 2.0 * t), -6.0));
  }
  return motions;
}

Result measure(const ContentItem& item, const Options& options, const Mesh& mesh,
               const std::vector<Motion>& motions) {
  Result result;
  try {
    SrcImage image;
    image.width = image.height = options.source;
    image.texel = render_content(item, options.source, options.source, options.work);

    for (const Motion& motion : motions) {
      WarpConfig config;
      config.h_active = config.v_active = options.output;
      config.border_mode = motion.border_mode;
      config.border_rgb30 = 0x0ff3fc00;

      std::vector<uint8_t>  restart;
      std::vector<uint8_t>  inside;
      std::vector<uint32_t> fixed = warp_frame_lines(image, mesh, motion.bands, restart, config);
      std::vector<uint32_t> reference =
          warp_frame_lines_double(image, mesh, motion.bands, restart, config, &inside);
      for (size_t i = 0; i < fixed.size(); ++i) {
        result.all.add(fixed[i], reference[i]);
        if (inside[i]) result.inside.add(fixed[i], reference[i]);
      }
    }
  } catch (const std::exception& error) {
    result.error = error.what();
  }
  return result;
}

// -----------------------------------------------------------------------------
// Report
// -----------------------------------------------------------------------------
bool meets(const AccuracyCount& count) {
  return count.total > 0 && count.share_within(1) >= kShareWithin1 && count.over(kMostLsb) == 0;
}

void print_row(const std::string& name, const WarpAccuracy& accuracy, bool judged) {
  const AccuracyCount& pixels = accuracy.pixels;
  const AccuracyCount& components = accuracy.components;
  std::printf("%-18s %10llu %9.4f%% %7llu %5d   %10llu %9.4f%% %7llu %5d   %s\n", name.c_str(),
              (unsigned long long)pixels.total, 100.0 * pixels.share_within(1),
              (unsigned long long)pixels.over(kMostLsb), pixels.worst,
              (unsigned long long)components.total, 100.0 * components.share_within(1),
              (unsigned long long)components.over(kMostLsb), components.worst,
              !judged ? "" : meets(pixels) ? "meets" : "MISSED");
}

void print_header(const char* title) {
  std::printf("\n%s\n", title);
  std::printf("%-18s %10s %10s %7s %5s   %10s %10s %7s %5s\n", "", "pixels", "within 1", "over 2", "worst",
              "components", "within 1", "over 2", "worst");
}

void print_histogram(const char* title, const AccuracyCount& count) {
  std::printf("%-28s", title);
  for (int d = 0; d < kAccuracyBins; ++d)
    std::printf(" %s%d: %llu", d == kAccuracyBins - 1 ? ">=" : "", d,
                (unsigned long long)count.bins[size_t(d)]);
  std::printf("\n");
}

}  // namespace

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(int argc, char** argv) {
  Options options;
  for (int i = 1; i + 1 < argc; i += 2) {
    std::string name = argv[i], value = argv[i + 1];
    if (name == "--cases") options.cases = value;
    else if (name == "--work") options.work = value;
    else if (name == "--output") options.output = std::atoi(value.c_str());
    else if (name == "--source") options.source = std::atoi(value.c_str());
    else if (name == "--jobs") options.jobs = std::max(1, std::atoi(value.c_str()));
    else {
      std::printf("FAIL warp_accuracy: unknown option %s\n", name.c_str());
      return 1;
    }
  }
  if (argc % 2 == 0) {
    std::printf("FAIL warp_accuracy: option %s without a value\n", argv[argc - 1]);
    return 1;
  }
  if (options.output < 64 || options.output % 16 || options.source < 2) {
    std::printf("FAIL warp_accuracy: output size must be a multiple of 16 of at least 64\n");
    return 1;
  }

  std::vector<ContentItem> items;
  try {
    items = load_content_list(options.cases);
  } catch (const std::exception& error) {
    std::printf("FAIL warp_accuracy: %s\n", error.what());
    return 1;
  }

  // Setup
  Mesh mesh = chromatic_mesh(options.output, options.output, options.source, options.source,
                             options.separation * options.source / 2700.0);
  std::vector<Motion> motions = make_motions(options.output, options.source);
  std::printf("INFO warp_accuracy: %dx%d from %dx%d, chromatic barrel mesh with %.2f texels red to blue\n",
              options.output, options.output, options.source, options.source, chromatic_separation(mesh));
  for (const Motion& motion : motions) std::printf("INFO warp_accuracy: motion %s\n", motion.name.c_str());
  std::printf("INFO warp_accuracy: target %.1f%% of pixels within 1 LSB and none over %d LSB per item\n",
              100.0 * kShareWithin1, kMostLsb);
  std::printf("INFO warp_accuracy: a pixel counts its worst channel, judged over the pixels that sample\n"
              "INFO warp_accuracy: inside the source in every channel\n");
  std::fflush(stdout);

  // Items in parallel
  std::vector<Result>      results(items.size());
  std::atomic<size_t>      next{0};
  std::vector<std::thread> workers;
  for (int job = 0; job < std::min<int>(options.jobs, int(items.size())); ++job)
    workers.emplace_back([&] {
      for (size_t i = next++; i < items.size(); i = next++)
        results[i] = measure(items[i], options, mesh, motions);
    });
  for (std::thread& worker : workers) worker.join();

  // Per item, then per kind
  bool                                failed = false;
  std::map<std::string, WarpAccuracy> kinds_inside, kinds_all;
  WarpAccuracy                        total_inside, total_all;
  print_header("Pixels that sample inside the source (judged)");
  for (size_t i = 0; i < items.size(); ++i) {
    const Result& result = results[i];
    if (!result.error.empty()) {
      std::printf("%-18s FAIL: %s\n", items[i].name.c_str(), result.error.c_str());
      failed = true;
      continue;
    }
    print_row(items[i].name, result.inside, true);
    failed |= !meets(result.inside.pixels);
    kinds_inside[kind_of(items[i].name)].merge(result.inside);
    kinds_all[kind_of(items[i].name)].merge(result.all);
    total_inside.merge(result.inside);
    total_all.merge(result.all);
  }
  for (const char* kind : kKinds) {
    if (!kinds_inside.count(kind)) {
      std::printf("%-18s FAIL: no content of this kind in %s\n", kind, options.cases.c_str());
      failed = true;
      continue;
    }
    print_row(std::string("all ") + kind, kinds_inside[kind], false);
  }
  print_row("all content", total_inside, false);

  print_header("Every output pixel");
  for (size_t i = 0; i < items.size(); ++i)
    if (results[i].error.empty()) print_row(items[i].name, results[i].all, false);
  print_row("all content", total_all, false);

  std::printf("\n");
  print_histogram("Pixels inside, LSB", total_inside.pixels);
  print_histogram("Components inside, LSB", total_inside.components);
  print_histogram("Every pixel, LSB", total_all.pixels);
  double components = double(std::max<uint64_t>(1, total_inside.components.total));
  std::printf("Mean of fixed minus double over the components inside: %+.6f LSB\n",
              double(total_inside.signed_sum) / components);

  std::printf("%s warp_accuracy: %zu content items, target %s\n", failed ? "FAIL" : "PASS", items.size(),
              failed ? "missed" : "met");
  return failed ? 1 : 0;
}
