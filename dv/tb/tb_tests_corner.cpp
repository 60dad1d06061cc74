// =============================================================================
// tb_tests_corner.cpp : register order, rollover, pose and flip corners
// =============================================================================
#include <algorithm>
#include <deque>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

namespace {

// -----------------------------------------------------------------------------
// AXI4-Lite port driven by the test, reads queued behind a held response
// -----------------------------------------------------------------------------
struct AxilScript : Component {
  struct Access {
    bool     write   = false;
    uint32_t address = 0, data = 0;
    uint64_t accept  = 0;  // AR, or the later of AW and W
    uint64_t aw_accept = 0, w_accept = 0;
    bool     accepted = false, done = false;
    uint32_t read_data = 0;
    uint8_t  resp      = 0;
    uint64_t complete  = 0;
  };
  using AccessPtr = std::shared_ptr<Access>;

  bool      active = false;
  bool      rready = false, bready = false;
  AccessPtr ar, aw, w;                 // presented until taken
  std::deque<AccessPtr> reads, writes;  // taken, awaiting a response
  uint64_t  rvalid_cycles = 0;          // cycles with RVALID and RREADY low
  bool      r_held = false;
  uint32_t  r_held_data = 0;

  AccessPtr read(uint32_t address) {
    ar          = std::make_shared<Access>();
    ar->address = address;
    return ar;
  }
  AccessPtr write(uint32_t address, uint32_t data) {
    auto op     = std::make_shared<Access>();
    op->write   = true;
    op->address = address;
    op->data    = data;
    aw = w = op;
    return op;
  }

  void drive(TopPins& pins, const CycleInfo&) override {
    if (!active) return;
    AxiLitePins& axil = pins.axil;
    axil.arvalid = bool(ar);
    axil.araddr  = ar ? ar->address : 0;
    axil.awvalid = bool(aw);
    axil.awaddr  = aw ? aw->address : 0;
    axil.wvalid  = bool(w);
    axil.wdata   = w ? w->data : 0;
    axil.wstrb   = 0xF;
    axil.rready  = rready;
    axil.bready  = bready;
  }

  void sample(const TopPins& pins, const CycleInfo& info) override {
    if (!active || info.in_reset) return;
    const AxiLitePins& axil = pins.axil;
    uint64_t cycle = info.cycle;

    // Responses first, since a request taken in this cycle is not answered in it
    if (r_held && (!axil.rvalid || axil.rdata != r_held_data))
      TB_ERROR(cycle, "axil: R dropped or changed while RREADY low");
    r_held      = axil.rvalid && !axil.rready;
    r_held_data = axil.rdata;
    if (axil.rvalid && !axil.rready) ++rvalid_cycles;
    if (axil.rvalid && axil.rready) {
      if (reads.empty()) {
        TB_ERROR(cycle, "axil: RVALID without an accepted read");
      } else {
        AccessPtr op = reads.front();
        reads.pop_front();
        op->read_data = axil.rdata;
        op->resp      = axil.rresp;
        op->complete  = cycle;
        op->done      = true;
      }
    }
    if (axil.bvalid && axil.bready) {
      if (writes.empty()) {
        TB_ERROR(cycle, "axil: BVALID without a completed write");
      } else {
        AccessPtr op = writes.front();
        writes.pop_front();
        op->resp     = axil.bresp;
        op->complete = cycle;
        op->done     = true;
      }
    }

    // Requests
    if (ar && axil.arvalid && axil.arready) {
      ar->accept   = cycle;
      ar->accepted = true;
      reads.push_back(ar);
      ar.reset();
    }
    AccessPtr pending = aw ? aw : w;
    if (aw && axil.awvalid && axil.awready) {
      aw->aw_accept = cycle;
      aw.reset();
    }
    if (w && axil.wvalid && axil.wready) {
      w->w_accept = cycle;
      w.reset();
    }
    if (pending && !aw && !w) {
      pending->accept   = cycle;
      pending->accepted = true;
      writes.push_back(pending);
    }
  }
};

// Register writes of one eye without a commit, ENABLE set and the buffer armed
void write_eye(Env& env, int eye, const EyeSetup& setup) {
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
  write(reg::kBufBaseLo, uint32_t(setup.buffer_base));
  write(reg::kBufBaseHi, uint32_t(setup.buffer_base >> 32));
  write(reg::kEyeCtrl, 1u | (setup.border_mode ? 2u : 0u));
}

// Frame index of each chunk, counted by start of frame
struct FrameCounter {
  int frame[2] = {-1, -1};
  int on(const Chunk& chunk) {
    if (chunk.user.start_of_frame) ++frame[chunk.eye];
    return frame[chunk.eye];
  }
};

}  // namespace

