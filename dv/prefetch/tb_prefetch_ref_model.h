// =============================================================================
// tb_prefetch_ref_model.h : expected probe stream of the prefetch engine
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "tb_prefetch_ref.h"

// -----------------------------------------------------------------------------
// Probe reference and scoreboard
// -----------------------------------------------------------------------------
class ProbeReference {
 public:
  struct Counts {
    long lines              = 0;
    long flip_lines         = 0;
    long segments           = 0;
    long skipped            = 0;
    long neighbour          = 0;
    long probes             = 0;
    long flip_probes        = 0;
    long tiles              = 0;
    long expected           = 0;
    long cut                = 0;
    long unpins             = 0;
    long late               = 0;
    long late_by_port       = 0;
    long on_time            = 0;
    long idle_with_work     = 0;
    long longest_idle       = 0;
    long ready_unused       = 0;
    long late_behind_flip   = 0;
    long both_waiting       = 0;
    long longest_run[2]     = {0, 0};  // lookahead, flip
    long packed_probes      = 0;
    long packing_bound      = 0;
    long walk_fewest        = 0;
    long walk_most          = 0;
    long most_after_fall    = 0;
    long line_repeats[2]    = {0, 0};  // lookahead, flip
    long previous_line[2]   = {0, 0};
  };

  struct Errors {
    long duplicate          = 0;
    long previous_range     = 0;
    long neighbour_tile     = 0;
    long outside            = 0;
    long order              = 0;
    long flags              = 0;
    long missing            = 0;
    long flip_after_fall    = 0;
    long unpin_missing      = 0;
    long unpin_extra        = 0;
    long handshake          = 0;
    long reset_port         = 0;
    long late               = 0;
    long window             = 0;
    long turns              = 0;
    long packing            = 0;
    long mixed              = 0;

    long total() const {
      return duplicate + previous_range + neighbour_tile + outside + order + flags + missing +
             flip_after_fall + unpin_missing + unpin_extra + handshake + reset_port + late + window +
             turns + packing + mixed;
    }
  };

  explicit ProbeReference(const Config& config) : config_(config) { reset(); }

  void reset() {
    for (Store& store : stores_) store = Store();
    pending_.clear();
    last_pair_ = PairTag();
    last_accepted_ = Accepted();
    watching_ = false;
    unpin_next_ = false;
    flip_valid_ = false;
    flip_band_ = 0;
    flip_fallen_ = false;
    flip_after_fall_ = 0;
    idle_run_ = 0;
    turn_run_[0] = turn_run_[1] = 0;
    ideal_.clear();
    ideal_done_.clear();
    reach_.clear();
  }

  // One rising edge, with every input and output as sampled at it
  void edge(uint64_t cycle, bool flip_valid, int flip_band, const PairTag& pair,
            const TraceSegment* accepted, bool probe_valid, bool probe_ready, const Probe& probe_taken,
            bool unpin) {
    const bool fall = flip_valid_ && !flip_valid;
    const bool rise = !flip_valid_ && flip_valid;
    const int fallen_band = flip_band_;

    check_unpin(cycle, unpin);

    // pin release events
    if (watching_ && pair.valid) {
      const int first = kBandLines * watch_band_;
      if ((pair.line == first && pair.last) ||
          (pair.line > first && pair.line < first + kBandLines)) {
        unpin_next_ = true;
        watching_ = false;
      }
    }
    if (fall) {
      if (watching_) unpin_next_ = true;
      watching_ = true;
      watch_band_ = fallen_band;
      flip_fallen_ = true;
      flip_after_fall_ = 0;
      for (Expected& entry : pending_) {
        if (entry.flip && !entry.cut) {
          entry.cut = true;
          entry.cut_at = counts_.flip_probes;
        }
      }
    }
    if (rise) flip_fallen_ = false;
    flip_valid_ = flip_valid;
    flip_band_ = flip_band;

    if (pair.valid && (!last_pair_.valid || pair.line != last_pair_.line ||
                       pair.frame_tag != last_pair_.frame_tag)) {
      reach_[line_key(pair.frame_tag, pair.line)] = cycle;
    }
    serve_ideal(cycle, probe_ready && !(probe_valid && probe_taken.pin));

    if (accepted) accept(cycle, *accepted);

    if (probe_valid && probe_ready) probe(cycle, probe_taken);
    retire();
    measure_idle(probe_valid, probe_ready);

    if (pair.valid) last_pair_ = pair;
  }

