// =============================================================================
// vgm_cache_model.h : trace-driven texel cache fill model
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "vgm_warp.h"

namespace vgm {

// -----------------------------------------------------------------------------
// Tiles
// -----------------------------------------------------------------------------
constexpr int kTileCoordBits = 10;
constexpr int kTileKeys      = 1 << (2 * kTileCoordBits);
constexpr int kBufferBits    = 2;
constexpr int kLineKeys      = kTileKeys << kBufferBits;
constexpr int kChannels      = 3;
constexpr int kTraceSegment  = 16;

// A tile key holds the tile coordinates, and a line key adds the 2-bit buffer
// number above them, as a tag does
inline uint32_t tile_key(int tx, int ty) { return uint32_t(ty) << kTileCoordBits | uint32_t(tx); }
inline uint32_t line_key(uint32_t key, int buffer) { return key | uint32_t(buffer) << (2 * kTileCoordBits); }
inline int      tile_x(uint32_t key) { return int(key & ((1u << kTileCoordBits) - 1)); }
inline int      tile_y(uint32_t key) { return int(key >> kTileCoordBits & ((1u << kTileCoordBits) - 1)); }
inline int      tile_buffer(uint32_t key) { return int(key >> (2 * kTileCoordBits)); }

// Tiles of one cache request per channel, each tile once per channel. The
// consumers merge a tile named by several channels onto the lowest one.
struct CacheRequest {
  uint32_t tile[kChannels][4];
  int      count[kChannels];
};

// Requests of one pixel pair in clamp mode. A channel whose two footprints do
// not fit one aligned 2x2-tile window splits the pair into two requests.
int pair_requests(const Coord pixel0[kChannels], const Coord pixel1[kChannels], int width, int height,
                  CacheRequest out[2]);

// -----------------------------------------------------------------------------
// Compulsory and fully associative
// -----------------------------------------------------------------------------
// First touch of a tile since the last clear, per channel and shared
class TileSeen {
 public:
  TileSeen() : seen_(kTileKeys, 0) {}
  void clear() { ++epoch_; }
  bool touch(uint32_t key);  // true on the first touch
 private:
  std::vector<uint32_t> seen_;
  uint32_t              epoch_ = 1;
};

class LruCache {
 public:
  explicit LruCache(int capacity);
  bool access(uint32_t key);  // true on a fill
  int  resident() const { return size_; }
  // A probe of a resident line leaves its age, as a set cache probe does
  bool probe(uint32_t key);
  int64_t fills() const { return fills_; }
  int64_t evictions() const { return evictions_; }

 private:
  void unlink(uint32_t key);
  void push_front(uint32_t key);

