// =============================================================================
// tb_tests_replace.cpp : replaced flip's buffer rewritten and armed again
// =============================================================================
#include <algorithm>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <tuple>
#include <vector>

#include "tb_bench.h"

namespace tb {

namespace {

using Band = std::pair<int, int>;  // frame, band

// -----------------------------------------------------------------------------
// AXI4-Lite writes back to back
// -----------------------------------------------------------------------------
// Each write presents AW and W together, a set number of cycles after the
// write before it was taken, and BREADY stays high. A write takes effect when
// it is taken or, while the response before it waits, when that response is
// taken (interface specification, section 3.1). The predictor hears of each
// write in that cycle, as it does from the standard master.
struct WritePort : Component {
  struct Write {
    uint32_t address = 0, data = 0;
    uint64_t delay = 1;  // from the acceptance of the write before
    uint64_t present = 0, accept = 0, effect = 0, response = 0;
    bool     aw = false, w = false, accepted = false, effective = false, done = false;
    uint8_t  resp = 0;
  };

  explicit WritePort(Env& owner) : env(owner) {}

  Env&               env;
  bool               active = false;
  std::vector<Write> writes;
  size_t             next = 0, answered = 0;
  std::function<void(size_t, uint64_t)> on_effect;

  void start(uint64_t first) {
    next = answered = 0;
    for (Write& write : writes) write = Write{write.address, write.data, write.delay};
    if (!writes.empty()) writes[0].present = first;
    active = true;
  }

  bool finished() const {
    return std::all_of(writes.begin(), writes.end(), [](const Write& write) { return write.done && write.effective; });
  }

  void drive(TopPins& pins, const CycleInfo& info) override {
    if (!active) return;
    AxiLitePins& axil = pins.axil;
    const Write* write = next < writes.size() && writes[next].present && writes[next].present <= info.cycle
                             ? &writes[next]
                             : nullptr;
    axil.awvalid = write && !write->aw;
    axil.awaddr  = write ? write->address : 0;
    axil.wvalid  = write && !write->w;
    axil.wdata   = write ? write->data : 0;
    axil.wstrb   = 0xF;
    axil.bready  = true;
    axil.arvalid = false;
    axil.araddr  = 0;
    axil.rready  = true;
  }

  void sample(const TopPins& pins, const CycleInfo& info) override {
    if (!active || info.in_reset) return;
    const AxiLitePins& axil  = pins.axil;
    uint64_t           cycle = info.cycle;

    // Responses in order
    if (axil.bvalid && axil.bready) {
      if (answered >= next) {
        TB_ERROR(cycle, "write port: BVALID without an accepted write");
      } else {
        Write& write   = writes[answered++];
        write.response = cycle;
        write.resp     = axil.bresp;
        write.done     = true;
        if (write.resp != 0) TB_ERROR(cycle, "write port: write 0x%03x BRESP %u", write.address, write.resp);
      }
    }

    // Address and data
    if (next < writes.size() && writes[next].present && writes[next].present <= cycle) {
      Write& write  = writes[next];
      bool   aw_now = axil.awvalid && axil.awready, w_now = axil.wvalid && axil.wready;
      write.aw |= aw_now;
      write.w |= w_now;
      if (write.aw && write.w && (aw_now || w_now)) {
        write.accept   = cycle;
        write.accepted = true;
        if (++next < writes.size()) writes[next].present = cycle + writes[next].delay;
      }
    }

    // Effect, once the response before has been taken
    for (size_t k = 0; k < next; ++k) {
      Write& write = writes[k];
      if (write.effective) continue;
      if (k > 0 && !writes[k - 1].done) break;
      write.effect    = k > 0 ? std::max(write.accept, writes[k - 1].response) : write.accept;
      write.effective = true;
      AxiLiteOp op;
      op.write   = true;
      op.address = write.address;
      op.data    = write.data;
      if (env.axil.on_write_accept) env.axil.on_write_accept(op, write.effect);
      if (on_effect) on_effect(k, write.effect);
    }
  }
};

// -----------------------------------------------------------------------------
// Rounds
// -----------------------------------------------------------------------------
enum Buffer { kA, kB, kC };

struct Round {
  int      eye = 0, gap = 1, wait = 0;
  bool     to_current = false;  // replaced by a flip to C, the current buffer
  // Armings, as write effect cycles; each flip is armed in the cycle after
  uint64_t first = 0, replace = 0, rearm = 0, rewrite = 0, back = 0;
  int      reached = 0;
  Band     first_band{-1, -1}, flip{-1, -1}, end{-1, -1};
  uint32_t status = 0;
  uint64_t replaced_before = 0, replaced_after = 0;
  size_t   in_flight = 0;
  uint64_t prefetch_fills = 0, gap_fills = 0, fills_after = 0;
  size_t   tiles_before = 0, tiles_again = 0;
  uint64_t lines = 0, coded = 0, differ = 0;
  Band     first_differ{-1, -1};
  vgm::Homography hom = vgm::Homography::identity();  // every pose of A's flip band
};

struct ChunkRecord {
  int  frame, line;
  bool slice0, copy, differ;
};

class ReplaceRun {
 public:
  explicit ReplaceRun(Bench& owner)
      : bench(owner), env(owner.env), predictor(owner.predictor), port(owner.env) {}