  // Whatever is still owed at the end was never probed
  void finish() {
    for (const Expected& entry : pending_) {
      if (entry.cut || entry.remaining.empty()) continue;
      errors_.missing += long(entry.remaining.size());
      report_missing(entry);
    }
  }

  void count_reset_port_error(uint64_t cycle, const char* what) {
    ++errors_.reset_port;
    note("reset", "cycle %llu: %s during reset\n", (unsigned long long)cycle, what);
  }

  void count_handshake_error(uint64_t cycle, const char* what) {
    ++errors_.handshake;
    note("handshake", "cycle %llu: probe port %s\n", (unsigned long long)cycle, what);
  }

  const Counts& counts() const { return counts_; }
  const Errors& errors() const { return errors_; }

 private:
  struct Store {
    struct Entry {
      bool valid = false;
      int  chan_valid = 0;
      Rect range[kChannels];
    };
    std::vector<Entry> entry = std::vector<Entry>(kStoreEntries);
    int  previous_last = -1;  // -1 until the store's first line after reset ends
    bool open = false;
    int  open_frame = 0;
    int  open_line = 0;
    int  open_last = -1;
    bool open_restart = false;
    long line_serial = 0;
    TileSet line_tiles;
    TileSet previous_line_tiles;
    TileSet line_probed;
  };

  struct Accepted {
    bool    valid = false;
    bool    flip = false;
    bool    skipped = false;
    int     frame_tag = 0;
    int     line = 0;
    int     segment = 0;
    TileSet chosen;
  };

  struct Expected {
    uint64_t accept = 0;
    bool     flip = false;
    bool     cut = false;
    long     cut_at = -1;  // flip probes taken when the flip fell, -1 if accepted unarmed
    int      frame_tag = 0;
    int      line = 0;
    int      segment = 0;
    long     probes = 0;
    long     bound = 0;  // windows the channel walks can need at most
    TileSet  fresh;
    TileSet  previous;
    TileSet  neighbour;
    TileSet  remaining;
    TileSet  probed;
    int      store = 0;
    long     line_serial = 0;
    long     serial = 0;
  };

  struct IdealWork {
    long serial = 0;
    long windows = 0;
  };

  // The first few differences of each kind are printed
  template <typename... Args>
  void note(const char* kind, const char* format, Args... args) {
    if (notes_[kind]++ < note_limit_) std::fprintf(stdout, format, args...);
  }

