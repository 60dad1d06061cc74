// =============================================================================
// tb_bits.h : bit-field access to Verilator packed ports
// =============================================================================
#pragma once

#include <cstdint>

// Word array of a wide port, bit 0 in word 0
template <typename Words>
inline void put_bits(Words& words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int      bit  = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1)
      words[bit / 32] |= mask;
    else
      words[bit / 32] &= ~mask;
  }
}

template <typename Words>
inline uint64_t get_bits(const Words& words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

inline int64_t sign_extend(uint64_t value, int width) {
  uint64_t sign = uint64_t(1) << (width - 1);
  value &= (width == 64) ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
  return int64_t((value ^ sign) - sign);
}
