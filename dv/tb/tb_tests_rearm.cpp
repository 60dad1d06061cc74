// =============================================================================
// tb_tests_rearm.cpp : rewritten eye buffers and flip arming edges
// =============================================================================
#include <algorithm>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

namespace {

// -----------------------------------------------------------------------------
// Arming windows
// -----------------------------------------------------------------------------
enum Window {
  kIssueToPair,
  kAfterPair,
  kLater,
  kReplaced,
  kRestartSame,
  kRestartOther,
  kWindowCount
};

const char* const kWindowNames[kWindowCount] = {
    "from the withdrawing issue to its first pair", "shortly after that first pair", "later",
    "after a replaced flip", "restart on the same buffer", "restart on another buffer"};

using Band = std::pair<int, int>;  // frame, band

// A rewritten buffer armed again, and what its bands showed
struct Rearm {
  int      eye = 0, buffer = 0, window = kLater;
  uint64_t reference = 0, rewrite = 0, armed = 0;
  int64_t  offset = 0;
  Band     withdrawn{-1, -1}, flip{-1, -1};
  size_t   in_flight_rewrite = 0, in_flight_arm = 0;
  uint64_t withdrawn_fills = 0;  // fills of the buffer from the reference to the rewrite
  bool     poisoned = false, taken = true, after_failure = false;
  int      pair_mark = -1;
  uint64_t lines = 0, coded = 0, differ = 0, fills = 0;
  Band     first_differ{-1, -1};
  std::set<Band> differ_lines;  // frame and line
};

struct ChunkRecord {
  int  frame, line, slice;
  bool copy, differ;
};

// First pair of a band at the cache input, on a statistics build
struct PairMark {
  int      eye;
  uint64_t pairs_before;
  uint64_t first_offer = 0;
};

struct Arming {
  uint64_t cycle;
  int      buffer;
  Band     band;  // {-1, -1} while the eye is stopped
};

struct Step {
  std::function<bool()> ready;
  std::function<void()> run;
};

// -----------------------------------------------------------------------------
// Renderer over three buffers per eye
// -----------------------------------------------------------------------------
class RearmRun {
 public:
  explicit RearmRun(Bench& owner) : bench(owner), env(owner.env), predictor(owner.predictor) {}

  Bench&     bench;
  Env&       env;
  Predictor& predictor;

  std::vector<int> eyes;
  int              frames       = 12;
  int              restart_from = 0;  // first frame of restarts, the first forced when above zero
  uint64_t         pair_delay   = 62;
  uint64_t         after_span   = 112;
  uint64_t         stream_delay = 96;
  double           rewrite_chance = 0.5, error_chance = 0.0, flip_pose_chance = 0.7;
  double           weight[3]      = {0.7, 0.2, 0.1};  // withdraw, replace, restart
  double           window_weight[3] = {0.5, 0.3, 0.2};
  PoseFeeder*      feeder = nullptr;

  Buffers                    buffers[2];
  uint64_t                   bytes[2] = {};
  std::vector<vgm::SrcImage> bases[2];
  vgm::SrcImage              images[2][3];
  bool                       has_error[2][3] = {};
  ErrorRange                 errors[2][3];
  int                        target[2] = {-1, -1};
  Band                       target_band[2] = {{-1, -1}, {-1, -1}};
  std::vector<Arming>        armings[2];
  std::deque<Step>           steps[2];
  bool                       restarting = false;

  std::vector<Rearm>       rearms;
  std::vector<ChunkRecord> chunks[2];
  std::vector<std::pair<uint64_t, uint64_t>> fills[2];  // cycle, address
  std::vector<PairMark>    marks;
  bool                     stats_port = false;
  uint64_t                 pairs_taken[2] = {};
  int                      frame_seen[2] = {-1, -1};
  int                      episodes[3] = {};

  std::mt19937_64& random() { return bench.random; }
  double unit() { return std::uniform_real_distribution<double>(0.0, 1.0)(bench.random); }
  int64_t pick(int64_t low, int64_t high) {
    return high <= low ? low : low + int64_t(bench.random() % uint64_t(high - low + 1));
  }

  // ---------------------------------------------------------------------------
  // Bands and buffers
  // ---------------------------------------------------------------------------
  // Cycles from a BUF_BASE_HI write to the first issue its flip can take. The
  // flip is armed in the next cycle and needs FLIP_LEAD, at least one, after it.
  uint64_t lead(int eye) const { return 1 + std::max<uint64_t>(bench.setup[eye].flip_lead, 1); }
  int      bands(int eye) { return predictor.bands(eye); }
  Band     after(int eye, Band band) {
    return band.second + 1 == bands(eye) ? Band{band.first + 1, 0} : Band{band.first, band.second + 1};
  }
  Band before(int eye, Band band) {
    return band.second == 0 ? Band{band.first - 1, bands(eye) - 1} : Band{band.first, band.second - 1};
  }
  uint64_t issue(int eye, Band band) { return predictor.issue_cycle(eye, band.first, band.second); }
  std::pair<int, int> last_line(Band band) { return {band.first, band.second * vgm::kBandLines + vgm::kBandLines - 1}; }
  bool     band_done(int eye, Band band) { return predictor.stats(eye).line_done.count(last_line(band)) != 0; }
  uint64_t band_free_cycle(int eye, Band band) {
    auto line = last_line(band);
    return predictor.slot_cycle(eye, line.first, line.second) + stream_delay;
  }

  Band newest(int eye) {
    predictor.advance(eye, env.cycle());
    return before(eye, predictor.next_band(eye));
  }

  int index_of(int eye, uint64_t base) const {
    for (int k = 0; k < 3; ++k)
      if (buffers[eye].base[k] == base) return k;
    return -1;
  }

  int current(int eye) {
    Band     band = newest(eye);
    uint64_t base = 0;
    return predictor.band_buffer(eye, band.first, band.second, &base) ? index_of(eye, base) : -1;
  }

  bool stopped(int eye) {
    predictor.advance(eye, env.cycle());
    return predictor.stopping(eye) && env.cycle() > predictor.stop_cycle(eye);
  }