  void accept(uint64_t cycle, const TraceSegment& seg) {
    Store& store = stores_[seg.flip ? 1 : 0];
    ++counts_.segments;

    // line bookkeeping of the store
    const bool new_line = !store.open || seg.segment == 0 || seg.line != store.open_line ||
                          seg.frame_tag != store.open_frame;
    if (new_line) {
      ++store.line_serial;
      store.previous_line_tiles.swap(store.line_tiles);
      store.line_tiles.clear();
      store.line_probed.clear();
      if (store.open) store.previous_last = store.open_last;
      store.open = true;
      store.open_frame = seg.frame_tag;
      store.open_line = seg.line;
      store.open_restart = false;
    }
    store.open_restart = store.open_restart || seg.restart;
    store.open_last = seg.segment;
    const bool void_previous = store.open_restart || store.previous_last < 0 ||
                               seg.segment > store.previous_last;

    // new and previous tiles
    Expected entry;
    entry.accept = cycle;
    entry.flip = seg.flip;
    entry.frame_tag = seg.frame_tag;
    entry.line = seg.line;
    entry.segment = seg.segment;
    entry.store = seg.flip ? 1 : 0;
    entry.line_serial = store.line_serial;
    for (int k = 0; k < kChannels; ++k) {
      if ((seg.chan_valid >> k) & 1) add_rect(entry.fresh, seg.range[k]);
    }
    store.line_tiles.insert(entry.fresh.begin(), entry.fresh.end());
    Store::Entry& stored = store.entry[seg.segment];
    if (!void_previous && stored.valid) {
      for (int k = 0; k < kChannels; ++k) {
        if ((stored.chan_valid >> k) & 1) add_rect(entry.previous, stored.range[k]);
      }
    }
    const TileSet chosen = minus(entry.fresh, entry.previous);
    for (int k = 0; k < kChannels; ++k) {
      if (!((seg.chan_valid >> k) & 1)) continue;
      const bool own_previous = !void_previous && stored.valid && ((stored.chan_valid >> k) & 1);
      entry.bound += added_windows(seg.range[k], own_previous ? &stored.range[k] : nullptr);
    }

    // skip, neighbour rule and store update
    bool skipped = false;
    if (!seg.flip && line_reached(last_pair_, seg.frame_tag, seg.line)) {
      skipped = true;
      ++counts_.skipped;
      if (void_previous) stored.valid = false;
    } else {
      entry.remaining = chosen;
      const bool neighbour = !seg.flip && last_accepted_.valid && !last_accepted_.flip &&
                             !last_accepted_.skipped &&
                             last_accepted_.frame_tag == seg.frame_tag &&
                             last_accepted_.line == seg.line &&
                             last_accepted_.segment + 1 == seg.segment;
      if (neighbour) {
        ++counts_.neighbour;
        for (uint32_t key : last_accepted_.chosen) {
          if (entry.remaining.erase(key)) entry.neighbour.insert(key);
        }
      }
      stored.valid = true;
      stored.chan_valid = seg.chan_valid;
      for (int k = 0; k < kChannels; ++k) stored.range[k] = seg.range[k];
    }

    // flip segments are probed only while armed
    if (seg.flip && !flip_valid_) entry.cut = true;

    entry.serial = ++serial_;
    if (!seg.flip && !entry.remaining.empty()) {
      long fewest = 0, most = 0;
      walk_windows(seg, entry.remaining, fewest, most);
      counts_.walk_fewest += fewest;
      counts_.walk_most += most;
      ideal_.push_back({entry.serial, most});
    }

    counts_.expected += long(entry.remaining.size());
    if (!entry.remaining.empty()) counts_.packing_bound += entry.bound;
    last_accepted_.valid = true;
    last_accepted_.flip = seg.flip;
    last_accepted_.skipped = skipped;
    last_accepted_.frame_tag = seg.frame_tag;
    last_accepted_.line = seg.line;
    last_accepted_.segment = seg.segment;
    last_accepted_.chosen = chosen;

    if (seg.last) {
      store.previous_last = seg.segment;
      store.open = false;
      if (seg.flip) ++counts_.flip_lines;
      else ++counts_.lines;
    }
    pending_.push_back(std::move(entry));
  }

