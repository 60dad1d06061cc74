// =============================================================================
// tb_slice_enc.cpp : slice encoder testbench against the codec model
// =============================================================================
#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vvgm_slice_enc.h"
#include "Vvgm_slice_enc___024root.h"
#include "tb_common.h"
#include "tb_enc_case.h"
#include "verilated.h"
#include "vgm_codec.h"
#include "vgm_content.h"

namespace {

// -----------------------------------------------------------------------------
// Constants of the encoder under test
// -----------------------------------------------------------------------------
constexpr int kRateWords = 256;
constexpr int kChunkSlots = 4;
constexpr int kMaxChunkWords = 85;   // 10 bpp at 540 pixels, the room threshold
// Last pixel to chunk done, the bound this testbench holds the encoder to
constexpr int kChunkTail = 22;
constexpr int kResetCycles = 4;
constexpr int kLineTail = 24;        // shortest line time past the pixels
constexpr int kDrainCycles = 40000;
constexpr int kMaxReports = 8;

int chunk_words(int width, bool bpp10) {
  return int((vgm::chunk_bytes(width, bpp10) + 7) / 8);
}

// -----------------------------------------------------------------------------
// One slice line in coding order
// -----------------------------------------------------------------------------
struct LineRecord {
  int                   frame = 0;
  int                   line = 0;
  bool                  coded = false;
  bool                  first_line = false;
  bool                  bpp10 = false;
  int                   width = 0;
  std::vector<uint8_t>  expected;     // model chunk
  std::vector<vgm::Ycc> model_recon;  // model encoder reconstruction
  std::vector<vgm::Ycc> rtl_recon;    // encoder reconstruction, probed
  std::vector<uint8_t>  rtl_chunk;    // bytes read by the packer model
  std::vector<vgm::GroupRecord> model_groups;
  std::vector<vgm::GroupRecord> rtl_groups;  // mode, qp and bits, probed
  bool                  chunk_done = false;
  bool                  popped = false;
  uint64_t              first_pixel_cycle = 0;
  uint64_t              last_pixel_cycle = 0;
  uint64_t              done_cycle = 0;
};
using LinePtr = std::shared_ptr<LineRecord>;

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
class EncBench {
 public:
  EncBench(const tb::EncCase& c, const std::string& work, VerilatedContext* context)
      : case_(c), work_(work), rng_(c.seed), context_(context), dut_(new Vvgm_slice_enc(context)) {
    for (const auto& list : case_.content_lists) {
      std::vector<vgm::ContentItem> items = vgm::load_content_list(list);
      items_.insert(items_.end(), items.begin(), items.end());
    }
  }

  int run();

 private:
  // Stimulus
  int                          line_cycles(int frame) const;
  const std::vector<uint32_t>& frame_pixels(int frame, int width);
  int  content_index(int frame) const { return case_.all_slices ? frame / 4 : frame; }
  int  frame_slice(int frame) const { return case_.all_slices ? frame % 4 : case_.slice; }
  void report_psnr();
  void check_coverage();
  void start_frame(int frame);
  void issue_line(int frame, int line);
  void do_reset(int cycles);

  // Cycle
  void tick();
  void drive_packer();
  void sample_outputs();
  void check_room(bool room);
  void retire_lines();

  void fail(const std::string& what);
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  int  pick(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }

  const tb::EncCase&                           case_;
  std::string                                  work_;
  std::mt19937_64                              rng_;
  VerilatedContext*                            context_;
  std::unique_ptr<Vvgm_slice_enc>              dut_;
  std::vector<vgm::ContentItem>                items_;
  std::map<std::string, std::vector<uint32_t>> rendered_;
  std::vector<uint32_t>                        random_frame_;

  uint64_t cycle_ = 0;
  int      errors_ = 0;
  int      reports_ = 0;
  int      lines_checked_ = 0;
  int      copies_ = 0;
  int      room_checks_ = 0;
  int      room_low_ = 0;
  int      read_ahead_ = 0;
  int      tail_max_ = 0;
  int      groups_checked_ = 0;
  int      mode_hits_[3] = {0, 0, 0};
  int      qp_hits_[vgm::kQpMax + 1] = {};        // rate-control qp of each group
  int      coded_qp_hits_[vgm::kQpMax + 1] = {};  // qp each group's quantizer used
  int      guard_raised_ = 0;                     // midpoint groups above their qp
  int      peak_fullness_[2] = {INT_MIN, INT_MIN};  // model's lagged fullness at 8 and 10 bpp