// -----------------------------------------------------------------------------
// Read accepted with a write to its register, behind a held read response
// -----------------------------------------------------------------------------
TB_TEST(axil_read_order) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  uint32_t   value     = uint32_t(context.cases.number("write_value", 0x4000));
  int        hold      = int(context.cases.number("hold_cycles", 3));

  reset_block(env, predictor);
  env.run(4);
  AxilScript port;
  env.attach(&port);
  env.axil.passive = true;
  port.active      = true;

  // Case 1: AR with AW and W in one cycle. Case 2: AR one cycle before them.
  struct Case {
    const char* name;
    uint32_t    address;
    int         write_delay;
  };
  const Case cases[] = {{"same cycle", reg::eye(0, reg::kSrcPitch), 0},
                        {"read one cycle earlier", reg::eye(1, reg::kSrcPitch), 1}};
  for (const Case& test : cases) {
    port.rready = port.bready = false;

    // ID read whose R beat waits on RREADY
    auto held = port.read(reg::kId);
    env.run_until([&] { return held->accepted; }, 50, "ID read address");
    uint64_t waited = port.rvalid_cycles;
    env.run_until([&] { return port.rvalid_cycles > waited; }, 50, "ID read response held");
    if (env.aborted()) return;

    // Read of the register, and the write to it in the same or the next cycle
    auto read = port.read(test.address);
    AxilScript::AccessPtr write;
    if (test.write_delay == 0) write = port.write(test.address, value);
    env.run_until([&] { return read->accepted; }, 50, "register read address");
    if (test.write_delay > 0) {
      env.run(uint64_t(test.write_delay - 1));
      write = port.write(test.address, value);
    }
    env.run_until([&] { return write->accepted; }, 50, "register write");
    env.run(uint64_t(hold));
    if (env.aborted()) return;
    uint64_t released = env.cycle();
    port.rready = port.bready = true;
    env.run_until([&] { return held->done && read->done && write->done; }, 50, "responses");
    if (env.aborted()) return;

    TB_INFO("axil_read_order, %s: ID read taken at %llu, register 0x%03x read taken at %llu, write of 0x%08x taken at "
            "%llu (AW %llu, W %llu), RREADY high from %llu, read returns 0x%08x at %llu",
            test.name, (unsigned long long)held->accept, test.address, (unsigned long long)read->accept, value,
            (unsigned long long)write->accept, (unsigned long long)write->aw_accept,
            (unsigned long long)write->w_accept, (unsigned long long)released, read->read_data,
            (unsigned long long)read->complete);

    // The case as built: read taken behind the held response, before or with the write
    uint64_t planned = read->accept + uint64_t(test.write_delay);
    if (write->aw_accept != planned || write->w_accept != planned)
      TB_ERROR(env.cycle(), "axil_read_order, %s: write taken at AW %llu and W %llu, the case needs both at %llu",
               test.name, (unsigned long long)write->aw_accept, (unsigned long long)write->w_accept,
               (unsigned long long)planned);
    if (read->complete <= write->accept)
      TB_ERROR(env.cycle(), "axil_read_order, %s: read answered at %llu, not after the write at %llu", test.name,
               (unsigned long long)read->complete, (unsigned long long)write->accept);

    // Responses: the ID, and the register's value before the write
    uint32_t before   = 0x000002A3;
    uint32_t expected = read->accept <= write->accept ? before : value;
    if (held->read_data != 0x56474D4C || held->resp != 0)
      TB_ERROR(env.cycle(), "axil_read_order, %s: held ID read returned 0x%08x RRESP %u", test.name, held->read_data,
               held->resp);
    if (read->read_data != expected || read->resp != 0)
      TB_ERROR(env.cycle(), "axil_read_order, %s: read of 0x%03x taken at %llu with the write at %llu returned 0x%08x "
               "RRESP %u, expected 0x%08x, the value before the write", test.name, test.address,
               (unsigned long long)read->accept, (unsigned long long)write->accept, read->read_data, read->resp,
               expected);
    if (write->resp != 0) TB_ERROR(env.cycle(), "axil_read_order, %s: write BRESP %u", test.name, write->resp);
  }

  // The writes landed
  port.active      = false;
  env.axil.passive = false;
  for (const Case& test : cases) {
    uint32_t now = env.read(test.address);
    if (now != value)
      TB_ERROR(env.cycle(), "axil_read_order: register 0x%03x reads 0x%08x after the write of 0x%08x", test.address,
               now, value);
  }
}