  // One probe is one aligned 2x2-tile window of one segment, so its tiles
  // lie in distinct banks
  void probe(uint64_t cycle, const Probe& taken) {
    const bool next_buffer = taken.next_buffer;
    const bool pin = taken.pin;
    ++counts_.probes;
    counts_.tiles += long(taken.tiles.size());
    if (pin) {
      ++counts_.flip_probes;
      last_flip_probe_ = cycle;
    }
    if (taken.tiles.empty()) {
      ++errors_.window;
      note("window", "cycle %llu: probe names no tile\n", (unsigned long long)cycle);
    }
    if (taken.extra_bits) {
      ++errors_.window;
      note("window", "cycle %llu: probe has %d set bits above the one-window layout\n",
           (unsigned long long)cycle, taken.extra_bits);
    }
    int block_x = -1, block_y = -1;
    for (const Probe::Tile& tile : taken.tiles) {
      const bool bank_ok = tile.bank == ((tile.ty & 1) << 1 | (tile.tx & 1));
      const bool block_ok = block_x < 0 || (block_x == tile.tx >> 1 && block_y == tile.ty >> 1);
      block_x = tile.tx >> 1, block_y = tile.ty >> 1;
      if (!bank_ok || !block_ok) {
        ++errors_.window;
        note("window", "cycle %llu: probe tile (%d,%d) in bank %d is not in one aligned "
             "2x2-tile window\n",
             (unsigned long long)cycle, tile.tx, tile.ty, tile.bank);
      }
    }

    if (pin && flip_fallen_ && !flip_valid_) {
      ++flip_after_fall_;
      counts_.most_after_fall = std::max<long>(counts_.most_after_fall, flip_after_fall_);
      if (flip_after_fall_ > 2) {
        ++errors_.flip_after_fall;
        note("fall", "cycle %llu: flip probe is number %d after the flip signals fell\n",
             (unsigned long long)cycle, flip_after_fall_);
      }
    }

    check_turns(cycle, pin ? 1 : 0);

    TileSet in_probe;
    Expected* owner = nullptr;
    bool mixed = false;
    for (const Probe::Tile& tile : taken.tiles) {
      const uint32_t key = tile_key(tile.tx, tile.ty);
      if (!in_probe.insert(key).second) {
        ++errors_.duplicate;
        note("unexpected", "cycle %llu: tile (%d,%d) twice in one probe\n",
             (unsigned long long)cycle, tile.tx, tile.ty);
        continue;
      }
      Expected* entry = probe_tile(cycle, key, next_buffer, pin);
      if (!entry) continue;
      if (owner && entry != owner) mixed = true;
      if (!owner) owner = entry;
    }
    if (mixed) {
      ++errors_.mixed;
      note("mixed", "cycle %llu: probe names tiles of more than one segment\n",
           (unsigned long long)cycle);
    }
    if (owner) {
      ++counts_.packed_probes;
      if (++owner->probes == owner->bound + 1) {
        ++errors_.packing;
        note("packing", "cycle %llu: %s line %d segment %d takes more than %ld probes\n",
             (unsigned long long)cycle, owner->flip ? "flip" : "lookahead", owner->line,
             owner->segment, owner->bound);
      }
    }
  }

  // The port does not show whether the other trace has a probe ready, so
  // it counts as waiting only between two probes of one segment, when its
  // walker holds the rest of that segment. The gap between segments is
  // never counted, and turn_run allows for the walker's step from one window
  // or channel to the next, so the check errs towards passing.
  void check_turns(uint64_t cycle, int source) {
    bool other_waits = false;
    for (const Expected& entry : pending_) {
      if (int(entry.flip) == source || entry.cut || entry.remaining.empty()) continue;
      other_waits = !entry.probed.empty();
      break;
    }
    turn_run_[1 - source] = 0;
    if (!other_waits) {
      turn_run_[source] = 0;
      return;
    }
    ++counts_.both_waiting;
    ++turn_run_[source];
    counts_.longest_run[source] = std::max(counts_.longest_run[source], turn_run_[source]);
    if (turn_run_[source] == config_.turn_run + 1) {
      ++errors_.turns;
      note("turns", "cycle %llu: %d %s probes in a row while the %s trace is within a segment\n",
           (unsigned long long)cycle, config_.turn_run + 1, source ? "flip" : "lookahead",
           source ? "lookahead" : "flip");
    }
  }

  static uint32_t line_key(int frame_tag, int line) {
    return uint32_t(frame_tag) << 12 | uint32_t(line);
  }

