// =============================================================================
// tb_axi_rd.cpp : vgm_axi_rd with requesters and a reordering memory model
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vvgm_axi_rd.h"
#include "tb_common.h"
#include "verilated.h"

namespace {

// ARID: fills {0, eye, read ID[6:0]}, mesh reads {1, eye, 000, tag[3:0]}
constexpr uint32_t kReadIds = 128;
constexpr uint32_t kIdMesh = 0x100;
constexpr int kIdEyeShift = 7;

struct Run {
  std::string name;
  uint64_t seed = 1;
  uint64_t cycles = 0;
  int arready_percent = 70;
  int rvalid_percent = 80;
  int error_percent = 3;
  int latency_min = 5;
  int latency_max = 60;
  int request_percent = 50;
  bool mid_reset = false;
};

std::vector<Run> read_runs(const char* path) {
  std::vector<Run> runs;
  read_case_lines("tb_axi_rd", path, [&runs](const std::string& key, std::istringstream& words) {
    Run run;
    int reset = 0;
    if (key == "flip") return true;
    if (key != "run" ||
        !(words >> run.name >> run.seed >> run.cycles >> run.arready_percent >> run.rvalid_percent >>
          run.error_percent >> run.latency_min >> run.latency_max >> run.request_percent >> reset))
      return false;
    run.mid_reset = reset != 0;
    runs.push_back(run);
    return true;
  });
  return runs;
}

// Memory contents: 32 bits of each beat word derived from the byte address
uint32_t memory_word(uint64_t address, int word) {
  uint64_t value = (address + 4u * word) * 0x9E3779B97F4A7C15ull;
  return uint32_t(value >> 29);
}

struct Request {
  bool valid = false;
  uint64_t addr = 0;      // byte address
  uint32_t index = 0;     // read ID or mesh tag
  uint32_t len = 0;       // beats - 1
};

struct Burst {
  uint32_t id;
  uint64_t addr;
  uint32_t len;
  uint32_t sent = 0;
  uint64_t ready_cycle;
  bool error_any = false;
};

struct ExpectedBeat {
  bool valid = false;
  uint32_t id = 0;
  uint64_t addr = 0;
  bool last = false;
  bool error = false;
};

struct Stats {
  long ars = 0, fills = 0, meshes = 0, beats = 0, errors = 0, ties = 0, interleaved = 0;
  long mesh_over_fill = 0, slack_wins = 0, stalls = 0, resets = 0;
};

class Bench {
 public:
  Bench(const Run& run, int argc, char** argv) : run_(run), rng_(run.seed) {
    context_.commandArgs(argc, argv);
    dut_ = std::make_unique<Vvgm_axi_rd>(&context_);
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
  }

  bool run() {
    uint64_t reset_at = run_.mid_reset ? run_.cycles / 2 : ~0ull;
    int reset_cycles = 3;
    uint64_t watchdog = run_.cycles + 1000;
    for (cycle_ = 0; cycle_ < run_.cycles; ++cycle_) {
      if (cycle_ > watchdog) {
        std::fprintf(stderr, "tb_axi_rd: watchdog expired\n");
        return false;
      }
      if (cycle_ == reset_at) {
        reset_cycles = 3;
        ++stats_.resets;
      }
      bool reset = reset_cycles > 0;
      if (reset) --reset_cycles;
      step(reset);
      if (check_.errors > 20) break;
    }
    dut_->final();
    std::printf(
        "tb_axi_rd: %-8s %7llu cycles, %6ld bursts (%ld fill, %ld mesh), %6ld beats, %4ld errors, "
        "%5ld ties, %5ld interleaved beats, %4ld mesh-first, %5ld slack decisions, %ld resets, "
        "%ld checks, %ld mismatches\n",
        run_.name.c_str(), (unsigned long long)cycle_, stats_.ars, stats_.fills, stats_.meshes,
        stats_.beats, stats_.errors, stats_.ties, stats_.interleaved, stats_.mesh_over_fill,
        stats_.slack_wins, stats_.resets, check_.checks, check_.errors);
    bool exercised = stats_.fills > 200 && stats_.meshes > 50 && stats_.errors > 0 &&
                     stats_.ties > 0 && stats_.interleaved > 0 && stats_.mesh_over_fill > 0 &&
                     stats_.slack_wins > 0;
    if (!exercised) std::fprintf(stderr, "tb_axi_rd: run %s exercised too little\n",
                                 run_.name.c_str());
    return exercised && check_.errors == 0;
  }