  // Last band that reads buffer k, {-1, -1} if none was found. open is set when
  // a band still to be issued reads it.
  Band last_use(int eye, int k, bool* open) {
    *open = false;
    Band next = predictor.next_band(eye);
    if (!stopped(eye)) {
      if (predictor.flip_pending(eye) && target[eye] == k) {
        *open = true;
        return {-1, -1};
      }
      if (current(eye) == k) {
        *open = true;
        return {-1, -1};
      }
    }
    Band found{-1, -1};
    for (int frame = 0; frame <= next.first; ++frame)
      for (int band = 0; band < bands(eye); ++band) {
        uint64_t base = 0;
        if (Band{frame, band} >= next) break;
        if (predictor.band_buffer(eye, frame, band, &base) && base == buffers[eye].base[k]) found = {frame, band};
      }
    return found;
  }

  // No band in flight or to come reads the buffer, and its lines are on the stream
  bool is_free(int eye, int k) {
    bool open = false;
    Band last = last_use(eye, k, &open);
    return !open && (last.first < 0 || band_done(eye, last));
  }

  // Band that withdrew buffer k, the one after its last use
  Band withdrawing(int eye, int k) {
    bool open = false;
    Band last = last_use(eye, k, &open);
    return open || last.first < 0 ? Band{-1, -1} : after(eye, last);
  }

  // First band a BUF_BASE_HI write taken at cycle can flip, found from the
  // next band to issue in both directions
  Band band_for(int eye, uint64_t cycle) {
    predictor.advance(eye, env.cycle());
    Band band = predictor.next_band(eye);
    while (band != Band{0, 0} && issue(eye, before(eye, band)) >= cycle + lead(eye)) band = before(eye, band);
    while (issue(eye, band) < cycle + lead(eye)) band = after(eye, band);
    return band;
  }

  // ---------------------------------------------------------------------------
  // Rewriting and arming
  // ---------------------------------------------------------------------------
  // New image from one of the rendered contents, with its channels turned and
  // offset so that nearly every texel differs from the buffer's last image
  vgm::SrcImage new_image(int eye, int k) {
    const vgm::SrcImage& old = images[eye][k];
    vgm::SrcImage        image;
    for (int attempt = 0; attempt < 8; ++attempt) {
      image = bases[eye][size_t(pick(0, int64_t(bases[eye].size()) - 1))];
      int offset[3] = {int(pick(96, 928)), int(pick(96, 928)), int(pick(96, 928))};
      int turn      = int(pick(0, 2));
      for (uint32_t& texel : image.texel) {
        int c[3] = {vgm::rgb30_r(texel), vgm::rgb30_g(texel), vgm::rgb30_b(texel)};
        texel    = vgm::pack_rgb30(c[turn] + offset[0], c[(turn + 1) % 3] + offset[1], c[(turn + 2) % 3] + offset[2]);
      }
      size_t same = 0;
      for (size_t i = 0; i < image.texel.size(); ++i) same += image.texel[i] == old.texel[i];
      if (same * 50 < image.texel.size()) break;
    }
    return image;
  }

  void rewrite(int eye, int k, Rearm& event) {
    if (!is_free(eye, k))
      TB_ERROR(env.cycle(), "renderer: eye %d buffer %d rewritten while a band still reads it", eye, k);
    uint64_t base = buffers[eye].base[k];
    auto&    ranges = env.axi.errors();
    if (has_error[eye][k]) {
      const ErrorRange old = errors[eye][k];
      ranges.erase(std::remove_if(ranges.begin(), ranges.end(),
                                  [&](const ErrorRange& range) { return range.low == old.low && range.high == old.high; }),
                   ranges.end());
      has_error[eye][k] = false;
    }

    images[eye][k] = new_image(eye, k);
    std::vector<uint8_t> tiled = vgm::tile_image(images[eye][k], uint32_t(bench.setup[eye].src_pitch));
    env.memory.write(base, tiled.data(), tiled.size());

    // Fills of a band of tile rows answered SLVERR until the next rewrite
    if (unit() < error_chance) {
      uint64_t row  = 64ull * uint64_t(bench.setup[eye].src_pitch);
      uint64_t rows = bytes[eye] / row;
      uint64_t from = uint64_t(pick(0, int64_t(rows) - 4));
      errors[eye][k]    = {base + from * row, base + (from + 1 + uint64_t(pick(0, 2))) * row, 2};
      has_error[eye][k] = true;
      ranges.push_back(errors[eye][k]);
      event.poisoned = true;
    }
    predictor.forget_buffer(base);
    event.eye               = eye;
    event.buffer            = k;
    event.rewrite           = env.cycle();
    event.in_flight_rewrite = env.axi.fills_outstanding_in(base, base + bytes[eye]);
  }

  // BUF_BASE_LO is written ahead, so that BUF_BASE_HI can follow a rewrite
  // in the next cycle
  void prepare(int eye, int k) { env.write(reg::eye(eye, reg::kBufBaseLo), uint32_t(buffers[eye].base[k])); }

  // BUF_BASE_HI taken at the given cycle where it can be; returns the cycle
  // in which it was taken
  uint64_t arm(int eye, int k, uint64_t cycle) {
    uint64_t     base = buffers[eye].base[k];
    AxiLiteOpPtr op   = bench.write_at(reg::eye(eye, reg::kBufBaseHi), uint32_t(base >> 32),
                                       std::max(cycle, env.cycle() + 1));
    uint64_t armed = op->done ? op->accept_cycle : env.cycle();
    target[eye]      = k;
    target_band[eye] = stopped(eye) ? Band{-1, -1} : band_for(eye, armed);
    armings[eye].push_back({armed, k, target_band[eye]});
    return armed;
  }

  // Pose for the flip band computed for the new buffer, sent at once when the
  // band lies in the frame being prepared
  void flip_pose(int eye, Band band) {
    if (unit() >= flip_pose_chance || band.first != predictor.next_band(eye).first) return;
    if (issue(eye, band) < env.cycle() + 40) return;
    env.pose.queue(make_pose(eye, band.second, ++bench.seq[eye],
                             plan_homography(bench.pose_plan(eye), bench.setup[eye], random()), env.cycle()));
  }