  // Probes a segment takes when each channel walks, window by window, the
  // tiles of its range that no earlier channel walked, fewest and most over
  // every order of the channels
  static void walk_windows(const TraceSegment& seg, const TileSet& tiles, long& fewest,
                           long& most) {
    int order[kChannels] = {0, 1, 2};
    fewest = -1;
    most = 0;
    do {
      TileSet walked;
      std::set<uint32_t> windows;
      long count = 0;
      for (int k : order) {
        if (!((seg.chan_valid >> k) & 1)) continue;
        const Rect& range = seg.range[k];
        windows.clear();
        for (uint32_t key : tiles) {
          const int tx = key_tx(key);
          const int ty = key_ty(key);
          if (tx < range.lo_x || tx > range.hi_x || ty < range.lo_y || ty > range.hi_y) continue;
          if (!walked.insert(key).second) continue;
          windows.insert(tile_key(tx >> 1, ty >> 1));
        }
        count += long(windows.size());
      }
      if (fewest < 0 || count < fewest) fewest = count;
      most = std::max(most, count);
    } while (std::next_permutation(order, order + kChannels));
  }

  // An ideal engine takes one window of the oldest lookahead segment in every
  // cycle in which the port is free and takes no flip probe, with the fewest
  // windows that the channel walks allow
  void serve_ideal(uint64_t cycle, bool port_free) {
    if (!port_free || ideal_.empty()) return;
    if (--ideal_.front().windows > 0) return;
    ideal_done_[ideal_.front().serial] = cycle;
    ideal_.pop_front();
  }

  // A late segment is the port's doing when the ideal engine had not finished
  // it either late_slack cycles before the data stage reached its line
  bool late_by_port(uint64_t cycle, const Expected& entry) {
    const auto done = ideal_done_.find(entry.serial);
    if (done == ideal_done_.end()) return true;
    const uint64_t finished = done->second;
    const auto reached = reach_.find(line_key(entry.frame_tag, entry.line));
    const uint64_t reach = reached != reach_.end() && reached->second > entry.accept
                               ? reached->second
                               : cycle;
    return finished + uint64_t(config_.late_slack) >= reach;
  }

  // Aligned windows covering a channel's new range minus its own previous
  // range, cut into the rows above and below and the columns left and right
  static long windows_of(int lo_x, int lo_y, int hi_x, int hi_y) {
    if (lo_x > hi_x || lo_y > hi_y) return 0;
    return long((hi_x >> 1) - (lo_x >> 1) + 1) * long((hi_y >> 1) - (lo_y >> 1) + 1);
  }

  static long added_windows(const Rect& now, const Rect* before) {
    if (!before) return windows_of(now.lo_x, now.lo_y, now.hi_x, now.hi_y);
    long count = 0;
    if (now.lo_y < before->lo_y) {
      count += windows_of(now.lo_x, now.lo_y, now.hi_x, std::min(now.hi_y, before->lo_y - 1));
    }
    if (now.hi_y > before->hi_y) {
      count += windows_of(now.lo_x, std::max(now.lo_y, before->hi_y + 1), now.hi_x, now.hi_y);
    }
    const int shared_lo = std::max(now.lo_y, before->lo_y);
    const int shared_hi = std::min(now.hi_y, before->hi_y);
    if (shared_lo <= shared_hi) {
      if (now.lo_x < before->lo_x) {
        count += windows_of(now.lo_x, shared_lo, std::min(now.hi_x, before->lo_x - 1), shared_hi);
      }
      if (now.hi_x > before->hi_x) {
        count += windows_of(std::max(now.lo_x, before->hi_x + 1), shared_lo, now.hi_x, shared_hi);
      }
    }
    return count;
  }

