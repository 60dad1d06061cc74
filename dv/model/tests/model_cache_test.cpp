// =============================================================================
// model_cache_test.cpp : invariants of the texel cache fill model
// =============================================================================
#include <cstdio>
#include <exception>
#include <stdexcept>
#include <string>
#include <vector>

#include "model_check.h"
#include "vgm_cache_model.h"
#include "vgm_gen.h"
#include "vgm_warp.h"

using namespace vgm;

namespace {

CacheRequest single(uint32_t key, int channel = 0) {
  CacheRequest request{};
  request.tile[channel][0] = key;
  request.count[channel]   = 1;
  return request;
}

// Five tiles of bank 0, set 0, found through the index function
std::vector<uint32_t> same_set_tiles(const CacheOrganization& organization, int count) {
  std::vector<uint32_t> keys;
  for (uint32_t key = 0; key < uint32_t(kTileKeys) && int(keys.size()) < count; ++key)
    if (cache_bank(key) == 0 && cache_set(key, organization) == 0) keys.push_back(key);
  return keys;
}

std::string text(long long value) { return std::to_string(value); }

// -----------------------------------------------------------------------------
// Directed cases
// -----------------------------------------------------------------------------
void index_cases(CheckLog& log) {
  CacheOrganization folded, plain;
  plain.index = SetIndex::kPlain;
  // tx 37, ty 70: ty[4:1] 3 ^ tx[8:5] 1 = 2, tx[4:1] 2 ^ ty[8:5] 2 = 0
  log.check(cache_set(tile_key(37, 70), folded) == 0x20, "folded set of tile (37, 70)",
            text(cache_set(tile_key(37, 70), folded)));
  log.check(cache_set(tile_key(37, 70), plain) == 0x32, "plain set of tile (37, 70)",
            text(cache_set(tile_key(37, 70), plain)));
  log.check(cache_bank(tile_key(37, 70)) == 1 && cache_bank(tile_key(4, 9)) == 2, "bank by tile parity");
  // A walk down one tile column spreads over every set of its bank
  std::vector<int> hits(256, 0);
  for (int ty = 0; ty < 512; ty += 2) ++hits[size_t(cache_set(tile_key(6, ty), folded))];
  int empty = 0;
  for (int count : hits) empty += count == 0;
  log.check(empty == 0, "column walk reaches every set", text(empty) + " sets empty");
}

// The set index, bank and line tag of the cache package, written out bit by
// bit, against the model's folded index at 256 sets, over every tile
void package_index_cases(CheckLog& log) {
  CacheOrganization     organization = request_order_organization();
  auto                  bits = [](int value, int high, int low) { return (value >> low) & ((1 << (high - low + 1)) - 1); };
  int                   wrong = 0, shared = 0;
  std::vector<uint8_t>  seen(size_t(kTileKeys), 0);
  for (uint32_t key = 0; key < uint32_t(kTileKeys); ++key) {
    int tx = tile_x(key), ty = tile_y(key);
    int set  = (bits(ty, 4, 1) ^ bits(tx, 8, 5)) << 4 | (bits(tx, 4, 1) ^ bits(ty, 8, 5));
    int bank = (ty & 1) << 1 | (tx & 1);
    wrong += cache_set(key, organization) != set || cache_bank(key, organization) != bank;
    uint32_t line = uint32_t(bits(ty, 9, 5) << 5 | bits(tx, 9, 5)) << 10 | uint32_t(bank << 8 | set);
    shared += seen[line]++ != 0;
  }
  log.check(wrong == 0, "folded index equals {ty[4:1] ^ tx[8:5], tx[4:1] ^ ty[8:5]}, bank {ty[0], tx[0]}",
            text(wrong) + " tiles differ");
  log.check(shared == 0, "bank, set and line tag {ty[9:5], tx[9:5]} name one tile each", text(shared) + " shared");
}

void organization_index_cases(CheckLog& log) {
  uint32_t tile = tile_key(37, 70);  // pair (18, 35)

  // Folded at 128 and 64 sets
  CacheOrganization eight, sixteen;
  eight.sets    = 128;
  eight.ways    = 8;
  sixteen.sets  = 64;
  sixteen.ways  = 16;
  // 128 sets: high ty[3:1] 3 ^ tx[7:5] 1 = 2, low tx[4:1] 2 ^ ty[7:4] 4 = 6
  log.check(cache_set(tile, eight) == 0x26, "folded set of tile (37, 70), 128 sets", text(cache_set(tile, eight)));
  // 64 sets: high ty[3:1] 3 ^ tx[6:4] 2 = 1, low tx[3:1] 2 ^ ty[6:4] 4 = 6
  log.check(cache_set(tile, sixteen) == 0x0E, "folded set of tile (37, 70), 64 sets",
            text(cache_set(tile, sixteen)));

  // Linear at a pitch of 338 pairs: 35 x 338 + 18 = 11,848 = 0x2E48
  CacheOrganization linear, linear_folded;
  linear.index        = SetIndex::kLinear;
  linear_folded.index = SetIndex::kLinearFolded;
  log.check(tile_row_pairs(2700) == 338 && tile_row_pairs(2048) == 256 && tile_row_pairs(4096) == 512,
            "tile pairs per row of 2700, 2048 and 4096 texels");
  log.check(cache_set(tile, linear) == 0x48, "linear set of tile (37, 70)", text(cache_set(tile, linear)));
  log.check(cache_set(tile, linear_folded) == (0x48 ^ 0x2E), "linear folded set of tile (37, 70)",
            text(cache_set(tile, linear_folded)));

  // A power-of-two pitch: 35 x 256 + 18 = 0x2312
  linear.row_pairs        = 256;
  linear_folded.row_pairs = 256;
  log.check(cache_set(tile, linear) == 0x12 && cache_set(tile, linear_folded) == (0x12 ^ 0x23),
            "linear and folded sets at a pitch of 256 pairs");
  int linear_rows = 0, folded_rows = 0;
  for (int ty = 0; ty < 512; ty += 2) {
    linear_rows += cache_set(tile_key(36, ty), linear) == cache_set(tile_key(36, 0), linear);
    folded_rows += cache_set(tile_key(36, ty), linear_folded) == cache_set(tile_key(36, 0), linear_folded);
  }
  log.check(linear_rows == 256 && folded_rows == 1, "power-of-two pitch collapses the rows only unfolded",
            text(linear_rows) + " and " + text(folded_rows) + " rows on one set");

  // Skewed: way w gives rot(x, w) ^ rot(y, 3w + 1) of x = 0x12, y = 0x23
  CacheOrganization skewed;
  skewed.index       = SetIndex::kSkewed;
  skewed.replacement = Replacement::kLastUse;
  int expected[4] = {0x12 ^ 0x46, 0x24 ^ 0x32, 0x48 ^ 0x91, 0x90 ^ 0x8C};
  bool ways_ok = true;
  for (int w = 0; w < 4; ++w) ways_ok &= cache_set(tile, skewed, w) == expected[w];
  log.check(ways_ok, "skewed sets of tile (37, 70) in ways 0 to 3",
            text(cache_set(tile, skewed, 0)) + " " + text(cache_set(tile, skewed, 1)) + " " +
                text(cache_set(tile, skewed, 2)) + " " + text(cache_set(tile, skewed, 3)));

  // Every way spreads a row and a column of 256 pairs over all sets
  bool spread = true;
  for (int w = 0; w < 4; ++w) {
    std::vector<int> row(256, 0), column(256, 0);
    for (int pair = 0; pair < 256; ++pair) {
      ++row[size_t(cache_set(tile_key(2 * pair, 70), skewed, w))];
      ++column[size_t(cache_set(tile_key(36, 2 * pair), skewed, w))];
    }
    for (int set = 0; set < 256; ++set) spread &= row[size_t(set)] == 1 && column[size_t(set)] == 1;
  }
  log.check(spread, "skewed ways spread a row and a column over every set");

  // Tiles sharing pair (18, 35)'s set in both way 0 and way 1 need a y
  // difference that two-bit rotation keeps: 0x55, 0xAA or 0xFF
  int both = 0;
  for (int pair_y = 0; pair_y < 256; ++pair_y)
    for (int pair_x = 0; pair_x < 256; ++pair_x) {
      uint32_t other = tile_key(2 * pair_x + 1, 2 * pair_y);
      if (other == tile) continue;
      both += cache_set(other, skewed, 0) == cache_set(tile, skewed, 0) &&
              cache_set(other, skewed, 1) == cache_set(tile, skewed, 1);
    }
  log.check(both == 3, "skewed ways 0 and 1 share a set for 3 of 65,535 other pairs", text(both));

  // Hashed banks: tile (37, 70) has ^ty[9:1] = ^35 = 1, so tx[0] flips
  CacheOrganization hashed;
  hashed.bank = BankSelect::kHashed;
  log.check(cache_bank(tile, hashed) == 0 && cache_bank(tile_key(37, 68), hashed) == 1,
            "hashed bank of tiles (37, 70) and (37, 68)");
  int broken = 0, moved = 0;
  for (int ty = 0; ty < 1023; ++ty)
    for (int tx = 0; tx < 1023; ++tx) {
      int seen = 0;
      for (int dy = 0; dy < 2; ++dy)
        for (int dx = 0; dx < 2; ++dx) seen |= 1 << cache_bank(tile_key(tx + dx, ty + dy), hashed);
      broken += seen != 15;
      moved += cache_bank(tile_key(tx, ty), hashed) != cache_bank(tile_key(tx, ty));
    }
  log.check(broken == 0 && moved > 0, "hashed banks: every 2x2-tile window on four banks",
            text(broken) + " windows broken, " + text(moved) + " tiles off parity");
}

void replacement_cases(CheckLog& log) {
  CacheOrganization organization;
  organization.queue_depth = 1;
  std::vector<uint32_t> key = same_set_tiles(organization, 5);
  if (!log.check(key.size() == 5, "five tiles in one set")) return;

  // A B C D E A B C: E takes A's way, A then takes C's, B hits
  SetCache set(organization);
  LruCache lru(4);
  int64_t  fills[kChannels] = {};
  int      order[] = {0, 1, 2, 3, 4, 0, 1, 2};
  int      lru_fills = 0;
  for (int i : order) {
    set.request(single(key[size_t(i)]), fills);
    lru_fills += lru.access(key[size_t(i)]);
  }
  log.check(set.fills() == 7 && fills[0] == 7, "pseudo-LRU fills of A B C D E A B C", text(set.fills()));
  log.check(set.holds(key[0]) && set.holds(key[1]) && set.holds(key[2]) && set.holds(key[4]) && !set.holds(key[3]),
            "pseudo-LRU keeps A B C E");
  log.check(lru_fills == 8 && lru.evictions() == 4, "fully associative LRU of 4 lines thrashes",
            text(lru_fills));

  // The victim skips a way that the same request hits, although pseudo-LRU
  // points to it
  SetCache exclude(organization);
  for (int i = 0; i < 4; ++i) exclude.request(single(key[size_t(i)]), fills);
  CacheRequest both{};
  both.tile[0][0] = key[0];
  both.count[0]   = 1;
  both.tile[1][0] = key[4];
  both.count[1]   = 1;
  int64_t channel_fills[kChannels] = {};
  exclude.request(both, channel_fills);
  log.check(exclude.holds(key[0]) && exclude.holds(key[4]) && !exclude.holds(key[1]) && channel_fills[1] == 1 &&
                channel_fills[0] == 0,
            "victim excludes the way the request hits");

  // Eight ways filled in order: the ninth tile takes the first way
  CacheOrganization eight = organization;
  eight.ways  = 8;
  eight.index = SetIndex::kPlain;
  std::vector<uint32_t> nine = same_set_tiles(eight, 9);
  SetCache              wide(eight);
  for (uint32_t tile : nine) wide.request(single(tile), fills);
  bool kept = nine.size() == 9 && !wide.holds(nine[0]);
  for (size_t i = 1; i < nine.size(); ++i) kept &= wide.holds(nine[i]);
  log.check(kept && wide.fills() == 9, "pseudo-LRU of 8 ways evicts the oldest after a fill in order");

  // Equal tiles of three channels allocate once, on red
  SetCache merge(organization);
  CacheRequest three{};
  for (int k = 0; k < kChannels; ++k) {
    three.tile[k][0] = key[0];
    three.count[k]   = 1;
  }
  int64_t merged[kChannels] = {};
  merge.request(three, merged);
  log.check(merge.fills() == 1 && merged[0] == 1 && merged[1] == 0 && merged[2] == 0, "equal tiles merged on red");

  // Last use: A B C D A E evicts B, the oldest
  CacheOrganization last_use = organization;
  last_use.replacement = Replacement::kLastUse;
  SetCache oldest(last_use);
  for (int i : {0, 1, 2, 3, 0, 4}) oldest.request(single(key[size_t(i)]), fills);
  log.check(oldest.fills() == 5 && oldest.holds(key[0]) && !oldest.holds(key[1]) && oldest.holds(key[2]) &&
                oldest.holds(key[3]) && oldest.holds(key[4]),
            "last-use replacement evicts the oldest line");

  // A 1-bit stamp of one request per step sees A B C D as equally old when
  // E arrives, so the lowest way goes, which holds A
  CacheOrganization narrow = last_use;
  narrow.stamp_bits   = 1;
  narrow.stamp_period = 1;
  SetCache coarse(narrow);
  for (int i : {0, 1, 2, 3, 0, 4}) coarse.request(single(key[size_t(i)]), fills);
  log.check(coarse.fills() == 5 && !coarse.holds(key[0]) && coarse.holds(key[1]) && coarse.holds(key[2]) &&
                coarse.holds(key[3]) && coarse.holds(key[4]),
            "1-bit last-use stamp evicts the lowest of equally old ways");

  // Five tiles on one way-0 set but apart in ways 1 to 3 all stay resident
  CacheOrganization skewed = organization;
  skewed.index       = SetIndex::kSkewed;
  skewed.replacement = Replacement::kLastUse;
  std::vector<uint32_t> crowd;
  for (uint32_t tile = 0; tile < uint32_t(kTileKeys) && crowd.size() < 5; ++tile) {
    if (cache_bank(tile) != 0 || cache_set(tile, skewed, 0) != 0) continue;
    bool apart = true;
    for (uint32_t other : crowd)
      for (int w = 1; w < 4; ++w) apart &= cache_set(tile, skewed, w) != cache_set(other, skewed, w);
    if (apart) crowd.push_back(tile);
  }
  SetCache skew(skewed);
  for (uint32_t tile : crowd) skew.request(single(tile), fills);
  bool all = crowd.size() == 5 && skew.fills() == 5 && skew.misplaced_tiles() == 0;
  for (uint32_t tile : crowd) all &= skew.holds(tile);
  log.check(all, "skewed cache keeps five tiles of one way-0 set", text(skew.fills()) + " fills");
  for (uint32_t tile : crowd) skew.request(single(tile), fills);
  log.check(skew.fills() == 5, "skewed cache hits all five again", text(skew.fills()) + " fills");
}

void round_robin_cases(CheckLog& log) {
  CacheOrganization organization = request_order_organization();
  std::vector<uint32_t> key = same_set_tiles(organization, 10);
  if (!log.check(key.size() == 10, "ten tiles in one set of 8 ways")) return;
  int64_t fills[kChannels] = {};

  // Eight fills in order, then the ninth takes way 0 although the set's
  // lines were all used again since
  SetCache ring(organization);
  for (int i = 0; i < 8; ++i) ring.request(single(key[size_t(i)]), fills);
  log.check(ring.pointer(key[0]) == 0, "pointer wraps to way 0 after eight fills", text(ring.pointer(key[0])));
  for (int i = 7; i >= 0; --i) ring.request(single(key[size_t(i)]), fills);
  ring.request(single(key[8]), fills);
  log.check(ring.fills() == 9 && !ring.holds(key[0]) && ring.pointer(key[0]) == 1,
            "round-robin evicts way 0 whatever the hits", text(ring.fills()) + " fills");

  // The pointer names way 1, which the request hits, so way 2 goes and the
  // pointer moves past it
  CacheRequest both{};
  both.tile[0][0] = key[1];
  both.count[0]   = 1;
  both.tile[2][0] = key[9];
  both.count[2]   = 1;
  int64_t channel_fills[kChannels] = {};
  ring.request(both, channel_fills);
  log.check(ring.holds(key[1]) && !ring.holds(key[2]) && ring.holds(key[9]) && channel_fills[2] == 1 &&
                ring.pointer(key[0]) == 3,
            "round-robin skips the way the request hits, pointer after the way taken",
            "pointer " + text(ring.pointer(key[0])));

  // Two misses of one request in one set take consecutive ways
  SetCache pair(organization);
  for (int i = 0; i < 8; ++i) pair.request(single(key[size_t(i)]), fills);
  CacheRequest two{};
  two.tile[0][0] = key[8];
  two.count[0]   = 1;
  two.tile[1][0] = key[9];
  two.count[1]   = 1;
  pair.request(two, fills);
  log.check(!pair.holds(key[0]) && !pair.holds(key[1]) && pair.holds(key[8]) && pair.holds(key[9]) &&
                pair.pointer(key[0]) == 2,
            "two misses in one set take ways 0 and 1");

  // Request order lets a queued line go at once, where the last reference
  // would have stalled
  SetCache order(organization);
  for (int i = 0; i < 10; ++i) order.request(single(key[size_t(i)]), fills);
  log.check(order.stall_pops() == 0 && order.queued_evictions() == 2 && order.fills() == 10,
            "request order reallocates queued lines without a stall",
            text(order.queued_evictions()) + " queued lines reallocated");

  // A probe advances the pointer like a demand miss
  SetCache probed(organization);
  for (int i = 0; i < 8; ++i) probed.probe(key[size_t(i)]);
  bool allocated = probed.probe(key[8]);
  log.check(allocated && !probed.holds(key[0]) && probed.pointer(key[0]) == 1 && probed.probe_drops() == 0,
            "probe takes the pointer's way");
}

void queue_cases(CheckLog& log) {
  // Generation of one entry: E waits until A's entry leaves, then takes its way
  CacheOrganization exact;
  exact.queue_depth = 8;
  exact.generation  = 1;
  std::vector<uint32_t> key = same_set_tiles(exact, 5);
  if (!log.check(key.size() == 5, "five tiles in one set, queue cases")) return;
  int64_t  fills[kChannels] = {};
  SetCache one(exact);
  for (int i = 0; i < 5; ++i) one.request(single(key[size_t(i)]), fills);
  log.check(one.stall_pops() == 1 && one.holds(key[4]) && !one.holds(key[0]) && one.queued_evictions() == 0,
            "queued lines are not victims", "stall pops " + text(one.stall_pops()));

  // Generation of four entries: A stays referenced until its whole generation left
  CacheOrganization coarse = exact;
  coarse.generation = 4;
  SetCache four(coarse);
  for (int i = 0; i < 5; ++i) four.request(single(key[size_t(i)]), fills);
  log.check(four.stall_pops() == 4 && four.holds(key[4]), "a generation leaves as a whole",
            "stall pops " + text(four.stall_pops()));

  // A probe takes no referenced way and is dropped instead
  SetCache probed(exact);
  for (int i = 0; i < 4; ++i) probed.request(single(key[size_t(i)]), fills);
  bool allocated = probed.probe(key[4]);
  log.check(!allocated && probed.probe_drops() == 1 && !probed.holds(key[4]), "probe dropped without a legal way");
  CacheOrganization open = exact;
  open.queue_depth = 1;
  SetCache later(open);
  later.probe(key[0]);
  int64_t demand[kChannels] = {};
  later.request(single(key[0]), demand);
  log.check(later.fills() == 1 && demand[0] == 0, "probed tile hits on demand");
}

// -----------------------------------------------------------------------------
// Flip pins and buffer numbers
// -----------------------------------------------------------------------------
void pin_cases(CheckLog& log) {
  CacheOrganization organization = request_order_organization();
  std::vector<uint32_t> key = same_set_tiles(organization, 16);
  if (!log.check(key.size() == 16, "sixteen tiles in one set, pin cases")) return;
  int64_t fills[kChannels] = {};
  auto    armed = [](uint32_t tile) { return line_key(tile, 1); };

  // Line keys of two buffer numbers share the set and never hit each other
  log.check(cache_set(armed(key[0]), organization) == cache_set(key[0], organization) &&
                cache_bank(armed(key[0]), organization) == cache_bank(key[0], organization) &&
                tile_buffer(armed(key[0])) == 1 && tile_buffer(key[0]) == 0,
            "a buffer number leaves bank and set unchanged");
  SetCache numbers(organization);
  numbers.probe(key[0]);
  numbers.request(single(armed(key[0])), fills);
  log.check(numbers.fills() == 2 && numbers.holds(key[0]) && numbers.holds(armed(key[0])),
            "the same tile under two numbers takes two lines");

  // Flip lines in ways 0 and 1, then old-buffer misses go round them
  SetCache pinned(organization);
  pinned.arm_pins(1, 4, false);
  bool filled = pinned.flip_probe(armed(key[0])) == ProbeResult::kFill &&
                pinned.flip_probe(armed(key[1])) == ProbeResult::kFill;
  for (int i = 2; i < 16; ++i) pinned.request(single(key[size_t(i)]), fills);
  log.check(filled && pinned.holds(armed(key[0])) && pinned.holds(armed(key[1])) && pinned.pinned_lines() == 2 &&
                pinned.pinned_evictions() == 0 && pinned.holds(key[15]) && !pinned.holds(key[2]),
            "victim choice skips pinned ways", text(pinned.pinned_lines()) + " pinned");
  log.check(pinned.flip_probe(armed(key[0])) == ProbeResult::kHit, "flip probe of a resident line hits");

  // Four flip lines reach the limit and the fifth probe is dropped
  SetCache limited(organization);
  limited.arm_pins(1, 4, false);
  int made = 0;
  for (int i = 0; i < 4; ++i) made += limited.flip_probe(armed(key[size_t(i)])) == ProbeResult::kFill;
  ProbeResult fifth = limited.flip_probe(armed(key[4]));
  log.check(made == 4 && fifth == ProbeResult::kDropped && !limited.holds(armed(key[4])) &&
                limited.sets_at_pin_limit() == 1 && limited.probe_drops() == 0,
            "flip probe dropped at the limit of four");

  // Under the architecture's rule a demand allocation under the armed number
  // is pinned and counted, so the next flip probe finds the set at the limit
  SetCache every(organization);
  every.arm_pins(1, 2, true);
  every.request(single(armed(key[0])), fills);
  every.request(single(key[1]), fills);
  bool counted = every.flip_probe(armed(key[2])) == ProbeResult::kFill &&
                 every.flip_probe(armed(key[3])) == ProbeResult::kDropped;
  log.check(counted && every.pinned_lines() == 2, "demand under the armed number counts toward the limit",
            text(every.pinned_lines()) + " pinned");
  SetCache flip_only(organization);
  flip_only.arm_pins(1, 2, false);
  flip_only.request(single(armed(key[0])), fills);
  log.check(flip_only.flip_probe(armed(key[2])) == ProbeResult::kFill &&
                flip_only.flip_probe(armed(key[3])) == ProbeResult::kFill && flip_only.pinned_lines() == 2,
            "without it only flip lines are pinned");

  // With every way pinned a demand miss still takes one, and release frees all
  CacheOrganization two_way = organization;
  two_way.ways = 2;
  SetCache small(two_way);
  std::vector<uint32_t> pair_key = same_set_tiles(two_way, 3);
  small.arm_pins(1, 2, false);
  small.flip_probe(armed(pair_key[0]));
  small.flip_probe(armed(pair_key[1]));
  small.request(single(pair_key[2]), fills);
  log.check(small.holds(pair_key[2]) && small.pinned_evictions() == 1 && small.stall_pops() == 0,
            "a miss with every way pinned evicts a pinned line");
  small.release_pins();
  log.check(small.pinned_lines() == 0 && small.sets_at_pin_limit() == 0, "release clears every pin");

  // A scrub clears one number only
  SetCache scrubbed(organization);
  scrubbed.probe(key[0]);
  scrubbed.probe(armed(key[1]));
  scrubbed.scrub(1);
  log.check(scrubbed.holds(key[0]) && !scrubbed.holds(armed(key[1])) &&
                scrubbed.fills() == scrubbed.evictions() + scrubbed.resident(),
            "scrub clears the lines of its number only");
  bool threw = false;
  try {
    scrubbed.flip_probe(armed(key[2]));
  } catch (const std::logic_error&) {
    threw = true;
  }
  log.check(threw, "flip probe without armed pins is refused");
}

void pair_cases(CheckLog& log) {
  auto at = [](double u, double v) { return Coord{true, int32_t(u * 256), int32_t(v * 256)}; };
  Coord        near0[3] = {at(10.5, 20.5), at(10.5, 20.5), at(10.5, 20.5)};
  Coord        near1[3] = {at(11.7, 20.5), at(11.7, 20.5), at(11.7, 20.5)};
  CacheRequest requests[2];
  int          count = pair_requests(near0, near1, 320, 320, requests);
  log.check(count == 1 && requests[0].count[1] == 2, "close footprints share one window",
            text(count) + " requests, " + text(requests[0].count[1]) + " green tiles");
  Coord far1[3] = {at(11.7, 20.5), at(19.0, 20.5), at(11.7, 20.5)};
  count = pair_requests(near0, far1, 320, 320, requests);
  log.check(count == 2 && requests[1].count[1] == 2 && requests[1].count[0] == 0 && requests[0].count[1] == 1 &&
                requests[0].count[0] == 2,
            "footprints over three tile columns split the pair");
  Coord edge[3] = {at(-3.0, -3.0), at(400.0, 5.0), {false, 0, 0}};
  count = pair_requests(edge, edge, 320, 320, requests);
  log.check(count == 1 && requests[0].count[0] == 1 && requests[0].tile[0][0] == tile_key(0, 0) &&
                requests[0].tile[1][0] == tile_key(79, 1) && requests[0].count[2] == 0,
            "clamped and invalid footprints");
}

void lookahead_cases(CheckLog& log) {
  // Footprint widened by one texel on each side, limited to the buffer
  auto      at    = [](double u, double v) { return Coord{true, int32_t(u * 256), int32_t(v * 256)}; };
  TileRange inner = trace_range(at(4.0, 8.5), at(14.0, 9.0), 320, 320);
  log.check(inner.valid && inner.tx_lo == 0 && inner.tx_hi == 4 && inner.ty_lo == 1 && inner.ty_hi == 2,
            "trace range widened by one texel",
            text(inner.tx_lo) + ".." + text(inner.tx_hi) + ", " + text(inner.ty_lo) + ".." + text(inner.ty_hi));
  TileRange edge = trace_range(at(-20.0, 318.9), at(330.0, 319.5), 320, 320);
  log.check(edge.valid && edge.tx_lo == 0 && edge.tx_hi == 79 && edge.ty_lo == 79 && edge.ty_hi == 79,
            "trace range limited to the buffer");
  log.check(!trace_range(at(4.0, 8.5), Coord{false, 0, 0}, 320, 320).valid, "trace range of an invalid end point");

  auto range = [](int lo, int hi) {
    TileRange r;
    r.valid = true;
    r.tx_lo = lo;
    r.tx_hi = hi;
    r.ty_lo = 0;
    r.ty_hi = 0;
    return r;
  };
  LookaheadStore        store(2);
  std::vector<uint32_t> probes;
  store.segment(0, {range(0, 1), TileRange{}, TileRange{}}, true, probes);
  log.check(probes == std::vector<uint32_t>{tile_key(0, 0), tile_key(1, 0)}, "restart line probed in full");
  store.segment(1, {range(1, 2), TileRange{}, TileRange{}}, false, probes);
  log.check(probes == std::vector<uint32_t>{tile_key(2, 0)}, "neighbour segment skips its chosen tiles");
  store.segment(0, {range(0, 2), TileRange{}, range(0, 0)}, false, probes);
  log.check(probes == std::vector<uint32_t>{tile_key(2, 0)}, "next line probes added tiles only");
  store.segment(1, {range(2, 3), TileRange{}, TileRange{}}, false, probes);
  log.check(probes == std::vector<uint32_t>{tile_key(3, 0)}, "previous range of the same segment");
}

// -----------------------------------------------------------------------------
// Short scenario
// -----------------------------------------------------------------------------
struct FrameTotals {
  LineFigures sum;
  int64_t     outside_trace = 0;
};

FrameTotals run_frame(FillModel& model, const Mesh& mesh, const Homography& hom, int h_active, int v_active,
                      int width, int height) {
  FrameTotals totals;
  LineHomography line_hom = LineHomography::from(hom);
  auto coords_of = [&](int y) {
    std::vector<Coord> coords(size_t(3 * h_active));
    for (int x = 0; x < h_active; ++x)
      for (int k = 0; k < kChannels; ++k) coords[size_t(3 * x + k)] = warp_coord(mesh, line_hom, x, y, k, 0x1000);
    return coords;
  };
  Mesh padded = trace_mesh(mesh);
  auto trace_of = [&](int y) {
    int                        segments = h_active / kTraceSegment;
    std::vector<SegmentRanges> trace(static_cast<size_t>(segments));
    for (int s = 0; s < segments; ++s)
      for (int k = 0; k < kChannels; ++k)
        trace[size_t(s)][size_t(k)] =
            trace_range(warp_coord(padded, line_hom, s * kTraceSegment, y, k, 0x1000),
                        warp_coord(padded, line_hom, std::min((s + 1) * kTraceSegment, h_active), y, k, 0x1000),
                        width, height);
    return trace;
  };

  model.new_frame();
  for (int y = 0; y < 3; ++y) {
    LineFigures warm = model.trace_only(trace_of(y), y == 0);
    totals.sum.probes += warm.probes;
    totals.sum.probe_fills += warm.probe_fills;
  }
  for (int y = 0; y < v_active; ++y) {
    std::vector<Coord>         coords = coords_of(y);
    std::vector<SegmentRanges> own    = trace_of(y);
    std::vector<SegmentRanges> ahead  = trace_of(std::min(y + 3, v_active - 1));
    LineFigures                line   = model.line(coords, y + 3 < v_active ? &ahead : nullptr, false);

    // Every footprint tile lies in its segment's trace range
    for (int x = 0; x < h_active; x += 2) {
      CacheRequest requests[2];
      int          count = pair_requests(&coords[size_t(3 * x)], &coords[size_t(3 * x + 3)], width, height, requests);
      for (int r = 0; r < count; ++r)
        for (int k = 0; k < kChannels; ++k)
          for (int i = 0; i < requests[r].count[k]; ++i) {
            uint32_t key = requests[r].tile[k][i];
            totals.outside_trace += !own[size_t(x / kTraceSegment)][size_t(k)].contains(tile_x(key), tile_y(key));
          }
    }

    LineFigures& t = totals.sum;
    t.pairs += line.pairs;
    t.requests += line.requests;
    for (int i = 0; i <= kChannels; ++i) {
      t.touched[i] += line.touched[i];
      t.fresh[i] += line.fresh[i];
      t.lru_fills[i] += line.lru_fills[i];
      t.set_fills[i] += line.set_fills[i];
      t.demand_fills[i] += line.demand_fills[i];
    }
    t.probes += line.probes;
    t.probe_fills += line.probe_fills;
  }
  return totals;
}

void check_caches(CheckLog& log, const std::string& name, const FillModel& model) {
  for (const SetCache* cache : {&model.set_cache(), &model.prefetch_cache()}) {
    std::string which = name + (cache == &model.set_cache() ? ", demand cache" : ", prefetch cache");
    log.check(cache->queued_evictions() == 0, which + ": no queued line evicted", text(cache->queued_evictions()));
    log.check(cache->duplicate_tiles() == 0 && cache->misplaced_tiles() == 0, which + ": each tile once, in its set");
    log.check(cache->fills() == cache->evictions() + cache->resident() && cache->fills() == cache->tag_writes(),
              which + ": every fill counted once",
              text(cache->fills()) + " fills, " + text(cache->evictions()) + " evictions, " +
                  text(cache->resident()) + " resident");
  }
  const LruCache& lru = model.lru_cache();
  log.check(lru.fills() == lru.evictions() + lru.resident(), name + ": fully associative fills counted once");
}

struct Named {
  std::string       name;
  CacheOrganization organization;
};

std::vector<Named> organizations() {
  std::vector<Named> list(7);
  list[0].name = "folded, 4 ways";
  list[1].name = "folded, 8 ways";
  list[1].organization.sets = 128;
  list[1].organization.ways = 8;
  list[2].name = "folded, 16 ways";
  list[2].organization.sets = 64;
  list[2].organization.ways = 16;
  list[3].name = "skewed, 4 ways";
  list[3].organization.index       = SetIndex::kSkewed;
  list[3].organization.replacement = Replacement::kLastUse;
  list[4].name = "linear, 4 ways";
  list[4].organization.index = SetIndex::kLinear;
  list[5].name = "linear folded, 4 ways";
  list[5].organization.index = SetIndex::kLinearFolded;
  list[6].name = "hashed banks, 4 ways";
  list[6].organization.bank = BankSelect::kHashed;
  return list;
}

void scenario_cases(CheckLog& log) {
  // Rotated chromatic lens at the CI size
  {
    int               h_active = 256, v_active = 256, width = 320, height = 320;
    Mesh              mesh = chromatic_mesh(h_active, v_active, width, height, 16.0 * width / 2700.0);
    Homography        hom  = rotation_homography(20.0, width / 2.0, height / 2.0);
    CacheOrganization organization;
    FillModel         model(width, height, h_active, organization, 4096);
    FrameTotals       totals = run_frame(model, mesh, hom, h_active, v_active, width, height);
    const LineFigures& t     = totals.sum;
    std::string        figures = text(t.fresh[kShared]) + " compulsory, " + text(t.lru_fills[kShared]) +
                          " fully associative, " + text(t.set_fills[kShared]) + " set associative, " +
                          text(t.prefetch_total()) + " with lookahead";
    log.check(t.fresh[kShared] > 0 && t.pairs == int64_t(h_active / 2) * v_active, "20 degrees: pairs and tiles seen",
              figures);
    log.check(t.fresh[kShared] <= t.lru_fills[kShared], "20 degrees: compulsory <= fully associative");
    log.check(t.fresh[kShared] <= t.set_fills[kShared], "20 degrees: compulsory <= set associative");
    log.check(t.lru_fills[kShared] <= t.set_fills[kShared],
              "20 degrees: fully associative <= set associative on this scenario");
    log.check(t.fresh[kShared] <= t.demand_fills[kShared] + t.probe_fills,
              "20 degrees: compulsory <= fills with lookahead");
    bool sums = true;
    for (const int64_t* values : {t.lru_fills, t.set_fills, t.demand_fills})
      sums &= values[0] + values[1] + values[2] == values[kShared];
    log.check(sums, "20 degrees: channel fills add up to the shared fills");
    for (int k = 0; k < kChannels; ++k)
      sums &= t.fresh[k] <= t.fresh[kShared] && t.touched[k] <= t.touched[kShared];
    log.check(sums, "20 degrees: no channel touches more than the union");
    log.check(totals.outside_trace == 0, "20 degrees: every footprint inside its trace range",
              text(totals.outside_trace) + " tiles outside");
    log.check(t.probes > 0 && t.probe_fills > 0, "20 degrees: lookahead probes and fills",
              text(t.probes) + " probes, " + text(t.probe_fills) + " fills");
    check_caches(log, "20 degrees", model);
  }

  // The same frame on every organization of 4,096 lines
  for (const Named& named : organizations()) {
    int               h_active = 256, v_active = 256, width = 320, height = 320;
    Mesh              mesh = chromatic_mesh(h_active, v_active, width, height, 16.0 * width / 2700.0);
    Homography        hom  = rotation_homography(20.0, width / 2.0, height / 2.0);
    CacheOrganization organization = named.organization;
    organization.row_pairs          = tile_row_pairs(width);
    FillModel          model(width, height, h_active, organization, 4096);
    FrameTotals        totals = run_frame(model, mesh, hom, h_active, v_active, width, height);
    const LineFigures& t      = totals.sum;
    std::string        name   = "20 degrees, " + named.name;
    log.check(t.fresh[kShared] > 0 && t.fresh[kShared] <= t.set_fills[kShared] &&
                  t.fresh[kShared] <= t.demand_fills[kShared] + t.probe_fills,
              name + ": compulsory <= fills without and with lookahead",
              text(t.fresh[kShared]) + " compulsory, " + text(t.set_fills[kShared]) + " and " +
                  text(t.prefetch_total()));
    check_caches(log, name, model);
  }

  // The 8,192-line organization with either replacement
  for (Replacement replacement : {Replacement::kRoundRobin, Replacement::kTreePlru}) {
    int               h_active = 256, v_active = 256, width = 320, height = 320;
    Mesh              mesh = chromatic_mesh(h_active, v_active, width, height, 16.0 * width / 2700.0);
    Homography        hom  = rotation_homography(20.0, width / 2.0, height / 2.0);
    CacheOrganization organization = request_order_organization(replacement);
    FillModel          model(width, height, h_active, organization, 4096);
    FrameTotals        totals = run_frame(model, mesh, hom, h_active, v_active, width, height);
    const LineFigures& t      = totals.sum;
    std::string name = std::string("20 degrees, 8,192 lines, ") +
                       (replacement == Replacement::kRoundRobin ? "round-robin" : "pseudo-LRU");
    log.check(t.fresh[kShared] > 0 && t.fresh[kShared] <= t.set_fills[kShared] &&
                  t.fresh[kShared] <= t.demand_fills[kShared] + t.probe_fills,
              name + ": compulsory <= fills without and with lookahead",
              text(t.fresh[kShared]) + " compulsory, " + text(t.set_fills[kShared]) + " and " +
                  text(t.prefetch_total()));
    for (const SetCache* cache : {&model.set_cache(), &model.prefetch_cache()}) {
      log.check(cache->stall_pops() == 0 && cache->probe_drops() == 0, name + ": a victim always exists");
      log.check(cache->duplicate_tiles() == 0 && cache->misplaced_tiles() == 0 &&
                    cache->fills() == cache->evictions() + cache->resident(),
                name + ": each tile once, in its set, fills counted once");
    }
  }

  // A source of 32 x 32 tiles fits every organization of 4,096 lines that
  // has sets, because each set receives at most its ways of that source
  for (const Named& named : organizations()) {
    if (named.organization.index == SetIndex::kSkewed) continue;
    int               h_active = 256, v_active = 256, width = 128, height = 128;
    Mesh              mesh = identity_mesh(h_active, v_active, 0.5);
    Homography        hom  = rotation_homography(30.0, width / 2.0, height / 2.0);
    CacheOrganization organization = named.organization;
    organization.row_pairs          = tile_row_pairs(width);
    FillModel          model(width, height, h_active, organization, 4096);
    FrameTotals        totals = run_frame(model, mesh, hom, h_active, v_active, width, height);
    const LineFigures& t      = totals.sum;
    log.check(t.fresh[kShared] > 512 && t.set_fills[kShared] == t.fresh[kShared],
              "32 x 32 tiles, " + named.name + ": each tile fetched once",
              text(t.fresh[kShared]) + " compulsory, " + text(t.set_fills[kShared]) + " fills");
  }

  // A source of 32 x 32 tiles gives every tile its own bank and set, so the
  // specified organization fetches each tile exactly once
  {
    int               h_active = 256, v_active = 256, width = 128, height = 128;
    Mesh              mesh = identity_mesh(h_active, v_active, 0.5);
    Homography        hom  = rotation_homography(30.0, width / 2.0, height / 2.0);
    CacheOrganization organization;
    FillModel         model(width, height, h_active, organization, 4096);
    FrameTotals       totals = run_frame(model, mesh, hom, h_active, v_active, width, height);
    const LineFigures& t     = totals.sum;
    log.check(t.fresh[kShared] > 512 && t.set_fills[kShared] == t.fresh[kShared] &&
                  t.lru_fills[kShared] == t.fresh[kShared] && model.set_cache().stall_pops() == 0,
              "one tile per set: fills equal compulsory",
              text(t.fresh[kShared]) + " compulsory, " + text(t.set_fills[kShared]) + " set associative");
    check_caches(log, "one tile per set", model);
  }
}

}  // namespace

int main() {
  CheckLog log("model_cache");
  try {
    index_cases(log);
    package_index_cases(log);
    organization_index_cases(log);
    replacement_cases(log);
    round_robin_cases(log);
    queue_cases(log);
    pin_cases(log);
    pair_cases(log);
    lookahead_cases(log);
    scenario_cases(log);
  } catch (const std::exception& error) {
    log.check(false, "exception", error.what());
  }
  return log.finish();
}