  int                   capacity_;
  int                   size_ = 0;
  int64_t               fills_ = 0, evictions_ = 0;
  std::vector<int32_t>  previous_, next_;
  std::vector<uint8_t>  present_;
  int32_t               head_ = -1, tail_ = -1;
};

// -----------------------------------------------------------------------------
// Set-associative and skewed organizations
// -----------------------------------------------------------------------------
// Set index within a bank. Folded is the specified one at 256 sets and folds
// the bits above the index once. Plain takes the low bits of ty[..:1] and
// tx[..:1], hashed spreads them by a multiplicative hash. Linear lays a tile
// row out at the pitch row_pairs, and linear folded XORs the pitch address's
// upper chunks into it. Skewed gives each way its own XOR of rotations.
// XOR fold takes the low tile-pair bits and XORs into each of them the parity
// of chosen line tag bits (fold_high for ty, fold_low for tx).
enum class SetIndex { kFolded, kPlain, kHashed, kLinear, kLinearFolded, kSkewed, kXorFold };

// Parity uses {ty[0], tx[0]}. Hashed uses {ty[0], tx[0] ^ ^ty[9:1]}, which
// still puts any 2x2-tile window on four banks, because only the x bit is
// hashed and only by ty.
enum class BankSelect { kParity, kHashed };

// Tree pseudo-LRU per set, the oldest last use of the candidate lines, or a
// pointer per set that moves past each way it allocates
enum class Replacement { kTreePlru, kLastUse, kRoundRobin };

// Last reference keeps a way named by a queued entry from being a victim.
// Request order lets any way go, because the data arrays are written in the
// order the tags were allocated.
enum class VictimRule { kLastReference, kRequestOrder };

struct CacheOrganization {
  int         sets         = 256;  // per bank
  int         ways         = 4;
  int         queue_depth  = 512;  // entries whose lines stay referenced
  int         generation   = 128;  // entries per last-reference generation
  int         row_pairs    = 338;  // tx[..:1] values per tile row, linear indexes
  int         stamp_bits   = 0;    // last-use age width, 0 for an exact stamp
  int         stamp_period = 128;  // requests per step of a narrow stamp
  SetIndex    index        = SetIndex::kFolded;
  BankSelect  bank         = BankSelect::kParity;
  Replacement replacement  = Replacement::kTreePlru;
  VictimRule  victim_rule  = VictimRule::kLastReference;
  // Masks over the line tag {ty[9:5], tx[9:5]}, bit 0 being tx[5]; set bit
  // 4 + i is ty[i + 1] ^ ^(tag & fold_high[i]), set bit i is
  // tx[i + 1] ^ ^(tag & fold_low[i])
  std::array<uint16_t, 4> fold_high{}, fold_low{};
  // With two groups the upper half of the ways takes the second fold in its
  // own tag row, with its own round-robin pointer. A toggle per bank picks
  // the group of the next victim and flips on every allocation in the bank,
  // or the group whose pointer names the line filled first is picked. A
  // fill stamp of group_stamp_bits (0 for exact) counts the bank's
  // allocations in steps of group_stamp_period and wraps, and equal ages
  // fall back to the toggle.
  int                     groups = 1;
  bool                    group_older = false;
  int                     group_stamp_bits = 0, group_stamp_period = 64;
  std::array<uint16_t, 4> second_high{}, second_low{};
};

// -----------------------------------------------------------------------------
// XOR folds of 256 sets on the line tag {ty[9:5], tx[9:5]}
// -----------------------------------------------------------------------------
constexpr int kFoldTagBits = 10;

struct XorFold {
  const char*             name;
  std::array<uint16_t, 4> high, low;
};

// Folds modeled for the set index, the first index of the cache package first
const std::vector<XorFold>& xor_folds();
// Sets the organization to the named fold; false for an unknown name
bool select_fold(const std::string& name, CacheOrganization& organization);
// Splits the ways into two groups, the upper one taking the named fold
bool select_second_fold(const std::string& name, CacheOrganization& organization);
// Line tag of a tile and whether a fold uses every tag bit
inline uint32_t fold_tag(uint32_t key) { return uint32_t(tile_y(key) >> 5) << 5 | uint32_t(tile_x(key) >> 5); }
bool fold_uses_every_bit(const CacheOrganization& organization);
// The fold as a SystemVerilog expression of tile.tx and tile.ty
std::string fold_expression(const CacheOrganization& organization, int group = 0);

// Organization of Vignemale-LSR Architecture, section 6: 8,192 lines in 4
// parity banks of 256 sets and 8 ways, folded index, request-order victims
CacheOrganization request_order_organization(Replacement replacement = Replacement::kRoundRobin);

// Tile pairs per row of a source width in texels
inline int tile_row_pairs(int width) { return ((width + 3) / 4 + 1) / 2; }

int cache_bank(uint32_t key);
int cache_bank(uint32_t key, const CacheOrganization& organization);
// Set of the tile in the given way; only the skewed index depends on the way
int cache_set(uint32_t key, const CacheOrganization& organization, int way = 0);

enum class ProbeResult { kHit, kFill, kDropped };

class SetCache {
 public:
  explicit SetCache(const CacheOrganization& organization);

