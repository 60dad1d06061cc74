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
  uint32_t index = 0;     // MSHR or mesh tag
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
      for (auto& busy : mshr_busy_[eye]) busy = false;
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
        uint32_t mshr = uint32_t(rng_.below(64));
        if (!mshr_busy_[eye][mshr]) {
          fill_[eye].valid = true;
          fill_[eye].index = mshr;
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
      fill_req_map().set(fill_words, eye, "mshr", fill_[eye].index);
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

    if (reset) {
      check_.expect(dut_->m_axi_arvalid, 0, "arvalid in reset", cycle_);
      check_.expect(dut_->m_axi_rready, 0, "rready in reset", cycle_);
    } else {
      check_cycle();
    }

    dut_->clk = 1;
    dut_->eval();
    context_.timeInc(1);
  }

  void check_cycle() {
    check_.expect(dut_->m_axi_rready, 1, "rready", cycle_);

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
        burst.id = 0x80u | uint32_t(winner) << 6 | mesh_[winner].index;
        burst.addr = mesh_[winner].addr;
        burst.len = mesh_[winner].len;
        tag_busy_[winner][mesh_[winner].index] = true;
        mesh_[winner].valid = false;
        ++stats_.meshes;
        if (fill_[winner].valid) ++stats_.mesh_over_fill;
      } else {
        burst.id = uint32_t(winner) << 6 | fill_[winner].index;
        burst.addr = fill_[winner].addr;
        burst.len = 1;
        mshr_busy_[winner][fill_[winner].index] = true;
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
    bool is_mesh = want.id & 0x80u;
    int eye = (want.id >> 6) & 1;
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
      check_.expect(map->get(words, eye, "mshr"), want.id & 63u, "fill mshr", cycle_);
      check_.expect(map->get(words, eye, "beat"), want.last, "fill beat index", cycle_);
      check_.expect(map->get(words, eye, "error"), want.error, "fill error", cycle_);
      if (want.last) mshr_busy_[eye][want.id & 63u] = false;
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
  bool mshr_busy_[2][64] = {};
  bool tag_busy_[2][16] = {};
  uint32_t slack_[2] = {0, 0};
  std::vector<Burst> bursts_;
  std::deque<Burst> expected_ar_;
  ExpectedBeat beat_, expected_beat_;
  bool arready_ = false;
  bool ar_full_ = false;
  int tie_favor_ = 0;
  int last_beat_id_ = -1;
};

}  // namespace

int main(int argc, char** argv) {
  const char* path = case_path(argc, argv, "dv/tests/cases/axi_rd_runs.txt");
  std::vector<Run> runs = read_runs(path);
  if (runs.empty()) {
    std::fprintf(stderr, "tb_axi_rd: no runs in %s\n", path);
    return 1;
  }
  bool ok = true;
  for (const Run& run : runs) {
    Bench bench(run, argc, argv);
    ok = bench.run() && ok;
  }
  std::printf("tb_axi_rd: %s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
