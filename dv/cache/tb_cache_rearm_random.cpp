// =============================================================================
// tb_cache_rearm_random.cpp : random flips, stops and renderer writes
// =============================================================================
// Included by tb_cache.cpp ahead of main, after tb_cache_withdraw.cpp.

namespace rearm_random {

// -----------------------------------------------------------------------------
// Buffers and bands
// -----------------------------------------------------------------------------
// How the present generation of a buffer began. A buffer written while it was
// not withdrawn and then armed again is not newly armed by the interface
// specification, section 6.5, and is counted apart.
enum Kind { kAfterFlip, kAfterReplacement, kAfterStart, kKinds, kUnwithdrawn = kKinds, kFirstArming, kNoWrite };
const char* const kKindNames[] = {"after a flip withdrawal", "after a replacement", "after a raster start"};
const char* const kCauseNames[] = {"by a flip band", "by a replacement", "by a raster start"};
const char* const kBlameNames[] = {"written and armed again after a flip withdrawal",
                                   "written and armed again after a replacement",
                                   "written and armed again after a raster start",
                                   "written while not withdrawn and armed again", "written before its first arming",
                                   "not written before the band"};

struct Arming {
  uint64_t cycle;
  int kind;
};

struct Event {
  uint64_t cycle;
  std::string what;
};

struct Buffer {
  Source src;
  char name = '?';
  bool used = false;
  bool withdrawn = false;
  int cause = kAfterFlip;
  bool written = false;  // a new image since the present generation began
  int generation = 0;
  int bands_in_flight = 0;
  bool writable = false;
  uint64_t write_at = UINT64_MAX;
  std::vector<Arming> armings;
  std::vector<uint64_t> writes;
  std::vector<Event> history;
};

struct Band {
  int frame = 0;
  int index = 0;
  int buffer = 0;
  bool flip = false;
  uint64_t issue = 0;
  uint64_t next_issue = UINT64_MAX;
  uint64_t start_after = UINT64_MAX;
  uint64_t first_id = 0;
  int pairs = 0;
  int remaining = 0;
  int generation = 0;
  int wrong = 0;
};

struct Tracked {
  uint64_t id;
  size_t band;
  int line;
  bool last;
};

struct Flip {
  bool pending = false;
  int buffer = 0;
  int frame = 0;
  int band = 0;
};

struct PinWatch {
  bool active = false;
  int tag = 0;
  int line = 0;
};

constexpr int kPairsPerLine = 32;

// =============================================================================
// Timing unit, renderer and pair source
// =============================================================================
class Run {
 public:
  Run(const Config& cfg, Bench& bench, const std::string& name) : bench_(bench), name_(name) {
    // The timing unit, the renderer and the probes draw from generators of
    // their own. The timing sequence then does not depend on the design,
    // while writes and probes follow the pairs that leave.
    const uint32_t seed = static_cast<uint32_t>(cfg.num("seed", 1));
    timing_rng_.seed(seed ^ 0x11u);
    render_rng_.seed(seed ^ 0x22u);
    probe_rng_.seed(seed ^ 0x33u);
    buffer_count_ = static_cast<int>(cfg.num("buffers", 4));
    frames_ = static_cast<int>(cfg.num("frames", 60));
    frame_bands_ = static_cast<int>(cfg.num("bands", 4));
    band_cycles_ = static_cast<uint64_t>(cfg.num("band_cycles", 400));
    blank_cycles_ = static_cast<uint64_t>(cfg.num("blank_cycles", 200));
    job_lead_ = static_cast<uint64_t>(cfg.num("job_lead", 150));
    first_band_min_ = static_cast<int>(cfg.num("first_band_min", 40));
    first_band_max_ = static_cast<int>(cfg.num("first_band_max", 300));
    flip_lead_max_ = static_cast<int>(cfg.num("flip_lead_max", 600));
    arm_prob_ = cfg.num("arm_prob", 0.002);
    issue_arm_prob_ = cfg.num("issue_arm_prob", 0.15);
    quick_arm_prob_ = cfg.num("quick_arm_prob", 0.4);
    stop_prob_ = cfg.num("stop_prob", 0.2);
    stop_cycles_max_ = static_cast<int>(cfg.num("stop_cycles_max", 300));
    late_prob_ = cfg.num("late_prob", 0.15);
    late_extra_ = static_cast<int>(cfg.num("late_extra", 150));
    spacing_max_ = static_cast<int>(cfg.num("pair_spacing_max", 2));
    pairs_min_ = static_cast<int>(cfg.num("pairs_min", 32));
    write_prob_ = cfg.num("write_prob", 0.8);
    write_delay_max_ = static_cast<int>(cfg.num("write_delay_max", 200));
    flip_probe_prob_ = cfg.num("flip_probe_prob", 0.2);
    look_probe_prob_ = cfg.num("look_probe_prob", 0.05);
    region_x_ = static_cast<int>(cfg.num("region_x", 16));
    region_y_ = static_cast<int>(cfg.num("region_y", 4));
    region_x0_ = static_cast<int>(cfg.num("region_x0", 8));
    region_y0_ = static_cast<int>(cfg.num("region_y0", 4));
    const uint32_t width = static_cast<uint32_t>(cfg.num("width", 256));
    const uint32_t height = static_cast<uint32_t>(cfg.num("height", 256));
    const uint32_t pitch = static_cast<uint32_t>(cfg.num("pitch", (width + 3) / 4 + 3));
    const uint32_t pitch_wide = static_cast<uint32_t>(cfg.num("pitch_wide", 2 * pitch + 6));

    // C and D share a base and differ in pitch
    struct Shape {
      char name;
      uint64_t base;
      uint32_t pitch;
    };
    std::vector<Shape> shapes = {{'A', 0x1000000ULL, pitch}, {'B', 0x2000000ULL, pitch},
                                 {'C', 0x3000000ULL, pitch}, {'D', 0x3000000ULL, pitch_wide}};
    if (buffer_count_ == 3) shapes.erase(shapes.begin() + 1);
    if (buffer_count_ != 3 && buffer_count_ != 4) bench_.fail("test error: buffers must be 3 or 4");
    for (const Shape& s : shapes) {
      Buffer b;
      b.name = s.name;
      b.src.base = s.base;
      b.src.pitch = s.pitch;
      b.src.width = width;
      b.src.height = height;
      b.src.border_color = 0x2aaaaaaa;
      buffers_.push_back(b);
    }
    check_layout();
  }