  // Demand request; fills per channel are added to fills[k]. Returns the fills.
  int request(const CacheRequest& request, int64_t fills[kChannels]);
  // Lookahead probe; true when it allocated a line
  bool probe(uint32_t key);

  // Flip pins. A pinned way is skipped by victim choice where another
  // candidate is left. A flip probe allocates a pinned line and counts toward
  // its set's limit, and one for a set at the limit is dropped. With
  // pin_buffer every other allocation under the armed number is pinned and
  // counted too.
  void        arm_pins(int buffer, int limit, bool pin_buffer);
  void        release_pins();
  ProbeResult flip_probe(uint32_t key);
  // Invalidates every line of a buffer number before it is given again
  void        scrub(int buffer);
  int         pinned_lines() const;
  int         sets_at_pin_limit() const;
  int64_t     pinned_evictions() const { return pinned_evictions_; }

  bool    holds(uint32_t key) const;
  int     resident() const;
  int64_t fills() const { return fills_; }
  int64_t evictions() const { return evictions_; }
  int64_t stall_pops() const { return stall_pops_; }
  int64_t probe_drops() const { return probe_drops_; }
  int64_t tag_writes() const { return tag_writes_; }
  // Evictions of a tile named by an entry still in the queue, counted
  // against an exact copy of the queue. Zero under the last-reference rule,
  // a figure under the request-order rule.
  int64_t queued_evictions() const { return queued_evictions_; }
  // Replacement pointer of the tile's set, round-robin only
  int     pointer(uint32_t key) const;
  // Tiles held by more than one way (must stay zero)
  int     duplicate_tiles() const;
  // Tiles held in a set other than their own in that way (must stay zero)
  int     misplaced_tiles() const;

 private:
  struct Way {
    bool     valid = false;
    uint32_t key = 0;
    int64_t  last = -1;  // sequence number of the last queue entry naming it
    int64_t  used = 0;   // last use, request or probe
    int64_t  stamp = 0;  // request sequence at the last use
    int64_t  filled = 0; // allocation order
    bool     pinned = false;
  };

  // Entry of the tile's line in one way, bank-major then set then way
  int   position(uint32_t key, int way) const;
  // Replacement row of an entry: the set, or the set and group
  int   row(int position) const;
  int   lookup(uint32_t key) const;
  bool  referenced(const Way& way) const;
  int   victim(uint32_t key, const int* exclude, int excluded) const;
  void  touch(int position);
  void  allocate(int position);
  void  place(int position, uint32_t key, bool flip);
  void  pop();
  bool  queued(uint32_t key) const;

  CacheOrganization     organization_;
  std::vector<Way>      way_;
  std::vector<uint32_t> replacement_;  // tree bits or pointer, per row
  std::vector<uint8_t>  group_toggle_;  // per bank
  std::vector<int64_t>  bank_fills_;    // per bank
  int64_t               next_sequence_ = 0, head_ = 0, clock_ = 0;
  std::deque<std::vector<uint32_t>> queue_tiles_;
  std::vector<int32_t>  queue_count_;
  int64_t fills_ = 0, evictions_ = 0, stall_pops_ = 0, probe_drops_ = 0, tag_writes_ = 0;
  int64_t queued_evictions_ = 0;
  std::vector<uint8_t>  pin_count_;  // per set
  int     pin_buffer_ = -1, pin_limit_ = 0;
  bool    pin_every_ = false;
  int64_t pinned_evictions_ = 0;
};

// -----------------------------------------------------------------------------
// Lookahead trace
// -----------------------------------------------------------------------------
struct TileRange {
  bool valid = false;
  int  tx_lo = 0, ty_lo = 0, tx_hi = -1, ty_hi = -1;
  bool contains(int tx, int ty) const {
    return valid && tx >= tx_lo && tx <= tx_hi && ty >= ty_lo && ty <= ty_hi;
  }
};

using SegmentRanges = std::array<TileRange, kChannels>;

// Range of one channel from the coordinates at the segment's two end points
TileRange trace_range(const Coord& start, const Coord& end, int width, int height);

// Mesh with its last column repeated. The end point x = h_active of the last
// segment has weight zero on the column after it, which the mesh lacks when
// h_active is a multiple of 32.
Mesh trace_mesh(const Mesh& mesh);

// Lookahead store and probe choice of the prefetch engine
class LookaheadStore {
 public:
  explicit LookaheadStore(int segments) : previous_(size_t(segments)), had_(size_t(segments), 0) {}
  // Tiles that segment s of the new trace line probes, in order
  void segment(int s, const SegmentRanges& ranges, bool restart, std::vector<uint32_t>& probes);