 private:
  void clear_state() {
    for (int eye = 0; eye < 2; ++eye) {
      fill_[eye] = Request();
      mesh_[eye] = Request();
      for (auto& busy : rid_busy_[eye]) busy = false;
      for (auto& busy : tag_busy_[eye]) busy = false;
    }
    bursts_.clear();
    expected_ar_.clear();
    expected_beat_ = ExpectedBeat();
    ar_full_ = false;
    tie_favor_ = 0;
    last_beat_id_ = -1;
  }

  void new_requests() {
    for (int eye = 0; eye < 2; ++eye) {
      if (!fill_[eye].valid && rng_.chance(run_.request_percent)) {
        uint32_t rid = uint32_t(rng_.below(kReadIds));
        if (!rid_busy_[eye][rid]) {
          fill_[eye].valid = true;
          fill_[eye].index = rid;
          fill_[eye].addr = (rng_.next() & ((uint64_t(1) << 34) - 1)) << 6;
          fill_[eye].len = 1;
        }
      }
      if (!mesh_[eye].valid && rng_.chance(run_.request_percent / 4)) {
        uint32_t tag = uint32_t(rng_.below(16));
        if (!tag_busy_[eye][tag]) {
          mesh_[eye].valid = true;
          mesh_[eye].index = tag;
          mesh_[eye].len = uint32_t(rng_.below(16));
          uint64_t page = rng_.next() & ((uint64_t(1) << 28) - 1);
          uint64_t offset = rng_.below(128 - mesh_[eye].len) * 32;
          mesh_[eye].addr = (page << 12) | offset;
        }
      }
    }
    // Slacks that often tie
    for (int eye = 0; eye < 2; ++eye) {
      if (rng_.chance(5)) slack_[eye] = rng_.chance(30) ? 0xFFFF : uint32_t(rng_.below(8));
    }
  }

  void drive_inputs(bool reset) {
    dut_->rst_n = reset ? 0 : 1;
    uint32_t fill_words[3] = {0};
    uint32_t mesh_words[3] = {0};
    dut_->cache_axi_fill_valid = (fill_[0].valid ? 1 : 0) | (fill_[1].valid ? 2 : 0);
    dut_->mesh_axi_req_valid = (mesh_[0].valid ? 1 : 0) | (mesh_[1].valid ? 2 : 0);
    for (int eye = 0; eye < 2; ++eye) {
      fill_req_map().set(fill_words, eye, "rid", fill_[eye].index);
      fill_req_map().set(fill_words, eye, "line_addr", fill_[eye].addr >> 6);
      mesh_req_map().set(mesh_words, eye, "tag", mesh_[eye].index);
      mesh_req_map().set(mesh_words, eye, "len", mesh_[eye].len);
      mesh_req_map().set(mesh_words, eye, "addr", mesh_[eye].addr);
    }
    for (int word = 0; word < 3; ++word) dut_->cache_axi_fill[word] = fill_words[word];
    for (int word = 0; word < 3; ++word) dut_->mesh_axi_req[word] = mesh_words[word];
    dut_->timing_axi_slack = slack_[0] | (slack_[1] << 16);
  }

  // Memory side of this cycle: address acceptance and one R beat
  void drive_memory(bool reset) {
    arready_ = !reset && rng_.chance(run_.arready_percent);
    dut_->m_axi_arready = arready_;
    beat_ = ExpectedBeat();
    dut_->m_axi_rvalid = 0;
    if (reset || !rng_.chance(run_.rvalid_percent)) return;
    std::vector<size_t> ready;
    for (size_t index = 0; index < bursts_.size(); ++index) {
      if (bursts_[index].ready_cycle <= cycle_) ready.push_back(index);
    }
    if (ready.empty()) return;
    Burst& burst = bursts_[ready[rng_.below(ready.size())]];
    beat_.valid = true;
    beat_.id = burst.id;
    beat_.addr = burst.addr + 32ull * burst.sent;
    beat_.last = burst.sent == burst.len;
    uint32_t resp = rng_.chance(run_.error_percent) ? 2 + uint32_t(rng_.below(2))
                                                    : (rng_.chance(5) ? 1 : 0);
    beat_.error = resp >= 2;
    dut_->m_axi_rvalid = 1;
    dut_->m_axi_rid = burst.id;
    dut_->m_axi_rresp = resp;
    dut_->m_axi_rlast = beat_.last;
    for (int word = 0; word < 8; ++word) dut_->m_axi_rdata[word] = memory_word(beat_.addr, word);
    if (last_beat_id_ >= 0 && uint32_t(last_beat_id_) != burst.id) {
      for (const Burst& other : bursts_) {
        if (other.id == uint32_t(last_beat_id_) && other.sent > 0) ++stats_.interleaved;
      }
    }
    last_beat_id_ = int(burst.id);
  }

