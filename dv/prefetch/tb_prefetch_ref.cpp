// =============================================================================
// tb_prefetch_ref.cpp : prefetch engine against an independent probe reference
// =============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vvgm_cache_prefetch.h"
#include "tb_prefetch_ref.h"
#include "tb_prefetch_ref_model.h"
#include "tb_prefetch_ref_stimulus.h"
#include "verilated.h"

// -----------------------------------------------------------------------------
// Case file
// -----------------------------------------------------------------------------
static bool read_config(const char* path, Config& config) {
  std::ifstream file(path);
  if (!file) return false;
  std::map<std::string, std::string> values;
  std::string text;
  while (std::getline(file, text)) {
    const size_t hash = text.find('#');
    if (hash != std::string::npos) text.resize(hash);
    const size_t equal = text.find('=');
    if (equal == std::string::npos) continue;
    auto trim = [](std::string word) {
      const size_t first = word.find_first_not_of(" \t");
      const size_t last = word.find_last_not_of(" \t\r");
      return first == std::string::npos ? std::string() : word.substr(first, last - first + 1);
    };
    values[trim(text.substr(0, equal))] = trim(text.substr(equal + 1));
  }

  bool known = true;
  for (const auto& item : values) {
    const std::string& key = item.first;
    const std::string& value = item.second;
    const double number = std::atof(value.c_str());
    if (key == "name") config.name = value;
    else if (key == "mode") config.mode = value;
    else if (key == "seed") config.seed = std::strtoull(value.c_str(), nullptr, 0);
    else if (key == "frames") config.frames = int(number);
    else if (key == "v_active") config.v_active = int(number);
    else if (key == "blank_lines") config.blank_lines = int(number);
    else if (key == "h_active") config.h_active = int(number);
    else if (key == "segment_pixels") config.segment_pixels = int(number);
    else if (key == "src_width") config.src_width = int(number);
    else if (key == "src_height") config.src_height = int(number);
    else if (key == "first_line") config.first_line = int(number);
    else if (key == "angle_min") config.angle_min = number;
    else if (key == "angle_max") config.angle_max = number;
    else if (key == "drift") config.drift = number;
    else if (key == "chroma") config.chroma = number;
    else if (key == "widen_percent") config.widen_percent = int(number);
    else if (key == "lookahead") config.lookahead = int(number);
    else if (key == "line_cycles") config.line_cycles = int(number);
    else if (key == "job_lead") config.job_lead = int(number);
    else if (key == "probe_ready") config.probe_ready = int(number);
    else if (key == "probe_wait") config.probe_wait = int(number);
    else if (key == "probe_wait_max") config.probe_wait_max = int(number);
    else if (key == "trace_valid") config.trace_valid = int(number);
    else if (key == "pair_gap") config.pair_gap = int(number);
    else if (key == "flip_percent") config.flip_percent = int(number);
    else if (key == "flip_drop") config.flip_drop = int(number);
    else if (key == "flip_repose") config.flip_repose = int(number);
    else if (key == "flip_replace") config.flip_replace = int(number);
    else if (key == "flip_overlap") config.flip_overlap = int(number);
    else if (key == "flip_angle") config.flip_angle = number;
    else if (key == "flip_shift") config.flip_shift = number;
    else if (key == "resets") config.resets = int(number);
    else if (key == "restart_percent") config.restart_percent = int(number);
    else if (key == "shape_percent") config.shape_percent = int(number);
    else if (key == "chan_drop") config.chan_drop = int(number);
    else if (key == "trace_behind") config.trace_behind = int(number);
    else if (key == "on_time") config.on_time = int(number);
    else if (key == "port_limited") config.port_limited = int(number);
    else if (key == "late_slack") config.late_slack = int(number);
    else if (key == "turn_run") config.turn_run = int(number);
    else if (key == "flip_window") config.flip_window = int(number);
    else if (key == "drain_cycles") config.drain_cycles = int(number);
    else {
      std::fprintf(stderr, "case: unknown key %s\n", key.c_str());
      known = false;
    }
  }
  return known && !config.name.empty();
}

