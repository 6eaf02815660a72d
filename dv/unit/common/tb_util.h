// Unit testbench helpers
#pragma once
#include <cstdint>

#include "gb_modarith.h"

typedef unsigned __int128 u128;

using gbm::barrett_mu;
using gbm::bit_reverse;
using gbm::is_prime;
using gbm::mul_mod;
using gbm::pow_mod;

// Bit fields of wide Verilator ports
template <class W>
inline void set_bits(W& w, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit & 31);
    if ((value >> b) & 1) {
      w[bit >> 5] |= mask;
    } else {
      w[bit >> 5] &= ~mask;
    }
  }
}

template <class W>
inline uint64_t get_bits(const W& w, int lsb, int width) {
  uint64_t v = 0;
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    v |= (uint64_t)((w[bit >> 5] >> (bit & 31)) & 1) << b;
  }
  return v;
}
