// =============================================================================
// tb_selftest.cpp : harness components against a behavioral device
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
#include <string>

#include "tb_env.h"
#include "tb_predict.h"
#include "tb_scenario.h"
#include "vgm_codec.h"
#include "vgm_gen.h"

namespace tb {

std::map<std::string, TestFunction>& test_registry() {
  static std::map<std::string, TestFunction> registry;
  return registry;
}

namespace {

// -----------------------------------------------------------------------------
// Behavioral device
// -----------------------------------------------------------------------------
// Follows the port rules of the specification closely enough to exercise the
// components. Each fault flag breaks one rule that a component must catch.
struct Faults {
  bool fill_arlen    = false;  // fill burst of four beats
  bool cross_4k      = false;  // mesh burst across 4 KiB
  bool duplicate_id  = false;  // second burst on an outstanding ID
  bool rready_low    = false;  // RREADY drops for a cycle
  bool ready_reset   = false;  // AWREADY high during reset
  bool bvalid_early  = false;  // B before W
  bool keep_wrong    = false;  // short TKEEP on a middle beat
  bool tlast_early   = false;  // TLAST one beat early
  bool tuser_late    = false;  // TUSER on a second beat
  bool valid_drop    = false;  // TVALID drops while stalled
  bool corrupt_byte  = false;  // one chunk byte flipped
  bool skip_line     = false;  // a line left out of the stream
  bool copy_above    = false;  // a copy-above line without forced misses
  bool early_chunk   = false;  // a line sent before its slot
  bool epoch_split   = false;  // epoch bits change inside a frame
  bool stale_epoch   = false;  // chunks carry the epoch before the enabling commit
  bool pose_blocked  = false;  // pose_ready low for a disabled eye
  bool drop_frames   = false;  // eye 0 leaves out frames 1 and 2 whole, as after a long stall
  bool no_poison     = false;  // data of the tile answered with SLVERR is used
  bool repeated_fill = false;  // a second fill of a tile whose fill is outstanding
  bool in_order      = false;  // memory at a fixed latency, oldest burst first
};

class MockDevice : public Device {
 public:
  MockDevice(const Faults& faults, Rng& rng) : faults_(faults), rng_(rng) {}

  // Image and mesh that the stream source warps, with the identity homography
  const vgm::SrcImage* image = nullptr;
  const vgm::Mesh*     mesh  = nullptr;
  const vgm::PoisonMap* poison = nullptr;
  bool                  streams = true;
  SparseMemory*        memory = nullptr;
  uint64_t             data_errors = 0, beats_checked = 0;

  void apply(const TopPins& pins) override {
    in_ = pins;
    if (!pins.rst_n) {
      reset_state();
      in_reset_ = true;
    }
    out_.pose.ready = !reset_active() && !(faults_.pose_blocked && pins.pose.eye);
  }

  void capture(TopPins& pins) override {
    TopPins merged   = pins;
    merged.axil.awready = out_.axil.awready;
    merged.axil.wready  = out_.axil.wready;
    merged.axil.bvalid  = out_.axil.bvalid;
    merged.axil.bresp   = out_.axil.bresp;
    merged.axil.arready = out_.axil.arready;
    merged.axil.rvalid  = out_.axil.rvalid;
    merged.axil.rdata   = out_.axil.rdata;
    merged.axil.rresp   = out_.axil.rresp;
    merged.axil.irq     = false;
    merged.axi.arvalid  = out_.axi.arvalid;
    merged.axi.arid     = out_.axi.arid;
    merged.axi.araddr   = out_.axi.araddr;
    merged.axi.arlen    = out_.axi.arlen;
    merged.axi.arsize   = 5;
    merged.axi.arburst  = 1;
    merged.axi.arcache  = 3;
    merged.axi.arprot   = 0;
    merged.axi.rready   = out_.axi.rready;
    merged.pose.ready   = out_.pose.ready;
    for (int eye = 0; eye < 2; ++eye) {
      StreamPins& stream = merged.stream[eye];
      stream.tvalid = out_.stream[eye].tvalid;
      stream.tdata  = out_.stream[eye].tdata;
      stream.tkeep  = out_.stream[eye].tkeep;
      stream.tlast  = out_.stream[eye].tlast;
      stream.tuser  = out_.stream[eye].tuser;
    }
    pins = merged;
  }

  void clock_edge() override {
    ++cycle_;
    if (!in_.rst_n) return;
    if (in_reset_) {
      if (++reset_edges_ >= 2) {
        in_reset_        = false;
        out_.axi.rready  = true;
      }
      if (faults_.ready_reset) out_.axil.awready = true;
      return;
    }
    edge_axil();
    edge_axi();
    for (int eye = 0; eye < 2 && streams; ++eye) edge_stream(eye);
  }

 private:
  bool reset_active() const { return in_reset_; }