  int mark_pairs(int eye, Band band) {
    uint64_t lines = uint64_t(band.first) * uint64_t(bench.setup[eye].v_active) + uint64_t(band.second) * vgm::kBandLines;
    marks.push_back({eye, lines * uint64_t(bench.setup[eye].h_active / 2)});
    return int(marks.size()) - 1;
  }

  int classify(const Rearm& event) {
    uint64_t pair = pair_delay;
    if (event.pair_mark >= 0 && marks[size_t(event.pair_mark)].first_offer)
      pair = marks[size_t(event.pair_mark)].first_offer - event.reference;
    if (event.offset < 0)
      TB_ERROR(env.cycle(), "renderer: eye %d buffer %d armed %lld cycles before the band that withdrew it", event.eye,
               event.buffer, (long long)-event.offset);
    if (event.offset <= int64_t(pair)) return kIssueToPair;
    if (uint64_t(event.offset) <= pair + after_span) return kAfterPair;
    return kLater;
  }

  // A buffer rewritten just before it is armed outside the windows
  void rewrite_and_log(int eye, int k, Rearm& event) {
    event.withdrawn = withdrawing(eye, k);
    rewrite(eye, k, event);
    event.window = kLater;
  }

  void record(Rearm event) {
    if (event.reference)
      TB_INFO("rearm: eye %d buffer %d rewritten at %llu, armed at %llu, %+lld cycles from the reference at %llu (%s), "
              "flip band %d of frame %d, %zu of its fills in flight at the rewrite and %zu at the arming%s",
              event.eye, event.buffer, (unsigned long long)event.rewrite, (unsigned long long)event.armed,
              (long long)event.offset, (unsigned long long)event.reference, kWindowNames[event.window],
              event.flip.second, event.flip.first, event.in_flight_rewrite, event.in_flight_arm,
              event.poisoned ? ", part answered SLVERR" : "");
    else
      TB_INFO("rearm: eye %d buffer %d rewritten at %llu, armed at %llu, not read before, flip band %d of frame %d%s",
              event.eye, event.buffer, (unsigned long long)event.rewrite, (unsigned long long)event.armed,
              event.flip.second, event.flip.first, event.poisoned ? ", part answered SLVERR" : "");
    rearms.push_back(event);
  }

  // ---------------------------------------------------------------------------
  // Episodes
  // ---------------------------------------------------------------------------
  // Cycles to leave for the BUF_BASE_LO write ahead of a timed arming
  static constexpr uint64_t kMargin = 16;

  bool wait_flip_taken(int eye) {
    predictor.advance(eye, env.cycle());
    return !predictor.flip_pending(eye);
  }

  // Flip from the current buffer A to B, then A rewritten and armed again at
  // an offset from the issue of B's flip band
  void plan_withdraw(int eye) {
    ++episodes[0];
    struct State {
      int      from, to, window;
      uint64_t arm_to = 0, planned = 0, withdraw_issue = 0;
      Band     band{-1, -1};
      int      mark = -1;
    };
    auto state  = std::make_shared<State>();
    state->from = current(eye);

    double chosen = unit() * (window_weight[0] + window_weight[1] + window_weight[2]);
    state->window = kLater;
    for (int w = 0; w < 3; ++w) {
      if (chosen < window_weight[w]) {
        state->window = w;
        break;
      }
      chosen -= window_weight[w];
    }
    int64_t p = int64_t(pair_delay), s = int64_t(after_span), l = int64_t(lead(eye));
    int64_t low[3]  = {1, p + 1, p + s + 1};
    int64_t high[3] = {p, p + s, p + s + int64_t(bench.setup[eye].h_total) * vgm::kBandLines};

    // Flip band of B whose arming window is still open and, for the early
    // windows, whose band before is on the stream in time
    Band band      = predictor.next_band(eye);
    int  candidate = 0, skip = state->window == kLater ? int(pick(0, 2)) : 0;
    for (int tries = 0; tries < 4 * bands(eye) + 4; ++tries, band = after(eye, band)) {
      uint64_t open  = band == predictor.next_band(eye) ? env.cycle() + 2 * kMargin : issue(eye, before(eye, band)) - l + 1;
      uint64_t close = issue(eye, band) - uint64_t(l);
      open = std::max(open, env.cycle() + 2 * kMargin);
      if (close < open) continue;
      bool in_time = band_free_cycle(eye, before(eye, band)) + kMargin <= uint64_t(int64_t(issue(eye, band)) + high[state->window]);
      if (!in_time) continue;
      if (candidate++ < skip) continue;
      state->band   = band;
      state->arm_to = uint64_t(pick(int64_t(open), int64_t(close)));
      break;
    }
    if (state->band.first < 0) {
      state->window = kLater;
      band = after(eye, predictor.next_band(eye));
      state->band   = band;
      state->arm_to = uint64_t(pick(int64_t(issue(eye, before(eye, band)) - l + 1), int64_t(issue(eye, band) - l)));
    }

    // B is the free one of the other two where there is one
    int others[2] = {(state->from + 1) % 3, (state->from + 2) % 3};
    if (unit() < 0.5) std::swap(others[0], others[1]);
    state->to = is_free(eye, others[0]) || !is_free(eye, others[1]) ? others[0] : others[1];

    steps[eye].push_back({[this, state] { return env.cycle() + kMargin >= state->arm_to; },
                          [this, eye, state, low, high] {
                            prepare(eye, state->to);
                            if (is_free(eye, state->to) && unit() < rewrite_chance) {
                              Rearm event;
                              rewrite_and_log(eye, state->to, event);
                              event.armed = arm(eye, state->to, state->arm_to);
                              finish_rearm(event);
                            } else {
                              arm(eye, state->to, state->arm_to);
                            }
                            prepare(eye, state->from);
                            Band flip = target_band[eye];
                            state->band           = flip;
                            state->withdraw_issue = issue(eye, flip);
                            state->mark           = mark_pairs(eye, flip);
                            flip_pose(eye, flip);
                            state->planned =
                                uint64_t(int64_t(state->withdraw_issue) + pick(low[state->window], high[state->window]));
                          }});
    steps[eye].push_back({[this, eye, state] {
                            return env.cycle() + 2 >= state->planned && is_free(eye, state->from);
                          },
                          [this, eye, state] {
                            Rearm event;
                            rewrite(eye, state->from, event);
                            event.withdrawn = state->band;
                            event.reference = state->withdraw_issue;
                            event.pair_mark = state->mark;
                            event.armed     = arm(eye, state->from, state->planned);
                            event.offset    = int64_t(event.armed) - int64_t(event.reference);
                            event.window    = classify(event);
                            finish_rearm(event);
                          }});
    steps[eye].push_back({[this, eye] { return wait_flip_taken(eye); }, [] {}});
  }