  // Model state
  std::unique_ptr<vgm::SliceEncoder> encoder_;
  std::unique_ptr<vgm::SliceDecoder> decoder_;
  std::deque<LinePtr>                log_;       // every line, for the decoder
  std::deque<LinePtr>                capture_;   // coded lines awaiting reconstruction
  std::deque<LinePtr>                chunks_;    // coded lines awaiting their chunk
  std::deque<LinePtr>                done_wait_; // coded lines awaiting chunk done

  // Line buffer side
  int                   frame_width_ = 0;
  bool                  frame_bpp10_ = false;
  const uint32_t*       line_source_ = nullptr;
  std::vector<uint64_t> pixel_cycles_;
  size_t                next_pixel_ = 0;
  LinePtr               current_;

  // Packer side
  bool      reading_ = false;
  size_t    read_index_ = 0;  // chunks read in full and not yet popped
  int       words_issued_ = 0;
  int       words_total_ = 0;
  int       pop_delay_ = 0;
  int       stall_left_ = 0;
  bool      read_pending_ = false;
  LinePtr   read_target_;
  bool      pop_now_ = false;
  int       complete_chunks_ = 0;
  // Chunks of every content item in stream order, for the decoder
  std::map<int, std::vector<std::vector<uint8_t>>> item_chunks_;
  uint64_t  last_pop_cycle_ = 0;
  uint64_t  last_done_cycle_ = 0;
};

void EncBench::fail(const std::string& what) {
  ++errors_;
  if (reports_++ < kMaxReports) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
}

int EncBench::line_cycles(int frame) const {
  int width = case_.widths[size_t(frame) % case_.widths.size()];
  int cycles = case_.h_total ? case_.h_total : width * case_.pix_gap_max + case_.h_extra;
  if (cycles < width * case_.pix_gap_max + kLineTail)
    throw std::runtime_error("line time of " + std::to_string(cycles) + " cycles too short for the pixels");
  return cycles;
}

const std::vector<uint32_t>& EncBench::frame_pixels(int frame, int width) {
  const std::string& name = case_.contents[size_t(content_index(frame)) % case_.contents.size()];
  int                eye_width = 4 * width;
  if (name == "random") {
    random_frame_.resize(size_t(eye_width) * size_t(case_.lines));
    for (auto& p : random_frame_) p = uint32_t(rng_()) & ((1u << 30) - 1u);
    return random_frame_;
  }
  std::string key = name + "_" + std::to_string(eye_width);
  auto        found = rendered_.find(key);
  if (found != rendered_.end()) return found->second;
  for (const auto& item : items_) {
    if (item.name == name)
      return rendered_[key] = vgm::render_content(item, eye_width, case_.lines, work_);
  }
  throw std::runtime_error("content item not in the list: " + name);
}

// -----------------------------------------------------------------------------
// Clock and reset
// -----------------------------------------------------------------------------
void EncBench::tick() {
  dut_->clk = 0;
  dut_->eval();
  context_->timeInc(1);
  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);
  ++cycle_;
}

void EncBench::do_reset(int cycles) {
  dut_->rst_n = 0;
  dut_->lb_enc_line_valid = 0;
  dut_->lb_enc_pix_valid = 0;
  dut_->pack_enc_rd_en = 0;
  dut_->pack_enc_chunk_pop = 0;
  dut_->clk = 0;
  dut_->eval();
  for (int i = 0; i < cycles; ++i) tick();
  dut_->clk = 0;
  dut_->rst_n = 1;
  dut_->eval();

  // Everything in flight is gone with the reset
  capture_.clear();
  chunks_.clear();
  done_wait_.clear();
  while (!log_.empty()) log_.pop_back();
  current_.reset();
  pixel_cycles_.clear();
  next_pixel_ = 0;
  reading_ = false;
  read_index_ = 0;
  read_target_.reset();
  read_pending_ = false;
  pop_now_ = false;
  complete_chunks_ = 0;
  encoder_.reset();
  decoder_.reset();
}