  void reset_state() {
    out_ = TopPins();
    reset_edges_ = 0;
    outstanding_.clear();
    registers_.clear();
    commit_cycles_.clear();
    commits_ = 0;
    aw_ = w_ = false;
    for (auto& stream : streams_) stream = StreamState();
  }

  // ---------------------------------------------------------------------------
  // AXI4-Lite slave with registered ready
  // ---------------------------------------------------------------------------
  void edge_axil() {
    AxiLitePins& o = out_.axil;
    const AxiLitePins& i = in_.axil;
    if (i.awvalid && o.awready) {
      aw_ = true;
      aw_address_ = i.awaddr;
    }
    if (i.wvalid && o.wready) {
      w_ = true;
      w_data_ = i.wdata;
    }
    if (o.bvalid && i.bready) o.bvalid = false;
    if (faults_.bvalid_early && aw_ && !w_ && !o.bvalid) o.bvalid = true;
    if (aw_ && w_ && !o.bvalid) {
      registers_[aw_address_] = w_data_;
      on_register(aw_address_, w_data_);
      o.bvalid = true;
      o.bresp  = 0;
      aw_ = w_ = false;
    }
    o.awready = !aw_ && !o.bvalid;
    o.wready  = !w_ && !o.bvalid;

    if (o.rvalid && i.rready) o.rvalid = false;
    if (i.arvalid && o.arready) {
      o.rvalid = true;
      o.rdata  = i.araddr == 0 ? 0x56474D4C : registers_[i.araddr];
      o.rresp  = 0;
    }
    o.arready = !o.rvalid && !(i.arvalid && o.arready);
  }

  // COMMIT starts every disabled eye whose ENABLE is written, with the new epoch
  void on_register(uint32_t address, uint32_t data) {
    if (address != reg::kCtrl || !(data & 1)) return;
    ++commits_;
    commit_cycles_.push_back(cycle_);
    for (int eye = 0; eye < 2; ++eye) {
      StreamState& stream = streams_[eye];
      if (stream.enabled || !(registers_[reg::eye(eye, reg::kEyeCtrl)] & 1)) continue;
      stream.enabled = true;
      stream.start   = cycle_;
      stream.bpp10   = registers_[reg::eye(eye, reg::kLiveCtrl)] & 1;
      stream.epoch   = faults_.stale_epoch && eye == 1 ? commits_ - 1 : commits_;
    }
  }

  // ---------------------------------------------------------------------------
  // AXI4 master, random fills and mesh bursts, data checked against memory
  // ---------------------------------------------------------------------------
  void edge_axi() {
    AxiReadPins& o = out_.axi;
    const AxiReadPins& i = in_.axi;
    bool taken = i.rvalid && o.rready;
    o.rready   = !(faults_.rready_low && cycle_ % 97 == 0);

    if (taken) {
      auto found = outstanding_.find(i.rid);
      if (found == outstanding_.end()) {
        ++data_errors;
      } else {
        uint64_t address = found->second.first + 32ull * found->second.second;
        for (int word = 0; word < 8; ++word) {
          uint32_t expected = 0;
          for (int byte = 0; byte < 4; ++byte) expected |= uint32_t(memory->read8(address + 4 * word + byte)) << (8 * byte);
          if (expected != i.rdata[word]) ++data_errors;
        }
        ++beats_checked;
        bool last = ++found->second.second == beat_count_[i.rid];
        if (last != i.rlast) ++data_errors;
        if (last) outstanding_.erase(found);
      }
    }

    if (o.arvalid && i.arready) {
      outstanding_[o.arid] = {o.araddr, 0};
      beat_count_[o.arid]  = o.arlen + 1;
      o.arvalid = false;
    }
    if (!o.arvalid && rng_.chance(0.3) && requests_ < 400) {
      bool mesh = rng_.chance(0.3) && !(faults_.fill_arlen && requests_ == 40);
      uint16_t id = mesh ? uint16_t(kIdMesh | (rng_.range(0, 1) << 7) | rng_.range(0, 15))
                         : uint16_t((rng_.range(0, 1) << 7) | rng_.range(0, 127));
      // The duplicate takes an outstanding ID, since a random one of 256 fill IDs seldom is
      bool duplicate = faults_.duplicate_id && requests_ == 50 && !outstanding_.empty();
      if (duplicate) {
        id   = outstanding_.begin()->first;
        mesh = id & kIdMesh;
      }
      if (outstanding_.count(id) && !duplicate) return;
      o.arvalid = true;
      o.arid    = id;
      if (mesh) {
        o.arlen  = uint8_t(rng_.range(0, 15));
        o.araddr = 0x20000000ull + 32ull * uint64_t(rng_.range(0, 2000));
        uint64_t room = (4096 - (o.araddr & 0xFFF)) / 32;
        if (o.arlen + 1u > room) o.arlen = uint8_t(room - 1);
        if (faults_.cross_4k && requests_ >= 60 && !crossed_) {
          crossed_ = true;
          o.araddr = 0x20000FE0ull;
          o.arlen  = 3;
        }
      } else {
        o.arlen  = faults_.fill_arlen && requests_ == 40 ? 3 : 1;
        o.araddr = 0x10000000ull + 64ull * uint64_t(rng_.range(0, 6000));
        if (faults_.repeated_fill && requests_ >= 70 && !repeated_)
          for (const auto& [other, burst] : outstanding_)
            if (!(other & kIdMesh) && (other & kIdEye) == (id & kIdEye)) {
              o.araddr  = burst.first;
              repeated_ = true;
              break;
            }
      }
      ++requests_;
    }
  }

