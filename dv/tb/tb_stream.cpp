// =============================================================================
// tb_stream.cpp : panel stream sink and chunk framing checks
// =============================================================================
#include "tb_stream.h"

#include "vgm_codec.h"

namespace tb {

void StreamSink::drive(TopPins& pins, const CycleInfo& info) {
  StreamPins& stream = pins.stream[eye_];
  if (info.in_reset) {
    stream.tready = rng_.chance(0.5);
    return;
  }
  if (stall_left_ == 0 && stall_max > 0 && rng_.chance(stall_chance)) stall_left_ = int(rng_.range(1, stall_max));
  if (stall_left_ > 0) {
    --stall_left_;
    stream.tready = false;
  } else {
    stream.tready = rng_.chance(ready_chance);
  }
}

void StreamSink::sample(const TopPins& pins, const CycleInfo& info) {
  const StreamPins& stream = pins.stream[eye_];
  if (info.in_reset) {
    stalled_ = false;
    return;
  }

  // Held while stalled
  if (stalled_) {
    if (!stream.tvalid)
      TB_ERROR(info.cycle, "stream %d: TVALID dropped before TREADY", eye_);
    else if (stream.tdata != last_.tdata || stream.tkeep != last_.tkeep || stream.tlast != last_.tlast ||
             stream.tuser != last_.tuser)
      TB_ERROR(info.cycle, "stream %d: payload changed while stalled", eye_);
  }
  stalled_ = stream.tvalid && !stream.tready;
  last_    = stream;
  if (stalled_) ++stalled_cycles_;
  if (!(stream.tvalid && stream.tready)) return;
  ++beats_;

  // First beat: markers and size
  if (!in_chunk_) {
    in_chunk_             = true;
    current_              = Chunk();
    current_.eye          = eye_;
    current_.tuser        = stream.tuser;
    current_.user         = ChunkUser::unpack(stream.tuser);
    current_.first_cycle  = info.cycle;
    expected_bytes_       = vgm::chunk_bytes(slice_width, current_.user.bpp10);
    if (stream.tuser >> 22)
      TB_ERROR(info.cycle, "stream %d: TUSER reserved bits 0x%x", eye_, stream.tuser >> 22);
  } else if (stream.tuser != 0) {
    TB_ERROR(info.cycle, "stream %d: TUSER 0x%06x on a beat after the first", eye_, stream.tuser);
  }

  // Bytes, TKEEP and TLAST
  size_t   remaining = expected_bytes_ - current_.bytes.size();
  size_t   valid     = remaining < 8 ? remaining : 8;
  uint8_t  keep      = uint8_t((1u << valid) - 1);
  bool     last_beat = remaining <= 8;
  if (stream.tkeep != keep)
    TB_ERROR(info.cycle, "stream %d: TKEEP 0x%02x, expected 0x%02x (line %d slice %d, byte %zu of %zu)", eye_,
             stream.tkeep, keep, current_.user.line, current_.user.slice, current_.bytes.size(), expected_bytes_);
  if (stream.tlast != last_beat)
    TB_ERROR(info.cycle, "stream %d: TLAST %d, expected %d (line %d slice %d, byte %zu of %zu)", eye_,
             stream.tlast, last_beat, current_.user.line, current_.user.slice, current_.bytes.size(),
             expected_bytes_);
  for (size_t lane = 0; lane < valid; ++lane) current_.bytes.push_back(uint8_t(stream.tdata >> (8 * lane)));

  // A chunk ends at TLAST or at its size, whichever the stream shows first,
  // so that a framing error does not shift every later chunk
  if (stream.tlast || last_beat) {
    current_.last_cycle = info.cycle;
    in_chunk_           = false;
    ++chunks_;
    if (on_chunk) on_chunk(current_);
  }
}

void StreamSink::reset() {
  in_chunk_   = false;
  stalled_    = false;
  stall_left_ = 0;
}

}  // namespace tb