  // B armed and replaced by C before its band; B rewritten and armed again
  void plan_replace(int eye) {
    ++episodes[1];
    struct State {
      int      from, replaced, replacing;
      uint64_t arm_first = 0, arm_second = 0, planned = 0, reference = 0;
      bool     taken_over = false;
    };
    auto state  = std::make_shared<State>();
    state->from = current(eye);
    int others[2] = {(state->from + 1) % 3, (state->from + 2) % 3};
    if (unit() < 0.5) std::swap(others[0], others[1]);
    if (!is_free(eye, others[0]) && is_free(eye, others[1])) std::swap(others[0], others[1]);
    state->replaced  = others[0];
    state->replacing = others[1];

    // Arming window with room for both armings
    int64_t l    = int64_t(lead(eye));
    Band    band = predictor.next_band(eye);
    for (int tries = 0; tries < 2 * bands(eye) + 2; ++tries, band = after(eye, band)) {
      uint64_t open  = band == predictor.next_band(eye) ? env.cycle() : issue(eye, before(eye, band)) - uint64_t(l) + 1;
      uint64_t close = issue(eye, band) - uint64_t(l) - 8;
      open = std::max(open, env.cycle() + 2 * kMargin);
      if (close < open + 200) continue;
      state->arm_first  = uint64_t(pick(int64_t(open), int64_t(open + (close - open) / 3)));
      state->arm_second = uint64_t(pick(int64_t(state->arm_first + (close - state->arm_first) / 2), int64_t(close)));
      break;
    }
    if (!state->arm_first) {
      uint64_t until = env.cycle() + 200;
      steps[eye].push_back({[this, until] { return env.cycle() >= until; }, [] {}});
      return;
    }
    int64_t late = int64_t(pair_delay + after_span);

    steps[eye].push_back({[this, state] { return env.cycle() + kMargin >= state->arm_first; },
                          [this, eye, state] {
                            prepare(eye, state->replaced);
                            if (is_free(eye, state->replaced) && unit() < rewrite_chance) {
                              Rearm event;
                              rewrite_and_log(eye, state->replaced, event);
                              event.armed = arm(eye, state->replaced, state->arm_first);
                              finish_rearm(event);
                            } else {
                              arm(eye, state->replaced, state->arm_first);
                            }
                            flip_pose(eye, target_band[eye]);
                          }});
    steps[eye].push_back({[this, state] { return env.cycle() + kMargin >= state->arm_second; },
                          [this, eye, state, late] {
                            prepare(eye, state->replacing);
                            predictor.advance(eye, env.cycle());
                            uint64_t replaced = predictor.flips_replaced(eye);
                            state->reference  = arm(eye, state->replacing, state->arm_second);

                            // The model takes the new flip once its arming cycle has passed
                            env.run_until([&] { return env.cycle() >= state->reference + 2; }, 16, "the arming cycle");
                            predictor.advance(eye, env.cycle());
                            state->taken_over = predictor.flips_replaced(eye) == replaced + 1;
                            prepare(eye, state->replaced);
                            state->planned = std::max(env.cycle() + 1, state->reference + uint64_t(pick(2, late)));
                          }});
    steps[eye].push_back({[this, eye, state] {
                            return env.cycle() + 2 >= state->planned && is_free(eye, state->replaced);
                          },
                          [this, eye, state] {
                            Rearm event;
                            Band  withdrawing_at_rewrite = withdrawing(eye, state->replaced);
                            rewrite(eye, state->replaced, event);
                            event.reference = state->reference;
                            event.armed     = arm(eye, state->replaced, state->planned);
                            event.offset    = int64_t(event.armed) - int64_t(event.reference);
                            event.window    = state->taken_over ? kReplaced : kLater;
                            if (!state->taken_over) event.withdrawn = withdrawing_at_rewrite;
                            finish_rearm(event);
                          }});
    steps[eye].push_back({[this, eye] { return wait_flip_taken(eye); }, [] {}});
  }

  // The eye disabled, a buffer rewritten and armed while it is stopped, and
  // the eye enabled again on it
  void plan_restart(int eye) {
    ++episodes[2];
    restarting = true;
    struct State {
      uint64_t stop = 0, start = 0;
      int      frame = 0;
      Rearm    event;
    };
    auto state = std::make_shared<State>();
    uint32_t border = bench.setup[eye].border_mode ? 2u : 0u;

    steps[eye].push_back({[this] { return true; },
                          [this, eye, border] {
                            feeder->running[eye] = false;
                            env.write(reg::eye(eye, reg::kEyeCtrl), border);
                            commit(env, predictor);
                          }});
    steps[eye].push_back({[this, eye] {
                            if (!stopped(eye)) return false;
                            return predictor.stats(eye).frames_done >= predictor.next_band(eye).first &&
                                   env.cycle() > predictor.stop_cycle(eye) + 32;
                          },
                          [this, eye, state] {
                            state->stop  = predictor.stop_cycle(eye);
                            state->frame = predictor.next_band(eye).first;
                            int same     = current(eye);
                            int chosen   = same;
                            if (unit() < 0.5) chosen = (same + 1 + int(pick(0, 1))) % 3;
                            Rearm& event = state->event;
                            prepare(eye, chosen);
                            rewrite(eye, chosen, event);
                            event.reference = state->stop;
                            event.armed     = arm(eye, chosen, env.cycle());
                            event.offset    = int64_t(event.armed) - int64_t(event.reference);
                            event.window    = chosen == same ? kRestartSame : kRestartOther;
                            state->start    = env.cycle() + uint64_t(pick(20, 600));
                          }});
    steps[eye].push_back({[this, state] { return env.cycle() >= state->start; },
                          [this, eye, state, border] {
                            env.write(reg::eye(eye, reg::kEyeCtrl), 1u | border);
                            commit(env, predictor);
                            predictor.advance(eye, env.cycle());
                            feeder->next[eye]    = predictor.next_band(eye);
                            feeder->running[eye] = true;
                            restarting           = false;
                            state->event.flip    = {state->frame, 0};
                            if (predictor.stopping(eye))
                              TB_ERROR(env.cycle(), "rearm: eye %d did not start again", eye);
                            finish_rearm(state->event, false);
                          }});
    steps[eye].push_back({[this, eye, state] { return env.cycle() > issue(eye, {state->frame, 0}) + 2; }, [] {}});
  }

