// =============================================================================
// tb_ports.h : top-level pin image and component interface
// =============================================================================
#pragma once

#include <cstdint>

namespace tb {

// -----------------------------------------------------------------------------
// Pin groups
// -----------------------------------------------------------------------------
struct AxiLitePins {
  bool     awvalid = false, awready = false;
  uint32_t awaddr  = 0;
  bool     wvalid  = false, wready  = false;
  uint32_t wdata   = 0;
  uint8_t  wstrb   = 0;
  bool     bvalid  = false, bready  = false;
  uint8_t  bresp   = 0;
  bool     arvalid = false, arready = false;
  uint32_t araddr  = 0;
  bool     rvalid  = false, rready  = false;
  uint32_t rdata   = 0;
  uint8_t  rresp   = 0;
  bool     irq     = false;
};

// ARID and RID: fills {0, eye, read ID[6:0]}, mesh reads {1, eye, 000, tag[3:0]}
constexpr uint16_t kIdMesh     = 0x100;
constexpr uint16_t kIdEye      = 0x080;
constexpr uint16_t kIdRead     = 0x07f;
constexpr uint16_t kIdMeshZero = 0x070;
inline int         id_eye(uint16_t id) { return (id & kIdEye) ? 1 : 0; }

struct AxiReadPins {
  bool     arvalid = false, arready = false;
  uint16_t arid    = 0;
  uint64_t araddr  = 0;
  uint8_t  arlen = 0, arsize = 0, arburst = 0, arcache = 0, arprot = 0;
  bool     rvalid = false, rready = false;
  uint16_t rid    = 0;
  uint32_t rdata[8] = {};
  uint8_t  rresp  = 0;
  bool     rlast  = false;
};

struct PosePins {
  bool     valid = false, ready = false;
  bool     eye   = false;
  uint8_t  band  = 0;
  uint16_t seq   = 0;
  uint32_t coeff[9] = {};
};

struct StreamPins {
  bool     tvalid = false, tready = false;
  uint64_t tdata  = 0;
  uint8_t  tkeep  = 0;
  bool     tlast  = false;
  uint32_t tuser  = 0;
};

// Statistics port of a build with VGM_STATS, per eye: a pair offered to the
// cache, a pair taken by it, and the cache held by the line buffer. Probes,
// read IDs, fill slots and data-stage cycles are read only where the build
// has them.
struct StatsPins {
  bool     available = false;
  bool     pair_offered[2] = {}, pair_taken[2] = {}, lb_blocked[2] = {};
  bool     probes_available = false, read_ids_available = false, slots_available = false;
  bool     data_available = false;
  uint32_t probe_tiles[2] = {}, rid_busy[2] = {}, slot_busy[2] = {}, data_cycle[2] = {};
  bool     slot_wait[2] = {};
  // Flip prefetch statistics
  bool     flip_available = false;
  uint32_t flip[2]        = {};  // flip_stats_t, decoded by FlipStats
};

// Fields of flip_stats_t, most significant first
struct FlipStats {
  bool     segment, line_done, run_start, probe, probe_wait;
  uint32_t probe_fill, limit_drop;
  explicit FlipStats(uint32_t bits)
      : segment(bits >> 11 & 1), line_done(bits >> 10 & 1), run_start(bits >> 9 & 1), probe(bits >> 8 & 1),
        probe_wait(bits >> 7 & 1), probe_fill(bits >> 4 & 7), limit_drop(bits & 15) {}
};

struct TopPins {
  bool        rst_n = false;
  StatsPins   stats;
  AxiLitePins axil;
  AxiReadPins axi;
  PosePins    pose;
  StreamPins  stream[2];
};

// -----------------------------------------------------------------------------
// Cycle phases
// -----------------------------------------------------------------------------
// drive() sets inputs from the state after the last edge. sample() sees the
// settled pins just before the next edge and records the transfers made there.
struct CycleInfo {
  uint64_t cycle;
  bool     in_reset;             // logic of the block held in reset during this cycle
  bool     ready_hold = false;   // first cycle out of reset, ready outputs still low
};

class Component {
 public:
  virtual ~Component() = default;
  virtual void drive(TopPins& pins, const CycleInfo& info) = 0;
  virtual void sample(const TopPins& pins, const CycleInfo& info) = 0;
  // rst_n asserted: discard traffic in flight
  virtual void reset() {}
};

// -----------------------------------------------------------------------------
// Device under test behind the pin image
// -----------------------------------------------------------------------------
class Device {
 public:
  virtual ~Device() = default;
  virtual void apply(const TopPins& pins) = 0;    // inputs, then settle
  virtual void capture(TopPins& pins) = 0;        // outputs
  virtual void clock_edge() = 0;                  // rising edge, then settle
  virtual bool failed() const { return false; }   // assertion or $stop
};

}  // namespace tb