  // The oldest segment of the probe's own trace that still owes the tile
  // takes it. A probe whose flags name the other trace is still matched
  // there, so one wrong flag is one difference.
  Expected* probe_tile(uint64_t cycle, uint32_t key, bool next_buffer, bool pin) {
    const int tx = key_tx(key);
    const int ty = key_ty(key);
    const bool flip = pin;
    size_t found = find_owner(key, flip);
    bool wrong_trace = false;
    if (found == pending_.size()) {
      found = find_owner(key, !flip);
      wrong_trace = found != pending_.size();
    }
    if (found == pending_.size()) {
      classify_unexpected(cycle, key, next_buffer, pin);
      return nullptr;
    }

    // older segments of the same trace left unfinished; lookahead segments
    // may overtake flip segments
    bool order_error = false;
    for (size_t index = 0; index < found; ++index) {
      Expected& older = pending_[index];
      if (older.remaining.empty() || older.flip != pending_[found].flip) continue;
      if (older.cut) {
        counts_.cut += long(older.remaining.size());
        older.remaining.clear();
      } else {
        order_error = true;
      }
    }
    Expected& entry = pending_[found];
    if (order_error) {
      ++errors_.order;
      note("order", "cycle %llu: probe (%d,%d) of %s line %d segment %d issued while an older "
           "segment still owes probes\n",
           (unsigned long long)cycle, tx, ty, entry.flip ? "flip" : "lookahead", entry.line,
           entry.segment);
    }
    if (wrong_trace || next_buffer != pin) {
      ++errors_.flags;
      note("flags", "cycle %llu: probe (%d,%d) next_buffer %d pin %d, expected %d %d\n",
           (unsigned long long)cycle, tx, ty, int(next_buffer), int(pin), int(entry.flip),
           int(entry.flip));
    }
    entry.remaining.erase(key);
    entry.probed.insert(key);
    Store& store = stores_[entry.store];
    if (store.line_serial == entry.line_serial) {
      if (!store.line_probed.insert(key).second) ++counts_.line_repeats[entry.store];
      if (store.previous_line_tiles.count(key)) ++counts_.previous_line[entry.store];
    }
    if (entry.remaining.empty()) complete(cycle, entry);
    return &entry;
  }

  // A segment cut by a fall can still be served only by the two flip probes
  // queued when the flip signals fell, and one accepted while no flip was
  // armed by none. A segment that is not cut takes the tile first, so a cut
  // segment never claims a tile that a later segment owes.
  bool may_own(const Expected& entry) const {
    return entry.cut_at >= 0 && counts_.flip_probes - entry.cut_at <= 2;
  }

  size_t find_owner(uint32_t key, bool flip) const {
    for (size_t index = 0; index < pending_.size(); ++index) {
      const Expected& entry = pending_[index];
      if (entry.flip == flip && !entry.cut && entry.remaining.count(key)) return index;
    }
    for (size_t index = 0; index < pending_.size(); ++index) {
      const Expected& entry = pending_[index];
      if (entry.flip == flip && entry.cut && may_own(entry) && entry.remaining.count(key))
        return index;
    }
    return pending_.size();
  }

  void complete(uint64_t cycle, const Expected& entry) {
    if (entry.flip) return;
    // The distance to the last flip probe is reported with each late segment
    if (line_reached(last_pair_, entry.frame_tag, entry.line)) {
      ++counts_.late;
      const uint64_t window = uint64_t(config_.flip_window) * config_.line_cycles;
      const bool behind_flip = counts_.flip_probes > 0 && cycle - last_flip_probe_ <= window;
      if (behind_flip) ++counts_.late_behind_flip;
      const bool excused = config_.port_limited && late_by_port(cycle, entry);
      ideal_done_.erase(ideal_done_.begin(), ideal_done_.upper_bound(entry.serial));
      if (excused) ++counts_.late_by_port;
      if (config_.on_time && !excused) {
        ++errors_.late;
        note("late", "cycle %llu: last probe of frame %d line %d segment %d after the data stage "
             "reached the line, accepted at %llu, last flip probe at %llu\n",
             (unsigned long long)cycle, entry.frame_tag, entry.line, entry.segment,
             (unsigned long long)entry.accept, (unsigned long long)last_flip_probe_);
      }
    } else {
      ++counts_.on_time;
      ideal_done_.erase(ideal_done_.begin(), ideal_done_.upper_bound(entry.serial));
    }
  }