 private:
  std::vector<SegmentRanges> previous_;
  std::vector<uint8_t>       had_;
  bool                       restart_line_ = false;
  int                        last_segment_ = -2;
  std::vector<uint32_t>      chosen_;
};

// -----------------------------------------------------------------------------
// Policies side by side
// -----------------------------------------------------------------------------
// Index 0 to 2 is the channel, kShared the union of the channels
constexpr int kShared = kChannels;

struct LineFigures {
  int64_t pairs = 0, requests = 0;
  int64_t touched[kChannels + 1] = {};
  int64_t fresh[kChannels + 1] = {};        // compulsory fills
  int64_t lru_fills[kChannels + 1] = {};    // fully associative LRU
  int64_t set_fills[kChannels + 1] = {};    // specified organization
  int64_t demand_fills[kChannels + 1] = {}; // specified organization with lookahead
  int64_t probes = 0, probe_fills = 0;
  int64_t reference_demand = 0, reference_probe_fills = 0;  // fully associative with lookahead
  int64_t prefetch_total() const { return demand_fills[kShared] + probe_fills; }
  int64_t reference_total() const { return reference_demand + reference_probe_fills; }
};

class FillModel {
 public:
  // The reference is a fully associative LRU cache of reference_capacity
  // lines that takes the same demand and lookahead probes as (d)
  FillModel(int width, int height, int h_active, const CacheOrganization& organization, int lru_capacity,
            int reference_capacity = 8192);

  void new_frame();
  // Probes of a trace line with no demand, as at a warm-up
  LineFigures trace_only(const std::vector<SegmentRanges>& trace, bool restart, int buffer = 0);
  // One output line, coords[3 x + k], with the probes of a trace line segment
  // by segment ahead of the demand pairs of the same segment, or no trace.
  // Pairs from pair_limit on are dropped as on a missed line, while the trace
  // is still probed. The demand reads buffer number buffer and the trace
  // probes trace_buffer.
  LineFigures line(const std::vector<Coord>& coords, const std::vector<SegmentRanges>* trace,
                   bool restart, int pair_limit = -1, int buffer = 0, int trace_buffer = 0);

  // Flip prefetch into the lookahead organization (d)
  void        arm_flip(int buffer, int limit, bool pin_buffer);
  void        release_flip() { prefetch_.release_pins(); }
  ProbeResult flip_probe(uint32_t key) { return prefetch_.flip_probe(key); }

  // Distinct tiles of the last line, any channel
  const std::vector<uint32_t>& line_tiles() const { return line_tiles_; }
  const SetCache& set_cache() const { return set_; }
  const SetCache& prefetch_cache() const { return prefetch_; }
  const LruCache& lru_cache() const { return lru_; }
  const LruCache& reference_cache() const { return reference_; }

 private:
  void probe_segment(int s, const SegmentRanges& ranges, bool restart, int buffer, LineFigures& figures);

  int                   width_, height_, h_active_;
  LruCache              lru_, reference_;
  SetCache              set_, prefetch_;
  LookaheadStore        store_;
  TileSeen              seen_[kChannels + 1];
  std::vector<uint32_t> stamp_[kChannels + 1];
  uint32_t              line_count_ = 0;
  std::vector<uint32_t> probes_;
  std::vector<uint32_t> line_tiles_;
};

}  // namespace vgm