  void step(bool reset) {
    if (reset) {
      clear_state();
    } else {
      new_requests();
    }
    drive_inputs(reset);
    drive_memory(reset);
    dut_->clk = 0;
    dut_->eval();

    // RREADY rises one cycle after the reset release
    if (reset) {
      check_.expect(dut_->m_axi_arvalid, 0, "arvalid in reset", cycle_);
      check_.expect(dut_->m_axi_rready, 0, "rready in reset", cycle_);
    } else if (in_reset_) {
      check_.expect(dut_->m_axi_rready, 0, "rready in the first cycle after reset", cycle_);
      check_cycle();
    } else {
      check_.expect(dut_->m_axi_rready, 1, "rready", cycle_);
      check_cycle();
    }
    in_reset_ = reset;

    dut_->clk = 1;
    dut_->eval();
    context_.timeInc(1);
  }

  void check_cycle() {
    // Address channel against the expected order of grants
    bool ar_fire = dut_->m_axi_arvalid && arready_;
    check_.expect(dut_->m_axi_arvalid, ar_full_, "arvalid", cycle_);
    if (dut_->m_axi_arvalid && !expected_ar_.empty()) {
      const Burst& want = expected_ar_.front();
      check_.expect(dut_->m_axi_arid, want.id, "arid", cycle_);
      check_.expect(dut_->m_axi_araddr, want.addr, "araddr", cycle_);
      check_.expect(dut_->m_axi_arlen, want.len, "arlen", cycle_);
      check_.expect(dut_->m_axi_arsize, 5, "arsize", cycle_);
      check_.expect(dut_->m_axi_arburst, 1, "arburst", cycle_);
      check_.expect(dut_->m_axi_arcache, 3, "arcache", cycle_);
      check_.expect(dut_->m_axi_arprot, 0, "arprot", cycle_);
    }
    if (ar_fire && !expected_ar_.empty()) {
      Burst burst = expected_ar_.front();
      expected_ar_.pop_front();
      burst.ready_cycle = cycle_ + run_.latency_min +
                          rng_.below(uint64_t(run_.latency_max - run_.latency_min + 1));
      bursts_.push_back(burst);
      ++stats_.ars;
    }

    // Arbitration model: less slack wins, ties alternate, mesh first per eye
    bool request[2] = {fill_[0].valid || mesh_[0].valid, fill_[1].valid || mesh_[1].valid};
    bool load = !ar_full_ || arready_;
    int winner = -1;
    bool tie = false;
    if (load && (request[0] || request[1])) {
      if (request[0] && request[1]) {
        if (slack_[0] == slack_[1]) {
          tie = true;
          winner = tie_favor_;
        } else {
          winner = slack_[1] < slack_[0] ? 1 : 0;
          ++stats_.slack_wins;
        }
      } else {
        winner = request[0] ? 0 : 1;
      }
    }
    for (int eye = 0; eye < 2; ++eye) {
      bool want_mesh = winner == eye && mesh_[eye].valid;
      bool want_fill = winner == eye && !mesh_[eye].valid && fill_[eye].valid;
      check_.expect((dut_->axi_mesh_req_ready >> eye) & 1, want_mesh,
                    eye ? "mesh_ready[1]" : "mesh_ready[0]", cycle_);
      check_.expect((dut_->axi_cache_fill_ready >> eye) & 1, want_fill,
                    eye ? "fill_ready[1]" : "fill_ready[0]", cycle_);
    }
    if (!load && (request[0] || request[1])) ++stats_.stalls;

    // Routing of the beat sent in the previous cycle
    check_beat_outputs();

    // State updates at the clock edge
    if (winner >= 0) {
      Burst burst;
      if (mesh_[winner].valid) {
        burst.id = kIdMesh | uint32_t(winner) << kIdEyeShift | mesh_[winner].index;
        burst.addr = mesh_[winner].addr;
        burst.len = mesh_[winner].len;
        tag_busy_[winner][mesh_[winner].index] = true;
        mesh_[winner].valid = false;
        ++stats_.meshes;
        if (fill_[winner].valid) ++stats_.mesh_over_fill;
      } else {
        burst.id = uint32_t(winner) << kIdEyeShift | fill_[winner].index;
        burst.addr = fill_[winner].addr;
        burst.len = 1;
        rid_busy_[winner][fill_[winner].index] = true;
        fill_[winner].valid = false;
        ++stats_.fills;
      }
      expected_ar_.push_back(burst);
      if (tie) {
        tie_favor_ = 1 - winner;
        ++stats_.ties;
      }
    }
    if (load) ar_full_ = winner >= 0;

    // Memory model bookkeeping for the beat of this cycle
    if (beat_.valid) {
      for (size_t index = 0; index < bursts_.size(); ++index) {
        if (bursts_[index].id != beat_.id) continue;
        ++bursts_[index].sent;
        if (beat_.last) bursts_.erase(bursts_.begin() + long(index));
        break;
      }
      ++stats_.beats;
      stats_.errors += beat_.error;
    }
    expected_beat_ = beat_;
  }

