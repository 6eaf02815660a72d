// Reference negacyclic NTT and prime helpers
#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "tb_util.h"

struct Prime {
  uint64_t q;
  uint64_t mu;
  uint64_t psi;      // primitive 2^17-th root, restricted per ring degree
  uint64_t psi_inv;
};

// Find a primitive 2^17-th root of unity, so any ring degree up to 2^16 can use a power of it
inline Prime make_prime(uint64_t q, std::mt19937_64 &rng) {
  Prime p;
  p.q = q;
  p.mu = barrett_mu(q);
  for (;;) {
    uint64_t g = 2 + rng() % (q - 3);
    uint64_t r = pow_mod(g, (q - 1) >> 17, q);
    if (pow_mod(r, 1ull << 16, q) == q - 1) {
      p.psi = r;
      break;
    }
  }
  p.psi_inv = pow_mod(p.psi, q - 2, q);
  return p;
}

// Primitive 2N-th root for ring degree 2^logn
inline uint64_t root_for(const Prime &p, int logn, bool inverse) {
  uint64_t r = inverse ? p.psi_inv : p.psi;
  return pow_mod(r, 1ull << (16 - logn), p.q);
}

// Merged negacyclic Cooley-Tukey, natural input, bit-reversed output
inline void ref_ntt(std::vector<uint64_t> &a, uint64_t psi, uint64_t q) {
  size_t n = a.size();
  int logn = 0;
  while ((1u << logn) < n) logn++;
  std::vector<uint64_t> psi_rev(n);
  for (size_t k = 0; k < n; k++) psi_rev[k] = pow_mod(psi, bit_reverse((uint32_t)k, logn), q);
  size_t t = n;
  for (size_t m = 1; m < n; m <<= 1) {
    t >>= 1;
    for (size_t i = 0; i < m; i++) {
      uint64_t w = psi_rev[m + i];
      for (size_t j = 2 * i * t; j < 2 * i * t + t; j++) {
        uint64_t u = a[j];
        uint64_t v = mul_mod(a[j + t], w, q);
        a[j] = (u + v) % q;
        a[j + t] = (u + q - v) % q;
      }
    }
  }
}

// Gentleman-Sande inverse from bit-reversed input, halving every stage
inline void ref_intt(std::vector<uint64_t> &a, uint64_t psi_inv, uint64_t q) {
  size_t n = a.size();
  int logn = 0;
  while ((1u << logn) < n) logn++;
  std::vector<uint64_t> rev(n);
  for (size_t k = 0; k < n; k++) rev[k] = pow_mod(psi_inv, bit_reverse((uint32_t)k, logn), q);
  uint64_t half = (q + 1) / 2;
  size_t t = 1;
  for (size_t m = n >> 1; m >= 1; m >>= 1) {
    for (size_t i = 0; i < m; i++) {
      uint64_t w = rev[m + i];
      for (size_t j = 2 * i * t; j < 2 * i * t + t; j++) {
        uint64_t u = a[j];
        uint64_t v = a[j + t];
        a[j] = mul_mod((u + v) % q, half, q);
        a[j + t] = mul_mod(mul_mod((u + q - v) % q, w, q), half, q);
      }
    }
    t <<= 1;
  }
}

// Evaluate at psi^(2 bit_reverse(j) + 1) directly, for checking the reference itself
inline std::vector<uint64_t> direct_ntt(const std::vector<uint64_t> &a, uint64_t psi, uint64_t q) {
  size_t n = a.size();
  int logn = 0;
  while ((1u << logn) < n) logn++;
  std::vector<uint64_t> out(n);
  for (size_t j = 0; j < n; j++) {
    uint64_t x = pow_mod(psi, 2 * (uint64_t)bit_reverse((uint32_t)j, logn) + 1, q);
    uint64_t acc = 0;
    for (size_t k = n; k-- > 0;) acc = (mul_mod(acc, x, q) + a[k]) % q;
    out[j] = acc;
  }
  return out;
}