// -----------------------------------------------------------------------------
// Line buffer model
// -----------------------------------------------------------------------------
void EncBench::start_frame(int frame) {
  frame_width_ = case_.widths[size_t(frame) % case_.widths.size()];
  frame_bpp10_ = case_.bpps[size_t(frame) % case_.bpps.size()] == 10;
  if (!encoder_ || encoder_->slice_width() != frame_width_)
    encoder_.reset(new vgm::SliceEncoder(frame_width_, frame_bpp10_));
  encoder_->set_bpp10(frame_bpp10_);
}

void EncBench::issue_line(int frame, int line) {
  const std::vector<uint32_t>& pixels = frame_pixels(frame, frame_width_);
  bool forced = false;
  for (const auto& point : case_.copy_lines)
    if (point.frame == frame && point.line == line) forced = true;
  if (case_.copy_rate > 0 && chance(case_.copy_rate)) forced = true;

  // The line buffer samples room in the slot cycle
  bool room = dut_->enc_lb_room;
  check_room(room);
  bool copy = forced || !room;
  if (!room) ++room_low_;

  auto rec = std::make_shared<LineRecord>();
  rec->frame = frame;
  rec->line = line;
  rec->coded = !copy;
  rec->first_line = line == 0;
  rec->bpp10 = frame_bpp10_;
  rec->width = frame_width_;

  dut_->lb_enc_line_valid = 1;
  const FieldMap& cmd_map = line_cmd_map();
  uint64_t        cmd = 0;
  cmd_map.set(cmd, "line", uint64_t(line));
  cmd_map.set(cmd, "first_line", rec->first_line);
  cmd_map.set(cmd, "last_line", line == case_.lines - 1);
  cmd_map.set(cmd, "frame_tag", uint64_t(frame));
  cmd_map.set(cmd, "copy_above", copy);
  cmd_map.set(cmd, "bpp10", rec->bpp10);
  cmd_map.set(cmd, "slice_width", uint64_t(frame_width_));
  dut_->lb_enc_line = cmd;

  if (copy) {
    ++copies_;
    encoder_->copy_above_line(rec->first_line);
  } else {
    line_source_ = &pixels[size_t(line) * size_t(4 * frame_width_) + size_t(frame_slice(frame) * frame_width_)];
    rec->expected = encoder_->encode_line(line_source_, rec->first_line);
    rec->model_recon = encoder_->recon();
    rec->model_groups = encoder_->groups();
    pixel_cycles_.clear();
    uint64_t at = cycle_ + uint64_t(pick(1, 3));
    for (int i = 0; i < frame_width_; ++i) {
      pixel_cycles_.push_back(at);
      at += uint64_t(pick(case_.pix_gap_min, case_.pix_gap_max));
    }
    next_pixel_ = 0;
    capture_.push_back(rec);
    chunks_.push_back(rec);
    done_wait_.push_back(rec);
  }
  current_ = rec;
  log_.push_back(rec);
}

// Independent room expectation from the chunks the testbench knows about
void EncBench::check_room(bool room) {
  if (cycle_ < last_pop_cycle_ + 3 || cycle_ < last_done_cycle_ + 3 || !capture_.empty() ||
      !done_wait_.empty())
    return;
  int used = 0;
  for (const auto& rec : chunks_) used += chunk_words(rec->width, rec->bpp10);
  // Room is judged against the largest chunk, because the next line's bit rate
  // and width are not known when the line buffer samples it
  bool expected = (kRateWords - used >= kMaxChunkWords) && complete_chunks_ < kChunkSlots;
  ++room_checks_;
  if (room != expected)
    fail("enc_lb_room " + std::to_string(room) + ", expected " + std::to_string(expected) +
         " with " + std::to_string(used) + " words and " + std::to_string(complete_chunks_) +
         " chunks held");
}