  void finish_rearm(Rearm& event, bool running = true) {
    uint64_t base = buffers[event.eye].base[event.buffer];
    event.in_flight_arm = env.axi.fills_outstanding_in(base, base + bytes[event.eye]);
    if (running) event.flip = band_for(event.eye, event.armed);
    if (event.window == kLater && event.withdrawn.first >= 0) {
      event.reference = issue(event.eye, event.withdrawn);
      event.offset    = int64_t(event.armed) - int64_t(event.reference);
      event.window    = classify(event);
    }
    record(event);
  }

  void plan(int eye) {
    bool restart = !restarting && !predictor.commit_pending() && predictor.next_band(eye).first >= restart_from;
    if (restart && restart_from > 0 && !episodes[2]) {
      plan_restart(eye);
      return;
    }
    double chosen  = unit() * (weight[0] + weight[1] + (restart ? weight[2] : 0.0));
    if (chosen < weight[0])
      plan_withdraw(eye);
    else if (chosen < weight[0] + weight[1])
      plan_replace(eye);
    else
      plan_restart(eye);
  }

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  void attach() {
    env.monitors.push_back([this](const TopPins& pins, const CycleInfo& info) {
      stats_port = pins.stats.available;
      if (info.in_reset) return;
      const AxiReadPins& axi = pins.axi;
      if (axi.arvalid && axi.arready && !(axi.arid & kIdMesh)) fills[id_eye(axi.arid)].push_back({info.cycle, axi.araddr});
      if (!stats_port) return;
      for (int eye = 0; eye < 2; ++eye) {
        bool offer = pins.stats.pair_offered[eye] || pins.stats.pair_taken[eye];
        for (PairMark& mark : marks)
          if (mark.eye == eye && offer && !mark.first_offer && pairs_taken[eye] == mark.pairs_before)
            mark.first_offer = info.cycle;
        pairs_taken[eye] += pins.stats.pair_taken[eye];
      }
    });
    for (int eye : eyes) {
      auto forward = env.sink(eye).on_chunk;
      env.sink(eye).on_chunk = [this, forward, eye](const Chunk& chunk) {
        if (chunk.user.start_of_frame) ++frame_seen[eye];
        uint64_t before = predictor.stats(eye).mismatched;
        forward(chunk);
        chunks[eye].push_back({frame_seen[eye], chunk.user.line, chunk.user.slice, chunk.user.copy_above,
                               predictor.stats(eye).mismatched != before});
      };
    }
  }

  // ---------------------------------------------------------------------------
  // Run and results
  // ---------------------------------------------------------------------------
  void run() {
    uint64_t limit = bench.frame_cycles(eyes[0]) * 8;
    while (!env.aborted()) {
      for (int eye : eyes) {
        if (!steps[eye].empty()) continue;
        // Episodes start once band 0 has issued, so that a current buffer is known
        predictor.advance(eye, env.cycle());
        Band next = predictor.next_band(eye);
        if (predictor.enabled(eye) && !predictor.stopping(eye) && next != Band{0, 0} && next.first < frames - 2)
          plan(eye);
      }
      bool busy = false;
      for (int eye : eyes) busy |= !steps[eye].empty() || predictor.next_band(eye) == Band{0, 0};
      if (!busy) break;
      for (int eye : eyes)
        if (steps[eye].empty() && predictor.next_band(eye) == Band{0, 0}) {
          uint64_t until = env.cycle() + 64;
          steps[eye].push_back({[this, until] { return env.cycle() >= until; }, [] {}});
        }
      if (!env.run_until(
              [&] {
                for (int eye : eyes)
                  if (!steps[eye].empty() && steps[eye].front().ready()) return true;
                return false;
              },
              limit, "the next renderer step"))
        break;
      for (int eye : eyes) {
        if (steps[eye].empty() || !steps[eye].front().ready()) continue;
        Step step = steps[eye].front();
        steps[eye].pop_front();
        step.run();
      }
    }
  }