// -----------------------------------------------------------------------------
// Rollover before the first active line: the frame keeps its own epoch and rate
// -----------------------------------------------------------------------------
TB_TEST(rollover_epoch) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = int(context.cases.number("frames", 2));
  uint32_t   w_min     = uint32_t(context.cases.number("w_min_next", 0x20000));
  bool       bpp10     = context.cases.number("bpp_next", 10) == 10;

  reset_block(env, predictor);
  for (int eye = 0; eye < 2; ++eye) bench.load(eye);

  // Markers of every chunk of frames 0 and 1, by eye
  struct Seen {
    uint64_t chunks = 0, off = 0;
    int      epoch = -1, bpp10 = -1;
    size_t   bytes = 0;
  };
  struct Want {
    int    epoch, bpp10;
    size_t bytes;
  };
  Seen         seen[2][2];
  Want         want[2][2];
  FrameCounter counter;
  for (int eye = 0; eye < 2; ++eye) {
    int width      = bench.setup[eye].h_active / 4;
    want[eye][0]   = {1, 0, vgm::chunk_bytes(width, false)};
    want[eye][1]   = {2, bpp10 ? 1 : 0, vgm::chunk_bytes(width, bpp10)};
    auto forward   = env.sink(eye).on_chunk;
    env.sink(eye).on_chunk = [&, forward, eye](const Chunk& chunk) {
      int frame = counter.on(chunk);
      if (frame >= 0 && frame < 2) {
        Seen&       entry  = seen[eye][frame];
        const Want& target = want[eye][frame];
        if (entry.chunks++ == 0) {
          entry.epoch = chunk.user.epoch;
          entry.bpp10 = chunk.user.bpp10;
          entry.bytes = chunk.bytes.size();
        }
        if (chunk.user.epoch != target.epoch || chunk.user.bpp10 != target.bpp10 || chunk.bytes.size() != target.bytes)
          ++entry.off;
      }
      forward(chunk);
    };
  }

  // One COMMIT enables both eyes, the first since the reset
  for (int eye = 0; eye < 2; ++eye) write_eye(env, eye, bench.setup[eye]);
  AxiLiteOpPtr enable = commit(env, predictor);
  if (env.aborted()) return;
  uint64_t start = enable->accept_cycle + 1;

  // BPP10 and W_MIN for the next frame, committed before either eye's rollover
  for (int eye = 0; eye < 2; ++eye) env.write(reg::eye(eye, reg::kLiveCtrl), bpp10 ? 1u : 0u);
  env.write(reg::kWMin, w_min);
  AxiLiteOpPtr next = commit(env, predictor);
  if (env.aborted()) return;
  for (int eye = 0; eye < 2; ++eye) {
    int      last     = predictor.bands(eye) - 1;
    uint64_t rollover = predictor.issue_cycle(eye, 0, last);
    uint64_t line0    = predictor.slot_cycle(eye, 0, 0);
    TB_INFO("rollover_epoch: eye %d started at %llu, %d bands, band %d of frame 0 issues at %llu (the rollover), "
            "%llu cycles before line 0's slot at %llu; second COMMIT taken at %llu",
            eye, (unsigned long long)start, last + 1, last, (unsigned long long)rollover,
            (unsigned long long)(line0 - rollover), (unsigned long long)line0, (unsigned long long)next->accept_cycle);
    if (rollover >= line0)
      TB_ERROR(env.cycle(), "rollover_epoch: eye %d rolls over at %llu, not before line 0 at %llu, the case proves "
               "nothing", eye, (unsigned long long)rollover, (unsigned long long)line0);
    if (next->accept_cycle >= predictor.issue_cycle(eye, 0, 0))
      TB_ERROR(env.cycle(), "rollover_epoch: second COMMIT taken at %llu, after eye %d's band 0 issued",
               (unsigned long long)next->accept_cycle, eye);
  }

  run_frames(env, predictor, both_eyes(), frames, bench.frame_cycles(1) * uint64_t(frames + 2));
  predictor.final_checks(frames);
  bench.check_counters(both_eyes());
  bench.check_integrity(both_eyes());
  bench.check_commits();
  if (env.aborted()) return;

  for (int eye = 0; eye < 2; ++eye)
    for (int frame = 0; frame < 2; ++frame) {
      const Seen& entry  = seen[eye][frame];
      const Want& target = want[eye][frame];
      TB_INFO("rollover_epoch: eye %d frame %d: %llu chunks, first with epoch %d, bpp10 %d, %zu bytes; %llu chunks "
              "other than epoch %d, bpp10 %d, %zu bytes",
              eye, frame, (unsigned long long)entry.chunks, entry.epoch, entry.bpp10, entry.bytes,
              (unsigned long long)entry.off, target.epoch, target.bpp10, target.bytes);
      if (entry.chunks == 0 || entry.off != 0)
        TB_ERROR(env.cycle(), "rollover_epoch: eye %d frame %d chunks carry epoch %d, bpp10 %d, %zu bytes (%llu of "
                 "%llu off), expected epoch %d, bpp10 %d, %zu bytes", eye, frame, entry.epoch, entry.bpp10,
                 entry.bytes, (unsigned long long)entry.off, (unsigned long long)entry.chunks, target.epoch,
                 target.bpp10, target.bytes);
    }
}