// -----------------------------------------------------------------------------
// Packer model
// -----------------------------------------------------------------------------
void EncBench::drive_packer() {
  dut_->pack_enc_rd_en = 0;
  dut_->pack_enc_chunk_pop = 0;
  pop_now_ = false;

  if (stall_left_ > 0) {
    --stall_left_;
  } else if (case_.packer == tb::PackerMode::kStall && chance(case_.stall_rate)) {
    stall_left_ = pick(case_.stall_min, case_.stall_max);
  }
  bool stalled = stall_left_ > 0;
  bool eager = case_.packer == tb::PackerMode::kEager;

  // Pop the oldest chunk a few cycles after its last word
  if (read_index_ > 0 && !stalled && --pop_delay_ <= 0) {
    dut_->pack_enc_chunk_pop = 1;
    pop_now_ = true;
  }

  // Start a chunk. The oldest one waits for enc_pack_chunk_avail. A later one
  // may be read ahead of the pop before it once the testbench has seen it
  // complete, which the encoder allows.
  if (!reading_ && !stalled && read_index_ < chunks_.size()) {
    LinePtr next = chunks_[read_index_];
    bool    start = false;
    if (read_index_ == 0) {
      start = dut_->enc_pack_chunk_avail && (eager || chance(case_.packer_start));
      if (start && !next->chunk_done)
        fail("chunk available before its line finished (line " + std::to_string(next->line) + ")");
    } else if (!eager) {
      start = next->chunk_done && cycle_ > next->done_cycle + 1 && chance(case_.packer_start);
    }
    if (start) {
      if (read_index_ > 0) ++read_ahead_;
      reading_ = true;
      words_total_ = chunk_words(next->width, next->bpp10);
      words_issued_ = 0;
      next->rtl_chunk.clear();
    }
  } else if (!reading_ && dut_->enc_pack_chunk_avail && chunks_.empty()) {
    fail("enc_pack_chunk_avail with no coded line outstanding");
  }

  // Read words. As in the packer, every word waits for enc_pack_chunk_avail,
  // which the encoder drops in the cycles its one RAM port writes.
  read_target_.reset();
  if (reading_ && !stalled && dut_->enc_pack_chunk_avail && (eager || chance(case_.packer_read))) {
    dut_->pack_enc_rd_en = 1;
    read_target_ = chunks_[read_index_];
    if (++words_issued_ == words_total_) {
      reading_ = false;
      if (read_index_ == 0) pop_delay_ = eager ? 1 : pick(1, 4);
      ++read_index_;
    }
  }
  read_pending_ = dut_->pack_enc_rd_en;
}

// -----------------------------------------------------------------------------
// After each rising edge
// -----------------------------------------------------------------------------
void EncBench::sample_outputs() {
  Vvgm_slice_enc___024root* root = dut_->rootp;

  // Read data one cycle after the read
  if (read_pending_ && read_target_) {
    uint64_t word = dut_->enc_pack_rd_data;
    for (int lane = 0; lane < 8; ++lane) read_target_->rtl_chunk.push_back(uint8_t(word >> (8 * lane)));
  }
  if (pop_now_ && !chunks_.empty()) {
    LinePtr rec = chunks_.front();
    chunks_.pop_front();
    if (--read_index_ > 0) pop_delay_ = pick(1, 4);
    rec->rtl_chunk.resize(rec->expected.size());
    rec->popped = true;
    --complete_chunks_;
    last_pop_cycle_ = cycle_;
  }

  // Mode, qp and cost of each group, in its decision cycle
  if ((root->vgm_slice_enc__DOT__group_phase_q >> 6) & 1u) {
    if (capture_.empty()) {
      fail("group decided outside a coded line");
    } else {
      vgm::GroupRecord group{};
      int              code = root->vgm_slice_enc__DOT__u_quant__DOT__mode;
      group.mode = code == 0 ? vgm::kModePredicted : code == 2 ? vgm::kModeMidpoint : vgm::kModeFlat;
      group.qp = root->vgm_slice_enc__DOT__rate_qp_q;
      group.midpoint_qp = root->vgm_slice_enc__DOT__rate_mid_qp_q;
      group.bits = root->vgm_slice_enc__DOT__u_quant__DOT__cost;
      capture_.front()->rtl_groups.push_back(group);
    }
  }

  // Reconstruction of every coded group
  if (root->vgm_slice_enc__DOT__quant_out_valid_q) {
    if (capture_.empty()) {
      fail("reconstructed group outside a coded line");
    } else {
      LinePtr rec = capture_.front();
      int     count = root->vgm_slice_enc__DOT__quant_out_count_q;
      int     x = root->vgm_slice_enc__DOT__quant_out_x_q;
      auto    sext11 = [](uint32_t v) { return int(v & 0x3ff) - int(v & 0x400); };
      if (x != int(rec->rtl_recon.size()))
        fail("group reconstruction at pixel " + std::to_string(x) + ", expected " +
             std::to_string(rec->rtl_recon.size()));
      for (int j = 0; j < count; ++j) {
        uint32_t word = root->vgm_slice_enc__DOT__quant_out_recon_q[j];
        rec->rtl_recon.push_back(vgm::Ycc{int((word >> 22) & 0x3ff), sext11(word >> 11), sext11(word)});
      }
      if (int(rec->rtl_recon.size()) >= rec->width) capture_.pop_front();
    }
  }

  // Chunk completion and its latency at the full pixel rate
  if (root->vgm_slice_enc__DOT__bitpack_chunk_done) {
    if (done_wait_.empty()) {
      fail("chunk completed with no coded line outstanding");
    } else {
      LinePtr rec = done_wait_.front();
      done_wait_.pop_front();
      rec->chunk_done = true;
      rec->done_cycle = cycle_;
      ++complete_chunks_;
      last_done_cycle_ = cycle_;
      int tail = int(rec->done_cycle - rec->last_pixel_cycle);
      tail_max_ = std::max(tail_max_, tail);
      if (case_.check_rate && tail > kChunkTail)
        fail("chunk of line " + std::to_string(rec->line) + " done " + std::to_string(tail) +
             " cycles after its last pixel, bound " + std::to_string(kChunkTail));
    }
  }
}