  // ---------------------------------------------------------------------------
  // Stream source: warped, coded lines after each slot
  // ---------------------------------------------------------------------------
  struct StreamState {
    bool                 enabled = false, bpp10 = false;
    uint64_t             start   = 0;
    int                  frame = 0, line = 0;
    std::vector<std::vector<uint8_t>> chunks;
    std::vector<uint32_t>             users;
    size_t               chunk = 0, offset = 0;
    std::vector<vgm::SliceEncoder>    encoders;
    int                  beat = 0;
    bool                 dropped = false;
    int                  epoch = 0;
  };

  void edge_stream(int eye) {
    StreamState& s = streams_[eye];
    StreamPins&  o = out_.stream[eye];
    const StreamPins& i = in_.stream[eye];
    if (!s.enabled) return;

    if (o.tvalid && i.tready) {
      s.offset += 8;
      ++s.beat;
      if (s.offset >= s.chunks[s.chunk].size()) {
        s.offset = 0;
        s.beat   = 0;
        ++s.chunk;
      }
      o.tvalid = false;
    } else if (o.tvalid && faults_.valid_drop && eye == 1 && !s.dropped) {
      s.dropped = true;
      o.tvalid  = false;
      return;
    }

    // Next line once its slot plus the coding time has passed
    const int width = 64, active = 256, h_total = 400, v_total = 300, lead = 44;
    if (s.chunk >= s.chunks.size()) {
      uint64_t slot = s.start + uint64_t((lead + s.frame * v_total + s.line) * h_total);
      uint64_t due  = faults_.early_chunk && eye == 0 && s.line == 3 ? slot : slot + 2 * width + 30;
      if (cycle_ < due) return;
      if (s.encoders.empty()) s.encoders.assign(4, vgm::SliceEncoder(width, s.bpp10));
      // A running eye takes the commits made before its rollover, the job issue of the last band
      if (s.line == 0 && s.frame > 0) {
        uint64_t rollover = s.start + uint64_t((lead + (s.frame - 1) * v_total + active - 16) * h_total) - 2500;
        s.epoch = int(std::count_if(commit_cycles_.begin(), commit_cycles_.end(),
                                    [&](uint64_t at) { return at <= rollover; }));
      }
      bool skip = (faults_.skip_line && eye == 1 && s.line == 5) ||
                  (faults_.drop_frames && eye == 0 && (s.frame == 1 || s.frame == 2));
      bool copy = faults_.copy_above && eye == 0 && s.line == 7;
      s.chunks.clear();
      s.users.clear();
      s.chunk = s.offset = 0;
      if (!skip) {
        vgm::WarpConfig config;
        config.poison = faults_.no_poison ? nullptr : poison;
        std::vector<uint32_t> pixels =
            vgm::warp_line(*image, *mesh, vgm::Homography::identity(), s.line, config);
        for (int slice = 0; slice < 4; ++slice) {
          std::vector<uint8_t> bytes = copy ? s.encoders[slice].copy_above_line(s.line == 0)
                                            : s.encoders[slice].encode_line(&pixels[slice * width], s.line == 0);
          if (faults_.corrupt_byte && eye == 0 && s.line == 9 && slice == 2) bytes[17] ^= 0x10;
          s.chunks.push_back(bytes);
          int epoch = faults_.epoch_split && eye == 0 && s.line >= 10 ? s.epoch + 1 : s.epoch;
          s.users.push_back(uint32_t(s.line == 0 && slice == 0) | (uint32_t(slice == 0) << 1) |
                            (uint32_t(slice) << 2) | (uint32_t(copy) << 4) | (uint32_t(s.bpp10) << 5) |
                            (uint32_t(epoch & 15) << 6) | (uint32_t(s.line) << 10));
        }
      }
      if (++s.line == active) {
        s.line = 0;
        ++s.frame;
      }
      if (s.chunks.empty()) return;
    }

    if (!o.tvalid) {
      const std::vector<uint8_t>& bytes = s.chunks[s.chunk];
      size_t valid = std::min<size_t>(8, bytes.size() - s.offset);
      uint64_t data = 0;
      for (size_t lane = 0; lane < valid; ++lane) data |= uint64_t(bytes[s.offset + lane]) << (8 * lane);
      o.tvalid = true;
      o.tdata  = data;
      o.tkeep  = uint8_t((1u << valid) - 1);
      o.tlast  = s.offset + 8 >= bytes.size();
      o.tuser  = s.beat == 0 ? s.users[s.chunk] : 0;
      bool target = eye == 0 && s.line == 12 && s.chunk == 1;  // line counter is one ahead
      if (faults_.keep_wrong && target && s.beat == 2) o.tkeep = 0x7F;
      if (faults_.tlast_early && target && s.offset + 16 >= bytes.size() && s.offset + 8 < bytes.size()) o.tlast = true;
      if (faults_.tuser_late && target && s.beat == 1) o.tuser = 0x4;
    }
  }