// -----------------------------------------------------------------------------
// Port drive
// -----------------------------------------------------------------------------
static void put_trace(Vvgm_cache_prefetch& top, const TraceSegment& seg) {
  auto& words = top.coord_cache_trace;
  const FieldMap& map = trace_map();
  map.set(words, "frame_tag", seg.frame_tag);
  map.set(words, "flip", seg.flip);
  map.set(words, "restart", seg.restart);
  map.set(words, "line", seg.line);
  map.set(words, "segment", seg.segment);
  map.set(words, "last_segment", seg.last);
  map.set(words, "chan_valid", seg.chan_valid);
  for (int k = 0; k < kChannels; ++k) {
    range_map().set(words, k, "lo_tx", seg.range[k].lo_x);
    range_map().set(words, k, "lo_ty", seg.range[k].lo_y);
    range_map().set(words, k, "hi_tx", seg.range[k].hi_x);
    range_map().set(words, k, "hi_ty", seg.range[k].hi_y);
  }
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s case.txt [+verilator+...]\n", argv[0]);
    return 2;
  }
  Config config;
  if (!read_config(argv[1], config)) {
    std::fprintf(stderr, "FAIL cannot read case %s\n", argv[1]);
    return 1;
  }
  std::printf("case %s seed %llu mode %s\n", config.name.c_str(),
              (unsigned long long)config.seed, config.mode.c_str());

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vvgm_cache_prefetch>(context.get());
  Rng rng(config.seed);
  ProbeReference reference(config);
  Stimulus stimulus(config, rng);

  // mid-traffic resets at random cycles of the run
  const uint64_t run_cycles =
      uint64_t(config.frames) * (config.v_active + config.blank_lines) * config.line_cycles;
  std::vector<uint64_t> reset_at;
  for (int index = 0; index < config.resets; ++index) {
    reset_at.push_back(config.line_cycles * 4 + rng.below(run_cycles));
  }
  std::sort(reset_at.begin(), reset_at.end());

  // power-on reset
  top->clk = 0;
  top->rst_n = 0;
  top->coord_cache_trace_valid = 0;
  top->timing_flip_valid = 0;
  top->timing_flip_band = 0;
  top->data_prefetch_pair_valid = 0;
  top->data_prefetch_pair_tag = 0;
  top->tag_prefetch_probe_ready = 0;
  top->eval();
  for (int index = 0; index < 4; ++index) {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }
  top->rst_n = 1;
  top->eval();

  // PREFETCH_REF_DEBUG=cycle prints every port for 400 cycles from that cycle
  const char* debug_text = std::getenv("PREFETCH_REF_DEBUG");
  const uint64_t debug_from = debug_text ? std::strtoull(debug_text, nullptr, 0) : 0;
  uint64_t cycle = 0;
  uint64_t reset_end = 0;
  size_t next_reset = 0;
  bool held_probe = false;
  int port_wait = 0;
  std::vector<uint32_t> held_words;
  bool draining = false;
  uint64_t drain_end = 0;
  const uint64_t cycle_limit = run_cycles * 3 + 200000;
  const int probe_word_count = int(sizeof(top->prefetch_tag_probe) / sizeof(uint32_t));

  while (true) {
    // reset window
    bool in_reset = false;
    if (next_reset < reset_at.size() && cycle >= reset_at[next_reset] && !draining) {
      reset_end = cycle + 2 + rng.below(8);
      ++next_reset;
    }
    if (cycle < reset_end) in_reset = true;

    if (in_reset) {
      top->rst_n = 0;
      top->coord_cache_trace_valid = rng.chance(50);
      top->timing_flip_valid = 0;
      top->data_prefetch_pair_valid = 0;
      top->tag_prefetch_probe_ready = rng.chance(50);
      top->clk = 0;
      top->eval();
      if (top->cache_coord_trace_ready) reference.count_reset_port_error(cycle, "trace ready");
      if (top->prefetch_tag_probe_valid) reference.count_reset_port_error(cycle, "probe valid");
      top->clk = 1;
      top->eval();
      ++cycle;
      if (cycle == reset_end) {
        reference.reset();
        stimulus.restart_run(cycle);
        stimulus.offer_after_reset();
        held_probe = false;
        port_wait = 0;
      }
      continue;
    }
    top->rst_n = 1;

    // inputs of this cycle
    if (!draining) stimulus.drive(cycle);
    const bool trace_valid = !draining && stimulus.trace_valid();
    top->coord_cache_trace_valid = trace_valid;
    if (trace_valid) put_trace(*top, stimulus.trace());
    top->timing_flip_valid = stimulus.flip_valid();
    top->timing_flip_band = stimulus.flip_band();
    const PairTag pair = draining ? PairTag() : stimulus.pair();
    top->data_prefetch_pair_valid = pair.valid;
    uint32_t pair_word = 0;
    if (pair.valid) {
      pair_map().set(pair_word, "line", pair.line);
      pair_map().set(pair_word, "x", stimulus.pair_x());
      pair_map().set(pair_word, "epoch", 5);
      pair_map().set(pair_word, "frame_tag", pair.frame_tag);
      pair_map().set(pair_word, "last_in_line", pair.last);
    }
    top->data_prefetch_pair_tag = pair_word;
    // A taken probe that lacks a read ID, fill slot or probe-write-queue
    // entry holds the probe port for a burst of cycles
    const bool port_free = port_wait == 0;
    if (port_wait > 0) --port_wait;
    const bool probe_ready = draining || (port_free && rng.chance(config.probe_ready));
    top->tag_prefetch_probe_ready = probe_ready;
    top->clk = 0;
    top->eval();

    // sample at the rising edge
    const bool trace_fire = trace_valid && top->cache_coord_trace_ready;
    const bool probe_valid = top->prefetch_tag_probe_valid;
    std::vector<uint32_t> probe_words;
    for (int word = 0; word < probe_word_count; ++word) {
      probe_words.push_back(top->prefetch_tag_probe[word]);
    }
    if (held_probe) {
      if (!probe_valid) reference.count_handshake_error(cycle, "valid withdrawn before ready");
      else if (probe_words != held_words)
        reference.count_handshake_error(cycle, "payload changed before ready");
    }
    held_probe = probe_valid && !probe_ready;
    if (probe_valid && probe_ready && !draining && config.probe_wait_max > 0 &&
        rng.chance(config.probe_wait)) {
      port_wait = 1 + int(rng.below(config.probe_wait_max));
    }
    held_words = probe_words;
    const Probe probe = decode_probe(probe_words, probe_word_count);

    TraceSegment accepted;
    if (trace_fire) accepted = stimulus.trace();
    if (debug_from && cycle >= debug_from && cycle < debug_from + 400) {
      std::printf("dbg %llu flip %d band %d trace %d seg %d/%d/%d r%d probe %d/%d pin %d tiles %zu "
                  "pair %d %d unpin %d\n",
                  (unsigned long long)cycle, int(top->timing_flip_valid), int(top->timing_flip_band),
                  int(trace_fire), accepted.flip, accepted.line, accepted.segment, accepted.restart,
                  int(probe_valid), int(probe_ready), int(probe.pin), probe.tiles.size(),
                  int(pair.valid), pair.line, int(top->prefetch_tag_unpin));
    }
    reference.edge(cycle, top->timing_flip_valid, top->timing_flip_band, pair,
                   trace_fire ? &accepted : nullptr, probe_valid, probe_ready, probe,
                   top->prefetch_tag_unpin);
    if (trace_fire) stimulus.trace_accepted();

    top->clk = 1;
    top->eval();
    ++cycle;

    if (!draining && stimulus.finished()) {
      draining = true;
      drain_end = cycle + config.drain_cycles;
    }
    if (draining && cycle >= drain_end) break;

    // A scoreboard out of step reports little more after this many
    if (reference.errors().total() > 2000) {
      std::printf("FAIL %s: over 2000 differences by cycle %llu, run stopped\n",
                  config.name.c_str(), (unsigned long long)cycle);
      break;
    }
    if (cycle > cycle_limit || context->gotFinish()) {
      std::printf("FAIL run did not finish within %llu cycles\n", (unsigned long long)cycle_limit);
      return 1;
    }
  }
  reference.finish();
  top->final();

  // results
  const auto& counts = reference.counts();
  const auto& errors = reference.errors();
  std::printf("lines %ld flip_lines %ld segments %ld skipped %ld neighbour %ld cycles %llu "
              "resets %d\n",
              counts.lines, counts.flip_lines, counts.segments, counts.skipped, counts.neighbour,
              (unsigned long long)cycle, config.resets);
  std::printf("probes %ld tiles %ld flip_probes %ld expected %ld cut %ld most_after_fall %ld "
              "unpins %ld engine_count %llu\n",
              counts.probes, counts.tiles, counts.flip_probes, counts.expected, counts.cut,
              counts.most_after_fall, counts.unpins,
              (unsigned long long)top->prefetch_cache_probe_count);
  std::printf("line_repeats lookahead %ld flip %ld previous_line_tiles lookahead %ld flip %ld\n",
              counts.line_repeats[0], counts.line_repeats[1], counts.previous_line[0],
              counts.previous_line[1]);
  std::printf("flips armed %ld new_pose %ld replaced %ld issued %ld line_turns %ld "
              "flip_lines_dropped %ld\n",
              stimulus.flips_armed, stimulus.flips_reposed, stimulus.flips_replaced,
              stimulus.flips_issued, stimulus.both_waiting, stimulus.flip_lines_dropped);
  std::printf("lines_not_traced %ld\n", stimulus.lines_passed);
  std::printf("turns both_waiting %ld longest_run lookahead %ld flip %ld packing probes %ld bound "
              "%ld lookahead_walks %ld to %ld\n",
              counts.both_waiting, counts.longest_run[0], counts.longest_run[1],
              counts.packed_probes, counts.packing_bound, counts.walk_fewest, counts.walk_most);
  std::printf("segments_on_time %ld segments_late %ld late_by_port %ld late_behind_flip %ld "
              "idle_with_work %ld ready_unused %ld longest_idle %ld\n",
              counts.on_time, counts.late, counts.late_by_port, counts.late_behind_flip,
              counts.idle_with_work, counts.ready_unused, counts.longest_idle);
  std::printf("errors duplicate %ld previous_range %ld neighbour_tile %ld outside %ld order %ld "
              "flags %ld missing %ld flip_after_fall %ld unpin_missing %ld unpin_extra %ld "
              "handshake %ld reset_port %ld late %ld window %ld turns %ld packing %ld mixed %ld\n",
              errors.duplicate, errors.previous_range, errors.neighbour_tile, errors.outside,
              errors.order, errors.flags, errors.missing, errors.flip_after_fall,
              errors.unpin_missing, errors.unpin_extra, errors.handshake, errors.reset_port,
              errors.late, errors.window, errors.turns, errors.packing, errors.mixed);
  if (counts.lines == 0 || counts.probes == 0) {
    std::printf("FAIL %s: nothing was checked\n", config.name.c_str());
    return 1;
  }
  // Lines the trace never offered were not probed ahead either
  const long passed_errors = config.on_time ? stimulus.lines_passed : 0;
  if (errors.total() + passed_errors != 0) {
    std::printf("FAIL %s: %ld differences\n", config.name.c_str(),
                errors.total() + passed_errors);
    return 1;
  }
  std::printf("PASS %s\n", config.name.c_str());
  return 0;
}