// -----------------------------------------------------------------------------
// Decoder and comparisons, in line order
// -----------------------------------------------------------------------------
void EncBench::retire_lines() {
  while (!log_.empty()) {
    LinePtr rec = log_.front();
    if (rec->coded && (int(rec->rtl_recon.size()) != rec->width || !rec->popped)) break;
    log_.pop_front();

    if (!decoder_ || decoder_->slice_width() != rec->width)
      decoder_.reset(new vgm::SliceDecoder(rec->width, rec->bpp10));
    decoder_->set_bpp10(rec->bpp10);

    std::string where = "frame " + std::to_string(rec->frame) + " line " + std::to_string(rec->line);
    if (case_.psnr) {
      auto& chunks = item_chunks_[content_index(rec->frame)];
      chunks.resize(size_t(4 * case_.lines));
      chunks[size_t(4 * rec->line + frame_slice(rec->frame))] = rec->coded ? rec->rtl_chunk : std::vector<uint8_t>();
    }
    if (!rec->coded) {
      std::vector<uint8_t> copy(vgm::chunk_bytes(rec->width, rec->bpp10), 0);
      copy[0] = vgm::kCopyAboveHeader;
      decoder_->decode_chunk(copy.data(), copy.size(), rec->first_line);
      continue;
    }

    // Bitstream
    for (size_t i = 0; i < rec->expected.size(); ++i) {
      if (rec->rtl_chunk[i] != rec->expected[i]) {
        char text[96];
        std::snprintf(text, sizeof text, " chunk byte %zu is 0x%02x, model 0x%02x", i, rec->rtl_chunk[i],
                      rec->expected[i]);
        fail(where + text);
        break;
      }
    }

    // Groups against the model encoder's record, and the chunk bound
    size_t rtl_bits = vgm::kHeaderBits;
    for (const auto& group : rec->rtl_groups) rtl_bits += size_t(group.bits);
    if (rtl_bits > 8 * vgm::chunk_bytes(rec->width, rec->bpp10))
      fail(where + " coded " + std::to_string(rtl_bits) + " bits, over the chunk");
    if (rec->rtl_groups.size() != rec->model_groups.size()) {
      fail(where + " " + std::to_string(rec->rtl_groups.size()) + " groups decided, model " +
           std::to_string(rec->model_groups.size()));
    } else {
      for (size_t g = 0; g < rec->rtl_groups.size(); ++g) {
        const vgm::GroupRecord& got = rec->rtl_groups[g];
        const vgm::GroupRecord& want = rec->model_groups[g];
        bool mid = got.mode == vgm::kModeMidpoint;
        if (got.mode != want.mode || got.qp != want.qp || got.bits != want.bits ||
            (mid && got.midpoint_qp != want.midpoint_qp)) {
          char text[200];
          std::snprintf(text, sizeof text,
                        " group %zu mode %d qp %d midpoint qp %d bits %d, model mode %d qp %d midpoint qp %d bits %d",
                        g, got.mode, got.qp, got.midpoint_qp, got.bits, want.mode, want.qp, want.midpoint_qp,
                        want.bits);
          fail(where + text);
          break;
        }
        ++mode_hits_[got.mode];
        ++qp_hits_[got.qp];
        peak_fullness_[rec->bpp10] = std::max(peak_fullness_[rec->bpp10], want.fullness);
        ++coded_qp_hits_[mid ? got.midpoint_qp : got.qp];
        if (mid && got.midpoint_qp > got.qp) ++guard_raised_;
        ++groups_checked_;
      }
    }

    // Reconstruction against the model encoder and the model decoder
    try {
      decoder_->decode_chunk(rec->rtl_chunk.data(), rec->rtl_chunk.size(), rec->first_line);
    } catch (const std::exception& error) {
      fail(where + " model decoder rejected the chunk: " + error.what());
      continue;
    }
    if (!decoder_->padding_zero()) fail(where + " padding not zero");
    for (int x = 0; x < rec->width; ++x) {
      const vgm::Ycc& got = rec->rtl_recon[size_t(x)];
      if (got != rec->model_recon[size_t(x)] || got != decoder_->recon()[size_t(x)]) {
        const vgm::Ycc& want = rec->model_recon[size_t(x)];
        char            text[160];
        std::snprintf(text, sizeof text, " pixel %d recon (%d,%d,%d), model (%d,%d,%d)", x, got.y, got.co,
                      got.cg, want.y, want.co, want.cg);
        fail(where + text);
        break;
      }
    }
    ++lines_checked_;
  }
}