  void check_beat_outputs() {
    const ExpectedBeat& want = expected_beat_;
    bool is_mesh = want.id & kIdMesh;
    int eye = (want.id >> kIdEyeShift) & 1;
    for (int index = 0; index < 2; ++index) {
      bool fill_valid = (dut_->axi_cache_beat_valid >> index) & 1;
      bool mesh_valid = (dut_->axi_mesh_beat_valid >> index) & 1;
      check_.expect(fill_valid, want.valid && !is_mesh && eye == index, "fill beat valid", cycle_);
      check_.expect(mesh_valid, want.valid && is_mesh && eye == index, "mesh beat valid", cycle_);
    }
    if (!want.valid) return;
    const uint32_t* words;
    const FieldMap* map;
    if (!is_mesh) {
      words = dut_->axi_cache_beat.data();
      map = &fill_beat_map();
      check_.expect(map->get(words, eye, "rid"), want.id & (kReadIds - 1), "fill read ID", cycle_);
      check_.expect(map->get(words, eye, "beat"), want.last, "fill beat index", cycle_);
      check_.expect(map->get(words, eye, "error"), want.error, "fill error", cycle_);
      if (want.last) rid_busy_[eye][want.id & (kReadIds - 1)] = false;
    } else {
      words = dut_->axi_mesh_beat.data();
      map = &mesh_beat_map();
      check_.expect(map->get(words, eye, "tag"), want.id & 15u, "mesh tag", cycle_);
      check_.expect(map->get(words, eye, "last"), want.last, "mesh last", cycle_);
      check_.expect(map->get(words, eye, "error"), want.error, "mesh error", cycle_);
      if (want.last) tag_busy_[eye][want.id & 15u] = false;
    }
    const int data = eye * map->width() + map->lsb("data");
    for (int word = 0; word < 8; ++word) {
      check_.expect(get_bits(words, data + 32 * word, 32), memory_word(want.addr, word), "beat data",
                    cycle_);
    }
  }