  int run() {
    Verdict v;
    bench_.set_filter_mode(0);
    // A buffer armed again keeps its old number for older pairs and for
    // probes looked up before the arming, whose fills can issue after it, so
    // one tile may be fetched under two numbers with no allocation between.
    // The bench cannot tell those fills apart, and the texel check stands.
    bench_.set_refetch_check(false);
    start_at_ = bench_.cycle_ + 2;
    while (!(finishing_ && stopped_)) cycle();
    bench_.run_until_idle();
    retire_pairs();
    v.expect(tracked_.empty(), std::to_string(tracked_.size()) + " pairs never left the cache");
    v.expect(pairs_checked_ > 0, "no pair was checked");
    attribute_wrong_pairs();
    summary();
    for (int k = 0; k < kKinds; k++) {
      v.expect(rearms_new_image_[k] > 0, std::string("test error: no buffer was ") + kBlameNames[k]);
    }
    return finish_case(bench_, name_, v);
  }

 private:
  static double uniform(std::mt19937& rng) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
  static int irange(std::mt19937& rng, int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

  // ---------------------------------------------------------------------------
  // Layout
  // ---------------------------------------------------------------------------
  // The renderer writes whole tile rows of the region. Buffers that share
  // memory must not reach each other's written rows, or a write would change
  // a buffer that is still read.
  uint64_t rows_first(const Buffer& b) const {
    return b.src.base + static_cast<uint64_t>(region_y0_) * b.src.pitch;
  }
  uint64_t rows_end(const Buffer& b) const {
    return b.src.base + static_cast<uint64_t>(region_y0_ + region_y_) * b.src.pitch;
  }

  void check_layout() {
    if (region_x0_ % 2 != 0 || region_y0_ % 2 != 0 || region_x_ % 2 != 0 || region_y_ % 2 != 0) {
      bench_.fail("test error: the region must be aligned to 2x2 tiles");
    }
    if (region_y0_ < 1) bench_.fail("test error: tile row 0 of buffers sharing a base has the same addresses");
    for (const Buffer& b : buffers_) {
      if (4 * static_cast<uint32_t>(region_x0_ + region_x_) > b.src.width ||
          4 * static_cast<uint32_t>(region_y0_ + region_y_) > b.src.height || 4 * b.src.pitch < b.src.width) {
        bench_.fail("test error: the region does not fit the buffer");
      }
    }
    for (size_t i = 0; i < buffers_.size(); i++) {
      for (size_t j = i + 1; j < buffers_.size(); j++) {
        const Source& a = buffers_[i].src;
        const Source& b = buffers_[j].src;
        const bool share = a.base < b.base + static_cast<uint64_t>(b.pitch) * b.height &&
                           b.base < a.base + static_cast<uint64_t>(a.pitch) * a.height;
        const bool rows_meet = rows_first(buffers_[i]) < rows_end(buffers_[j]) &&
                               rows_first(buffers_[j]) < rows_end(buffers_[i]);
        if (share && rows_meet) bench_.fail("test error: the written rows of two buffers overlap");
      }
    }
  }

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  void cycle() {
    const uint64_t now = bench_.cycle_;
    bool issued = false;
    bool rolled = false;
    bool taken = false;

    if (now == stop_at_) stop();
    if (stopped_ && now == start_at_) start();
    if (running_ && now == next_issue_) {
      rolled = next_band_ == frame_bands_ - 1;
      taken = issue();
      issued = true;
    }
    if (!stopped_ && now != start_cycle_ && !finishing_) maybe_arm(issued, rolled, taken);
    offer_probes();

    bench_.step();
    if (unpin_next_) bench_.unpin();
    unpin_next_ = false;
    retire_pairs();
    render();
  }

  // ---------------------------------------------------------------------------
  // Raster
  // ---------------------------------------------------------------------------
  // The eye stops at the first blanking line after the frame whose last band
  // took ENABLE clear at its rollover, and no buffer is current from then on
  void stop() {
    stopped_ = true;
    running_ = false;
    stop_at_ = UINT64_MAX;
    last_current_ = current_;
    current_ = -1;
    if (!finishing_) {
      const int gap = uniform(timing_rng_) < 0.3 ? 0 : irange(timing_rng_, 1, stop_cycles_max_);
      start_at_ = bench_.cycle_ + 1 + static_cast<uint64_t>(gap);
    }
  }

  // The start takes the last address written, which is that of a flip still
  // pending, and drops the flip. It withdraws every buffer and arms its own.
  void start() {
    const uint64_t now = bench_.cycle_;
    const int buffer = flip_.pending ? flip_.buffer : last_current_;
    bench_.clear_probes();
    flip_.pending = false;
    for (size_t i = 0; i < buffers_.size(); i++) withdraw(static_cast<int>(i), kAfterStart);
    frame_++;
    name_buffer(buffer, "raster start of frame " + std::to_string(frame_));
    bench_.raster_start(buffers_[static_cast<size_t>(buffer)].src, frame_ & 3);
    for (Band& band : bands_) {
      if (band.remaining > 0 && band.start_after == UINT64_MAX) band.start_after = now;
    }
    current_ = buffer;
    running_ = true;
    stopped_ = false;
    band_since_start_ = false;
    start_cycle_ = now;
    next_band_ = 0;
    next_issue_ = now + static_cast<uint64_t>(irange(timing_rng_, first_band_min_, first_band_max_));
    starts_++;
  }

  // ---------------------------------------------------------------------------
  // Band jobs
  // ---------------------------------------------------------------------------
  // Returns whether the band was the flip band
  bool issue() {
    const uint64_t now = bench_.cycle_;
    const int frame = frame_;
    const int index = next_band_;
    const bool flip = flip_.pending && flip_.frame == frame && flip_.band == index;

    // The flip band's job withdraws every other buffer
    if (flip) {
      bench_.disarm_flip();
      bench_.clear_probes();
      for (size_t i = 0; i < buffers_.size(); i++) {
        if (static_cast<int>(i) != flip_.buffer) withdraw(static_cast<int>(i), kAfterFlip);
      }
      current_ = flip_.buffer;
      flip_.pending = false;
      flip_issues_++;
      unpin_next_ = watch_.active;
      watch_ = PinWatch{true, frame & 3, 16 * index};
    }

    if (!bands_.empty() && bands_.back().next_issue == UINT64_MAX) bands_.back().next_issue = now;
    offer_band(frame, index, current_, flip);
    band_since_start_ = true;

    // The last band's job is the rollover, which takes the buffer of the next
    // frame's band 0
    if (index == frame_bands_ - 1) {
      frames_done_++;
      if (frames_done_ >= frames_) finishing_ = true;
      const bool stopping = finishing_ || uniform(timing_rng_) < stop_prob_;
      const bool flip_first = flip_.pending && flip_.frame == frame + 1 && flip_.band == 0;
      const int next = flip_first ? flip_.buffer : current_;
      frame_ = frame + 1;
      next_band_ = 0;
      next_issue_ = now + band_cycles_ + blank_cycles_;
      bench_.rollover(buffers_[static_cast<size_t>(next)].src, frame_ & 3);
      note(buffers_[static_cast<size_t>(next)], "taken by the rollover to frame " + std::to_string(frame_) +
                                                    (stopping ? ", which stops the eye" : ""));
      rollovers_++;
      if (stopping) {
        running_ = false;
        stop_at_ = now + job_lead_ + band_cycles_;
      }
    } else {
      next_band_ = index + 1;
      next_issue_ = now + band_cycles_;
    }
    return flip;
  }

  // The band's pairs each read one tile of the region, two lines of them.
  // They are offered from two cycles after the issue, or a band time later.
  void offer_band(int frame, int index, int buffer, bool flip) {
    const uint64_t now = bench_.cycle_;
    Buffer& buf = buffers_[static_cast<size_t>(buffer)];
    Band band;
    band.frame = frame;
    band.index = index;
    band.buffer = buffer;
    band.flip = flip;
    band.issue = now;
    band.generation = buf.generation;
    const size_t image = g_rewrites.size();

    std::vector<std::pair<int, int>> tiles;
    for (int ty = region_y0_; ty < region_y0_ + region_y_; ty++) {
      for (int tx = region_x0_; tx < region_x0_ + region_x_; tx++) tiles.push_back({tx, ty});
    }
    std::shuffle(tiles.begin(), tiles.end(), timing_rng_);
    const int count = std::min(irange(timing_rng_, pairs_min_, static_cast<int>(tiles.size())), 2 * kPairsPerLine);
    const bool late = uniform(timing_rng_) < late_prob_;
    const uint64_t first = late ? now + band_cycles_ + static_cast<uint64_t>(irange(timing_rng_, 0, late_extra_))
                                : now + 2 + static_cast<uint64_t>(irange(timing_rng_, 0, 3));
    const int spacing = irange(timing_rng_, 0, spacing_max_);
    if (late) late_bands_++;

    for (int i = 0; i < count; i++) {
      const auto& t = tiles[static_cast<size_t>(i)];
      const int line = 16 * index + i / kPairsPerLine;
      const bool last = i % kPairsPerLine == kPairsPerLine - 1 || i == count - 1;
      Pair p = one_tile_pair(bench_, buf.src, t.first, t.second, pair_index_++);
      p = at_line(p, line, 2 * (i % kPairsPerLine), last);
      p.frame_tag = static_cast<uint32_t>(frame & 3);
      p.image = image;
      p.offer_cycle = first + static_cast<uint64_t>(i) * static_cast<uint64_t>(spacing);
      const uint64_t id = bench_.offer(p);
      if (i == 0) band.first_id = id;
      tracked_.push_back(Tracked{id, bands_.size(), line, last});
    }
    note(buf, band_name(frame, index) + (flip ? " issued as the flip band" : " issued") + ", " +
                  std::to_string(count) + " pairs" + (late ? ", late" : ""));
    band.pairs = count;
    band.remaining = count;
    if (count > 0) buf.bands_in_flight++;
    bands_.push_back(band);
    bands_issued_++;
  }

  // ---------------------------------------------------------------------------
  // Flips
  // ---------------------------------------------------------------------------
  // The flip band is the first band whose job issues at least lead cycles
  // after the arming. In a rollover cycle band 0 of the new frame is passed
  // over, because the rollover has already taken that band's buffer. A flip
  // band past a rollover must be one of bands 0 to 6 of the next frame.
  bool flip_band_for(uint64_t lead, bool rolled, int& frame, int& index) const {
    const uint64_t now = bench_.cycle_;
    uint64_t at = next_issue_;
    frame = frame_;
    index = next_band_;
    for (int k = 0; k < 3 * frame_bands_; k++) {
      if (at >= now + lead && !(rolled && frame == frame_ && index == 0)) {
        return frame == frame_ || (frame == frame_ + 1 && index <= 6);
      }
      if (index == frame_bands_ - 1) {
        frame++;
        index = 0;
        at += band_cycles_ + blank_cycles_;
      } else {
        index++;
        at += band_cycles_;
      }
    }
    return false;
  }

  // A rollover takes the buffer of a flip pending for the new frame's band 0,
  // so no flip is armed in that cycle to move it
  void maybe_arm(bool issued, bool rolled, bool taken) {
    const uint64_t now = bench_.cycle_;
    if (rolled && flip_.pending && flip_.frame == frame_ && flip_.band == 0) return;
    int target = -1;
    const bool quick = replaced_at_ + 1 == now && uniform(timing_rng_) < quick_arm_prob_;
    if (quick) {
      target = uniform(timing_rng_) < 0.6 ? replaced_buffer_ : -1;
    } else if (!(issued && uniform(timing_rng_) < issue_arm_prob_) && !(uniform(timing_rng_) < arm_prob_)) {
      return;
    }
    if (target < 0) target = irange(timing_rng_, 0, static_cast<int>(buffers_.size()) - 1);
    int frame;
    int index;
    if (!flip_band_for(static_cast<uint64_t>(irange(timing_rng_, 1, flip_lead_max_)), rolled, frame, index)) return;

    // A flip replaced by one to another buffer withdraws its buffer, unless
    // that buffer is current or read by a band in flight
    if (flip_.pending && flip_.buffer != target) {
      const int old = flip_.buffer;
      note(buffers_[static_cast<size_t>(old)],
           std::string("flip replaced by one to ") + buffers_[static_cast<size_t>(target)].name);
      if (old != current_ && buffers_[static_cast<size_t>(old)].bands_in_flight == 0) {
        withdraw(old, kAfterReplacement);
      }
      replacements_++;
      replaced_at_ = now;
      replaced_buffer_ = old;
    } else if (flip_.pending) {
      same_buffer_arms_++;
    }
    name_buffer(target, "flip armed for " + band_name(frame, index));
    bench_.arm_flip(buffers_[static_cast<size_t>(target)].src, index);
    bench_.clear_probes();
    flip_ = Flip{true, target, frame, index};
    arms_++;
    if (issued) arms_in_issue_++;
    if (taken) arms_in_flip_issue_++;
    if (rolled) arms_in_rollover_++;
    if (quick) arms_after_replacement_++;
  }

  // ---------------------------------------------------------------------------
  // Withdrawal and arming
  // ---------------------------------------------------------------------------
  // A buffer withdrawn again keeps its first cause, but a raster start drops
  // every number whatever came before
  void withdraw(int index, int cause) {
    Buffer& b = buffers_[static_cast<size_t>(index)];
    if (!b.used) return;
    if (!b.withdrawn || cause == kAfterStart) note(b, std::string("withdrawn ") + kCauseNames[cause]);
    if (!b.withdrawn) {
      b.withdrawn = true;
      b.cause = cause;
    } else if (cause == kAfterStart) {
      b.cause = cause;
    }
  }

  // A flip arm or a raster start names the buffer
  void name_buffer(int index, const std::string& how) {
    Buffer& b = buffers_[static_cast<size_t>(index)];
    int kind = -1;
    if (!b.used) {
      b.used = true;
      kind = kFirstArming;
    } else if (b.withdrawn) {
      kind = b.cause;
      rearms_[kind]++;
      if (b.written) rearms_new_image_[kind]++;
    } else if (b.written) {
      kind = kUnwithdrawn;
      unwithdrawn_arms_++;
    }
    if (kind < 0) {
      note(b, how + ", not newly armed");
      return;
    }
    if (kind < kKinds) {
      note(b, how + ", newly armed " + kKindNames[kind]);
    } else if (kind == kUnwithdrawn) {
      note(b, how + ", not newly armed, written while not withdrawn");
    } else {
      note(b, how + ", first arming");
    }
    b.armings.push_back(Arming{bench_.cycle_, kind});
    b.generation++;
    b.withdrawn = false;
    b.written = false;
  }

  void note(Buffer& b, const std::string& what) { b.history.push_back(Event{bench_.cycle_, what}); }

  static std::string band_name(int frame, int index) {
    return "band " + std::to_string(index) + " of frame " + std::to_string(frame);
  }

  // ---------------------------------------------------------------------------
  // Renderer
  // ---------------------------------------------------------------------------
  // A buffer may be written while it is not armed, not current and no band
  // in flight reads it. Once it becomes free it is written after a random
  // delay, often at once, so that an arming in the next cycle finds it new.
  void render() {
    const uint64_t now = bench_.cycle_;
    for (size_t i = 0; i < buffers_.size(); i++) {
      Buffer& b = buffers_[i];
      const bool free = !(flip_.pending && flip_.buffer == static_cast<int>(i)) && current_ != static_cast<int>(i) &&
                        b.bands_in_flight == 0;
      if (free && !b.writable && uniform(render_rng_) < write_prob_) {
        const int delay = uniform(render_rng_) < 0.4 ? 0 : irange(render_rng_, 1, write_delay_max_);
        b.write_at = now + static_cast<uint64_t>(delay);
      }
      if (!free) b.write_at = UINT64_MAX;
      b.writable = free;
      if (free && b.write_at <= now) {
        write(b);
        b.write_at = UINT64_MAX;
      }
    }
  }

  void write(Buffer& b) {
    for (int ty = region_y0_; ty < region_y0_ + region_y_; ty++) {
      const uint64_t first = b.src.base + static_cast<uint64_t>(ty) * b.src.pitch;
      g_rewrites.push_back(Rewrite{first, first + b.src.pitch, g_rewrites.size() + 1});
    }
    b.written = true;
    b.writes.push_back(bench_.cycle_);
    note(b, "new image written");
    writes_++;
  }

  // ---------------------------------------------------------------------------
  // Probes
  // ---------------------------------------------------------------------------
  // Flip probes into the region while a flip is armed, and lookahead windows
  // of the frame whose bands issue or of the newest band's frame
  void offer_probes() {
    if (bench_.probes_pending() >= 6) return;
    if (flip_.pending && uniform(probe_rng_) < flip_probe_prob_) {
      const int tx = region_x0_ + irange(probe_rng_, 0, region_x_ - 1);
      const int ty = region_y0_ + irange(probe_rng_, 0, region_y_ - 1);
      bench_.probe(tile_probe(tx, ty, true, true));
      flip_probes_++;
    } else if (!stopped_ && uniform(probe_rng_) < look_probe_prob_) {
      const int tx = region_x0_ + 2 * irange(probe_rng_, 0, region_x_ / 2 - 1);
      const int ty = region_y0_ + 2 * irange(probe_rng_, 0, region_y_ / 2 - 1);
      Probe p;
      p.tiles = {{tx, ty}, {tx + 1, ty}, {tx, ty + 1}, {tx + 1, ty + 1}};
      const bool newest = !band_since_start_ || uniform(probe_rng_) < 0.5;
      p.frame = (newest ? frame_ : bands_.back().frame) & 3;
      bench_.probe(p);
      lookahead_probes_++;
    }
  }

  // ---------------------------------------------------------------------------
  // Pairs leaving
  // ---------------------------------------------------------------------------
  // Pairs leave in order. The pins of a flip are released in the cycle after
  // the last pair of the flip band's first line, or a pair of a later line
  // of the band, has left.
  void retire_pairs() {
    while (!tracked_.empty() && bench_.left_at(tracked_.front().id) != UINT64_MAX) {
      const Tracked t = tracked_.front();
      tracked_.pop_front();
      Band& band = bands_[t.band];
      pairs_checked_++;
      if (--band.remaining == 0) buffers_[static_cast<size_t>(band.buffer)].bands_in_flight--;
      const uint64_t accepted = bench_.accepted_at(t.id);
      if (accepted >= band.next_issue && accepted != UINT64_MAX) late_after_issue_++;
      if (accepted >= band.start_after && accepted != UINT64_MAX) late_after_start_++;
      if (watch_.active && (band.frame & 3) == watch_.tag && t.line >= watch_.line && t.line < watch_.line + 16 &&
          (t.line > watch_.line || t.last)) {
        bench_.unpin();
        watch_.active = false;
      }
    }
  }

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // A wrong pair is put down to the arming that followed the last write of
  // its buffer before its band's issue, which should have given the buffer
  // a number with no line of the old image
  int blamed_kind(const Band& band, uint64_t* write, uint64_t* armed) const {
    const Buffer& b = buffers_[static_cast<size_t>(band.buffer)];
    *write = 0;
    *armed = 0;
    bool found = false;
    for (uint64_t w : b.writes) {
      if (w <= band.issue) {
        *write = w;
        found = true;
      }
    }
    if (!found) return kNoWrite;
    for (const Arming& a : b.armings) {
      if (a.cycle >= *write && a.cycle <= band.issue) {
        *armed = a.cycle;
        return a.kind;
      }
    }
    return kNoWrite;
  }

  void attribute_wrong_pairs() {
    for (uint64_t id : bench_.mismatched_pairs_) {
      for (Band& band : bands_) {
        if (band.pairs > 0 && id >= band.first_id && id < band.first_id + static_cast<uint64_t>(band.pairs)) {
          band.wrong++;
          uint64_t write;
          uint64_t armed;
          wrong_by_kind_[blamed_kind(band, &write, &armed)]++;
          break;
        }
      }
    }
  }

  void summary() const {
    auto u = [](uint64_t v) { return static_cast<unsigned long long>(v); };
    const char* n = name_.c_str();
    std::printf("%s: %llu cycles, %d frames, %llu bands, %llu pairs checked, %llu texels, "
                "%llu pairs with a wrong texel\n",
                n, u(bench_.cycle_), frames_done_, u(bands_issued_), u(pairs_checked_), u(bench_.texels_checked_),
                u(bench_.mismatched_pairs_.size()));
    std::printf("%s: %llu rollovers, %llu raster starts, %llu flip bands, %llu arms (%llu in a band's issue cycle, "
                "%llu in the flip band's, %llu at a rollover, %llu in the cycle after a replacement), "
                "%llu replacements, %llu arms of the pending buffer, %llu writes\n",
                n, u(rollovers_), u(starts_), u(flip_issues_), u(arms_), u(arms_in_issue_), u(arms_in_flip_issue_),
                u(arms_in_rollover_), u(arms_after_replacement_), u(replacements_), u(same_buffer_arms_), u(writes_));
    std::printf("%s: %llu late bands, %llu pairs taken after the next band's issue, %llu after a raster start, "
                "%llu flip probes, %llu lookahead probes\n",
                n, u(late_bands_), u(late_after_issue_), u(late_after_start_), u(flip_probes_), u(lookahead_probes_));
    for (int k = 0; k < kKinds; k++) {
      std::printf("%s: re-arms %s: %llu, %llu with a new image\n", n, kKindNames[k], u(rearms_[k]),
                  u(rearms_new_image_[k]));
    }
    std::printf("%s: armed again after a write while not withdrawn: %llu\n", n, u(unwithdrawn_arms_));
    for (int k = 0; k <= kNoWrite; k++) {
      if (wrong_by_kind_[k] == 0) continue;
      std::printf("%s: %llu pairs with a wrong texel, their buffer %s\n", n, u(wrong_by_kind_[k]), kBlameNames[k]);
    }

    // The first wrong bands with their buffer's events from the arming
    // before the last write to the band's issue
    int listed = 0;
    for (const Band& band : bands_) {
      if (band.wrong == 0 || listed >= 4) continue;
      listed++;
      const Buffer& b = buffers_[static_cast<size_t>(band.buffer)];
      uint64_t write;
      uint64_t armed;
      const int kind = blamed_kind(band, &write, &armed);
      std::printf("%s: wrong: %s on %c, issued at cycle %llu, %d of %d pairs, generation %d, %s", n,
                  band_name(band.frame, band.index).c_str(), b.name, u(band.issue), band.wrong, band.pairs,
                  band.generation, kBlameNames[kind]);
      if (kind != kNoWrite) std::printf(" (written at cycle %llu, armed at cycle %llu)", u(write), u(armed));
      std::printf("\n");
      uint64_t from = 0;
      for (const Arming& a : b.armings) {
        if (a.cycle < write) from = a.cycle;
      }
      int events = 0;
      for (const Event& e : b.history) {
        if (e.cycle < from || e.cycle > band.issue || events >= 24) continue;
        events++;
        std::printf("%s:   cycle %llu: %c %s\n", n, u(e.cycle), b.name, e.what.c_str());
      }
    }
  }

  Bench& bench_;
  std::string name_;
  std::mt19937 timing_rng_;
  std::mt19937 render_rng_;
  std::mt19937 probe_rng_;
  std::vector<Buffer> buffers_;
  std::vector<Band> bands_;
  std::deque<Tracked> tracked_;

  // Shape
  int buffer_count_;
  int frames_;
  int frame_bands_;
  uint64_t band_cycles_;
  uint64_t blank_cycles_;
  uint64_t job_lead_;
  int first_band_min_;
  int first_band_max_;
  int flip_lead_max_;
  double arm_prob_;
  double issue_arm_prob_;
  double quick_arm_prob_;
  double stop_prob_;
  int stop_cycles_max_;
  double late_prob_;
  int late_extra_;
  int spacing_max_;
  int pairs_min_;
  double write_prob_;
  int write_delay_max_;
  double flip_probe_prob_;
  double look_probe_prob_;
  int region_x_;
  int region_y_;
  int region_x0_;
  int region_y0_;

  // Timing unit
  int frame_ = -1;
  int next_band_ = 0;
  uint64_t next_issue_ = UINT64_MAX;
  bool running_ = false;
  bool band_since_start_ = false;
  bool unpin_next_ = false;
  bool stopped_ = true;
  bool finishing_ = false;
  uint64_t stop_at_ = UINT64_MAX;
  uint64_t start_at_ = UINT64_MAX;
  uint64_t start_cycle_ = UINT64_MAX;
  int current_ = -1;
  int last_current_ = 0;
  Flip flip_;
  PinWatch watch_;
  uint64_t replaced_at_ = UINT64_MAX - 1;
  int replaced_buffer_ = 0;
  int pair_index_ = 0;
  int frames_done_ = 0;

  // Counts
  uint64_t bands_issued_ = 0;
  uint64_t pairs_checked_ = 0;
  uint64_t rollovers_ = 0;
  uint64_t starts_ = 0;
  uint64_t flip_issues_ = 0;
  uint64_t arms_ = 0;
  uint64_t arms_in_issue_ = 0;
  uint64_t arms_in_flip_issue_ = 0;
  uint64_t arms_in_rollover_ = 0;
  uint64_t arms_after_replacement_ = 0;
  uint64_t replacements_ = 0;
  uint64_t same_buffer_arms_ = 0;
  uint64_t writes_ = 0;
  uint64_t late_bands_ = 0;
  uint64_t late_after_issue_ = 0;
  uint64_t late_after_start_ = 0;
  uint64_t flip_probes_ = 0;
  uint64_t lookahead_probes_ = 0;
  uint64_t unwithdrawn_arms_ = 0;
  uint64_t rearms_[kKinds] = {};
  uint64_t rearms_new_image_[kKinds] = {};
  uint64_t wrong_by_kind_[kNoWrite + 1] = {};
};

}  // namespace rearm_random

static int run_rearm_random(const Config& cfg, Bench& bench, const std::string& name) {
  rearm_random::Run run(cfg, bench, name);
  return run.run();
}