// -----------------------------------------------------------------------------
// Pose for the last band after a disabling COMMIT, before the eye takes it
// -----------------------------------------------------------------------------
TB_TEST(disable_pose) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  uint64_t   ahead     = uint64_t(context.cases.number("pose_before", 2000));
  double     turn      = context.cases.real("last_degrees", 10.0);

  reset_block(env, predictor);
  bench.load(0);
  bench.start({0}, 0);
  if (env.aborted()) return;
  if (predictor.bands(0) != 2) TB_ERROR(env.cycle(), "disable_pose: the case needs two bands per frame");
  double cx = bench.setup[0].src_width / 2.0, cy = bench.setup[0].src_height / 2.0;

  // Chunks of band 1 of frame 1 against the model
  FrameCounter counter;
  uint64_t     last_band = 0, last_differ = 0;
  auto         forward   = env.sink0.on_chunk;
  env.sink0.on_chunk = [&, forward](const Chunk& chunk) {
    int      frame  = counter.on(chunk);
    uint64_t before = predictor.stats(0).mismatched;
    forward(chunk);
    if (frame != 1 || chunk.user.line < vgm::kBandLines) return;
    ++last_band;
    if (predictor.stats(0).mismatched != before) ++last_differ;
  };

  // Poses for frame 0 and band 0 of frame 1, each in its band's window
  const double degrees[3] = {2.0, -3.0, 1.0};
  for (int k = 0; k < 3; ++k) {
    int      frame = k / 2, band = k % 2;
    uint64_t open  = band == 0 ? predictor.rollover_cycle(0, frame) : predictor.issue_cycle(0, frame, band - 1);
    env.pose.queue(make_pose(0, band, ++bench.seq[0], vgm::rotation_homography(degrees[k], cx, cy),
                             std::max(env.cycle(), open + 16)));
  }

  // ENABLE cleared and committed once band 0 of frame 1 has issued
  uint64_t band0 = predictor.issue_cycle(0, 1, 0), band1 = predictor.issue_cycle(0, 1, 1);
  env.run_until([&] { return env.cycle() > band0 + 8; }, bench.frame_cycles(0) * 2, "band 0 of frame 1");
  env.write(reg::eye(0, reg::kEyeCtrl), bench.setup[0].border_mode ? 2u : 0u);
  AxiLiteOpPtr disable = commit(env, predictor);
  if (env.aborted()) return;

  // Pose for band 1 with the next sequence number, before the eye takes the bank
  vgm::Homography last = vgm::rotation_homography(turn, cx, cy);
  PoseXferPtr     pose = env.pose.queue(make_pose(0, 1, ++bench.seq[0], last, band1 - ahead));
  TB_INFO("disable_pose: band 0 of frame 1 issued at %llu, disabling COMMIT taken at %llu, band 1 issues at %llu; pose "
          "for band 1 presented at %llu", (unsigned long long)band0, (unsigned long long)disable->accept_cycle,
          (unsigned long long)band1, (unsigned long long)(band1 - ahead));
  if (disable->accept_cycle >= band1 - ahead)
    TB_ERROR(env.cycle(), "disable_pose: COMMIT taken at %llu, not before the pose", (unsigned long long)disable->accept_cycle);

  run_frames(env, predictor, {0}, 2, bench.frame_cycles(0) * 3);
  predictor.final_checks(2);
  if (env.aborted()) return;
  TB_INFO("disable_pose: pose taken at %llu, %llu cycles before band 1 issued", (unsigned long long)pose->accept_cycle,
          (unsigned long long)(band1 - pose->accept_cycle));
  if (!pose->done || pose->accept_cycle >= band1)
    TB_ERROR(env.cycle(), "disable_pose: pose for band 1 not taken before its issue at %llu", (unsigned long long)band1);
  vgm::Homography used;
  if (!predictor.selected(0, 1, 1, &used) || !(used == last))
    TB_ERROR(env.cycle(), "disable_pose: the model did not select the pose for band 1 of frame 1");
  TB_INFO("disable_pose: %llu of %llu chunks of band 1 of frame 1 differ from the model", (unsigned long long)last_differ,
          (unsigned long long)last_band);
  if (last_band == 0 || last_differ != 0)
    TB_ERROR(env.cycle(), "disable_pose: %llu of %llu chunks of band 1 of frame 1 differ from the model, which "
             "interpolates towards the pose for band 1 (%.0f degrees)", (unsigned long long)last_differ,
             (unsigned long long)last_band, turn);

  // No reject and no interrupt, then the eye stops after frame 1
  uint64_t chunks  = env.sink0.chunks();
  env.run(bench.frame_cycles(0));
  uint32_t rejects = env.read(reg::eye(0, reg::kPoseRejects));
  uint32_t status  = env.read(reg::kIrqStatus);
  uint32_t count   = env.read(reg::eye(0, reg::kFrameCount));
  uint32_t epoch   = env.read(reg::kEpoch);
  TB_INFO("disable_pose: POSE_REJECTS %u, IRQ_STATUS 0x%03x, FRAME_COUNT %u, EPOCH %u, %llu chunks after frame 1",
          rejects, status, count, epoch, (unsigned long long)(env.sink0.chunks() - chunks));
  if (rejects != 0) TB_ERROR(env.cycle(), "disable_pose: POSE_REJECTS %u, expected 0", rejects);
  if (status & 0x4) TB_ERROR(env.cycle(), "disable_pose: IRQ_STATUS 0x%03x has eye 0 pose rejected set", status);
  if (count != 2) TB_ERROR(env.cycle(), "disable_pose: FRAME_COUNT %u, expected 2", count);
  if (epoch != predictor.epoch_count())
    TB_ERROR(env.cycle(), "disable_pose: EPOCH %u, commits applied %u", epoch, predictor.epoch_count());
  if (env.sink0.chunks() != chunks)
    TB_ERROR(env.cycle(), "disable_pose: %llu chunks after frame 1, the eye should have stopped",
             (unsigned long long)(env.sink0.chunks() - chunks));
  bench.check_integrity({0});
}