// -----------------------------------------------------------------------------
// Main loop
// -----------------------------------------------------------------------------
int EncBench::run() {
  uint64_t budget = kDrainCycles;
  for (int frame = 0; frame < case_.frames; ++frame)
    budget += uint64_t(case_.lines) * uint64_t(line_cycles(frame));
  do_reset(kResetCycles);

  for (int frame = 0; frame < case_.frames; ++frame) {
    start_frame(frame);
    int h_total = line_cycles(frame);
    for (int line = 0; line < case_.lines; ++line) {
      bool reset_here = false;
      for (const auto& point : case_.resets)
        if (point.frame == frame && point.line == line) reset_here = true;

      for (int slot = 0; slot < h_total; ++slot) {
        dut_->lb_enc_line_valid = 0;
        dut_->lb_enc_pix_valid = 0;
        if (slot == 0) issue_line(frame, line);
        if (current_ && current_->coded && next_pixel_ < pixel_cycles_.size() &&
            pixel_cycles_[next_pixel_] == cycle_) {
          if (next_pixel_ == 0) current_->first_pixel_cycle = cycle_;
          current_->last_pixel_cycle = cycle_;
          dut_->lb_enc_pix_valid = 1;
          dut_->lb_enc_pix = line_source_[next_pixel_++];
        }
        drive_packer();
        tick();
        sample_outputs();
        retire_lines();
        dut_->clk = 0;
        dut_->eval();
        if (Verilated::gotFinish() || errors_ > 100) break;

        // Reset in the middle of a coded line; the next frame starts in the
        // first cycle after it
        if (reset_here && slot == h_total / 2) {
          do_reset(kResetCycles);
          break;
        }
      }
      if (reset_here) line = case_.lines;
      if (Verilated::gotFinish() || errors_ > 100) break;
    }
  }

  // Drain the rate buffer
  dut_->lb_enc_line_valid = 0;
  dut_->lb_enc_pix_valid = 0;
  while (!log_.empty() && cycle_ < budget && !Verilated::gotFinish()) {
    drive_packer();
    tick();
    sample_outputs();
    retire_lines();
    dut_->clk = 0;
    dut_->eval();
  }
  if (!log_.empty()) fail("watchdog: " + std::to_string(log_.size()) + " lines never retired");
  if (Verilated::gotFinish()) fail("simulation stopped, assertion failed");
  if (lines_checked_ == 0) fail("no coded line was checked");
  if (case_.require_coverage) check_coverage();
  for (int qp : case_.require_rate_qp)
    if (qp_hits_[qp] == 0) fail("no group had rate-control qp " + std::to_string(qp));
  if (case_.psnr) report_psnr();

  for (int bpp10 = 0; bpp10 < 2; ++bpp10)
    if (peak_fullness_[bpp10] != INT_MIN)
      std::printf("largest lagged fullness at %d bpp: %d bits\n", bpp10 ? 10 : 8, peak_fullness_[bpp10]);

  dut_->final();
  std::printf(
      "%s %s: %d coded lines checked, %d copy-above, %d room checks, %d slots without room, "
      "%d chunks read ahead of a pop, last pixel to chunk done at most %d cycles, %llu cycles, "
      "%d groups equal to the model (predicted %d, midpoint %d, flat %d, %d midpoint groups raised by the guard), "
      "groups per rate-control qp",
      errors_ ? "FAIL" : "PASS", case_.name.c_str(), lines_checked_, copies_, room_checks_, room_low_, read_ahead_,
      tail_max_, (unsigned long long)cycle_, groups_checked_, mode_hits_[vgm::kModePredicted],
      mode_hits_[vgm::kModeMidpoint], mode_hits_[vgm::kModeFlat], guard_raised_);
  for (int qp = 0; qp <= vgm::kQpMax; ++qp) std::printf(" %d", qp_hits_[qp]);
  std::printf(", per coded qp");
  for (int qp = 0; qp <= vgm::kQpMax; ++qp) std::printf(" %d", coded_qp_hits_[qp]);
  std::printf("\n");
  return errors_ ? 1 : 0;
}

