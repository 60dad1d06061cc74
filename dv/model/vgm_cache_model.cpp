// =============================================================================
// vgm_cache_model.cpp : trace-driven texel cache fill model
// =============================================================================
#include "vgm_cache_model.h"

#include <algorithm>
#include <limits>
#include <stdexcept>

namespace vgm {

namespace {

int clamp_index(int value, int limit) { return std::min(std::max(value, 0), limit - 1); }

// Tile span of one footprint, clamp mode
struct Span {
  bool valid = false;
  int  tx_lo, tx_hi, ty_lo, ty_hi;
};

Span footprint_span(const Coord& coord, int width, int height) {
  Span span;
  if (!coord.valid) return span;
  int x0 = coord.cu >> 8, y0 = coord.cv >> 8;
  span.valid = true;
  span.tx_lo = clamp_index(x0, width) >> 2;
  span.tx_hi = clamp_index(x0 + 1, width) >> 2;
  span.ty_lo = clamp_index(y0, height) >> 2;
  span.ty_hi = clamp_index(y0 + 1, height) >> 2;
  return span;
}

void add_span(CacheRequest& request, int channel, const Span& span) {
  for (int ty = span.ty_lo; ty <= span.ty_hi; ++ty)
    for (int tx = span.tx_lo; tx <= span.tx_hi; ++tx) {
      uint32_t key = tile_key(tx, ty);
      bool     known = false;
      for (int i = 0; i < request.count[channel]; ++i) known |= request.tile[channel][i] == key;
      if (!known) request.tile[channel][request.count[channel]++] = key;
    }
}

}  // namespace

// -----------------------------------------------------------------------------
// Requests of a pair
// -----------------------------------------------------------------------------
int pair_requests(const Coord pixel0[kChannels], const Coord pixel1[kChannels], int width, int height,
                  CacheRequest out[2]) {
  Span spans[kChannels][2];
  bool split = false;
  for (int k = 0; k < kChannels; ++k) {
    spans[k][0] = footprint_span(pixel0[k], width, height);
    spans[k][1] = footprint_span(pixel1[k], width, height);
    const Span& a = spans[k][0];
    const Span& b = spans[k][1];
    if (a.valid && b.valid) {
      int origin_x = std::min(a.tx_lo, b.tx_lo), origin_y = std::min(a.ty_lo, b.ty_lo);
      int far_x = std::max(a.tx_hi, b.tx_hi), far_y = std::max(a.ty_hi, b.ty_hi);
      split |= far_x - origin_x > 1 || far_y - origin_y > 1;
    }
  }

  for (int r = 0; r < 2; ++r)
    for (int k = 0; k < kChannels; ++k) out[r].count[k] = 0;
  for (int k = 0; k < kChannels; ++k) {
    const Span& a = spans[k][0];
    const Span& b = spans[k][1];
    int         far_x = a.valid && b.valid ? std::max(a.tx_hi, b.tx_hi) - std::min(a.tx_lo, b.tx_lo) : 0;
    int         far_y = a.valid && b.valid ? std::max(a.ty_hi, b.ty_hi) - std::min(a.ty_lo, b.ty_lo) : 0;
    bool        two = far_x > 1 || far_y > 1;
    if (a.valid) add_span(out[0], k, a);
    if (b.valid) add_span(out[two ? 1 : 0], k, b);
  }
  return split ? 2 : 1;
}

// -----------------------------------------------------------------------------
// Compulsory and fully associative
// -----------------------------------------------------------------------------
bool TileSeen::touch(uint32_t key) {
  if (seen_[key] == epoch_) return false;
  seen_[key] = epoch_;
  return true;
}

LruCache::LruCache(int capacity)
    : capacity_(capacity), previous_(kLineKeys, -1), next_(kLineKeys, -1), present_(kLineKeys, 0) {}

void LruCache::unlink(uint32_t key) {
  int32_t before = previous_[key], after = next_[key];
  if (before >= 0) next_[before] = after; else head_ = after;
  if (after >= 0) previous_[after] = before; else tail_ = before;
}

void LruCache::push_front(uint32_t key) {
  previous_[key] = -1;
  next_[key]     = head_;
  if (head_ >= 0) previous_[head_] = int32_t(key); else tail_ = int32_t(key);
  head_ = int32_t(key);
}

bool LruCache::probe(uint32_t key) {
  if (present_[key]) return false;
  return access(key);
}

bool LruCache::access(uint32_t key) {
  if (present_[key]) {
    unlink(key);
    push_front(key);
    return false;
  }
  if (size_ == capacity_) {
    uint32_t oldest = uint32_t(tail_);
    unlink(oldest);
    present_[oldest] = 0;
    --size_;
    ++evictions_;
  }
  present_[key] = 1;
  push_front(key);
  ++size_;
  ++fills_;
  return true;
}

// -----------------------------------------------------------------------------
// Set-associative and skewed organizations
// -----------------------------------------------------------------------------
namespace {

int index_bits(int sets) {
  int bits = 0;
  while ((1 << bits) < sets) ++bits;
  return bits;
}

uint32_t low_mask(int bits) { return bits ? (1u << bits) - 1 : 0; }

uint32_t rotate(uint32_t value, int amount, int bits) {
  amount %= bits;
  value &= low_mask(bits);
  return amount ? ((value << amount) | (value >> (bits - amount))) & low_mask(bits) : value;
}

// XOR of every bits-wide chunk of the value
uint32_t fold(uint32_t value, int bits) {
  uint32_t result = 0;
  for (; value; value >>= bits) result ^= value & low_mask(bits);
  return result;
}

}  // namespace

CacheOrganization request_order_organization(Replacement replacement) {
  CacheOrganization organization;
  organization.sets        = 256;
  organization.ways        = 8;
  organization.index       = SetIndex::kFolded;
  organization.bank        = BankSelect::kParity;
  organization.replacement = replacement;
  organization.victim_rule = VictimRule::kRequestOrder;
  return organization;
}

int cache_bank(uint32_t key) { return (tile_y(key) & 1) << 1 | (tile_x(key) & 1); }

int cache_bank(uint32_t key, const CacheOrganization& organization) {
  int tx = tile_x(key), ty = tile_y(key);
  if (organization.bank == BankSelect::kHashed) tx ^= __builtin_parity(unsigned(ty >> 1));
  return (ty & 1) << 1 | (tx & 1);
}

int cache_set(uint32_t key, const CacheOrganization& organization, int way) {
  uint32_t pair_x = uint32_t(tile_x(key) >> 1), pair_y = uint32_t(tile_y(key) >> 1);
  int      bits = index_bits(organization.sets);
  uint32_t mask = low_mask(bits);
  switch (organization.index) {
    case SetIndex::kFolded: {
      int      high_bits = bits / 2, low_bits = bits - high_bits;
      uint32_t high = (pair_y ^ (pair_x >> low_bits)) & low_mask(high_bits);
      uint32_t low  = (pair_x ^ (pair_y >> high_bits)) & low_mask(low_bits);
      return int(high << low_bits | low);
    }
    case SetIndex::kPlain: {
      int low_bits = bits - bits / 2;
      int high     = int(pair_y) & int(low_mask(bits / 2));
      return high << low_bits | (int(pair_x) & int(low_mask(low_bits)));
    }
    case SetIndex::kHashed:
      return bits ? int((tile_key(int(pair_x), int(pair_y)) * 0x9E3779B1u) >> (32 - bits)) : 0;
    case SetIndex::kLinear:
      return int((pair_y * uint32_t(organization.row_pairs) + pair_x) & mask);
    case SetIndex::kLinearFolded:
      return int(fold(pair_y * uint32_t(organization.row_pairs) + pair_x, bits));
    case SetIndex::kXorFold: {
      bool     second = organization.groups == 2 && way >= organization.ways / 2;
      const auto& high_masks = second ? organization.second_high : organization.fold_high;
      const auto& low_masks  = second ? organization.second_low : organization.fold_low;
      uint32_t tag = fold_tag(key), high = 0, low = 0;
      for (int i = 0; i < 4; ++i) {
        high |= ((pair_y >> i ^ uint32_t(__builtin_parity(tag & high_masks[size_t(i)]))) & 1u) << i;
        low |= ((pair_x >> i ^ uint32_t(__builtin_parity(tag & low_masks[size_t(i)]))) & 1u) << i;
      }
      return int(high << 4 | low);
    }
    case SetIndex::kSkewed: {
      // Way w rotates x by w and y by 3w + 1, so two ways differ in their
      // rotation of y against x by an odd amount
      uint32_t x = fold(pair_x, bits), y = fold(pair_y, bits);
      return int(rotate(x, way, bits) ^ rotate(y, 3 * way + 1, bits));
    }
  }
  return 0;
}

// -----------------------------------------------------------------------------
// XOR folds
// -----------------------------------------------------------------------------
namespace {

constexpr uint16_t tx_bit(int n) { return uint16_t(1u << (n - 5)); }
constexpr uint16_t ty_bit(int n) { return uint16_t(1u << (n - 5 + 5)); }

// Bit i of the high half takes tx[5 + (i - high_rotation) mod 4] and bit i of
// the low half ty[5 + (i - low_rotation) mod 4]. tx[9] joins high bit
// high_top, or low bit low_extra, and ty[9] low bit low_top, or high bit
// high_extra, each when 0 to 3.
XorFold make_fold(const char* name, int high_rotation, int low_rotation, int high_top, int low_top,
                  int high_extra = -1, int low_extra = -1) {
  XorFold fold{name, {}, {}};
  for (int i = 0; i < 4; ++i) {
    fold.high[size_t(i)] = tx_bit(5 + (i + 4 - high_rotation) % 4);
    fold.low[size_t(i)]  = ty_bit(5 + (i + 4 - low_rotation) % 4);
  }
  if (high_top >= 0) fold.high[size_t(high_top)] |= tx_bit(9);
  if (low_top >= 0) fold.low[size_t(low_top)] |= ty_bit(9);
  if (high_extra >= 0) fold.high[size_t(high_extra)] |= ty_bit(9);
  if (low_extra >= 0) fold.low[size_t(low_extra)] |= tx_bit(9);
  return fold;
}

std::vector<XorFold> build_folds() {
  std::vector<XorFold> folds;
  folds.push_back(make_fold("first", 0, 0, -1, -1));
  folds.push_back(make_fold("top", 0, 0, 3, 3));
  folds.push_back(make_fold("middle", 0, 0, 2, 2));
  folds.push_back(make_fold("bottom", 0, 0, 0, 0));
  folds.push_back(make_fold("crossed", 0, 0, -1, -1, 3, 3));
  folds.push_back(make_fold("rotated", 1, 1, 3, 3));

  // Diagonal adds each coordinate's own tag bits to its half as well
  XorFold diagonal = make_fold("diagonal", 0, 0, 3, 3);
  for (int i = 0; i < 4; ++i) {
    diagonal.high[size_t(i)] |= ty_bit(5 + i);
    diagonal.low[size_t(i)] |= tx_bit(5 + i);
  }
  folds.push_back(diagonal);
  return folds;
}

// Names of the form xRPySQ, each letter a digit: rotation R and bit P of
// tx[9] in the high half, rotation S and bit Q of ty[9] in the low half
bool parse_fold(const std::string& name, XorFold& fold) {
  if (name.size() != 6 || name[0] != 'x' || name[3] != 'y') return false;
  for (size_t i : {size_t(1), size_t(2), size_t(4), size_t(5)})
    if (name[i] < '0' || name[i] > '3') return false;
  fold = make_fold("", name[1] - '0', name[4] - '0', name[2] - '0', name[5] - '0');
  return true;
}

}  // namespace

const std::vector<XorFold>& xor_folds() {
  static const std::vector<XorFold> folds = build_folds();
  return folds;
}

bool select_fold(const std::string& name, CacheOrganization& organization) {
  XorFold chosen{};
  bool    found = parse_fold(name, chosen);
  for (const XorFold& fold : xor_folds())
    if (name == fold.name) {
      chosen = fold;
      found  = true;
    }
  if (!found) return false;
  organization.index     = SetIndex::kXorFold;
  organization.fold_high = chosen.high;
  organization.fold_low  = chosen.low;
  return true;
}

bool select_second_fold(const std::string& name, CacheOrganization& organization) {
  CacheOrganization second;
  if (!select_fold(name, second)) return false;
  organization.groups      = 2;
  organization.second_high = second.fold_high;
  organization.second_low  = second.fold_low;
  return true;
}

bool fold_uses_every_bit(const CacheOrganization& organization) {
  uint32_t used = 0, second = 0;
  for (int i = 0; i < 4; ++i) {
    used |= organization.fold_high[size_t(i)] | organization.fold_low[size_t(i)];
    second |= organization.second_high[size_t(i)] | organization.second_low[size_t(i)];
  }
  uint32_t all = (1u << kFoldTagBits) - 1;
  return used == all && (organization.groups == 1 || second == all);
}

std::string fold_expression(const CacheOrganization& organization, int group) {
  const auto& high_masks = group ? organization.second_high : organization.fold_high;
  const auto& low_masks  = group ? organization.second_low : organization.fold_low;
  auto bit_list = [](uint16_t mask) {
    std::string text;
    for (int b = kFoldTagBits - 1; b >= 0; --b)
      if (mask >> b & 1)
        text += std::string(" ^ tile.") + (b >= 5 ? "ty[" : "tx[") + std::to_string(5 + b % 5) + "]";
    return text;
  };
  std::string text = "{";
  for (int i = 3; i >= 0; --i)
    text += "tile.ty[" + std::to_string(i + 1) + "]" + bit_list(high_masks[size_t(i)]) + ", ";
  for (int i = 3; i >= 0; --i)
    text += "tile.tx[" + std::to_string(i + 1) + "]" + bit_list(low_masks[size_t(i)]) + (i ? ", " : "}");
  return text;
}

// -----------------------------------------------------------------------------
// Set cache
// -----------------------------------------------------------------------------
SetCache::SetCache(const CacheOrganization& organization)
    : organization_(organization),
      way_(size_t(4) * organization.sets * organization.ways),
      replacement_(size_t(4) * organization.sets * size_t(std::max(1, organization.groups)), 0),
      group_toggle_(4, 0),
      bank_fills_(4, 0),
      queue_count_(kLineKeys, 0),
      pin_count_(size_t(4) * organization.sets, 0) {
  auto power_of_two = [](int value) { return value > 0 && (value & (value - 1)) == 0; };
  if (!power_of_two(organization.sets) || !power_of_two(organization.ways) || organization.ways < 2 ||
      organization.ways > 16)
    throw std::invalid_argument("SetCache: sets and 2 to 16 ways must be powers of two");
  if (organization.sets < 4) throw std::invalid_argument("SetCache: at least 4 sets per bank");
  if (organization.index == SetIndex::kSkewed && organization.replacement != Replacement::kLastUse)
    throw std::invalid_argument("SetCache: a skewed index has no sets for pseudo-LRU or a pointer");
  if (organization.index == SetIndex::kXorFold && organization.sets != 256)
    throw std::invalid_argument("SetCache: an XOR fold has 256 sets");
  if (organization.groups != 1 &&
      (organization.groups != 2 || organization.index != SetIndex::kXorFold ||
       organization.replacement != Replacement::kRoundRobin))
    throw std::invalid_argument("SetCache: two groups need an XOR fold and round-robin");
  if (organization.group_stamp_bits < 0 || organization.group_stamp_bits > 16 || organization.group_stamp_period < 1)
    throw std::invalid_argument("SetCache: group stamp of 0 to 16 bits and a period of at least 1");
  if (organization.row_pairs < 1) throw std::invalid_argument("SetCache: row_pairs below 1");
  if (organization.generation < 1) throw std::invalid_argument("SetCache: generation below 1");
  if (organization.stamp_bits < 0 || organization.stamp_bits > 16 || organization.stamp_period < 1)
    throw std::invalid_argument("SetCache: stamp of 0 to 16 bits and a period of at least 1");
}

int SetCache::position(uint32_t key, int way) const {
  int slot = cache_bank(key, organization_) * organization_.sets + cache_set(key, organization_, way);
  return slot * organization_.ways + way;
}

int SetCache::row(int position) const {
  int half = organization_.ways / organization_.groups;
  return position / organization_.ways * organization_.groups + position % organization_.ways / half;
}

int SetCache::lookup(uint32_t key) const {
  for (int w = 0; w < organization_.ways; ++w) {
    int p = position(key, w);
    if (way_[size_t(p)].valid && way_[size_t(p)].key == key) return p;
  }
  return -1;
}

// The last reference is compared by generation, as the tag stage keeps it, so
// a line can stay referenced up to one generation after its entry has left.
bool SetCache::referenced(const Way& way) const {
  if (organization_.victim_rule == VictimRule::kRequestOrder) return false;
  if (!way.valid || way.last < 0 || head_ >= next_sequence_) return false;
  return way.last / organization_.generation >= head_ / organization_.generation;
}

// Candidates are the tile's entries in every way that the request has not
// used and no queued entry references. An invalid one goes first, lowest way.
// Tree pseudo-LRU: node n has children 2n and 2n + 1, the ways are the leaves
// ways to 2 ways - 1, and bit n - 1 points to the child holding the victim
// (0 left, 1 right). A pointer to a subtree without a candidate is overruled.
int SetCache::victim(uint32_t key, const int* exclude, int excluded) const {
  int      count = organization_.ways;
  int      entry[16];
  uint32_t candidate = 0;
  for (int w = 0; w < count; ++w) {
    entry[w] = position(key, w);
    bool used = std::find(exclude, exclude + excluded, entry[w]) != exclude + excluded;
    if (!used && !referenced(way_[size_t(entry[w])])) candidate |= 1u << w;
  }
  if (!candidate) return -1;

  uint32_t unpinned = candidate;
  for (int w = 0; w < count; ++w)
    if (way_[size_t(entry[w])].valid && way_[size_t(entry[w])].pinned) unpinned &= ~(1u << w);
  if (unpinned) candidate = unpinned;

  // With two groups the bank's toggle names the group tried first, and in
  // each group round-robin runs over its own four ways
  if (organization_.replacement == Replacement::kRoundRobin && organization_.groups == 2) {
    int half = count / 2, named[2] = {-1, -1};
    for (int g = 0; g < 2; ++g) {
      int start = int(replacement_[size_t(row(entry[g * half]))]);
      for (int step = 0; step < half && named[g] < 0; ++step) {
        int w = g * half + (start + step) % half;
        if (candidate >> w & 1) named[g] = entry[w];
      }
    }
    if (named[0] < 0 || named[1] < 0) return std::max(named[0], named[1]);
    int bank   = cache_bank(key, organization_);
    int toggle = group_toggle_[size_t(bank)];
    if (!organization_.group_older) return named[toggle];
    int     bits = organization_.group_stamp_bits;
    int64_t now  = bank_fills_[size_t(bank)] / organization_.group_stamp_period;
    auto    age  = [&](int entry) {
      const Way& way = way_[size_t(entry)];
      if (!way.valid) return std::numeric_limits<int64_t>::max();
      if (bits == 0) return bank_fills_[size_t(bank)] - way.filled;
      return (now - way.filled / organization_.group_stamp_period) & ((int64_t(1) << bits) - 1);
    };
    int64_t age0 = age(named[0]), age1 = age(named[1]);
    return age0 == age1 ? named[toggle] : age1 > age0 ? named[1] : named[0];
  }

  // Round-robin takes the first candidate from the pointer on, valid or not
  if (organization_.replacement == Replacement::kRoundRobin) {
    int start = int(replacement_[size_t(entry[0] / count)]);
    for (int step = 0; step < count; ++step) {
      int w = (start + step) % count;
      if (candidate >> w & 1) return entry[w];
    }
  }

  for (int w = 0; w < count; ++w)
    if ((candidate >> w & 1) && !way_[size_t(entry[w])].valid) return entry[w];

  // A narrow stamp saturates its age, so lines older than its range tie and
  // the lowest way among them goes
  if (organization_.replacement == Replacement::kLastUse && organization_.stamp_bits > 0) {
    int64_t now = next_sequence_ / organization_.stamp_period, limit = (int64_t(1) << organization_.stamp_bits) - 1;
    int     oldest = -1;
    int64_t oldest_age = -1;
    for (int w = 0; w < count; ++w) {
      if (!(candidate >> w & 1)) continue;
      int64_t age = std::min(now - way_[size_t(entry[w])].stamp / organization_.stamp_period, limit);
      if (age > oldest_age) {
        oldest     = w;
        oldest_age = age;
      }
    }
    return entry[oldest];
  }
  if (organization_.replacement == Replacement::kLastUse) {
    int oldest = -1;
    for (int w = 0; w < count; ++w)
      if ((candidate >> w & 1) && (oldest < 0 || way_[size_t(entry[w])].used < way_[size_t(entry[oldest])].used))
        oldest = w;
    return entry[oldest];
  }

  uint32_t bits = replacement_[size_t(entry[0] / count)];
  int      node = 1, first = 0, span = count;
  while (node < count) {
    span /= 2;
    uint32_t left  = candidate >> first & ((1u << span) - 1);
    int      right = (bits >> (node - 1) & 1) ? 1 : 0;
    if (right && !(candidate >> (first + span) & ((1u << span) - 1))) right = 0;
    if (!right && !left) right = 1;
    node = 2 * node + right;
    first += right * span;
  }
  return entry[first];
}

void SetCache::touch(int position) {
  way_[size_t(position)].used  = ++clock_;
  way_[size_t(position)].stamp = next_sequence_;
  if (organization_.replacement != Replacement::kTreePlru) return;
  uint32_t& bits = replacement_[size_t(position / organization_.ways)];
  for (int node = position % organization_.ways + organization_.ways; node > 1; node /= 2) {
    int parent = node / 2;
    if (node % 2 == 0)
      bits |= 1u << (parent - 1);
    else
      bits &= ~(1u << (parent - 1));
  }
}

// The pointer moves to the way after the one allocated, so a way skipped for
// the request is the first candidate of the next allocation
void SetCache::allocate(int position) {
  if (organization_.replacement != Replacement::kRoundRobin) return;
  int half = organization_.ways / organization_.groups;
  replacement_[size_t(row(position))] = uint32_t((position % half + 1) % half);
  if (organization_.groups == 2) group_toggle_[size_t(position / organization_.ways / organization_.sets)] ^= 1;
}

int SetCache::pointer(uint32_t key) const {
  return int(replacement_[size_t(position(key, 0) / organization_.ways)]);
}

void SetCache::pop() {
  for (uint32_t key : queue_tiles_.front()) --queue_count_[key];
  queue_tiles_.pop_front();
  ++head_;
}

bool SetCache::queued(uint32_t key) const { return queue_count_[key] > 0; }

bool SetCache::holds(uint32_t key) const { return lookup(key) >= 0; }

int SetCache::request(const CacheRequest& request, int64_t fills[kChannels]) {
  int64_t sequence = next_sequence_;
  while (next_sequence_ - head_ >= organization_.queue_depth && head_ < next_sequence_) pop();

  // Lookup and allocation in channel order, equal tiles merged
  int      uses[kChannels * 4];
  uint32_t keys[kChannels * 4];
  int      used = 0, made = 0;
  for (int k = 0; k < kChannels; ++k)
    for (int i = 0; i < request.count[k]; ++i) {
      uint32_t key = request.tile[k][i];
      if (std::find(keys, keys + used, key) != keys + used) continue;

      int entry = lookup(key);
      if (entry < 0) {
        entry = victim(key, uses, used);
        while (entry < 0 && head_ < next_sequence_) {
          pop();
          ++stall_pops_;
          entry = victim(key, uses, used);
        }
        if (entry < 0) throw std::logic_error("SetCache: no victim with an empty queue");
        place(entry, key, false);
        ++fills[k];
        ++made;
      }
      uses[used] = entry;
      keys[used] = key;
      ++used;
    }

  // Last reference and replacement state
  for (int j = 0; j < used; ++j) {
    way_[size_t(uses[j])].last = sequence;
    touch(uses[j]);
  }
  queue_tiles_.emplace_back(keys, keys + used);
  for (int j = 0; j < used; ++j) ++queue_count_[keys[j]];
  ++next_sequence_;
  return made;
}

bool SetCache::probe(uint32_t key) {
  if (lookup(key) >= 0) return false;
  int entry = victim(key, nullptr, 0);
  if (entry < 0) {
    ++probe_drops_;
    return false;
  }
  place(entry, key, false);
  touch(entry);
  return true;
}

void SetCache::place(int position, uint32_t key, bool flip) {
  Way& way = way_[size_t(position)];
  if (way.valid) {
    ++evictions_;
    if (queued(way.key)) ++queued_evictions_;
    if (way.pinned) ++pinned_evictions_;
  }
  way.valid  = true;
  way.key    = key;
  way.pinned = false;
  way.filled = bank_fills_[size_t(position / organization_.ways / organization_.sets)]++;
  if (pin_buffer_ >= 0 && tile_buffer(key) == pin_buffer_ && (flip || pin_every_)) {
    way.pinned = true;
    uint8_t& count = pin_count_[size_t(position / organization_.ways)];
    if (count < 255) ++count;
  }
  allocate(position);
  ++tag_writes_;
  ++fills_;
}

// -----------------------------------------------------------------------------
// Flip pins
// -----------------------------------------------------------------------------
void SetCache::arm_pins(int buffer, int limit, bool pin_buffer) {
  release_pins();
  pin_buffer_ = buffer;
  pin_limit_  = limit;
  pin_every_  = pin_buffer;
}

void SetCache::release_pins() {
  for (Way& way : way_) way.pinned = false;
  std::fill(pin_count_.begin(), pin_count_.end(), 0);
  pin_buffer_ = -1;
}

ProbeResult SetCache::flip_probe(uint32_t key) {
  if (lookup(key) >= 0) return ProbeResult::kHit;
  if (pin_buffer_ < 0 || tile_buffer(key) != pin_buffer_) throw std::logic_error("SetCache: flip probe not armed");
  if (pin_count_[size_t(position(key, 0) / organization_.ways)] >= pin_limit_) return ProbeResult::kDropped;
  int entry = victim(key, nullptr, 0);
  if (entry < 0) {
    ++probe_drops_;
    return ProbeResult::kDropped;
  }
  place(entry, key, true);
  touch(entry);
  return ProbeResult::kFill;
}

void SetCache::scrub(int buffer) {
  for (Way& way : way_)
    if (way.valid && tile_buffer(way.key) == buffer) {
      way.valid  = false;
      way.pinned = false;
      ++evictions_;
    }
}

int SetCache::pinned_lines() const {
  int count = 0;
  for (const Way& way : way_) count += way.valid && way.pinned;
  return count;
}

int SetCache::sets_at_pin_limit() const {
  if (pin_buffer_ < 0) return 0;
  int count = 0;
  for (uint8_t pins : pin_count_) count += pins >= pin_limit_;
  return count;
}

int SetCache::resident() const {
  int count = 0;
  for (const Way& way : way_) count += way.valid;
  return count;
}

int SetCache::duplicate_tiles() const {
  std::vector<uint32_t> keys;
  for (const Way& way : way_)
    if (way.valid) keys.push_back(way.key);
  std::sort(keys.begin(), keys.end());
  int count = 0;
  for (size_t i = 1; i < keys.size(); ++i) count += keys[i] == keys[i - 1];
  return count;
}

int SetCache::misplaced_tiles() const {
  int count = 0;
  for (size_t entry = 0; entry < way_.size(); ++entry) {
    const Way& way = way_[entry];
    count += way.valid && position(way.key, int(entry) % organization_.ways) != int(entry);
  }
  return count;
}

// -----------------------------------------------------------------------------
// Lookahead trace
// -----------------------------------------------------------------------------
TileRange trace_range(const Coord& start, const Coord& end, int width, int height) {
  TileRange range;
  if (!start.valid || !end.valid) return range;
  int u0 = start.cu >> 8, u1 = end.cu >> 8, v0 = start.cv >> 8, v1 = end.cv >> 8;
  int columns = (width + 3) / 4, rows = (height + 3) / 4;
  range.valid = true;
  range.tx_lo = std::min(std::max((std::min(u0, u1) - 1) >> 2, 0), columns - 1);
  range.tx_hi = std::min(std::max((std::max(u0, u1) + 2) >> 2, 0), columns - 1);
  range.ty_lo = std::min(std::max((std::min(v0, v1) - 1) >> 2, 0), rows - 1);
  range.ty_hi = std::min(std::max((std::max(v0, v1) + 2) >> 2, 0), rows - 1);
  return range;
}

Mesh trace_mesh(const Mesh& mesh) {
  Mesh padded;
  padded.rows = mesh.rows;
  padded.cols = mesh.cols + 1;
  padded.row_error = mesh.row_error;
  padded.v.resize(size_t(padded.rows) * padded.cols);
  for (int r = 0; r < mesh.rows; ++r)
    for (int c = 0; c < padded.cols; ++c) padded.at(r, c) = mesh.at(r, std::min(c, mesh.cols - 1));
  return padded;
}

void LookaheadStore::segment(int s, const SegmentRanges& ranges, bool restart, std::vector<uint32_t>& probes) {
  restart_line_ = s == 0 ? restart : (restart_line_ || restart);
  bool void_previous = restart_line_ || !had_[size_t(s)];
  bool neighbour = s > 0 && last_segment_ == s - 1;
  const SegmentRanges& previous = previous_[size_t(s)];

  probes.clear();
  for (int k = 0; k < kChannels; ++k) {
    const TileRange& range = ranges[size_t(k)];
    if (!range.valid) continue;
    for (int ty = range.ty_lo; ty <= range.ty_hi; ++ty)
      for (int tx = range.tx_lo; tx <= range.tx_hi; ++tx) {
        bool old = false;
        if (!void_previous)
          for (const TileRange& before : previous) old |= before.contains(tx, ty);
        if (old) continue;
        uint32_t key = tile_key(tx, ty);
        if (neighbour && std::find(chosen_.begin(), chosen_.end(), key) != chosen_.end()) continue;
        if (std::find(probes.begin(), probes.end(), key) != probes.end()) continue;
        probes.push_back(key);
      }
  }
  previous_[size_t(s)] = ranges;
  had_[size_t(s)]      = 1;
  chosen_              = probes;
  last_segment_        = s;
}

// -----------------------------------------------------------------------------
// Policies side by side
// -----------------------------------------------------------------------------
FillModel::FillModel(int width, int height, int h_active, const CacheOrganization& organization, int lru_capacity,
                     int reference_capacity)
    : width_(width),
      height_(height),
      h_active_(h_active),
      lru_(lru_capacity),
      reference_(reference_capacity),
      set_(organization),
      prefetch_(organization),
      store_(h_active / kTraceSegment) {
  for (auto& stamp : stamp_) stamp.assign(kLineKeys, 0);
}

void FillModel::new_frame() {
  for (auto& seen : seen_) seen.clear();
}

void FillModel::arm_flip(int buffer, int limit, bool pin_buffer) {
  set_.scrub(buffer);
  prefetch_.scrub(buffer);
  prefetch_.arm_pins(buffer, limit, pin_buffer);
}

void FillModel::probe_segment(int s, const SegmentRanges& ranges, bool restart, int buffer, LineFigures& figures) {
  store_.segment(s, ranges, restart, probes_);
  for (uint32_t key : probes_) {
    ++figures.probes;
    figures.probe_fills += prefetch_.probe(line_key(key, buffer));
    figures.reference_probe_fills += reference_.probe(line_key(key, buffer));
  }
}

LineFigures FillModel::trace_only(const std::vector<SegmentRanges>& trace, bool restart, int buffer) {
  LineFigures figures;
  for (size_t s = 0; s < trace.size(); ++s) probe_segment(int(s), trace[s], restart, buffer, figures);
  return figures;
}

LineFigures FillModel::line(const std::vector<Coord>& coords, const std::vector<SegmentRanges>* trace,
                            bool restart, int pair_limit, int buffer, int trace_buffer) {
  LineFigures figures;
  ++line_count_;
  line_tiles_.clear();
  for (int x = 0; x < h_active_; x += 2) {
    int s = x / kTraceSegment;
    if (trace && x % kTraceSegment == 0 && size_t(s) < trace->size())
      probe_segment(s, (*trace)[size_t(s)], restart, trace_buffer, figures);
    if (pair_limit >= 0 && x / 2 >= pair_limit) continue;

    CacheRequest requests[2];
    int          count = pair_requests(&coords[size_t(3 * x)], &coords[size_t(3 * x + 3)], width_, height_, requests);
    if (buffer)
      for (int r = 0; r < count; ++r)
        for (int k = 0; k < kChannels; ++k)
          for (int i = 0; i < requests[r].count[k]; ++i) requests[r].tile[k][i] = line_key(requests[r].tile[k][i], buffer);
    ++figures.pairs;
    figures.requests += count;

    for (int r = 0; r < count; ++r) {
      const CacheRequest& request = requests[r];

      // Touched and compulsory, per channel and shared
      for (int k = 0; k < kChannels; ++k)
        for (int i = 0; i < request.count[k]; ++i) {
          uint32_t key = request.tile[k][i];
          for (int index : {k, kShared}) {
            if (stamp_[index][key] != line_count_) {
              stamp_[index][key] = line_count_;
              ++figures.touched[index];
              if (index == kShared) line_tiles_.push_back(key);
            }
            figures.fresh[index] += seen_[index].touch(key);
          }
        }

      // Fully associative, merged in channel order like the set cache
      uint32_t merged[kChannels * 4];
      int      used = 0;
      for (int k = 0; k < kChannels; ++k)
        for (int i = 0; i < request.count[k]; ++i) {
          uint32_t key = request.tile[k][i];
          if (std::find(merged, merged + used, key) != merged + used) continue;
          merged[used++] = key;
          if (lru_.access(key)) {
            ++figures.lru_fills[k];
            ++figures.lru_fills[kShared];
          }
          figures.reference_demand += reference_.access(key);
        }

      int64_t set_fills[kChannels] = {}, demand_fills[kChannels] = {};
      set_.request(request, set_fills);
      prefetch_.request(request, demand_fills);
      for (int k = 0; k < kChannels; ++k) {
        figures.set_fills[k] += set_fills[k];
        figures.set_fills[kShared] += set_fills[k];
        figures.demand_fills[k] += demand_fills[k];
        figures.demand_fills[kShared] += demand_fills[k];
      }
    }
  }
  return figures;
}

}  // namespace vgm
