// =============================================================================
// tb_axi_mem.cpp : AXI4 read memory with latency, reordering and errors
// =============================================================================
#include "tb_axi_mem.h"

#include <algorithm>

#include <cstring>

namespace tb {

// -----------------------------------------------------------------------------
// Sparse byte memory
// -----------------------------------------------------------------------------
void SparseMemory::write(uint64_t address, const uint8_t* data, size_t count) {
  for (size_t i = 0; i < count; ++i) {
    uint64_t byte = address + i;
    auto&    page = pages_[byte / kPage];
    if (!page) {
      page = std::make_unique<std::array<uint8_t, kPage>>();
      page->fill(0);
    }
    (*page)[byte % kPage] = data[i];
  }
}

void SparseMemory::write32(uint64_t address, uint32_t value) {
  uint8_t bytes[4] = {uint8_t(value), uint8_t(value >> 8), uint8_t(value >> 16), uint8_t(value >> 24)};
  write(address, bytes, 4);
}

uint8_t SparseMemory::read8(uint64_t address, bool* mapped) const {
  auto found = pages_.find(address / kPage);
  if (found == pages_.end()) {
    if (mapped) *mapped = false;
    return 0;
  }
  if (mapped) *mapped = true;
  return (*found->second)[address % kPage];
}

bool SparseMemory::mapped(uint64_t address, size_t count) const {
  for (uint64_t page = address / kPage; page <= (address + count - 1) / kPage; ++page)
    if (!pages_.count(page)) return false;
  return true;
}

// -----------------------------------------------------------------------------
// Request checks
// -----------------------------------------------------------------------------
void AxiMemory::check_request(const AxiReadPins& axi, uint64_t cycle) {
  bool mesh = axi.arid & kIdMesh;

  if (axi.arsize != 5) TB_ERROR(cycle, "axi: ARSIZE %u, expected 5", axi.arsize);
  if (axi.arburst != 1) TB_ERROR(cycle, "axi: ARBURST %u, expected INCR", axi.arburst);
  if (axi.arcache != 3) TB_ERROR(cycle, "axi: ARCACHE 0x%x, expected 0x3", axi.arcache);
  if (axi.arprot != 0) TB_ERROR(cycle, "axi: ARPROT 0x%x, expected 0", axi.arprot);
  if (axi.araddr & 31) TB_ERROR(cycle, "axi: ARADDR 0x%llx not 32-byte aligned", (unsigned long long)axi.araddr);

  uint64_t bytes = uint64_t(axi.arlen + 1) * 32;
  if ((axi.araddr & 0xFFF) + bytes > 4096)
    TB_ERROR(cycle, "axi: burst at 0x%llx of %llu bytes crosses 4 KiB", (unsigned long long)axi.araddr,
             (unsigned long long)bytes);

  if (mesh) {
    if (axi.arlen > 15) TB_ERROR(cycle, "axi: mesh ARLEN %u above 15", axi.arlen);
    if (axi.arid & kIdMeshZero) TB_ERROR(cycle, "axi: mesh ARID 0x%03x has bits 6:4 set", axi.arid);
  } else {
    if (axi.arlen != 1) TB_ERROR(cycle, "axi: fill ARLEN %u, expected 1", axi.arlen);
    if (axi.araddr & 63) TB_ERROR(cycle, "axi: fill ARADDR 0x%llx not 64-byte aligned", (unsigned long long)axi.araddr);
  }

  if (!legal_ranges_.empty()) {
    int  eye   = id_eye(axi.arid);
    bool legal = false;
    for (const LegalRange& range : legal_ranges_)
      if (range.eye == eye && range.mesh == mesh && axi.araddr >= range.low && axi.araddr + bytes <= range.high)
        legal = true;
    if (!legal)
      TB_ERROR(cycle, "axi: %s burst of eye %d at 0x%llx outside that eye's %s", mesh ? "mesh" : "fill", eye,
               (unsigned long long)axi.araddr, mesh ? "meshes" : "eye buffers");
  }

  if (bursts_.count(axi.arid)) TB_ERROR(cycle, "axi: second burst on ARID 0x%03x while one is outstanding", axi.arid);

  // One fill per tile and eye while it is outstanding
  if (!mesh) {
    int eye = id_eye(axi.arid);
    for (const auto& [id, burst] : bursts_)
      if (!(id & kIdMesh) && id_eye(id) == eye && burst.address == axi.araddr) {
        ++stats_.repeated_fills[eye];
        if (single_fill_per_tile)
          TB_ERROR_QUIET(cycle, stats_.repeated_fills[eye] > 8,
                         "axi: eye %d fills tile 0x%llx on ARID 0x%03x while ARID 0x%03x fills it since %llu", eye,
                         (unsigned long long)axi.araddr, axi.arid, id, (unsigned long long)burst.accept_cycle);
      }
  }
}

uint8_t AxiMemory::beat_resp(uint64_t address) const {
  for (const ErrorRange& range : error_ranges_)
    if (address < range.high && address + 32 > range.low) return range.resp;
  return 0;
}

void AxiMemory::read_beat(uint64_t address, uint32_t* words) const {
  for (int word = 0; word < 8; ++word) {
    uint32_t value = 0;
    for (int byte = 0; byte < 4; ++byte) value |= uint32_t(memory_.read8(address + 4 * word + byte)) << (8 * byte);
    words[word] = value;
  }
}

size_t AxiMemory::fills_outstanding_in(uint64_t low, uint64_t high) const {
  size_t count = 0;
  for (const auto& [id, burst] : bursts_)
    count += !(id & kIdMesh) && burst.address >= low && burst.address < high;
  return count;
}

// -----------------------------------------------------------------------------
// Cycle phases
// -----------------------------------------------------------------------------
void AxiMemory::drive(TopPins& pins, const CycleInfo& info) {
  AxiReadPins& axi = pins.axi;

  if (info.in_reset) {
    axi.arready = false;
    axi.rvalid  = false;
    axi.rlast   = false;
    return;
  }
  axi.arready = rng_.chance(config_.arready_chance);

  // A beat stays offered, unchanged, until it is taken
  if (current_ < 0) {
    std::vector<uint16_t> eligible;
    for (auto& [id, burst] : bursts_)
      if (burst.ready_cycle <= info.cycle) eligible.push_back(id);
    if (!eligible.empty() && rng_.chance(config_.rvalid_chance)) {
      uint16_t id   = eligible[rng_.range(0, int64_t(eligible.size()) - 1)];
      if (config_.in_order)
        id = *std::min_element(eligible.begin(), eligible.end(),
                               [&](uint16_t a, uint16_t b) { return bursts_[a].order < bursts_[b].order; });
      Burst&  burst = bursts_[id];
      uint64_t address = burst.address + uint64_t(burst.next_beat) * 32;

      offered_       = AxiReadPins();
      offered_.rid   = id;
      offered_.rlast = burst.next_beat == burst.beats - 1;
      bool mapped    = memory_.mapped(address, 32);
      if (!mapped) ++stats_.unmapped_beats;
      if (burst.words.empty()) {
        offered_.rresp = beat_resp(address);
        read_beat(address, offered_.rdata);
      } else {
        offered_.rresp = burst.resps[size_t(burst.next_beat)];
        std::memcpy(offered_.rdata, &burst.words[size_t(burst.next_beat) * 8], 8 * sizeof(uint32_t));
      }
      current_ = id;
    }
  }

  axi.rvalid = current_ >= 0;
  if (current_ >= 0) {
    axi.rid   = offered_.rid;
    axi.rlast = offered_.rlast;
    axi.rresp = offered_.rresp;
    std::memcpy(axi.rdata, offered_.rdata, sizeof(axi.rdata));
  } else {
    axi.rlast = false;
  }
}

void AxiMemory::sample(const TopPins& pins, const CycleInfo& info) {
  const AxiReadPins& axi = pins.axi;
  if (info.in_reset) {
    request_stalled_ = false;
    return;
  }

  // RREADY is registered and may rise one cycle after the logic leaves reset
  if (!axi.rready && !info.ready_hold) TB_ERROR(info.cycle, "axi: RREADY low out of reset");
  stats_.outstanding_sum += bursts_.size();
  ++stats_.cycles;

  // AR held stable while stalled
  if (request_stalled_) {
    if (!axi.arvalid)
      TB_ERROR(info.cycle, "axi: ARVALID dropped before ARREADY");
    else if (axi.arid != last_request_.arid || axi.araddr != last_request_.araddr ||
             axi.arlen != last_request_.arlen)
      TB_ERROR(info.cycle, "axi: AR payload changed while stalled");
  }
  request_stalled_ = axi.arvalid && !axi.arready;
  last_request_    = axi;

  if (axi.arvalid && axi.arready) {
    check_request(axi, info.cycle);
    Burst burst;
    burst.id          = axi.arid;
    burst.address     = axi.araddr;
    burst.beats       = axi.arlen + 1;
    bool eye          = id_eye(axi.arid);
    bool own          = config_.eye_latency_min[eye] >= 0;
    burst.ready_cycle = info.cycle + uint64_t(rng_.range(own ? config_.eye_latency_min[eye] : config_.latency_min,
                                                         own ? config_.eye_latency_max[eye] : config_.latency_max));
    burst.order       = accepted_++;
    burst.accept_cycle = info.cycle;
    if (config_.data_at_request) {
      burst.words.resize(size_t(burst.beats) * 8);
      for (int beat = 0; beat < burst.beats; ++beat) {
        uint64_t address = burst.address + uint64_t(beat) * 32;
        burst.resps.push_back(beat_resp(address));
        read_beat(address, &burst.words[size_t(beat) * 8]);
      }
    }
    if (axi.arid & kIdMesh) {
      ++stats_.mesh_bursts[eye];
    } else {
      ++stats_.fills[eye];
      stats_.max_fills[eye] = std::max(stats_.max_fills[eye], ++fills_out_[eye]);
    }
    bursts_[axi.arid] = burst;
    if (bursts_.size() > stats_.max_outstanding) stats_.max_outstanding = bursts_.size();
  }

  if (axi.rvalid && axi.rready && current_ >= 0) {
    Burst& burst = bursts_[uint16_t(current_)];
    ++stats_.beats;
    if (axi.rid & kIdMesh) ++stats_.mesh_beats;
    ++stats_.eye_beats[id_eye(axi.rid)];
    if (offered_.rresp) {
      ++stats_.error_beats;
      burst.error = true;
    }
    for (auto& [id, other] : bursts_)
      if (id != burst.id && other.next_beat > 0) {
        ++stats_.interleaved;
        break;
      }
    ++burst.next_beat;
    if (burst.next_beat == burst.beats) {
      stats_.burst_cycles += info.cycle - burst.accept_cycle;
      ++stats_.bursts_done;
      if (burst.error) {
        bool eye = id_eye(burst.id);
        if (burst.id & kIdMesh)
          ++stats_.error_meshes[eye];
        else
          ++stats_.error_fills[eye];
      }
      for (auto& [id, other] : bursts_)
        if (id != burst.id && other.order < burst.order) {
          ++stats_.reordered;
          break;
        }
      if (!(burst.id & kIdMesh)) --fills_out_[id_eye(burst.id)];
      bursts_.erase(burst.id);
    } else if (config_.beat_gap_max > 0) {
      burst.ready_cycle = info.cycle + 1 + uint64_t(rng_.range(0, config_.beat_gap_max));
    }
    current_ = -1;
  }
}

void AxiMemory::reset() {
  // The interconnect's read path is reset with the block, so no beat of
  // these bursts ever returns
  discarded_.clear();
  for (const auto& [id, burst] : bursts_) {
    discarded_.push_back({id, burst.address, burst.accept_cycle});
    ++stats_.discarded_bursts;
    stats_.discarded_beats += uint64_t(burst.beats - burst.next_beat);
  }
  bursts_.clear();
  fills_out_[0] = fills_out_[1] = 0;
  current_         = -1;
  request_stalled_ = false;
}

}  // namespace tb