// -----------------------------------------------------------------------------
// Coverage and PSNR
// -----------------------------------------------------------------------------
// Quantizer coverage counts the qp each group was coded at, the midpoint qp
// for midpoint groups, as the interface specification, section 10.7, defines
// it. Not every rate-control qp occurs.
void EncBench::check_coverage() {
  const char* names[3] = {"predicted", "midpoint", "flat"};
  for (int mode = 0; mode < 3; ++mode)
    if (mode_hits_[mode] == 0) fail(std::string("no ") + names[mode] + " group was coded");
  for (int qp = 0; qp <= vgm::kQpMax; ++qp)
    if (coded_qp_hits_[qp] == 0) fail("no group was coded at qp " + std::to_string(qp));
}

// Decodes the design's chunks of each content item with the model decoder
void EncBench::report_psnr() {
  if (!case_.all_slices || case_.frames % 4 != 0) {
    fail("PSNR needs all_slices and four frames per content item");
    return;
  }
  double sum = 0.0;
  int    items = 0;
  int    width = case_.widths[0];
  bool   bpp10 = case_.bpps[0] == 10;
  for (int item = 0; item < case_.frames / 4; ++item) {
    const std::string& name = case_.contents[size_t(item) % case_.contents.size()];
    auto               found = item_chunks_.find(item);
    if (found == item_chunks_.end()) {
      fail("no chunks of " + name);
      continue;
    }
    for (const auto& chunk : found->second)
      if (chunk.empty()) fail("missing or copy-above chunk of " + name);
    const std::vector<uint32_t>& source = frame_pixels(4 * item, width);
    vgm::FramePsnr result = vgm::decode_frame_psnr(found->second, source, 4 * width, case_.lines, bpp10);
    if (!result.error.empty() || result.framing_errors != 0 || !std::isfinite(result.psnr)) {
      fail(name + " does not decode: " + result.error + ", " + std::to_string(result.framing_errors) +
           " framing errors");
      continue;
    }
    std::printf("PSNR %-16s W %3d  %2d bpp  %6.2f dB\n", name.c_str(), width, bpp10 ? 10 : 8, result.psnr);
    sum += result.psnr;
    ++items;
  }
  if (items == 0) {
    fail("no PSNR measured");
    return;
  }
  std::printf("PSNR mean             W %3d  %2d bpp  %6.2f dB over %d images\n", width, bpp10 ? 10 : 8,
              sum / items, items);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->assertOn(true);

  std::string case_path, work = "build/enc/work";
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+case=", 0) == 0) case_path = arg.substr(6);
    if (arg.rfind("+work=", 0) == 0) work = arg.substr(6);
  }
  if (case_path.empty()) {
    std::printf("FAIL no +case= given\n");
    return 1;
  }

  try {
    tb::EncCase c = tb::load_enc_case(case_path);
    EncBench    bench(c, work, context.get());
    return bench.run();
  } catch (const std::exception& error) {
    std::printf("FAIL %s: %s\n", case_path.c_str(), error.what());
    return 1;
  }
}