// -----------------------------------------------------------------------------
// Withdrawn buffer rewritten and armed again
// -----------------------------------------------------------------------------
TB_TEST(flip_rearm) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  const CaseFile& cases = context.cases;
  int        frames    = int(cases.number("frames", 3));
  uint64_t   after     = uint64_t(cases.number("arm_after", 200));
  int        poisoned  = int(cases.number("error_eye", 1));

  reset_block(env, predictor);
  Buffers buffers[2];
  for (int eye = 0; eye < 2; ++eye) {
    bench.setup[eye].flip_lead = 0;
    load_mesh(context, bench.setup[eye], bench.setup[eye].mesh_base, bench.setup[eye].mesh);
    buffers[eye] = load_buffers(bench, eye, {cases.text("content_a", "ramp"), cases.text("content_b", "zoneplate")});
  }
  uint64_t a_bytes = 64ull * uint64_t(bench.setup[0].src_pitch) * uint64_t((bench.setup[0].src_height + 3) / 4);

  // Every fill of buffer A of one eye answered SLVERR in its first use
  ErrorRange a_error{0, 0, 2};
  if (poisoned >= 0 && poisoned < 2) {
    a_error = {buffers[poisoned].base[0], buffers[poisoned].base[0] + a_bytes, 2};
    env.axi.errors().push_back(a_error);
  }

  // Fills of A after it is armed again
  bool     counting   = false;
  uint64_t a_fills[2] = {0, 0};
  env.monitors.push_back([&](const TopPins& pins, const CycleInfo& info) {
    const AxiReadPins& axi = pins.axi;
    if (!counting || info.in_reset || !axi.arvalid || !axi.arready || (axi.arid & kIdMesh)) return;
    int eye = id_eye(axi.arid);
    if (axi.araddr >= buffers[eye].base[0] && axi.araddr < buffers[eye].base[0] + a_bytes) ++a_fills[eye];
  });

  // Lines of A's new bands: coded, and equal to the model
  int          rearm_frame[2] = {-1, -1}, rearm_band[2] = {-1, -1};
  uint64_t     new_lines[2] = {0, 0}, new_coded[2] = {0, 0}, new_differ[2] = {0, 0};
  FrameCounter counter;
  for (int eye = 0; eye < 2; ++eye) {
    auto forward = env.sink(eye).on_chunk;
    env.sink(eye).on_chunk = [&, forward, eye](const Chunk& chunk) {
      int      frame  = counter.on(chunk);
      uint64_t before = predictor.stats(eye).mismatched;
      forward(chunk);
      int band = chunk.user.line / vgm::kBandLines;
      if (rearm_frame[eye] < 0 || std::make_pair(frame, band) < std::make_pair(rearm_frame[eye], rearm_band[eye]))
        return;
      if (chunk.user.slice == 0) {
        ++new_lines[eye];
        if (!chunk.user.copy_above) ++new_coded[eye];
      }
      if (predictor.stats(eye).mismatched != before) ++new_differ[eye];
    };
  }

  bench.start_together();
  bench.queue_poses(frames);
  if (env.aborted()) return;

  // Flip to B after band 0 of frame 0 has issued
  auto arm = [&](int eye, uint64_t base) {
    env.write(reg::eye(eye, reg::kBufBaseLo), uint32_t(base));
    AxiLiteOpPtr op;
    env.write(reg::eye(eye, reg::kBufBaseHi), uint32_t(base >> 32), 0, &op);
    return op ? op->accept_cycle : 0;
  };
  env.run_until([&] { return env.cycle() >= std::max(predictor.issue_cycle(0, 0, 0), predictor.issue_cycle(1, 0, 0)) + after; },
                bench.frame_cycles(0) * 2, "band 0 of frame 0");
  std::pair<int, int> to_b[2];
  for (int eye = 0; eye < 2; ++eye) {
    uint64_t taken = arm(eye, buffers[eye].base[1]);
    to_b[eye]      = predictor.flip_band(eye, taken);
    TB_INFO("flip_rearm: eye %d armed B at %llu, flip band %d of frame %d", eye, (unsigned long long)taken,
            to_b[eye].second, to_b[eye].first);
  }

  // Every line that read A on the stream
  auto last_a_line = [&](int eye) {
    int band = to_b[eye].second == 0 ? predictor.bands(eye) - 1 : to_b[eye].second - 1;
    int frame = to_b[eye].second == 0 ? to_b[eye].first - 1 : to_b[eye].first;
    return std::make_pair(frame, (band + 1) * vgm::kBandLines - 1);
  };
  env.run_until(
      [&] {
        for (int eye = 0; eye < 2; ++eye)
          if (!predictor.stats(eye).line_done.count(last_a_line(eye))) return false;
        return true;
      },
      bench.frame_cycles(0) * 2, "the last lines that read A");
  if (env.aborted()) return;

  // New image in A, fills of A answered OKAY from now on
  for (int eye = 0; eye < 2; ++eye) {
    EyeSetup image    = bench.setup[eye];
    image.buffer_base = buffers[eye].base[0];
    image.content     = cases.text("content_a_next", "rings");
    load_content(context, image);
    predictor.forget_buffer(buffers[eye].base[0]);
  }
  auto& errors = env.axi.errors();
  errors.erase(std::remove_if(errors.begin(), errors.end(),
                              [&](const ErrorRange& range) { return range.low == a_error.low && range.high == a_error.high; }),
               errors.end());

  // A armed again once the band after the flip to B has issued
  uint64_t after_b = 0;
  for (int eye = 0; eye < 2; ++eye) {
    int frame = to_b[eye].first, band = to_b[eye].second + 1;
    if (band == predictor.bands(eye)) {
      band = 0;
      ++frame;
    }
    after_b = std::max(after_b, predictor.issue_cycle(eye, frame, band) + after);
  }
  env.run_until([&] { return env.cycle() >= after_b; }, bench.frame_cycles(0) * 2, "band after the flip to B");
  counting = true;
  for (int eye = 0; eye < 2; ++eye) {
    uint64_t taken   = arm(eye, buffers[eye].base[0]);
    auto     target  = predictor.flip_band(eye, taken);
    rearm_frame[eye] = target.first;
    rearm_band[eye]  = target.second;
    TB_INFO("flip_rearm: eye %d wrote a new image into A and armed A again at %llu, flip band %d of frame %d%s", eye,
            (unsigned long long)taken, target.second, target.first,
            eye == poisoned ? "; A's first fills were answered SLVERR" : "");
  }

  run_frames(env, predictor, both_eyes(), frames, bench.frame_cycles(0) * uint64_t(frames + 2));
  predictor.final_checks(frames);
  bench.check_counters(both_eyes());
  bench.check_poisoned(both_eyes());
  bench.report_memory();
  if (env.aborted()) return;

  for (int eye = 0; eye < 2; ++eye) {
    TB_INFO("flip_rearm: eye %d from band %d of frame %d: %llu lines, %llu coded, %llu chunks differ from the model's "
            "new image of A; %llu fills of A after A was armed again",
            eye, rearm_band[eye], rearm_frame[eye], (unsigned long long)new_lines[eye],
            (unsigned long long)new_coded[eye], (unsigned long long)new_differ[eye], (unsigned long long)a_fills[eye]);
    uint64_t base = 0;
    if (!predictor.band_buffer(eye, rearm_frame[eye], rearm_band[eye], &base) || base != buffers[eye].base[0])
      TB_ERROR(env.cycle(), "flip_rearm: eye %d band %d of frame %d did not take A", eye, rearm_band[eye],
               rearm_frame[eye]);
    if (new_lines[eye] == 0 || new_coded[eye] != new_lines[eye])
      TB_ERROR(env.cycle(), "flip_rearm: eye %d coded %llu of %llu lines from the flip band back to A", eye,
               (unsigned long long)new_coded[eye], (unsigned long long)new_lines[eye]);
    if (new_differ[eye] != 0)
      TB_ERROR(env.cycle(), "flip_rearm: eye %d: %llu chunks from the flip band back to A differ from A's new image",
               eye, (unsigned long long)new_differ[eye]);
    if (a_fills[eye] == 0)
      TB_ERROR(env.cycle(), "flip_rearm: eye %d issued no fill of A after A was armed again, its lines are scrubbed",
               eye);
  }
  bench.check_integrity(both_eyes());
}