  Bench&      bench;
  Env&        env;
  Predictor&  predictor;
  WritePort   port;
  const char* name = "flip_replace_rearm";

  uint64_t                   base[2][3] = {};
  uint64_t                   bytes[2]   = {};
  std::vector<vgm::SrcImage> contents[2];
  std::vector<vgm::SrcImage> a_images[2];
  uint64_t                   min_fills = 1;
  int                        port_gap  = -1;

  std::vector<Round>       rounds;
  std::vector<ChunkRecord> chunks[2];
  std::vector<std::pair<uint64_t, uint64_t>> fills[2];  // cycle, address
  int                      frame_seen[2] = {-1, -1};
  uint64_t                 rewrite_at = 0;
  Round*                   rewriting  = nullptr;

  int64_t pick(int64_t low, int64_t high) {
    return high <= low ? low : low + int64_t(bench.random() % uint64_t(high - low + 1));
  }

  // ---------------------------------------------------------------------------
  // Bands and buffers
  // ---------------------------------------------------------------------------
  int      bands(int eye) { return predictor.bands(eye); }
  uint64_t issue(int eye, Band band) { return predictor.issue_cycle(eye, band.first, band.second); }
  Band     after(int eye, Band band) {
    return band.second + 1 == bands(eye) ? Band{band.first + 1, 0} : Band{band.first, band.second + 1};
  }
  Band next_band(int eye) {
    predictor.advance(eye, env.cycle());
    return predictor.next_band(eye);
  }

  uint64_t band_base(int eye, Band band) {
    uint64_t found = 0;
    return predictor.band_buffer(eye, band.first, band.second, &found) ? found : ~0ull;
  }

  uint64_t current(int eye) {
    Band next = next_band(eye);
    if (next == Band{0, 0}) return ~0ull;
    return band_base(eye, next.second ? Band{next.first, next.second - 1} : Band{next.first - 1, bands(eye) - 1});
  }

  // An issued band that reads the buffer has lines still to come
  bool in_flight(int eye, uint64_t buffer) {
    Band next = next_band(eye);
    for (Band band{0, 0}; band < next; band = after(eye, band)) {
      if (band_base(eye, band) != buffer) continue;
      std::pair<int, int> last{band.first, band.second * vgm::kBandLines + vgm::kBandLines - 1};
      if (!predictor.stats(eye).line_done.count(last)) return true;
    }
    return false;
  }

  size_t fill_count(int eye, uint64_t from, uint64_t until) {
    size_t count = 0;
    for (const auto& [cycle, address] : fills[eye])
      count += cycle >= from && cycle < until && address >= base[eye][kA] && address < base[eye][kA] + bytes[eye];
    return count;
  }