  Faults   faults_;
  Rng&     rng_;
  TopPins  in_, out_;
  uint64_t cycle_ = 0;
  bool     in_reset_ = true;
  int      reset_edges_ = 0;
  std::map<uint16_t, std::pair<uint64_t, int>> outstanding_;
  std::map<uint16_t, int>                      beat_count_;
  int      requests_ = 0;
  int      commits_  = 0;
  std::vector<uint64_t> commit_cycles_;
  bool     crossed_  = false;
  bool     repeated_ = false;
  std::map<uint32_t, uint32_t> registers_;
  bool     aw_ = false, w_ = false;
  uint32_t aw_address_ = 0, w_data_ = 0;
  StreamState streams_[2];
};

// -----------------------------------------------------------------------------
// One run of the mock with a fault set
// -----------------------------------------------------------------------------
struct RunResult {
  uint64_t errors, chunks, beats, matched, reordered, interleaved, data_errors, beats_checked;
  uint64_t dropped;
};

RunResult run_mock(const Faults& faults) {
  uint64_t errors_before = Log::get().errors();
  Rng      rng(7);
  MockDevice device(faults, rng);
  Env        env(device, 11);
  Predictor  predictor(env);
  device.memory = &env.memory;

  // Content, mesh and memory pattern
  EyeSetup setup;
  setup.src_pitch   = 80;
  setup.buffer_base = 0x10000000;
  setup.mesh_base   = 0x20000000;
  vgm::SrcImage image;
  image.width = image.height = 320;
  image.texel.resize(320 * 320);
  for (int y = 0; y < 320; ++y)
    for (int x = 0; x < 320; ++x) image.texel[size_t(y) * 320 + x] = vgm::pack_rgb30(3 * x, 2 * y + x, 1023 - 3 * y);
  auto tiled = vgm::tile_image(image, 80);
  env.memory.write(setup.buffer_base, tiled.data(), tiled.size());
  vgm::Mesh mesh = vgm::barrel_mesh(256, 256, 320, 320);
  auto      mesh_bytes = vgm::serialize_mesh(mesh, setup.mesh_pitch);
  env.memory.write(setup.mesh_base, mesh_bytes.data(), mesh_bytes.size());
  for (uint64_t address = 0x20000000 + 0x1000; address < 0x20000000 + 2000 * 32 + 4096; address += 4)
    env.memory.write32(address, uint32_t(address * 2654435761u));
  device.image = &image;
  device.mesh  = &mesh;

  // Tile 16 of row 0 is answered with SLVERR, so it reads as the border color
  vgm::PoisonMap poison;
  poison.columns = poison.rows = 80;
  poison.tile.assign(80 * 80, 0);
  poison.tile[16] = 1;
  device.poison = &poison;

  env.axi.config().latency_min = faults.in_order ? 40 : 5;
  env.axi.config().latency_max = faults.in_order ? 40 : 120;
  env.axi.config().in_order    = faults.in_order;
  env.axi.single_fill_per_tile = faults.repeated_fill;
  env.axi.errors().push_back({0x10000400, 0x10000440, 2});
  for (int eye = 0; eye < 2; ++eye) {
    env.sink(eye).ready_chance = 0.6;
    env.sink(eye).stall_chance = 0.01;
    env.sink(eye).stall_max    = 40;
  }
  env.set_watchdog(200000);

  reset_block(env, predictor);
  for (int eye = 0; eye < 2; ++eye) program_eye(env, predictor, eye, setup);
  uint32_t id = env.read(reg::kId);
  if (id != 0x56474D4C) TB_ERROR(env.cycle(), "selftest: mock ID 0x%08x", id);
  for (int eye = 0; eye < 2; ++eye) enable_eye(env, predictor, eye, setup);

  // Poses for a disabled eye are taken and dropped: eye 1 is addressed before
  // its enabling commit
  if (faults.pose_blocked) {
    predictor.reset();
    reset_block(env, predictor);
    program_eye(env, predictor, 0, setup);
    enable_eye(env, predictor, 0, setup);
    for (int k = 0; k < 4; ++k) env.pose.queue(make_pose(1, k, uint16_t(0x9000 + k), vgm::Homography::identity(), 0));
    env.pose.queue(make_pose(0, 2, 5, vgm::Homography::identity(), 0));
  }
  // Frames dropped whole need an epoch per frame: a commit in the middle of frames 1 and 2
  int frames = 0;
  if (faults.drop_frames) {
    predictor.allow_frame_drops = true;
    frames = 3;
    env.set_watchdog(600000);
    for (int frame = 1; frame <= 2; ++frame) {
      uint64_t middle = predictor.slot_cycle(0, frame, 100);
      env.run_until([&] { return env.cycle() >= middle; }, 400000, "middle of the frame");
      commit(env, predictor);
    }
  }
  uint64_t until = predictor.slot_cycle(0, frames, 24);
  env.run_until([&] { return env.cycle() >= until; }, 500000, "mock lines");

  RunResult result;
  result.errors        = Log::get().errors() - errors_before;
  result.chunks        = predictor.stats(0).chunks + predictor.stats(1).chunks;
  result.matched       = predictor.stats(0).matched + predictor.stats(1).matched;
  result.beats         = env.axi.stats().beats;
  result.reordered     = env.axi.stats().reordered;
  result.interleaved   = env.axi.stats().interleaved;
  result.data_errors   = device.data_errors;
  result.beats_checked = device.beats_checked;
  result.dropped       = predictor.stats(0).dropped_frames + predictor.stats(1).dropped_frames;
  return result;
}

// -----------------------------------------------------------------------------
// Predictor rules against hand-worked expectations
// -----------------------------------------------------------------------------
// The mock takes every pose, so the predictor's table, selection, epochs and
// line homographies can be driven directly and compared with values worked
// out from the specification's rules.
// Mock device that takes every pose and streams nothing, with eye 0
// programmed, so that the predictor's rules can be driven directly
struct RulesRig {
  Faults        faults;
  Rng           rng;
  MockDevice    device;
  Env           env;
  Predictor     predictor;
  vgm::SrcImage image;
  vgm::Mesh     mesh;
  EyeSetup      setup;
  int           wrong = 0;