  void score() {
    for (int eye : eyes) {
      // Bands from which each buffer is read: every change of buffer and every
      // rearmed flip band start a new stretch
      std::set<Band> starts;
      Band           next = predictor.next_band(eye);
      uint64_t       previous = ~0ull;
      for (Band band{0, 0}; band < next; band = after(eye, band)) {
        uint64_t base = 0;
        if (!predictor.band_buffer(eye, band.first, band.second, &base)) continue;
        if (base != previous) starts.insert(band);
        previous = base;
      }
      // An arming replaced by a later one before its band issued is not taken.
      // A buffer whose previous arming was replaced is scored from the
      // replacing arming.
      auto replacer = [&](size_t index) -> const Arming* {
        const Arming& arming = armings[eye][index];
        if (arming.band.first < 0) return nullptr;
        for (size_t later = index + 1; later < armings[eye].size(); ++later)
          if (armings[eye][later].cycle + 1 < issue(eye, arming.band)) return &armings[eye][later];
        return nullptr;
      };
      for (Rearm& event : rearms) {
        if (event.eye != eye || event.window == kRestartSame || event.window == kRestartOther) continue;
        size_t own = 0;
        while (own < armings[eye].size() && armings[eye][own].cycle != event.armed) ++own;
        if (own == armings[eye].size()) continue;
        event.taken = replacer(own) == nullptr;
        if (event.withdrawn.first >= 0 && (event.window == kIssueToPair || event.window == kAfterPair ||
                                           event.window == kLater))
          event.window = classify(event);
        for (size_t earlier = own; earlier-- > 0;) {
          if (armings[eye][earlier].buffer != event.buffer) continue;
          if (const Arming* replacing = replacer(earlier)) {
            event.window    = kReplaced;
            event.reference = replacing->cycle;
            event.offset    = int64_t(event.armed) - int64_t(event.reference);
          }
          break;
        }
      }
      for (const Rearm& event : rearms)
        if (event.eye == eye && event.taken) starts.insert(event.flip);

      for (Rearm& event : rearms) {
        if (event.eye != eye || !event.taken) continue;
        auto     end_band = starts.upper_bound(event.flip);
        Band     end      = end_band == starts.end() ? Band{1 << 30, 0} : *end_band;
        uint64_t end_cycle = end_band == starts.end() ? env.cycle() : issue(eye, end);
        uint64_t base = buffers[eye].base[event.buffer], taken = 0;
        if (!predictor.band_buffer(eye, event.flip.first, event.flip.second, &taken)) continue;
        if (taken != base)
          TB_ERROR(env.cycle(), "rearm: eye %d band %d of frame %d did not take buffer %d armed at %llu", eye,
                   event.flip.second, event.flip.first, event.buffer, (unsigned long long)event.armed);
        for (const ChunkRecord& chunk : chunks[eye]) {
          Band band{chunk.frame, chunk.line / vgm::kBandLines};
          if (band < event.flip || !(band < end)) continue;
          if (chunk.slice == 0) {
            ++event.lines;
            event.coded += !chunk.copy;
          }
          if (chunk.differ) {
            if (!event.differ++) event.first_differ = {chunk.frame, chunk.line};
            event.differ_lines.insert({chunk.frame, chunk.line});
          }
        }
        for (const auto& [cycle, address] : fills[eye]) {
          if (address < base || address >= base + bytes[eye]) continue;
          event.fills += cycle >= event.armed && cycle < end_cycle;
          event.withdrawn_fills += cycle >= event.reference && cycle < event.rewrite;
        }
      }
    }

    // An arm of a buffer that showed stale texels before may fail for that
    // earlier arm, so such arms are counted apart
    std::sort(rearms.begin(), rearms.end(), [](const Rearm& a, const Rearm& b) { return a.armed < b.armed; });
    std::set<std::pair<int, int>> failed;
    for (Rearm& event : rearms) {
      if (!event.taken) continue;
      event.after_failure = failed.count({event.eye, event.buffer}) != 0;
      if (event.differ) failed.insert({event.eye, event.buffer});
    }

    // Per window kind
    int      arms[kWindowCount] = {}, failing[kWindowCount] = {}, repeated[kWindowCount] = {}, replaced = 0;
    int      unchecked = 0;
    uint64_t differ[kWindowCount] = {};
    for (const Rearm& event : rearms) {
      if (!event.taken) {
        ++replaced;
        continue;
      }
      ++arms[event.window];
      differ[event.window] += event.differ;
      TB_INFO("rearm: eye %d buffer %d armed at %llu, %+lld cycles (%s), flip band %d of frame %d: %llu lines, %llu "
              "coded, %llu chunks differ, %llu fills", event.eye, event.buffer, (unsigned long long)event.armed,
              (long long)event.offset, event.reference ? kWindowNames[event.window] : "not read before",
              event.flip.second, event.flip.first,
              (unsigned long long)event.lines, (unsigned long long)event.coded, (unsigned long long)event.differ,
              (unsigned long long)event.fills);
      if (event.differ && event.after_failure) ++repeated[event.window];
      if (event.differ) {
        if (!failing[event.window]++)
          TB_INFO("rearm: first failure %s: eye %d buffer %d armed %+lld cycles from the reference at %llu, flip "
                  "band %d of frame %d, first differing line %d of frame %d, %llu fills of it after the arming",
                  kWindowNames[event.window], event.eye, event.buffer, (long long)event.offset,
                  (unsigned long long)event.reference, event.flip.second, event.flip.first, event.first_differ.second,
                  event.first_differ.first, (unsigned long long)event.fills);
        TB_INFO("rearm: failing eye %d buffer %d: %+lld cycles, %s%s, %zu of %llu coded lines differ, up to line %d "
                "of frame %d; %llu fills of it from the reference to the rewrite, %zu in flight at the rewrite, %zu at "
                "the arming", event.eye, event.buffer, (long long)event.offset, kWindowNames[event.window],
                event.after_failure ? " after an earlier failing arm of this buffer" : "", event.differ_lines.size(),
                (unsigned long long)event.coded, event.differ_lines.rbegin()->second,
                event.differ_lines.rbegin()->first, (unsigned long long)event.withdrawn_fills,
                event.in_flight_rewrite, event.in_flight_arm);
        TB_ERROR(env.cycle(), "rearm: eye %d buffer %d armed %+lld cycles from the reference (%s): %llu chunks of its "
                 "%llu lines from band %d of frame %d differ from the new image, first at line %d of frame %d",
                 event.eye, event.buffer, (long long)event.offset, kWindowNames[event.window],
                 (unsigned long long)event.differ, (unsigned long long)event.lines, event.flip.second,
                 event.flip.first, event.first_differ.second, event.first_differ.first);
      }
      if (event.coded == 0 && env.aborted())
        ++unchecked;
      else if (event.coded == 0)
        TB_ERROR(env.cycle(), "rearm: eye %d buffer %d armed at %llu, no coded line from band %d of frame %d was "
                 "checked", event.eye, event.buffer, (unsigned long long)event.armed, event.flip.second,
                 event.flip.first);
      else if (event.fills == 0)
        TB_ERROR(env.cycle(), "rearm: eye %d buffer %d armed at %llu, no fill of it for its %llu lines from band %d "
                 "of frame %d", event.eye, event.buffer, (unsigned long long)event.armed,
                 (unsigned long long)event.lines, event.flip.second, event.flip.first);
    }
    // Measured pair arrival after the withdrawing issue, statistics build only
    for (int eye : eyes) {
      int64_t shortest = 1 << 30, longest = -1;
      for (const Rearm& event : rearms) {
        if (event.eye != eye || event.pair_mark < 0 || !marks[size_t(event.pair_mark)].first_offer) continue;
        int64_t delay = int64_t(marks[size_t(event.pair_mark)].first_offer) - int64_t(event.reference);
        shortest = std::min(shortest, delay);
        longest  = std::max(longest, delay);
      }
      if (longest >= 0)
        TB_INFO("rearm: eye %d first pair of a withdrawing band %lld to %lld cycles after its issue", eye,
                (long long)shortest, (long long)longest);
    }
    TB_INFO("rearm: %d flip episodes, %d replaced flips, %d restarts, %d rewritten buffers armed and replaced "
            "before their band; pair arrival %s", episodes[0], episodes[1], episodes[2], replaced,
            stats_port ? "measured on the statistics port" : "taken as the case's pair_delay");
    for (int w = 0; w < kWindowCount; ++w)
      TB_INFO("rearm: %-45s %3d arms, %d with differing chunks (%d after an earlier failing arm of the buffer), "
              "%llu chunks", kWindowNames[w], arms[w], failing[w], repeated[w], (unsigned long long)differ[w]);

    if (unchecked)
      TB_ERROR(env.cycle(), "rearm: the run stopped early, %d arms have no coded line on the stream", unchecked);

    // Every window the case weights must have been reached
    bool wanted[kWindowCount] = {window_weight[0] > 0, window_weight[1] > 0, false, weight[1] > 0, false, false};
    for (int w = 0; w < kWindowCount; ++w)
      if (wanted[w] && arms[w] == 0) TB_ERROR(env.cycle(), "rearm: no arming fell %s", kWindowNames[w]);
    if (weight[2] > 0 && arms[kRestartSame] + arms[kRestartOther] == 0)
      TB_ERROR(env.cycle(), "rearm: no restart on a rewritten buffer");
  }
};

// -----------------------------------------------------------------------------
// Three buffers per eye rewritten and armed again at random times
// -----------------------------------------------------------------------------
// The renderer rewrites a buffer only once no band in flight or to come reads
// it and every line that read it is on the stream. It then arms it again,
// mostly near the issue of the flip band that withdrew it, after a replaced
// flip or while the eye is stopped. Every chunk is checked against the model.
void run_flip_rearm_random(TestContext& context) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  const CaseFile& cases = context.cases;
  RearmRun   run(bench);