  // ---------------------------------------------------------------------------
  // Images
  // ---------------------------------------------------------------------------
  // One of the rendered contents with its channels turned and offset, so that
  // nearly every texel differs from every earlier image of A
  vgm::SrcImage new_image(int eye) {
    vgm::SrcImage image;
    for (int attempt = 0; attempt < 16; ++attempt) {
      image = contents[eye][size_t(pick(0, int64_t(contents[eye].size()) - 1))];
      int offset[3] = {int(pick(96, 928)), int(pick(96, 928)), int(pick(96, 928))};
      int turn      = int(pick(0, 2));
      for (uint32_t& texel : image.texel) {
        int c[3] = {vgm::rgb30_r(texel), vgm::rgb30_g(texel), vgm::rgb30_b(texel)};
        texel = vgm::pack_rgb30(c[turn] + offset[0], c[(turn + 1) % 3] + offset[1], c[(turn + 2) % 3] + offset[2]);
      }
      bool fresh = true;
      for (const vgm::SrcImage& old : a_images[eye]) {
        size_t same = 0;
        for (size_t i = 0; i < image.texel.size(); ++i) same += image.texel[i] == old.texel[i];
        fresh = fresh && same * 50 < image.texel.size();
      }
      if (fresh) return image;
    }
    TB_ERROR(env.cycle(), "%s: no new image of A differs from the earlier ones", name);
    return image;
  }

  // The renderer writes A in the arming cycle of the replacing flip, the first
  // cycle in which A is neither armed nor current
  void rewrite(Round& round) {
    int      eye = round.eye;
    uint64_t a   = base[eye][kA];
    if (current(eye) == a || in_flight(eye, a))
      TB_ERROR(env.cycle(), "%s: eye %d: A rewritten while a band in flight or the current band reads it", name, eye);
    vgm::SrcImage image = new_image(eye);
    a_images[eye].push_back(image);
    std::vector<uint8_t> tiled = vgm::tile_image(image, uint32_t(bench.setup[eye].src_pitch));
    env.memory.write(a, tiled.data(), tiled.size());
    predictor.forget_buffer(a);
    round.rewrite   = env.cycle();
    round.in_flight = env.axi.fills_outstanding_in(a, a + bytes[eye]);
  }

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------
  uint64_t arm(int eye, int buffer) {
    AxiLiteOpPtr op;
    env.write(reg::eye(eye, reg::kBufBaseHi), uint32_t(base[eye][buffer] >> 32), 0, &op);
    return op ? op->accept_cycle : 0;
  }

  // Writes through the back-to-back port, the first presented at once
  bool run_port() {
    if (!env.axil.idle()) {
      TB_ERROR(env.cycle(), "%s: the register master is busy before a back-to-back write", name);
      return false;
    }
    env.axil.passive = true;
    port.start(env.cycle());
    bool done = env.run_until([&] { return port.finished(); }, 200 + 2 * port.writes.size() * 400, "back-to-back writes");
    port.active      = false;
    env.axil.passive = false;
    return done;
  }

  // Smallest gap between the effects of two writes that the port gives,
  // measured on IRQ_STATUS, where a zero changes nothing
  void measure_port() {
    port.writes.assign(2, WritePort::Write{});
    for (auto& write : port.writes) write.address = reg::kIrqStatus;
    port.on_effect = nullptr;
    if (!run_port()) return;
    port_gap = int(port.writes[1].effect - port.writes[0].effect);
    TB_INFO("%s: back-to-back writes taken at %llu and %llu, responses at %llu and %llu, effects %d cycles apart",
            name, (unsigned long long)port.writes[0].accept, (unsigned long long)port.writes[1].accept,
            (unsigned long long)port.writes[0].response, (unsigned long long)port.writes[1].response, port_gap);
  }

  // Pose for a flip band, sent once the band's frame takes poses. The band
  // keeps one homography, so that the flip trace after the second arm names
  // the tiles that the first arm's prefetch fetched.
  std::map<std::tuple<int, int, int>, vgm::Homography> flip_homs;

  void flip_pose(int eye, Band band, const vgm::Homography& hom) {
    flip_homs[{eye, band.first, band.second}] = hom;
    Band     next = next_band(eye);
    uint64_t from = band.first == next.first ? env.cycle() : predictor.rollover_cycle(eye, band.first) + 2;
    if (from + 40 > issue(eye, band)) return;
    env.pose.queue(make_pose(eye, band.second, ++bench.seq[eye], hom, from));
  }

  vgm::Homography band_pose(int eye, int frame, int band) {
    auto found = flip_homs.find({eye, frame, band});
    if (found != flip_homs.end()) return found->second;
    return plan_homography(bench.pose_plan(eye), bench.setup[eye], bench.random);
  }