  void classify_unexpected(uint64_t cycle, uint32_t key, bool next_buffer, bool pin) {
    const Expected* current = nullptr;
    for (const Expected& entry : pending_) {
      if (entry.flip == pin) {
        current = &entry;
        if (!entry.remaining.empty() || !entry.probed.empty()) break;
      }
    }
    const char* kind = "outside the new ranges";
    if (current && current->probed.count(key)) {
      kind = "a repeat within its segment";
      ++errors_.duplicate;
    } else if (current && current->previous.count(key)) {
      kind = "in a previous range";
      ++errors_.previous_range;
    } else if (current && current->neighbour.count(key)) {
      kind = "chosen by the segment before";
      ++errors_.neighbour_tile;
    } else {
      ++errors_.outside;
    }
    std::string where;
    if (current) {
      where = std::string(" (") + (current->flip ? "flip" : "lookahead") + " line " +
              std::to_string(current->line) + " segment " + std::to_string(current->segment) +
              " accepted at " + std::to_string(current->accept) + ")";
    }
    note("unexpected", "cycle %llu: unexpected probe (%d,%d) next_buffer %d pin %d, %s%s\n",
         (unsigned long long)cycle, key_tx(key), key_ty(key), int(next_buffer), int(pin), kind,
         where.c_str());
  }

  void report_missing(const Expected& entry) {
    std::string tiles;
    int shown = 0;
    for (uint32_t key : entry.remaining) {
      if (shown++ == 8) {
        tiles += " ...";
        break;
      }
      tiles += " (" + std::to_string(key_tx(key)) + "," + std::to_string(key_ty(key)) + ")";
    }
    note("missing", "%s frame %d line %d segment %d accepted at %llu: %zu tiles never probed:%s\n",
         entry.flip ? "flip" : "lookahead", entry.frame_tag, entry.line, entry.segment,
         (unsigned long long)entry.accept, entry.remaining.size(), tiles.c_str());
  }

  void retire() {
    while (!pending_.empty() && pending_.front().remaining.empty()) pending_.pop_front();
  }

  // Cycles in which the engine owes probes and offers none
  void measure_idle(bool probe_valid, bool probe_ready) {
    bool owed = false;
    for (const Expected& entry : pending_) {
      if (!entry.cut && !entry.remaining.empty()) {
        owed = true;
        break;
      }
    }
    if (owed && !probe_valid) {
      ++counts_.idle_with_work;
      if (probe_ready) ++counts_.ready_unused;
      ++idle_run_;
      counts_.longest_idle = std::max(counts_.longest_idle, idle_run_);
    } else {
      idle_run_ = 0;
    }
  }

  void check_unpin(uint64_t cycle, bool unpin) {
    const bool expected = unpin_next_;
    unpin_next_ = false;
    if (unpin) ++counts_.unpins;
    if (unpin == expected) return;
    if (expected) {
      ++errors_.unpin_missing;
      note("unpin", "cycle %llu: prefetch_tag_unpin low, expected high\n",
           (unsigned long long)cycle);
    } else {
      ++errors_.unpin_extra;
      note("unpin", "cycle %llu: prefetch_tag_unpin high, expected low\n",
           (unsigned long long)cycle);
    }
  }

  const Config& config_;
  Store stores_[2];  // lookahead, flip
  std::deque<Expected> pending_;
  PairTag last_pair_;
  Accepted last_accepted_;
  bool watching_ = false;
  int  watch_band_ = 0;
  bool unpin_next_ = false;
  bool flip_valid_ = false;
  int  flip_band_ = 0;
  bool flip_fallen_ = false;
  int  flip_after_fall_ = 0;
  long idle_run_ = 0;
  long turn_run_[2] = {0, 0};
  uint64_t last_flip_probe_ = 0;
  long serial_ = 0;
  std::deque<IdealWork> ideal_;
  std::map<long, uint64_t> ideal_done_;
  std::map<uint32_t, uint64_t> reach_;
  std::map<std::string, long> notes_;
  // PREFETCH_REF_NOTES=1 prints every difference instead of eight of each kind
  long note_limit_ = std::getenv("PREFETCH_REF_NOTES") ? 1000000 : 8;
  Counts counts_;
  Errors errors_;
};