  Run run_;
  Rng rng_;
  VerilatedContext context_;
  std::unique_ptr<Vvgm_axi_rd> dut_;
  Checker check_;
  Stats stats_;
  uint64_t cycle_ = 0;
  Request fill_[2], mesh_[2];
  bool rid_busy_[2][kReadIds] = {};
  bool tag_busy_[2][16] = {};
  uint32_t slack_[2] = {0, 0};
  std::vector<Burst> bursts_;
  std::deque<Burst> expected_ar_;
  ExpectedBeat beat_, expected_beat_;
  bool arready_ = false;
  bool in_reset_ = true;
  bool ar_full_ = false;
  int tie_favor_ = 0;
  int last_beat_id_ = -1;
};

// -----------------------------------------------------------------------------
// Flip reads behind demand reads
// -----------------------------------------------------------------------------
// Directed phases, each presenting flip-prefetch fills beside one kind of
// waiting demand read. The expected grants follow the specification's rule
// alone: a flip fill is granted only in a cycle in which no mesh request and
// no other fill request of either eye waits, and otherwise only the eye with
// less slack wins. The memory returns the beats of each burst in order after a
// short delay, so that every ID comes free again.
struct FlipPhase {
  const char* name;
  bool flip[2];         // eye presents a flip fill
  bool fill[2];         // eye presents a demand fill, present again once taken
  bool mesh[2];         // eye presents a mesh request, present again once taken
  uint32_t slack[2];
  int demand_percent;   // chance per cycle of a demand request being presented, 100 always
};

const FlipPhase kFlipPhases[] = {
    {"other eye's fill", {true, false}, {false, true}, {false, false}, {10, 900}, 100},
    {"own mesh", {true, false}, {false, false}, {true, false}, {10, 900}, 100},
    {"other eye's mesh", {true, false}, {false, false}, {false, true}, {10, 900}, 100},
    {"eye 0 fill, flip of eye 1 with less slack", {false, true}, {true, false}, {false, false}, {900, 10}, 100},
    {"both eyes' demand", {true, false}, {false, true}, {true, false}, {5, 5}, 100},
    {"no demand", {true, true}, {false, false}, {false, false}, {40, 20}, 0},
    {"no demand, equal slack", {true, true}, {false, false}, {false, false}, {30, 30}, 0},
    {"intermittent demand", {true, true}, {true, true}, {true, true}, {30, 50}, 30},
};

class FlipBench {
 public:
  FlipBench(uint64_t seed, int phase_cycles, int argc, char** argv)
      : rng_(seed), phase_cycles_(phase_cycles) {
    context_.commandArgs(argc, argv);
    dut_ = std::make_unique<Vvgm_axi_rd>(&context_);
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }

  bool run() {
    for (int cycle = 0; cycle < 4; ++cycle) tick(true);
    const size_t phases = sizeof(kFlipPhases) / sizeof(kFlipPhases[0]);
    for (size_t p = 0; p < phases; ++p) {
      phase_ = &kFlipPhases[p];
      held_ = 0;
      granted_ = 0;
      for (int cycle = 0; cycle < phase_cycles_; ++cycle) tick(false);
      // Demand stops, so the flips still waiting must go
      const FlipPhase* busy = phase_;
      FlipPhase drain = *busy;
      drain.fill[0] = drain.fill[1] = drain.mesh[0] = drain.mesh[1] = false;
      drain.flip[0] = drain.flip[1] = false;
      phase_ = &drain;
      for (int cycle = 0; cycle < 64; ++cycle) tick(false);
      bool flips_left = flip_[0].valid || flip_[1].valid;
      std::printf("tb_axi_rd: flip     %-42s %5ld cycles a flip waited behind demand, %4ld flips granted\n",
                  busy->name, held_, granted_);
      bool wants_hold = busy->demand_percent > 0;
      bool wants_grant = busy->flip[0] || busy->flip[1];
      if ((wants_hold && held_ == 0) || (wants_grant && granted_ == 0) || flips_left) {
        std::fprintf(stderr, "tb_axi_rd: flip phase '%s' did not %s\n", busy->name,
                     flips_left ? "grant its waiting flips once demand stopped" : "exercise its case");
        ++check_.errors;
      }
    }
    dut_->final();
    std::printf("tb_axi_rd: flip     %ld checks, %ld mismatches\n", check_.checks, check_.errors);
    return check_.errors == 0;
  }

 private:
  struct Slot {
    bool valid = false;
    uint32_t index = 0;
    uint64_t addr = 0;
  };

  struct Pending {
    uint32_t id;
    uint32_t beats;
    uint64_t due;
  };

  // Requests of this cycle. A request once presented stays until it is taken.
  void present() {
    const FlipPhase& p = *phase_;
    bool demand_now = p.demand_percent >= 100 || rng_.chance(p.demand_percent);
    for (int eye = 0; eye < 2; ++eye) {
      bool port_free = !fill_[eye].valid && !flip_[eye].valid;
      if (port_free && p.fill[eye] && demand_now) {
        open_fill(eye, fill_[eye]);
      } else if (port_free && p.flip[eye]) {
        open_fill(eye, flip_[eye]);
      }
      if (!mesh_[eye].valid && p.mesh[eye] && demand_now) {
        for (uint32_t k = 0; k < 16; ++k) {
          uint32_t tag = (next_tag_[eye] + k) % 16;
          if (tag_busy_[eye][tag]) continue;
          mesh_[eye].valid = true;
          mesh_[eye].index = tag;
          mesh_[eye].addr = 0x200000ull + 32ull * rng_.below(64);
          next_tag_[eye] = tag + 1;
          break;
        }
      }
    }
  }