  // ---------------------------------------------------------------------------
  // One round
  // ---------------------------------------------------------------------------
  void play(Round& round) {
    int      eye = round.eye;
    uint64_t a = base[eye][kA], c = base[eye][kC];
    uint64_t limit = bench.frame_cycles(eye) * 4;

    // Eye on C, no flip pending and A read by no band
    env.run_until(
        [&] { return current(eye) == c && !predictor.flip_pending(eye) && !in_flight(eye, a); }, limit,
        "the eye back on C with A free");
    if (env.aborted()) return;

    // A armed and warmed by the flip prefetch
    predictor.advance(eye, env.cycle());
    round.replaced_before = predictor.flips_replaced(eye);
    round.first      = arm(eye, kA);
    round.first_band = predictor.flip_band(eye, round.first);
    round.hom        = plan_homography(bench.pose_plan(eye), bench.setup[eye], bench.random);
    flip_pose(eye, round.first_band, round.hom);
    uint64_t deadline = issue(eye, round.first_band) - uint64_t(round.gap) - 48;
    env.run_until([&] { return fill_count(eye, round.first + 1, ~0ull) >= min_fills || env.cycle() >= deadline; },
                  limit, "fills of A");
    uint64_t until = std::min(deadline, env.cycle() + uint64_t(round.wait));
    env.run_until([&] { return env.cycle() >= until; }, limit, "the replacement");
    if (env.aborted()) return;

    // Replacement, rewrite of A and A armed again
    port.writes.assign(2, WritePort::Write{});
    port.writes[0].address = port.writes[1].address = reg::eye(eye, reg::kBufBaseHi);
    port.writes[0].data = uint32_t(base[eye][round.to_current ? kC : kB] >> 32);
    port.writes[1].data = uint32_t(a >> 32);
    port.writes[1].delay = uint64_t(round.gap);
    rewriting = &round;
    port.on_effect = [this](size_t index, uint64_t cycle) {
      if (index == 0) rewrite_at = cycle + 1;
    };
    if (!run_port()) return;
    round.replace = port.writes[0].effect;
    round.rearm   = port.writes[1].effect;
    round.reached = int(round.rearm - round.replace);
    round.flip    = predictor.flip_band(eye, round.rearm);
    if (env.cycle() <= rewrite_at) env.run_until([&] { return env.cycle() > rewrite_at; }, 16, "the rewrite");
    round.status = env.read(reg::eye(eye, reg::kFlipStatus));
    flip_pose(eye, round.flip, round.hom);

    // C armed again once A's flip band has issued
    env.run_until([&] { return next_band(eye) > round.flip; }, limit, "A's flip band");
    if (env.aborted()) return;
    round.back = arm(eye, kC);
    round.end  = predictor.flip_band(eye, round.back);
    predictor.advance(eye, env.cycle());
    round.replaced_after = predictor.flips_replaced(eye);
    env.run_until([&] { return !predictor.flip_pending(eye) && next_band(eye) > round.end; }, limit, "the flip to C");

    TB_INFO("%s: eye %d: A armed at %llu for band %d of frame %d; replaced by %s at %llu after %llu fills of A; A "
            "rewritten at %llu with %zu of its fills in flight and armed again at %llu, %d cycles after the "
            "replacement (%d planned), flip band %d of frame %d, FLIP_STATUS 0x%03x; C armed again at %llu for band "
            "%d of frame %d",
            name, eye, (unsigned long long)round.first + 1, round.first_band.second, round.first_band.first,
            round.to_current ? "C, the current buffer," : "B", (unsigned long long)round.replace + 1,
            (unsigned long long)fill_count(eye, round.first + 1, round.replace + 2), (unsigned long long)round.rewrite,
            round.in_flight, (unsigned long long)round.rearm + 1, round.reached, round.gap, round.flip.second,
            round.flip.first, round.status, (unsigned long long)round.back + 1, round.end.second, round.end.first);
  }

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  void attach(const std::vector<int>& eyes) {
    env.attach(&port);
    env.monitors.push_back([this](const TopPins& pins, const CycleInfo& info) {
      if (info.in_reset) return;
      const AxiReadPins& axi = pins.axi;
      if (axi.arvalid && axi.arready && !(axi.arid & kIdMesh)) fills[id_eye(axi.arid)].push_back({info.cycle, axi.araddr});
      if (rewriting && rewrite_at && info.cycle == rewrite_at) {
        rewrite(*rewriting);
        rewriting  = nullptr;
        rewrite_at = 0;
      }
    });
    for (int eye : eyes) {
      auto forward = env.sink(eye).on_chunk;
      env.sink(eye).on_chunk = [this, forward, eye](const Chunk& chunk) {
        if (chunk.user.start_of_frame) ++frame_seen[eye];
        uint64_t before = predictor.stats(eye).mismatched;
        forward(chunk);
        chunks[eye].push_back({frame_seen[eye], chunk.user.line, chunk.user.slice == 0, chunk.user.copy_above,
                               predictor.stats(eye).mismatched != before});
      };
    }
  }

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  void score() {
    std::map<int, std::vector<int>> reached;
    for (Round& round : rounds) {
      int      eye = round.eye;
      uint64_t a   = base[eye][kA];
      if (!round.rearm) {
        TB_ERROR(env.cycle(), "%s: eye %d: a round with gap %d did not run", name, eye, round.gap);
        continue;
      }
      reached[eye].push_back(round.reached);

      // A's bands from its flip band to C's
      uint64_t end_cycle = issue(eye, round.end);
      for (Band band = round.flip; band < round.end; band = after(eye, band))
        if (band_base(eye, band) != a)
          TB_ERROR(env.cycle(), "%s: eye %d: band %d of frame %d did not take A", name, eye, band.second, band.first);
      for (const ChunkRecord& chunk : chunks[eye]) {
        Band band{chunk.frame, chunk.line / vgm::kBandLines};
        if (band < round.flip || !(band < round.end)) continue;
        round.lines += chunk.slice0;
        round.coded += chunk.slice0 && !chunk.copy;
        if (chunk.differ && !round.differ++) round.first_differ = {chunk.frame, chunk.line};
      }

      // Fills of A: the first arm's prefetch, the gap and after the second arm
      round.prefetch_fills = fill_count(eye, round.first + 1, round.replace + 1);
      round.gap_fills      = fill_count(eye, round.replace + 1, round.rearm + 1);
      round.fills_after    = fill_count(eye, round.rearm + 1, end_cycle);
      std::set<uint64_t> before, again;
      for (const auto& [cycle, address] : fills[eye]) {
        if (address < a || address >= a + bytes[eye]) continue;
        if (cycle > round.first && cycle <= round.rewrite) before.insert(address);
        if (cycle > round.rearm && cycle < end_cycle) again.insert(address);
      }
      round.tiles_before = before.size();
      for (uint64_t address : before) round.tiles_again += again.count(address);

      int bands_of_a = 0;
      for (Band band = round.flip; band < round.end; band = after(eye, band)) ++bands_of_a;
      uint64_t expected_lines = uint64_t(bands_of_a) * vgm::kBandLines;
      TB_INFO("%s: eye %d: gap %d cycles (%d planned), replaced by %s, first flip band %d of frame %d, A from band %d "
              "of frame %d to band %d of frame %d: %llu lines, %llu coded, %llu chunks differ from A's new image; fills "
              "of A: %llu from the first arm to the replacement, %llu in the gap, %llu after the second arm; %zu of %zu "
              "tiles fetched before the rewrite fetched again",
              name, eye, round.reached, round.gap, round.to_current ? "C" : "B", round.first_band.second,
              round.first_band.first, round.flip.second, round.flip.first,
              round.end.second, round.end.first, (unsigned long long)round.lines, (unsigned long long)round.coded,
              (unsigned long long)round.differ, (unsigned long long)round.prefetch_fills,
              (unsigned long long)round.gap_fills, (unsigned long long)round.fills_after, round.tiles_again,
              round.tiles_before);

      // The round as built
      if (round.prefetch_fills == 0)
        TB_ERROR(env.cycle(), "%s: eye %d: no fill of A before the replacement, the round does not test a warmed flip",
                 name, eye);
      if (port_gap > 0 && round.gap >= port_gap && round.reached != round.gap)
        TB_ERROR(env.cycle(), "%s: eye %d: A armed again %d cycles after the replacement, %d planned", name, eye,
                 round.reached, round.gap);
      if (round.replace + 1 >= issue(eye, round.first_band))
        TB_ERROR(env.cycle(), "%s: eye %d: the replacement at %llu is not before A's flip band at %llu", name, eye,
                 (unsigned long long)(round.replace + 1), (unsigned long long)issue(eye, round.first_band));
      if (round.rewrite != round.replace + 1)
        TB_ERROR(env.cycle(), "%s: eye %d: A rewritten at %llu, the round needs the replacement's arming cycle %llu",
                 name, eye, (unsigned long long)round.rewrite, (unsigned long long)(round.replace + 1));
      if (round.status != (0x100u | uint32_t(round.flip.second)))
        TB_ERROR(env.cycle(), "%s: eye %d: FLIP_STATUS 0x%03x after A was armed again, expected 0x%03x", name, eye,
                 round.status, 0x100u | uint32_t(round.flip.second));
      if (round.replaced_after - round.replaced_before != 2)
        TB_ERROR(env.cycle(), "%s: eye %d: the model counts %llu replaced flips in the round, the round needs 2", name,
                 eye, (unsigned long long)(round.replaced_after - round.replaced_before));

      // The new image in every band of A, from fills after the second arm
      if (round.lines != expected_lines || round.coded != round.lines)
        TB_ERROR(env.cycle(), "%s: eye %d: %llu of %llu lines of A's bands on the stream, %llu coded", name, eye,
                 (unsigned long long)round.lines, (unsigned long long)expected_lines, (unsigned long long)round.coded);
      if (round.differ)
        TB_ERROR(env.cycle(), "%s: eye %d: A armed again %d cycles after the replacement: %llu chunks of its bands "
                 "from band %d of frame %d differ from its new image, first at line %d of frame %d",
                 name, eye, round.reached, (unsigned long long)round.differ, round.flip.second, round.flip.first,
                 round.first_differ.second, round.first_differ.first);
      if (round.fills_after == 0)
        TB_ERROR(env.cycle(), "%s: eye %d: no fill of A after A was armed again %d cycles after the replacement", name,
                 eye, round.reached);

      // With the flip band unchanged, the flip trace after the second arm
      // probes every tile of the first, and each must miss
      if (round.flip == round.first_band && round.tiles_again != round.tiles_before)
        TB_ERROR(env.cycle(), "%s: eye %d: A armed again %d cycles after the replacement: %zu of the %zu tiles fetched "
                 "before the rewrite were not fetched again", name, eye, round.reached,
                 round.tiles_before - round.tiles_again, round.tiles_before);
    }

    for (const auto& [eye, gaps] : reached) {
      std::ostringstream list;
      for (int gap : gaps) list << " " << gap;
      TB_INFO("%s: eye %d: %zu rounds, gaps reached in cycles:%s; smallest %d", name, eye, gaps.size(),
              list.str().c_str(), *std::min_element(gaps.begin(), gaps.end()));
    }
  }
};

std::vector<std::string> words(const std::string& line) {
  std::istringstream       fields(line);
  std::vector<std::string> list;
  for (std::string word; fields >> word;) list.push_back(word);
  return list;
}

// -----------------------------------------------------------------------------
// A armed and warmed, replaced by B or by C, rewritten and armed again
// -----------------------------------------------------------------------------
// Each eye runs from C. In every round A is armed with a FLIP_LEAD that lets
// the flip prefetch fetch some of its tiles, its flip is replaced before its
// band, the renderer writes a new image into A and A is armed again a set
// number of cycles after the replacement. A, B and C share BUF_BASE_LO, so
// one BUF_BASE_HI write arms each. The random variant draws the rounds.
void run_replace_rearm(TestContext& context, const char* name) {
  Bench           bench(context);
  Env&            env       = bench.env;
  Predictor&      predictor = bench.predictor;
  const CaseFile& cases     = context.cases;
  ReplaceRun      run(bench);
  run.name      = name;
  run.min_fills = uint64_t(cases.number("prefetch_fills", 1));
  env.axi.config().data_at_request = cases.text("memory_data", "request") == "request";

  // Rounds of the case, or drawn from the seed
  std::vector<double> waits = cases.list("fill_waits");
  if (waits.empty()) waits = {0};
  int random_rounds = int(cases.number("random_rounds", 0));
  for (int eye = 0; eye < 2; ++eye) {
    std::string         suffix  = std::to_string(eye);
    std::vector<double> to_b    = cases.list("gaps" + suffix);
    std::vector<double> to_c    = cases.list("current_gaps" + suffix);
    size_t              count   = 0;
    for (int current = 0; current < 2; ++current)
      for (double gap : current ? to_c : to_b) {
        Round round;
        round.eye        = eye;
        round.gap        = int(gap);
        round.wait       = int(waits[count++ % waits.size()]);
        round.to_current = current;
        run.rounds.push_back(round);
      }
  }
  int max_gap = int(cases.number("max_gap", 300)), max_wait = int(cases.number("max_wait", 600));
  for (int k = 0; k < random_rounds; ++k) {
    Round round;
    round.eye        = int(run.pick(0, 1));
    double draw      = double(run.pick(0, 999)) / 1000.0;
    round.gap        = draw < 0.5 ? int(run.pick(1, 4)) : draw < 0.8 ? int(run.pick(5, 40)) : int(run.pick(41, max_gap));
    round.wait       = int(run.pick(0, max_wait));
    round.to_current = run.pick(0, 3) == 0;
    run.rounds.push_back(round);
  }
  if (run.rounds.empty()) {
    TB_ERROR(env.cycle(), "%s: the case lists no round", name);
    return;
  }

  // A, B and C 4 GiB apart above each eye's buffer base
  reset_block(env, predictor);
  std::vector<std::string> named = words(cases.text("contents", "rings cells testsrc2 grain gradients zoneplate"));
  std::string loaded[3] = {cases.text("content_a", "ramp"), cases.text("content_b", "zoneplate"),
                           cases.text("content_c", "rings")};
  for (int eye = 0; eye < 2; ++eye) {
    EyeSetup& setup = bench.setup[eye];
    load_mesh(context, setup, setup.mesh_base, setup.mesh);
    run.bytes[eye] = 64ull * uint64_t(setup.src_pitch) * uint64_t((setup.src_height + 3) / 4);
    for (int k = 0; k < 3; ++k) {
      EyeSetup buffer      = setup;
      buffer.buffer_base   = setup.buffer_base + (uint64_t(k) << 32);
      buffer.content       = loaded[k];
      run.base[eye][k]     = buffer.buffer_base;
      vgm::SrcImage image  = load_content(context, buffer);
      if (k == kA) run.a_images[eye].push_back(image);
    }
    for (const std::string& content : named) {
      EyeSetup scratch    = setup;
      scratch.buffer_base = setup.buffer_base + (3ull << 32);
      scratch.content     = content;
      run.contents[eye].push_back(load_content(context, scratch));
      env.axi.legal().pop_back();
    }
    setup.buffer_base = run.base[eye][kC];
  }

  run.attach(both_eyes());
  bench.start(both_eyes(), uint64_t(cases.number("stagger", 900)));
  if (env.aborted()) return;
  PoseFeeder feeder(bench);
  feeder.fraction = cases.real("pose_fraction", 0.5);
  feeder.make     = [&run](int eye, int frame, int band) { return run.band_pose(eye, frame, band); };
  feeder.attach(both_eyes());

  run.measure_port();
  for (Round& round : run.rounds) {
    if (env.aborted()) break;
    run.play(round);
  }

  // Every eye's frames through the last flip to C
  int frames = 0;
  for (int eye = 0; eye < 2; ++eye) frames = std::max(frames, run.next_band(eye).first + 1);
  feeder.last_frame = frames + 1;
  run_frames(env, predictor, both_eyes(), frames, bench.frame_cycles(0) * uint64_t(frames + 4));
  predictor.final_checks(frames);
  bench.check_counters(both_eyes());
  bench.check_integrity(both_eyes());
  check_frame_registers(bench, true);
  bench.report_memory();
  for (int eye = 0; eye < 2 && !env.aborted(); ++eye) {
    uint32_t replaced = env.read(reg::eye(eye, reg::kFlipReplaced));
    if (replaced != predictor.flips_replaced(eye))
      TB_ERROR(env.cycle(), "%s: eye %d FLIP_REPLACED %u, expected %llu", name, eye, replaced,
               (unsigned long long)predictor.flips_replaced(eye));
  }
  if (run.port_gap < 0) TB_ERROR(env.cycle(), "%s: the back-to-back write gap was not measured", name);
  run.score();
}

}  // namespace

TB_TEST(flip_replace_rearm) { run_replace_rearm(context, "flip_replace_rearm"); }
TB_TEST(flip_replace_rearm_random) { run_replace_rearm(context, "flip_replace_rearm_random"); }

}  // namespace tb