  run.eyes           = cases.number("eyes", 2) == 1 ? std::vector<int>{0} : both_eyes();
  run.frames         = int(cases.number("frames", 12));
  run.restart_from   = int(cases.number("restart_from", 0));
  run.pair_delay     = uint64_t(cases.number("pair_delay", 62));
  run.after_span     = uint64_t(cases.number("after_span", bench.setup[0].h_total));
  run.stream_delay   = uint64_t(cases.number("stream_delay", 96));
  run.rewrite_chance = cases.real("rewrite_chance", run.rewrite_chance);
  run.error_chance   = cases.real("error_chance", run.error_chance);
  run.flip_pose_chance = cases.real("flip_pose_chance", run.flip_pose_chance);
  std::vector<double> weights = cases.list("episode_weights"), windows = cases.list("window_weights");
  for (size_t k = 0; k < 3 && k < weights.size(); ++k) run.weight[k] = weights[k];
  for (size_t k = 0; k < 3 && k < windows.size(); ++k) run.window_weight[k] = windows[k];
  predictor.allow_copy_above = cases.number("allow_misses", 0) != 0;
  env.axi.config().data_at_request = cases.text("memory_data", "beat") == "request";
  Log::get().set_max_printed(60);

  reset_block(env, predictor);
  std::vector<std::string> contents = {cases.text("content_a", "ramp"), cases.text("content_b", "zoneplate"),
                                       cases.text("content_c", "rings")};
  for (int eye : run.eyes) {
    EyeSetup& setup = bench.setup[eye];
    load_mesh(context, setup, setup.mesh_base, setup.mesh);
    run.bytes[eye]         = 64ull * uint64_t(setup.src_pitch) * uint64_t((setup.src_height + 3) / 4);
    run.buffers[eye].count = 3;
    for (int k = 0; k < 3; ++k) {
      EyeSetup buffer    = setup;
      buffer.buffer_base = setup.buffer_base + 0x2000000ull * uint64_t(k);
      buffer.content     = contents[size_t(k)];
      run.buffers[eye].base[k] = buffer.buffer_base;
      run.images[eye][k]       = load_content(context, buffer);
      run.bases[eye].push_back(run.images[eye][k]);
    }
  }

  run.attach();
  bench.start(run.eyes, uint64_t(cases.number("stagger", 700)));
  if (env.aborted()) return;
  PoseFeeder feeder(bench);
  feeder.fraction   = cases.real("pose_fraction", 0.8);
  feeder.last_frame = run.frames + 2;
  feeder.attach(run.eyes);
  run.feeder = &feeder;

  run.run();
  run_frames(env, predictor, run.eyes, run.frames, bench.frame_cycles(run.eyes[0]) * uint64_t(run.frames + 4));
  predictor.final_checks(run.frames);
  bench.check_counters(run.eyes);
  bench.check_poisoned(run.eyes);
  bench.check_integrity(run.eyes);
  check_frame_registers(bench, true);
  bench.check_commits();
  bench.report_memory();
  for (int eye : run.eyes) {
    if (env.aborted()) break;
    uint32_t replaced = env.read(reg::eye(eye, reg::kFlipReplaced));
    if (replaced != predictor.flips_replaced(eye))
      TB_ERROR(env.cycle(), "rearm: eye %d FLIP_REPLACED %u, expected %llu", eye, replaced,
               (unsigned long long)predictor.flips_replaced(eye));
  }