  // The fill port of an eye carries one request, demand or flip
  void open_fill(int eye, Slot& slot) {
    for (uint32_t k = 0; k < kReadIds; ++k) {
      uint32_t rid = (next_rid_[eye] + k) % kReadIds;
      if (rid_busy_[eye][rid]) continue;
      slot.valid = true;
      slot.index = rid;
      slot.addr = (0x100000ull + rng_.below(1u << 20)) << 6;
      next_rid_[eye] = rid + 1;
      return;
    }
  }

  void tick(bool reset) {
    if (!reset) present();
    const Slot* fill_port[2];
    uint32_t words[3] = {0, 0, 0};
    uint32_t mesh_words[3] = {0, 0, 0};
    for (int eye = 0; eye < 2; ++eye) {
      fill_port[eye] = flip_[eye].valid ? &flip_[eye] : &fill_[eye];
      fill_req_map().set(words, eye, "flip", flip_[eye].valid ? 1 : 0);
      fill_req_map().set(words, eye, "rid", fill_port[eye]->index);
      fill_req_map().set(words, eye, "line_addr", fill_port[eye]->addr >> 6);
      mesh_req_map().set(mesh_words, eye, "tag", mesh_[eye].index);
      mesh_req_map().set(mesh_words, eye, "len", 0);
      mesh_req_map().set(mesh_words, eye, "addr", mesh_[eye].addr);
    }
    dut_->rst_n = reset ? 0 : 1;
    dut_->cache_axi_fill_valid = (fill_port[0]->valid ? 1 : 0) | (fill_port[1]->valid ? 2 : 0);
    dut_->mesh_axi_req_valid = (mesh_[0].valid ? 1 : 0) | (mesh_[1].valid ? 2 : 0);
    for (int word = 0; word < 3; ++word) dut_->cache_axi_fill[word] = words[word];
    for (int word = 0; word < 3; ++word) dut_->mesh_axi_req[word] = mesh_words[word];
    dut_->timing_axi_slack = phase_ ? (phase_->slack[0] | phase_->slack[1] << 16) : 0;

    // One address every other cycle, so that requests wait, and one beat per
    // cycle from the oldest burst that is due
    bool arready = !reset && (cycle_ % 2 == 0);
    dut_->m_axi_arready = arready;
    dut_->m_axi_rvalid = 0;
    if (!reset && !pending_.empty() && pending_.front().due <= cycle_) {
      Pending& burst = pending_.front();
      dut_->m_axi_rvalid = 1;
      dut_->m_axi_rid = burst.id;
      dut_->m_axi_rresp = 0;
      dut_->m_axi_rlast = burst.beats == 1;
      for (int word = 0; word < 8; ++word) dut_->m_axi_rdata[word] = 0;
    }
    dut_->clk = 0;
    dut_->eval();

    if (!reset) check_grants(arready);

    // Beat bookkeeping: the ID comes free with its last beat
    if (dut_->m_axi_rvalid) {
      Pending& burst = pending_.front();
      if (--burst.beats == 0) {
        int eye = (burst.id >> kIdEyeShift) & 1;
        if (burst.id & kIdMesh)
          tag_busy_[eye][burst.id & 15u] = false;
        else
          rid_busy_[eye][burst.id & (kReadIds - 1)] = false;
        pending_.pop_front();
      }
    }
    if (reset) {
      ar_full_ = false;
      tie_favor_ = 0;
    }

    dut_->clk = 1;
    dut_->eval();
    context_.timeInc(1);
    ++cycle_;
  }

