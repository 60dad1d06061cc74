// =============================================================================
// tb_scenario.cpp : eye setup, content and pose plans for top-level tests
// =============================================================================
#include "tb_scenario.h"

#include <algorithm>
#include <stdexcept>

#include "vgm_content.h"

namespace tb {

EyeSetup eye_setup(const CaseFile& cases, int eye) {
  EyeSetup    setup;
  setup.eye          = eye;
  std::string suffix = std::to_string(eye);
  auto number = [&](const std::string& key, int64_t fallback) {
    return cases.number(key + suffix, cases.number(key, fallback));
  };
  auto text = [&](const std::string& key, const std::string& fallback) {
    return cases.text(key + suffix, cases.text(key, fallback));
  };

  setup.h_active     = int(number("h_active", setup.h_active));
  setup.v_active     = int(number("v_active", setup.v_active));
  setup.h_total      = int(number("h_total", setup.h_total));
  setup.v_total_90   = int(number("v_total_90", setup.v_total_90));
  setup.v_total_72   = int(number("v_total_72", setup.v_total_72));
  setup.job_lead     = int(number("job_lead", setup.job_lead));
  setup.src_width    = int(number("src_width", setup.src_width));
  setup.src_height   = int(number("src_height", setup.src_height));
  setup.src_pitch    = int(number("src_pitch", (setup.src_width + 3) / 4));
  setup.mesh_pitch   = uint32_t(number("mesh_pitch", (vgm::mesh_columns(setup.h_active) * 16 + 31) / 32 * 32));
  setup.bpp10        = number("bpp", 8) == 10;
  setup.refresh72    = number("refresh", 90) == 72;
  setup.flip_lead    = uint32_t(number("flip_lead", setup.flip_lead));
  setup.border_mode  = text("edge", "clamp") == "border";
  setup.border_rgb30 = uint32_t(number("border_color", 0)) & 0x3FFFFFFF;
  setup.w_min        = uint32_t(cases.number("w_min", setup.w_min));
  setup.content      = text("content", setup.content);
  setup.mesh         = text("mesh", setup.mesh);

  // Buffers above 4 GiB on eye 1 so that the high address words are used
  setup.buffer_base = uint64_t(number("buffer_base", eye ? 0x120000000ll : 0x10000000ll));
  setup.mesh_base   = uint64_t(number("mesh_base", eye ? 0x130000000ll : 0x20000000ll));
  return setup;
}

vgm::SrcImage load_content(TestContext& context, const EyeSetup& setup) {
  auto items = vgm::load_content_list(context.root_dir + "/dv/tests/cases/model_content.txt");
  auto local = vgm::load_content_list(context.root_dir + "/dv/tests/cases/top_content.txt");
  items.insert(items.end(), local.begin(), local.end());
  auto found = std::find_if(items.begin(), items.end(),
                            [&](const vgm::ContentItem& item) { return item.name == setup.content; });
  if (found == items.end()) throw std::runtime_error("content " + setup.content + " in no content list");

  vgm::SrcImage image;
  image.width  = setup.src_width;
  image.height = setup.src_height;
  image.texel  = vgm::render_content(*found, setup.src_width, setup.src_height, context.work_dir);

  std::vector<uint8_t> tiled = vgm::tile_image(image, uint32_t(setup.src_pitch));
  context.env.memory.write(setup.buffer_base, tiled.data(), tiled.size());
  context.env.axi.legal().push_back({setup.eye, false, setup.buffer_base, setup.buffer_base + tiled.size()});
  return image;
}

vgm::Mesh load_mesh(TestContext& context, const EyeSetup& setup, uint64_t base, const std::string& kind) {
  vgm::Mesh mesh;
  if (kind == "identity")
    mesh = vgm::identity_mesh(setup.h_active, setup.v_active, double(setup.src_width) / setup.h_active);
  else if (kind == "barrel")
    mesh = vgm::barrel_mesh(setup.h_active, setup.v_active, setup.src_width, setup.src_height);
  else if (kind == "chromatic")
    mesh = vgm::chromatic_mesh(setup.h_active, setup.v_active, setup.src_width, setup.src_height,
                               chromatic_target(setup));
  else if (kind == "barrel_strong") {
    vgm::BarrelParams params;
    params.k1          = 0.35;
    params.k2          = 0.12;
    params.chroma_red  = -0.012;
    params.chroma_blue = 0.015;
    mesh = vgm::barrel_mesh(setup.h_active, setup.v_active, setup.src_width, setup.src_height, params);
  } else
    throw std::runtime_error("unknown mesh kind " + kind);

  // Every lens mesh carries real red and blue offsets
  double separation = vgm::chromatic_separation(mesh);
  if (kind != "identity" && separation < chromatic_target(setup))
    TB_ERROR(context.env.cycle(), "mesh %s has %.2f texels of red-to-blue separation, below %.2f", kind.c_str(),
             separation, chromatic_target(setup));

  std::vector<uint8_t> bytes = vgm::serialize_mesh(mesh, setup.mesh_pitch);
  context.env.memory.write(base, bytes.data(), bytes.size());
  context.env.axi.legal().push_back({setup.eye, true, base, base + bytes.size()});
  return mesh;
}

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
double chromatic_target(const EyeSetup& setup) { return 16.0 * setup.src_width / 2700.0; }

void program_eye(Env& env, Predictor& predictor, int eye, const EyeSetup& setup, bool write_flip_lead) {
  auto write = [&](uint32_t offset, uint32_t value) { env.write(reg::eye(eye, offset), value); };
  write(reg::kHTotal, uint32_t(setup.h_total));
  write(reg::kVTotal90, uint32_t(setup.v_total_90));
  write(reg::kVTotal72, uint32_t(setup.v_total_72));
  write(reg::kActive, uint32_t(setup.h_active) | (uint32_t(setup.v_active) << 16));
  write(reg::kJobLead, uint32_t(setup.job_lead));
  write(reg::kSrcSize, uint32_t(setup.src_width) | (uint32_t(setup.src_height) << 16));
  write(reg::kSrcPitch, uint32_t(setup.src_pitch));
  write(reg::kMeshBaseLo, uint32_t(setup.mesh_base));
  write(reg::kMeshBaseHi, uint32_t(setup.mesh_base >> 32));
  write(reg::kMeshPitch, setup.mesh_pitch);
  write(reg::kLiveCtrl, (setup.bpp10 ? 1u : 0u) | (setup.refresh72 ? 2u : 0u));
  write(reg::kBorderColor, setup.border_rgb30);
  if (write_flip_lead) write(reg::kFlipLead, setup.flip_lead);
  write(reg::kEyeCtrl, setup.border_mode ? 2u : 0u);
  env.write(reg::kWMin, setup.w_min);

  // FLIP_LEAD is shadowed, so it is committed before the first flip is armed
  commit(env, predictor);
  wait_commit_clear(env, predictor, 4000000);
  write(reg::kBufBaseLo, uint32_t(setup.buffer_base));
  write(reg::kBufBaseHi, uint32_t(setup.buffer_base >> 32));
}

void enable_eye(Env& env, Predictor& predictor, int eye, const EyeSetup& setup) {
  env.write(reg::eye(eye, reg::kEyeCtrl), 1u | (setup.border_mode ? 2u : 0u));
  commit(env, predictor);
}

bool wait_commit_clear(Env& env, Predictor& predictor, uint64_t limit) {
  return env.run_until(
      [&] {
        predictor.advance(0, env.cycle());
        predictor.advance(1, env.cycle());
        return !predictor.commit_pending();
      },
      limit, "the pending commit to be taken");
}

AxiLiteOpPtr commit(Env& env, Predictor& predictor, uint64_t not_before) {
  wait_commit_clear(env, predictor, 4000000);
  AxiLiteOpPtr op = env.axil.queue_write(reg::kCtrl, 1, 0xF, -1, not_before);
  env.run_until([&] { return op->done; }, 4000000, "COMMIT write");
  int expected = predictor.commit_response(op->accept_cycle);
  if (op->done && expected >= 0 && op->resp != expected)
    TB_ERROR(env.cycle(), "COMMIT accepted at %llu answered %u, expected %d", (unsigned long long)op->accept_cycle,
             op->resp, expected);
  return op;
}

bool calibrate(Env& env, Predictor& predictor, const std::vector<int>& eyes,
               const std::vector<vgm::Homography> homs[2], uint16_t seq[2]) {
  predictor.check_pose_ready = false;
  uint64_t now = env.cycle();
  for (int eye : eyes)
    for (int band = 0; band < 8; ++band) env.pose.queue(make_pose(eye, band, ++seq[eye], homs[eye][size_t(band)], now));

  // The eye whose band 0 issues first sends its ninth transfer first
  std::vector<int> order = eyes;
  std::sort(order.begin(), order.end(),
            [&](int a, int b) { return predictor.issue_cycle(a, 0, 0) < predictor.issue_cycle(b, 0, 0); });
  std::vector<PoseXferPtr> ninth;
  for (int eye : order) ninth.push_back(env.pose.queue(make_pose(eye, 8, ++seq[eye], homs[eye][8], now)));

  auto forward = env.pose.on_accept;
  bool waited  = true;
  env.pose.on_accept = [&](const PoseXfer& xfer, uint64_t cycle) {
    if (xfer.band == 8 && xfer.seq == seq[xfer.eye]) {
      if (xfer.present_cycle + 1 >= cycle) waited = false;
      predictor.calibrate_issue(xfer.eye, 0, 0, cycle - uint64_t(predictor.rules.pose_retire_delay));
    }
    forward(xfer, cycle);
  };
  bool done = env.run_until(
      [&] { return std::all_of(ninth.begin(), ninth.end(), [](const PoseXferPtr& xfer) { return xfer->done; }); },
      4000000, "band 0 issue for calibration");
  env.pose.on_accept = forward;
  predictor.check_pose_ready = true;
  if (!waited)
    TB_ERROR(env.cycle(), "calibration: a ninth pose was taken at once, so band 0 had issued before the table filled");
  return done && waited;
}

void reset_block(Env& env, Predictor& predictor, int cycles) {
  env.assert_reset();
  predictor.reset();
  env.run(uint64_t(cycles));
  env.release_reset();
  env.run(4);
}

// -----------------------------------------------------------------------------
// Poses
// -----------------------------------------------------------------------------
PoseXfer make_pose(int eye, int band, uint16_t seq, const vgm::Homography& hom, uint64_t not_before) {
  PoseXfer xfer;
  xfer.eye        = eye;
  xfer.band       = band;
  xfer.seq        = seq;
  xfer.not_before = not_before;
  for (int i = 0; i < 9; ++i) xfer.coeff[i] = hom.h[i];
  return xfer;
}

vgm::Homography plan_homography(const PosePlan& plan, const EyeSetup& setup, std::mt19937_64& random) {
  return vgm::random_homography(random, plan.max_degrees, plan.max_shift, plan.max_perspective,
                                setup.src_width / 2.0, setup.src_height / 2.0);
}

std::vector<PoseXfer> plan_poses(Predictor& predictor, int eye, int first, int last, const PosePlan& plan,
                                 const EyeSetup& setup, std::mt19937_64& random, uint16_t& seq, uint64_t now) {
  std::vector<PoseXfer> poses;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  double cx = setup.src_width / 2.0, cy = setup.src_height / 2.0;
  int    bands = setup.v_active / vgm::kBandLines;

  for (int frame = first; frame <= last; ++frame)
    for (int band = 0; band < bands; ++band) {
      if (unit(random) >= plan.fraction) continue;
      uint64_t open  = band == 0 ? predictor.rollover_cycle(eye, frame) : predictor.issue_cycle(eye, frame, band - 1);
      uint64_t close = predictor.issue_cycle(eye, frame, band);
      if (close <= now + 64) continue;
      vgm::Homography hom;
      if (frame == plan.near90_from_frame && band >= bands / 2)
        hom = vgm::rotation_homography(88.0 + unit(random), cx, cy);
      else
        hom = vgm::random_homography(random, plan.max_degrees, plan.max_shift, plan.max_perspective, cx, cy);
      poses.push_back(make_pose(eye, band, ++seq, hom, std::max(now, open + (close - open) / 2)));
    }
  return poses;
}

void queue_sorted(Env& env, std::vector<PoseXfer> poses) {
  std::stable_sort(poses.begin(), poses.end(),
                   [](const PoseXfer& a, const PoseXfer& b) { return a.not_before < b.not_before; });
  for (const PoseXfer& pose : poses) env.pose.queue(pose);
}

bool run_frames(Env& env, Predictor& predictor, const std::vector<int>& eyes, int frames, uint64_t limit) {
  return env.run_until(
      [&] {
        for (int eye : eyes)
          if (predictor.stats(eye).frames_done < frames) return false;
        return true;
      },
      limit, "frames on the panel streams");
}

}  // namespace tb