  // The arms are scored from what the stream showed, also after an abort
  run.score();
}

}  // namespace

TB_TEST(flip_rearm_random) { run_flip_rearm_random(context); }
TB_TEST(flip_rearm_random_one) { run_flip_rearm_random(context); }
TB_TEST(flip_rearm_random_single) { run_flip_rearm_random(context); }
TB_TEST(flip_rearm_random_long) { run_flip_rearm_random(context); }

// -----------------------------------------------------------------------------
// BUF_BASE_HI taken one cycle either side of the last cycle that reaches a band
// -----------------------------------------------------------------------------
// For each FLIP_LEAD of the case, a flip is armed by a write taken in the last
// cycle whose flip band is band b and in the cycle after it, then a pending
// flip for band b is replaced by writes taken two cycles and one cycle before
// band b issues. FLIP_STATUS, FLIP_REPLACED and the stream follow the model.
TB_TEST(flip_arm_edge) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  std::vector<double> leads = context.cases.list("flip_leads");
  if (leads.empty()) leads = {0};

  // Cold flips with FLIP_LEAD zero may miss their first lines
  predictor.allow_copy_above = true;
  reset_block(env, predictor);
  bench.setup[0].flip_lead = uint32_t(leads[0]);
  load_mesh(context, bench.setup[0], bench.setup[0].mesh_base, bench.setup[0].mesh);
  Buffers buffers = load_buffers(bench, 0, {"ramp", "zoneplate", "rings"});
  bench.start({0}, 0);
  if (env.aborted()) return;
  PoseFeeder feeder(bench);
  feeder.attach({0});

  int  next    = 1;
  auto arm     = [&](uint64_t cycle) {
    env.write(reg::eye(0, reg::kBufBaseLo), uint32_t(buffers.base[next]));
    bool         on_time = false;
    AxiLiteOpPtr op      = bench.write_at(reg::eye(0, reg::kBufBaseHi), uint32_t(buffers.base[next] >> 32), cycle, &on_time);
    if (!on_time)
      TB_ERROR(env.cycle(), "flip_arm_edge: BUF_BASE_HI taken at %llu, planned %llu",
               (unsigned long long)op->accept_cycle, (unsigned long long)cycle);
    next = next % 2 + 1;
    return op->accept_cycle;
  };
  // Band b, the first with room for both armings ahead of it
  auto band_ahead = [&](uint64_t room) {
    predictor.advance(0, env.cycle());
    auto band = predictor.next_band(0);
    while (predictor.issue_cycle(0, band.first, band.second) < env.cycle() + room)
      if (++band.second == predictor.bands(0)) band = {band.first + 1, 0};
    return band;
  };
  int checked = 0;
  for (double value : leads) {
    uint32_t lead = uint32_t(value);
    if (lead != bench.setup[0].flip_lead) {
      env.write(reg::eye(0, reg::kFlipLead), lead);
      commit(env, predictor);
      wait_commit_clear(env, predictor, bench.frame_cycles(0) * 2);
      bench.setup[0].flip_lead = lead;
    }
    uint64_t reach = 1 + std::max<uint32_t>(lead, 1);  // write to the first issue it can take

    for (int step = 0; step < 4 && !env.aborted(); ++step) {
      auto     band    = band_ahead(reach + 700);
      uint64_t issue   = predictor.issue_cycle(0, band.first, band.second);
      bool     pending = step >= 2;
      if (pending) arm(issue - reach - 600);
      predictor.advance(0, env.cycle());
      uint64_t replaced = predictor.flips_replaced(0);
      uint32_t counted  = env.read(reg::eye(0, reg::kFlipReplaced));
      uint64_t planned  = pending ? issue - 2 + uint64_t(step - 2) : issue - reach + uint64_t(step);
      uint64_t taken    = arm(planned);
      auto     target   = predictor.flip_band(0, taken);
      uint32_t status   = env.read(reg::eye(0, reg::kFlipStatus));
      uint32_t counted_after = env.read(reg::eye(0, reg::kFlipReplaced));
      predictor.advance(0, env.cycle());
      TB_INFO("flip_arm_edge: FLIP_LEAD %u, band %d of frame %d issues at %llu, %s write taken %lld cycles before it; "
              "predicted flip band %d of frame %d and %llu replaced, FLIP_STATUS 0x%03x, FLIP_REPLACED +%u", lead,
              band.second, band.first, (unsigned long long)issue, pending ? "replacing" : "arming",
              (long long)(int64_t(issue) - int64_t(taken)), target.second, target.first,
              (unsigned long long)(predictor.flips_replaced(0) - replaced), status, counted_after - counted);
      if (status != (0x100u | uint32_t(target.second)))
        TB_ERROR(env.cycle(), "flip_arm_edge: FLIP_STATUS 0x%03x, expected band %d with FLIP_PENDING", status,
                 target.second);
      if (counted_after - counted != predictor.flips_replaced(0) - replaced)
        TB_ERROR(env.cycle(), "flip_arm_edge: FLIP_REPLACED grew by %u, expected %llu", counted_after - counted,
                 (unsigned long long)(predictor.flips_replaced(0) - replaced));
      ++checked;
      uint64_t after = predictor.issue_cycle(0, target.first, target.second) + 16;
      env.run_until([&] { return env.cycle() > after; }, bench.frame_cycles(0) * 2, "the flip band");
    }
  }

  int frames = predictor.stats(0).frames_done + 1;
  run_frames(env, predictor, {0}, frames, bench.frame_cycles(0) * 3);
  predictor.final_checks(frames);
  bench.check_counters({0});
  bench.check_integrity({0});
  TB_INFO("flip_arm_edge: %d armings checked at their edges", checked);
  if (checked != 4 * int(leads.size())) TB_ERROR(env.cycle(), "flip_arm_edge: %d armings checked", checked);
}

}  // namespace tb