  RulesRig(uint64_t rng_seed, uint64_t env_seed)
      : rng(rng_seed), device(faults, rng), env(device, env_seed), predictor(env) {
    device.memory = &env.memory;
    predictor.check_pose_ready = false;
    env.set_watchdog(1000000);
    env.axil.channel_skew_max = 0;
    env.axil.ready_chance     = 1.0;

    // The mock's stream ignores poses, so it is not scored here
    image.width = image.height = 320;
    image.texel.assign(320 * 320, 0);
    mesh           = vgm::barrel_mesh(256, 256, 320, 320);
    device.image   = &image;
    device.mesh    = &mesh;
    device.streams = false;
    env.sink0.on_chunk = env.sink1.on_chunk = nullptr;

    setup.buffer_base = 0x10000000;
    setup.mesh_base   = 0x20000000;
    reset_block(env, predictor);
    program_eye(env, predictor, 0, setup);
  }

  void expect(bool ok, const char* what) {
    std::printf("selftest rules %-52s %s\n", what, ok ? "ok" : "WRONG");
    if (!ok) ++wrong;
  }
};

int check_predictor_rules() {
  RulesRig        rig(3, 5);
  Env&            env       = rig.env;
  Predictor&      predictor = rig.predictor;
  const EyeSetup& setup     = rig.setup;
  auto            expect    = [&](bool ok, const char* what) { rig.expect(ok, what); };
  program_eye(env, predictor, 1, setup);
  uint32_t epoch_before = predictor.epoch_count();
  env.write(reg::eye(0, reg::kEyeCtrl), 1);
  commit(env, predictor);
  expect(predictor.enabled(0) && !predictor.enabled(1) && !predictor.commit_pending() &&
             predictor.epoch_count() == epoch_before + 1,
         "commit with both eyes disabled applies at once");

  // Table: bands 3, 5, then 4 removes 5; a stale and a late transfer
  vgm::Homography h[6];
  for (int k = 0; k < 6; ++k) h[k] = vgm::rotation_homography(3.0 * k + 1.0, 160.0, 160.0);
  uint64_t now = env.cycle() + 10;
  env.pose.queue(make_pose(0, 3, 100, h[0], now));
  env.pose.queue(make_pose(0, 5, 101, h[1], now));
  env.pose.queue(make_pose(0, 4, 102, h[2], now));
  env.pose.queue(make_pose(0, 6, 102, h[3], now));       // stale
  env.pose.queue(make_pose(1, 2, 7, h[4], now));         // disabled eye, dropped
  uint64_t issue2 = predictor.issue_cycle(0, 0, 2);
  env.pose.queue(make_pose(0, 2, 103, h[5], issue2));    // late, in band 2's issue cycle
  env.run_until([&] { return env.pose.idle(); }, 100000, "rule poses");
  env.run_until([&] { return env.cycle() > predictor.issue_cycle(0, 0, 6) + 2; }, 100000, "band 6");
  predictor.advance(0, env.cycle());
  vgm::Homography got[7];
  bool selected = true;
  for (int band = 0; band <= 6; ++band) selected &= predictor.selected(0, 0, band, &got[band]);
  expect(selected && got[0] == vgm::Homography::identity() && got[2] == vgm::Homography::identity() &&
             got[3] == h[0] && got[4] == h[2] && got[5] == h[2] && got[6] == h[2],
         "selection with replacement of later targets");
  expect(predictor.pose_rejects(0) == 2 && predictor.poses_dropped(1) == 1, "stale and late rejected, disabled dropped");

  // Line homographies: band 3 steps from band 2, band 0 and unchanged bands are flat
  vgm::LineHomography line;
  bool lines = predictor.line_homography(0, 0, 3 * 16 + 7, &line) &&
               line == vgm::interpolate_line(got[2], got[3], 7);
  lines &= predictor.line_homography(0, 0, 5, &line) && line == vgm::LineHomography::from(got[0]);
  lines &= predictor.line_homography(0, 0, 6 * 16, &line) && line == vgm::LineHomography::from(h[2]);
  expect(lines, "line homography from the previous band's selection");

  // A commit with eye 0 running waits for its rollover; a second one is refused
  env.write(reg::eye(0, reg::kEyeCtrl), 3);
  AxiLiteOpPtr first = env.axil.queue_write(reg::kCtrl, 1, 0xF, -1, 0);
  env.run_until([&] { return first->done; }, 1000, "commit");
  AxiLiteOpPtr second = env.axil.queue_write(reg::kCtrl, 1, 0xF, -1, 0);
  env.run_until([&] { return second->done; }, 1000, "commit");
  uint64_t rollover = predictor.rollover_cycle(0, 1);
  expect(predictor.commit_pending() && predictor.commit_response(first->accept_cycle) == 0 &&
             predictor.commit_response(second->accept_cycle) == 2 && predictor.commit_errors() == 1,
         "commit pending on a running eye, second commit refused");
  env.run_until([&] { return env.cycle() > rollover + 1; }, 400000, "rollover");
  predictor.advance(0, env.cycle());
  expect(!predictor.commit_pending() && predictor.frame_config(0, 1).border_mode &&
             !predictor.frame_config(0, 0).border_mode &&
             predictor.frame_config(0, 1).epoch == predictor.frame_config(0, 0).epoch + 1,
         "commit taken at the rollover with the next epoch");

  // pose_ready: full table of bands 1 to 8 of frame 1 refuses band 9, takes band 8
  now = env.cycle() + 4;
  for (int band = 1; band <= 8; ++band) env.pose.queue(make_pose(0, band, uint16_t(200 + band), h[1], now));
  env.run_until([&] { return env.pose.idle(); }, 1000, "table fill");
  expect(!predictor.pose_ready(0, 9, env.cycle()) && predictor.pose_ready(0, 8, env.cycle()) &&
             predictor.pose_ready(1, 9, env.cycle()),
         "pose_ready low only for a full table and nothing replaced");

  // Live registers: refresh select from frame 2, a low mesh word alone
  // changes nothing, an upper word in the rollover cycle waits a frame
  env.write(reg::eye(0, reg::kLiveCtrl), 2);
  env.write(reg::eye(0, reg::kMeshBaseLo), 0x40000000);
  uint64_t     rollover2 = predictor.rollover_cycle(0, 2);
  AxiLiteOpPtr border    = env.axil.queue_write(reg::eye(0, reg::kBorderColor), 0x155, 0xF, 0, rollover2);
  env.run_until([&] { return env.cycle() > rollover2 + 10; }, 400000, "rollover 2");
  uint64_t     rollover3 = predictor.rollover_cycle(0, 3);
  AxiLiteOpPtr high      = env.axil.queue_write(reg::eye(0, reg::kMeshBaseHi), 0, 0xF, 0, rollover3);
  env.run_until([&] { return env.cycle() > predictor.rollover_cycle(0, 4) + 10; }, 600000, "rollover 4");
  predictor.advance(0, env.cycle());
  uint64_t frame1 = predictor.slot_cycle(0, 2, 0) - predictor.slot_cycle(0, 1, 0);
  uint64_t frame2 = predictor.slot_cycle(0, 3, 0) - predictor.slot_cycle(0, 2, 0);
  expect(frame1 == 300ull * 400 && frame2 == 330ull * 400 && predictor.frame_config(0, 2).refresh72 &&
             !predictor.frame_config(0, 1).refresh72,
         "refresh select from the next frame, its blanking after it");
  bool timed = border->accept_cycle == rollover2 && high->accept_cycle == rollover3;
  expect(timed && predictor.frame_config(0, 3).mesh_base == setup.mesh_base &&
             predictor.frame_config(0, 4).mesh_base == 0x40000000 && predictor.frame_config(0, 2).border_rgb30 == 0 &&
             predictor.frame_config(0, 3).border_rgb30 == 0x155,
         "low mesh word held, live writes in the rollover cycle taken a frame later");
  return rig.wrong;
}

// Transfers around a disabling rollover and an eye enabled again while it
// stops, at the cycles named by the pose table rules
int check_enable_edges() {
  RulesRig   rig(11, 13);
  Env&       env       = rig.env;
  Predictor& predictor = rig.predictor;
  auto       expect    = [&](bool ok, const char* what) { rig.expect(ok, what); };
  env.write(reg::eye(0, reg::kEyeCtrl), 1);
  commit(env, predictor);
  vgm::Homography h[4];
  for (int k = 0; k < 4; ++k) h[k] = vgm::rotation_homography(4.0 * k + 2.0, 160.0, 160.0);

  // Disabling rollover: judged in its cycle, dropped from the next
  int last = predictor.bands(0) - 1;
  env.write(reg::eye(0, reg::kEyeCtrl), 0);
  commit(env, predictor);
  uint64_t rollover = predictor.issue_cycle(0, 0, last);
  uint64_t rejects  = predictor.pose_rejects(0), dropped = predictor.poses_dropped(0);
  env.pose.queue(make_pose(0, last, 10, h[3], rollover));
  env.pose.queue(make_pose(0, 0, 11, h[3], rollover + 1));
  env.run_until([&] { return env.cycle() > rollover + 10; }, 400000, "disabling rollover");
  predictor.advance(0, env.cycle());
  bool stopping = predictor.stopping(0);
  expect(stopping && predictor.pose_rejects(0) == rejects + 1 && predictor.poses_dropped(0) == dropped + 1,
         "late in the disabling rollover, dropped after it");

  // Enabled again before the stop: dropped in the COMMIT's cycle, judged and
  // stored from the next, the stop and start cycles included
  uint64_t stop   = predictor.stop_cycle(0);
  uint64_t target = rollover + 1000;
  env.write(reg::eye(0, reg::kEyeCtrl), 1);
  env.pose.queue(make_pose(0, 5, 5000, h[3], target));
  env.pose.queue(make_pose(0, 3, 4, h[0], target + 1));
  env.pose.queue(make_pose(0, 6, 1, h[3], target + 2));
  env.pose.queue(make_pose(0, 4, 5, h[1], stop));
  env.pose.queue(make_pose(0, 5, 6, h[2], stop + 1));
  AxiLiteOpPtr enable = env.axil.queue_write(reg::kCtrl, 1, 0xF, -1, target);
  env.run_until([&] { return enable->done; }, 4000, "enabling COMMIT");
  env.run_until([&] { return env.cycle() > stop + 60000; }, 400000, "band 5 of the restarted frame");
  predictor.advance(0, env.cycle());

  vgm::Homography got[3];
  bool selected = predictor.selected(0, 1, 3, &got[0]) && predictor.selected(0, 1, 4, &got[1]) &&
                  predictor.selected(0, 1, 5, &got[2]);
  expect(enable->accept_cycle == target && predictor.rollover_cycle(0, 1) == stop + 1 &&
             predictor.poses_dropped(0) == dropped + 2 && predictor.pose_rejects(0) == rejects + 2,
         "enabled while stopping: dropped in the COMMIT, stale after it");
  expect(selected && got[0] == h[0] && got[1] == h[1] && got[2] == h[2],
         "entries from the COMMIT, stop and start cycles kept");
  return rig.wrong;
}

// The raster of an enabled eye starts in the cycle after its enabling commit,
// and a band-0 issue one cycle later than that must be reported
int check_raster_start() {
  Faults     faults;
  Rng        rng(5);
  MockDevice device(faults, rng);
  Env        env(device, 7);
  Predictor  predictor(env);
  device.memory = &env.memory;
  env.axil.channel_skew_max = 0;
  env.axil.ready_chance     = 1.0;

  EyeSetup setup;
  reset_block(env, predictor);
  program_eye(env, predictor, 0, setup);
  env.write(reg::eye(0, reg::kEyeCtrl), 1);
  AxiLiteOpPtr op = commit(env, predictor);

  uint64_t start    = op->accept_cycle + 1;
  uint64_t expected = start + uint64_t(setup.v_total_90 - setup.v_active) * uint64_t(setup.h_total) -
                      uint64_t(setup.job_lead);
  bool     nominal  = predictor.issue_cycle(0, 0, 0) == expected && predictor.rollover_cycle(0, 0) == start;
  uint64_t before   = Log::get().errors();
  predictor.calibrate_issue(0, 0, 0, expected);
  bool exact = Log::get().errors() == before;
  predictor.calibrate_issue(0, 0, 0, expected + 1);
  bool late = Log::get().count("raster starts +1 cycles") == 1;
  int  wrong = !(nominal && exact && late);
  std::printf("selftest rules %-52s %s\n", "raster start in the cycle after the commit", wrong ? "WRONG" : "ok");
  return wrong;
}

}  // namespace
}  // namespace tb