  void check_grants(bool arready) {
    bool flip_wait[2], demand_wait[2];
    bool demand_any = false;
    for (int eye = 0; eye < 2; ++eye) {
      flip_wait[eye] = flip_[eye].valid;
      demand_wait[eye] = fill_[eye].valid || mesh_[eye].valid;
      demand_any = demand_any || demand_wait[eye];
    }
    bool load = !ar_full_ || arready;
    int fill_ready[2], mesh_ready[2];
    int grants = 0;
    for (int eye = 0; eye < 2; ++eye) {
      fill_ready[eye] = (dut_->axi_cache_fill_ready >> eye) & 1;
      mesh_ready[eye] = (dut_->axi_mesh_req_ready >> eye) & 1;
      grants += fill_ready[eye] + mesh_ready[eye];
    }

    // Which eye and which of its requests the rule grants
    bool any = demand_any || flip_wait[0] || flip_wait[1];
    int want_eye = -1;
    bool tie = false;
    if (load && any) {
      bool contend[2];
      for (int eye = 0; eye < 2; ++eye) contend[eye] = demand_any ? demand_wait[eye] : flip_wait[eye];
      if (contend[0] && contend[1]) {
        if (phase_->slack[0] == phase_->slack[1]) {
          tie = true;
          want_eye = tie_favor_;
        } else {
          want_eye = phase_->slack[1] < phase_->slack[0] ? 1 : 0;
        }
      } else {
        want_eye = contend[0] ? 0 : 1;
      }
    }
    check_.expect(grants, want_eye >= 0 ? 1 : 0, "flip case: grants in one cycle", cycle_);
    for (int eye = 0; eye < 2; ++eye) {
      bool want_mesh = want_eye == eye && mesh_[eye].valid;
      bool want_fill = want_eye == eye && !want_mesh;
      check_.expect(mesh_ready[eye], want_mesh, eye ? "flip case: mesh_ready[1]" : "flip case: mesh_ready[0]",
                    cycle_);
      check_.expect(fill_ready[eye], want_fill, eye ? "flip case: fill_ready[1]" : "flip case: fill_ready[0]",
                    cycle_);
      if (flip_wait[eye] && demand_any && load) ++held_;
    }

    // AR register model and the address that follows a grant
    check_.expect(dut_->m_axi_arvalid, ar_full_, "flip case: arvalid", cycle_);
    if (ar_full_ && arready && !expected_.empty()) {
      check_.expect(dut_->m_axi_arid, expected_.front().first, "flip case: arid", cycle_);
      check_.expect(dut_->m_axi_araddr, expected_.front().second, "flip case: araddr", cycle_);
      uint32_t id = expected_.front().first;
      pending_.push_back({id, (id & kIdMesh) ? 1u : 2u, cycle_ + 6});
      expected_.pop_front();
    }
    if (want_eye >= 0) {
      if (tie) tie_favor_ = 1 - want_eye;
      Slot* taken;
      uint32_t id;
      if (mesh_[want_eye].valid) {
        taken = &mesh_[want_eye];
        id = kIdMesh | uint32_t(want_eye) << kIdEyeShift | taken->index;
        tag_busy_[want_eye][taken->index] = true;
      } else {
        taken = flip_[want_eye].valid ? &flip_[want_eye] : &fill_[want_eye];
        id = uint32_t(want_eye) << kIdEyeShift | taken->index;
        rid_busy_[want_eye][taken->index] = true;
        if (taken == &flip_[want_eye]) ++granted_;
      }
      expected_.push_back({id, taken->addr});
      taken->valid = false;
    }
    if (load) ar_full_ = want_eye >= 0;
  }

  Rng rng_;
  int phase_cycles_;
  VerilatedContext context_;
  std::unique_ptr<Vvgm_axi_rd> dut_;
  Checker check_;
  const FlipPhase* phase_ = nullptr;
  uint64_t cycle_ = 0;
  long held_ = 0, granted_ = 0;
  Slot fill_[2], flip_[2], mesh_[2];
  bool rid_busy_[2][kReadIds] = {};
  bool tag_busy_[2][16] = {};
  uint32_t next_rid_[2] = {0, 0}, next_tag_[2] = {0, 0};
  std::deque<std::pair<uint32_t, uint64_t>> expected_;
  std::deque<Pending> pending_;
  bool ar_full_ = false;
  int tie_favor_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  const char* path = case_path(argc, argv, "dv/tests/cases/axi_rd_runs.txt");
  std::vector<Run> runs = read_runs(path);
  std::vector<std::pair<uint64_t, int>> flips;
  read_case_lines("tb_axi_rd", path, [&flips](const std::string& key, std::istringstream& words) {
    uint64_t seed = 0;
    int phase_cycles = 0;
    if (key == "run") return true;
    if (key != "flip" || !(words >> seed >> phase_cycles)) return false;
    flips.push_back({seed, phase_cycles});
    return true;
  });
  if (runs.empty() || flips.empty()) {
    std::fprintf(stderr, "tb_axi_rd: no runs in %s\n", path);
    return 1;
  }
  bool ok = true;
  for (const Run& run : runs) {
    Bench bench(run, argc, argv);
    ok = bench.run() && ok;
  }
  for (const auto& flip : flips) {
    FlipBench bench(flip.first, flip.second, argc, argv);
    ok = bench.run() && ok;
  }
  std::printf("tb_axi_rd: %s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