// -----------------------------------------------------------------------------
// Withdrawn buffer armed again before the flip band's first pair
// -----------------------------------------------------------------------------
namespace {

std::vector<std::string> words(const std::string& line) {
  std::istringstream       fields(line);
  std::vector<std::string> list;
  for (std::string word; fields >> word;) list.push_back(word);
  return list;
}

// One round per frame f from 1: B is armed after the rollover that took A for
// frame f, so band 0 of frame f reads B. A is rewritten in the issue cycle of
// that band and armed again a set number of cycles later, before the band's
// first pair reaches the cache, so band 1 of frame f reads A's new image.
void run_rearm_window(TestContext& context, const char* name) {
  Bench           bench(context);
  Env&            env       = bench.env;
  Predictor&      predictor = bench.predictor;
  const CaseFile& cases     = context.cases;
  EyeSetup&       setup     = bench.setup[0];

  std::vector<double>      offsets = cases.list("arm_offsets");
  std::vector<std::string> images  = words(cases.text("content_a_next", "rings"));
  std::vector<double>      uses    = cases.list("error_uses");
  std::set<int>            poisoned_uses(uses.begin(), uses.end());
  uint64_t                 b_after = uint64_t(cases.number("b_after", 1900));
  int                      rounds  = int(offsets.size());
  int                      frames  = rounds + 1;
  int                      last    = setup.v_active - 1;
  if (rounds == 0 || int(images.size()) < rounds || setup.v_active != 2 * vgm::kBandLines) {
    TB_ERROR(env.cycle(), "%s: the case needs two bands and an image of A for each of its %d arming offsets", name,
             rounds);
    return;
  }

  // A stale tile of any earlier image of A must show, so every image is new
  std::string first = cases.text("content_a", "ramp");
  std::set<std::string> seen{first, cases.text("content_b", "zoneplate")};
  for (int k = 0; k < rounds; ++k)
    if (!seen.insert(images[size_t(k)]).second) {
      TB_ERROR(env.cycle(), "%s: image %s of round %d is used before it", name, images[size_t(k)].c_str(), k);
      return;
    }

  reset_block(env, predictor);
  load_mesh(context, setup, setup.mesh_base, setup.mesh);
  Buffers  buffers = load_buffers(bench, 0, {first, cases.text("content_b", "zoneplate")});
  uint64_t a = buffers.base[0], b = buffers.base[1];
  uint64_t a_bytes = 64ull * uint64_t(setup.src_pitch) * uint64_t((setup.src_height + 3) / 4);

  // Flips start cold with FLIP_LEAD zero, so a line of a flip band may miss its
  // slot. Every band from frame 1 on is a flip band, and copy-above lines of
  // frame 0 are an error below.
  predictor.allow_copy_above = true;

  // Use u of A is frame 0 for u zero and band 1 of frame u otherwise
  auto set_errors = [&](int use) {
    auto& errors = env.axi.errors();
    errors.erase(std::remove_if(errors.begin(), errors.end(), [&](const ErrorRange& range) { return range.low == a; }),
                 errors.end());
    if (poisoned_uses.count(use)) errors.push_back({a, a + a_bytes, 2});
  };
  set_errors(0);

  struct Round {
    int      frame = 0;
    uint64_t issue = 0, rewrite = 0, arm = 0, first_pair = 0;
    uint64_t old_lines_done = 0;
    bool     rewritten = false, old_lines_sent = false, b_taken = false;
    uint64_t lines = 0, coded = 0, differ = 0, fills = 0, early_fills = 0;
  };
  std::vector<Round> record(static_cast<size_t>(rounds));
  for (int k = 0; k < rounds; ++k) record[size_t(k)].frame = k + 1;
  int rewrite_round = -1, watch_round = -1;

  // A's new image, written in the issue cycle of the flip band to B
  env.monitors.push_back([&](const TopPins&, const CycleInfo& info) {
    if (rewrite_round < 0 || info.cycle != record[size_t(rewrite_round)].issue) return;
    Round& now = record[size_t(rewrite_round)];
    auto   old = predictor.stats(0).line_done.find({now.frame - 1, last});
    now.old_lines_sent = old != predictor.stats(0).line_done.end();
    now.old_lines_done = now.old_lines_sent ? old->second : 0;
    uint64_t used      = 0;
    predictor.advance(0, info.cycle + 1);
    now.b_taken = !predictor.flip_pending(0) && predictor.band_buffer(0, now.frame, 0, &used) && used == b;

    EyeSetup image    = setup;
    image.buffer_base = a;
    image.content     = images[size_t(rewrite_round)];
    load_content(context, image);
    set_errors(rewrite_round + 1);
    predictor.forget_buffer(a);
    now.rewrite   = info.cycle;
    now.rewritten = true;
    rewrite_round = -1;
  });

  // Fills of A, and the first pair at the cache after the flip band's issue
  std::vector<uint64_t> a_fills;
  bool                  pair_port = false;
  env.monitors.push_back([&](const TopPins& pins, const CycleInfo& info) {
    if (info.in_reset) return;
    const AxiReadPins& axi = pins.axi;
    if (axi.arvalid && axi.arready && !(axi.arid & kIdMesh) && id_eye(axi.arid) == 0 && axi.araddr >= a &&
        axi.araddr < a + a_bytes)
      a_fills.push_back(info.cycle);
    pair_port = pins.stats.available;
    if (watch_round < 0) return;
    Round& now = record[size_t(watch_round)];
    if (info.cycle >= now.issue && !now.first_pair && (pins.stats.pair_offered[0] || pins.stats.pair_taken[0]))
      now.first_pair = info.cycle;
  });

  // Chunks of A's flip bands against the model
  FrameCounter counter;
  auto         forward = env.sink0.on_chunk;
  env.sink0.on_chunk   = [&, forward](const Chunk& chunk) {
    int      frame  = counter.on(chunk);
    uint64_t before = predictor.stats(0).mismatched;
    forward(chunk);
    if (frame < 1 || frame > rounds || chunk.user.line < vgm::kBandLines) return;
    Round& now = record[size_t(frame - 1)];
    if (chunk.user.slice == 0) {
      ++now.lines;
      if (!chunk.user.copy_above) ++now.coded;
    }
    if (predictor.stats(0).mismatched != before) ++now.differ;
  };

  bench.start({0}, 0);
  bench.queue_poses(frames);
  if (env.aborted()) return;

  // Write delay measured here, outside every window
  bench.write_at(reg::kIrqStatus, 0, env.cycle() + 8);

  auto arm = [&](uint64_t base) {
    env.write(reg::eye(0, reg::kBufBaseLo), uint32_t(base));
    AxiLiteOpPtr op;
    env.write(reg::eye(0, reg::kBufBaseHi), uint32_t(base >> 32), 0, &op);
    return op ? op->accept_cycle : 0;
  };

  for (int k = 0; k < rounds && !env.aborted(); ++k) {
    Round& now    = record[size_t(k)];
    int    frame  = now.frame;
    int    offset = int(offsets[size_t(k)]);

    // Flip to B after the rollover that took A for this frame
    uint64_t rollover = predictor.rollover_cycle(0, frame);
    env.run_until([&] { return env.cycle() >= rollover + b_after; }, bench.frame_cycles(0) * 2, "the rollover");
    uint64_t taken = arm(b);
    auto     to_b  = predictor.flip_band(0, taken);
    if (env.aborted()) return;
    if (to_b != std::make_pair(frame, 0)) {
      TB_ERROR(env.cycle(), "%s: B armed at %llu has flip band %d of frame %d, the case needs band 0 of frame %d",
               name, (unsigned long long)(taken + 1), to_b.second, to_b.first, frame);
      return;
    }

    // BUF_BASE_LO is held until BUF_BASE_HI, so it is written ahead and the
    // BUF_BASE_HI write alone sets the arming cycle
    env.write(reg::eye(0, reg::kBufBaseLo), uint32_t(a));
    now.issue     = predictor.issue_cycle(0, frame, 0);
    rewrite_round = k;
    watch_round   = k;
    bool         on_time = false;
    AxiLiteOpPtr op      = bench.write_at(reg::eye(0, reg::kBufBaseHi), uint32_t(a >> 32),
                                          now.issue + uint64_t(offset) - 1, &on_time);
    if (env.aborted()) return;
    now.arm         = op->accept_cycle + 1;
    auto     target = predictor.flip_band(0, op->accept_cycle);
    uint32_t status = env.read(reg::eye(0, reg::kFlipStatus));

    TB_INFO("%s: round %d: B armed at %llu for band 0 of frame %d, which issued at %llu; A rewritten with %s in that "
            "cycle and armed again at %llu, %+lld cycles after the issue, flip band %d of frame %d, FLIP_STATUS 0x%03x",
            name, k, (unsigned long long)(taken + 1), frame, (unsigned long long)now.issue,
            images[size_t(k)].c_str(), (unsigned long long)now.arm, (long long)(now.arm - now.issue), target.second,
            target.first, status);

    // The case as built
    if (!on_time || now.arm != now.issue + uint64_t(offset))
      TB_ERROR(env.cycle(), "%s: round %d: A armed at %llu, the case needs %llu", name, k,
               (unsigned long long)now.arm, (unsigned long long)(now.issue + uint64_t(offset)));
    if (!now.rewritten || !now.old_lines_sent)
      TB_ERROR(env.cycle(), "%s: round %d: A rewritten %d, line %d of frame %d sent %d by the issue at %llu", name, k,
               now.rewritten, last, frame - 1, now.old_lines_sent, (unsigned long long)now.issue);
    if (!now.b_taken)
      TB_ERROR(env.cycle(), "%s: round %d: in the model the flip to B is not taken by band 0 of frame %d", name, k,
               frame);
    if (target != std::make_pair(frame, 1))
      TB_ERROR(env.cycle(), "%s: round %d: A's flip band is band %d of frame %d, the case needs band 1 of frame %d",
               name, k, target.second, target.first, frame);
    if (status != 0x101)
      TB_ERROR(env.cycle(), "%s: round %d: FLIP_STATUS 0x%03x after A was armed again, expected 0x101", name, k,
               status);
  }

  run_frames(env, predictor, {0}, frames, bench.frame_cycles(0) * uint64_t(frames + 2));
  predictor.final_checks(frames);
  bench.check_counters({0});
  bench.check_poisoned({0});
  uint32_t poisoned = env.read(reg::eye(0, reg::kPoisonedPixels));
  bench.report_memory();
  if (env.aborted()) return;
  const PredictorStats& stats = predictor.stats(0);

  // The arming against the first pair of band 0, where the build shows it
  if (!pair_port)
    TB_INFO("%s: this build has no statistics port, so the first pair of each flip band to B is not seen and the "
            "arming is not checked against it", name);
  for (int k = 0; k < rounds; ++k) {
    Round&   now   = record[size_t(k)];
    int      frame = now.frame;
    uint64_t done  = stats.line_done.count({frame, last}) ? stats.line_done.at({frame, last}) : ~0ull;
    now.fills      = uint64_t(std::count_if(a_fills.begin(), a_fills.end(),
                                            [&](uint64_t cycle) { return cycle >= now.arm && cycle <= done; }));
    now.early_fills = uint64_t(std::count_if(a_fills.begin(), a_fills.end(),
                                             [&](uint64_t cycle) { return cycle > now.rewrite && cycle < now.arm; }));
    TB_INFO("%s: round %d: armed %+lld cycles after the issue at %llu, first pair at the cache %s; band 1 of frame %d: "
            "%llu lines, %llu coded, %llu chunks differ from A's new image (%s); fills of A: %llu between the "
            "rewrite and the arming, %llu after the arming",
            name, k, (long long)(now.arm - now.issue), (unsigned long long)now.issue,
            !pair_port ? "not seen"
                       : now.first_pair ? ("at " + std::to_string(now.first_pair) + ", " +
                                           std::to_string(now.first_pair - now.issue) + " cycles after the issue")
                                              .c_str()
                                        : "never",
            frame, (unsigned long long)now.lines, (unsigned long long)now.coded, (unsigned long long)now.differ,
            images[size_t(k)].c_str(), (unsigned long long)now.early_fills, (unsigned long long)now.fills);

    if (pair_port && (!now.first_pair || now.arm >= now.first_pair))
      TB_ERROR(env.cycle(), "%s: round %d: A armed at %llu, not before the first pair of band 0 at %llu", name, k,
               (unsigned long long)now.arm, (unsigned long long)now.first_pair);
    uint64_t base = 0;
    if (!predictor.band_buffer(0, frame, 1, &base) || base != a)
      TB_ERROR(env.cycle(), "%s: round %d: band 1 of frame %d did not take A", name, k, frame);
    if (now.lines != uint64_t(vgm::kBandLines) || now.coded == 0)
      TB_ERROR(env.cycle(), "%s: round %d: %llu lines of band 1 of frame %d on the stream, %llu coded", name, k,
               (unsigned long long)now.lines, frame, (unsigned long long)now.coded);
    if (now.differ != 0)
      TB_ERROR(env.cycle(), "%s: round %d: %llu chunks of band 1 of frame %d differ from A's new image", name, k,
               (unsigned long long)now.differ, frame);
    if (now.fills == 0)
      TB_ERROR(env.cycle(), "%s: round %d: no fill of A after A was armed again, whose lines the scrub clears",
               name, k);
  }

  // Copy-above lines in flip bands only
  uint64_t frame0_copies = 0;
  for (const auto& line : stats.copy_above)
    if (line.first == 0) ++frame0_copies;
  TB_INFO("%s: %llu copy-above lines, %llu of them in frame 0", name, (unsigned long long)stats.copy_above_lines,
          (unsigned long long)frame0_copies);
  if (frame0_copies)
    TB_ERROR(env.cycle(), "%s: %llu copy-above lines in frame 0, which has no flip", name,
             (unsigned long long)frame0_copies);

  // Predicted poison in the poisoned uses of A only, and in each of them
  std::map<int, uint64_t> use_pixels;
  uint64_t                stray = 0;
  for (const auto& entry : stats.line_poison) {
    int frame = entry.first.first, band = entry.first.second / vgm::kBandLines;
    int use   = frame == 0 ? 0 : band == 1 && frame <= rounds ? frame : frame == rounds + 1 && band == 0 ? rounds : -1;
    if (use >= 0 && poisoned_uses.count(use))
      use_pixels[use] += uint64_t(entry.second.pixels);
    else
      stray += uint64_t(entry.second.pixels);
  }
  std::string listed;
  for (int use : poisoned_uses) listed += " " + std::to_string(use) + ":" + std::to_string(use_pixels[use]);
  TB_INFO("%s: POISONED_PIXELS %u, predicted %llu (uses of A answered SLVERR, with their pixels:%s), %llu elsewhere",
          name, poisoned, (unsigned long long)stats.poisoned_pixels, listed.empty() ? " none" : listed.c_str(),
          (unsigned long long)stray);
  if (stray)
    TB_ERROR(env.cycle(), "%s: the model predicts %llu poisoned pixels outside the uses of A answered SLVERR", name,
             (unsigned long long)stray);
  for (int use : poisoned_uses)
    if (use_pixels[use] == 0)
      TB_ERROR(env.cycle(), "%s: the model predicts no poisoned pixel in use %d of A, answered SLVERR", name, use);

  bench.check_integrity({0});
}

}  // namespace

TB_TEST(flip_rearm_window) { run_rearm_window(context, "flip_rearm_window"); }
TB_TEST(flip_rearm_window_error) { run_rearm_window(context, "flip_rearm_window_error"); }

}  // namespace tb