int main() {
  using namespace tb;
  Log::get().set_max_printed(1000000);

  struct Case {
    const char* name;
    Faults      faults;
    const char* expected;  // words of the error the fault must raise
  };
  std::vector<Case> cases;
  cases.push_back({"clean", Faults(), ""});
  auto add = [&](const char* name, bool Faults::*flag, const char* expected) {
    Faults faults;
    faults.*flag = true;
    cases.push_back({name, faults, expected});
  };
  add("fill_arlen", &Faults::fill_arlen, "fill ARLEN 3");
  add("cross_4k", &Faults::cross_4k, "crosses 4 KiB");
  add("duplicate_id", &Faults::duplicate_id, "while one is outstanding");
  add("rready_low", &Faults::rready_low, "RREADY low out of reset");
  add("ready_reset", &Faults::ready_reset, "s_axil_awready high during reset");
  add("bvalid_early", &Faults::bvalid_early, "BVALID without a completed write");
  add("keep_wrong", &Faults::keep_wrong, "TKEEP 0x7f");
  add("tlast_early", &Faults::tlast_early, "TLAST 1, expected 0");
  add("tuser_late", &Faults::tuser_late, "on a beat after the first");
  add("valid_drop", &Faults::valid_drop, "TVALID dropped before TREADY");
  add("corrupt_byte", &Faults::corrupt_byte, "line 9 slice 2 differs from the model at byte 17");
  add("skip_line", &Faults::skip_line, "chunk of line 6 slice 0, expected line 5");
  add("copy_above", &Faults::copy_above, "line 7 is copy-above in a test without forced misses");
  add("early_chunk", &Faults::early_chunk, "line 3 slice 0 presented");
  add("epoch_split", &Faults::epoch_split, "line 10 carries epoch");
  add("stale_epoch", &Faults::stale_epoch, "epoch 3, expected 4");
  add("pose_blocked", &Faults::pose_blocked, "pose: pose_ready 0 for eye 1, expected 1");
  add("drop_frames", &Faults::drop_frames, "");
  add("no_poison", &Faults::no_poison, "line 0 slice 0 differs from the model");
  add("repeated_fill", &Faults::repeated_fill, "while ARID");
  add("in_order", &Faults::in_order, "");

  int failures = 0;
  for (const Case& item : cases) {
    std::printf("---- selftest %s\n", item.name);
    Log::get().clear();
    RunResult result = run_mock(item.faults);
    bool clean = std::string(item.name) == "clean";
    bool drop  = std::string(item.name) == "drop_frames";
    bool order = std::string(item.name) == "in_order";
    bool ok    = clean  ? result.errors == 0 && result.chunks >= 2 * 24 * 4 && result.matched == result.chunks &&
                           result.reordered > 0 && result.interleaved > 0 && result.data_errors == 0 &&
                           result.beats_checked > 100 && result.dropped == 0
                 : drop  ? result.errors == 0 && result.dropped == 2 && result.matched == result.chunks
                 : order ? result.errors == 0 && result.matched == result.chunks && result.reordered == 0 &&
                               result.interleaved == 0 && result.data_errors == 0 && result.beats_checked > 100
                         : Log::get().count(item.expected) > 0;
    std::printf("selftest %-13s %s: %llu harness errors, %llu chunks (%llu matched), %llu frames dropped, %llu beats, "
                "%llu reordered, %llu interleaved, %llu data errors in %llu beats\n",
                item.name, ok ? "ok" : "WRONG", (unsigned long long)result.errors, (unsigned long long)result.chunks,
                (unsigned long long)result.matched, (unsigned long long)result.dropped, (unsigned long long)result.beats,
                (unsigned long long)result.reordered, (unsigned long long)result.interleaved,
                (unsigned long long)result.data_errors, (unsigned long long)result.beats_checked);
    if (!ok) ++failures;
  }
  std::printf("---- selftest rules\n");
  Log::get().clear();
  int rules = check_predictor_rules();
  if (Log::get().errors()) std::printf("selftest rules WRONG: %llu harness errors\n", (unsigned long long)Log::get().errors());
  failures += rules + (Log::get().errors() ? 1 : 0);
  Log::get().clear();
  failures += check_raster_start();
  Log::get().clear();
  int edges = check_enable_edges();
  if (Log::get().errors()) std::printf("selftest rules WRONG: %llu harness errors\n", (unsigned long long)Log::get().errors());
  failures += edges + (Log::get().errors() ? 1 : 0);
  Log::get().clear();
  std::printf("%s tb_selftest (%d of %zu cases wrong)\n", failures ? "FAIL" : "PASS", failures, cases.size() + 3);
  return failures ? 1 : 0;
}
