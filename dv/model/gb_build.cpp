// Goby-FHE model builders
#include <algorithm>
#include <cstring>
#include <stdexcept>

#include "gb_model.h"

namespace gbm {

std::vector<uint64_t> find_ntt_primes(int logn, int count, uint64_t below,
                                      const std::vector<uint64_t>& exclude) {
  const uint64_t step = uint64_t(2) << logn;
  const uint64_t floor = uint64_t(1) << 35;
  std::vector<uint64_t> primes;
  if (below <= step) return primes;
  uint64_t q = ((below - 2) / step) * step + 1;
  while (q > floor && int(primes.size()) < count) {
    bool taken = std::find(exclude.begin(), exclude.end(), q) != exclude.end();
    if (!taken && is_prime(q)) primes.push_back(q);
    q -= step;
  }
  if (int(primes.size()) < count) throw std::runtime_error("find_ntt_primes: range exhausted");
  return primes;
}

uint64_t find_psi(uint64_t q, int logn) {
  const uint64_t n = uint64_t(1) << logn;
  for (uint64_t g = 2; g < q; g++) {
    uint64_t psi = pow_mod(g, (q - 1) / (2 * n), q);
    if (pow_mod(psi, n, q) == q - 1) return psi;
  }
  throw std::runtime_error("find_psi: no root");
}

Image build_image(const ImageSpec& spec) {
  Image img;
  img.logn = uint8_t(spec.logn);
  img.nq = uint8_t(spec.q_primes.size());
  img.np = uint8_t(spec.p_primes.size());
  std::vector<uint64_t> primes = spec.q_primes;
  primes.insert(primes.end(), spec.p_primes.begin(), spec.p_primes.end());
  if (primes.size() > size_t(kBasisMax)) throw std::runtime_error("build_image: basis size");

  for (size_t m = 0; m < primes.size(); m++) {
    PrimeRec& p = img.prime[m];
    p.q = primes[m];
    p.mu = barrett_mu(p.q);
    p.psi = m < spec.psi.size() ? spec.psi[m] : find_psi(p.q, spec.logn);
    p.psi_inv = inv_mod(p.psi, p.q);
    if (m < spec.seeds.size()) {
      p.seed = spec.seeds[m];
    } else {
      uint8_t msg[16];
      for (int b = 0; b < 8; b++) msg[b] = uint8_t(spec.seed_base >> (8 * b));
      for (int b = 0; b < 8; b++) msg[8 + b] = uint8_t(uint64_t(m) >> (8 * b));
      std::vector<uint8_t> seed = shake128(msg, sizeof(msg), 32);
      std::memcpy(p.seed.data(), seed.data(), 32);
    }
  }

  for (size_t k = 0; k < primes.size(); k++) {
    for (size_t t = 0; t < primes.size(); t++) {
      if (k != t) img.inv(int(k), int(t)) = inv_mod(primes[k] % primes[t], primes[t]);
    }
  }

  for (size_t s = 0; s < spec.keysets.size() && s < size_t(kKeySets); s++) {
    img.keyset[s] = spec.keysets[s];
  }
  return img;
}

// splitmix64
Rng::Rng(uint64_t seed) : state_(seed) {}

uint64_t Rng::next() {
  uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint64_t Rng::below(uint64_t n) {
  const uint64_t limit = ~uint64_t(0) - (~uint64_t(0) % n);
  uint64_t v;
  do {
    v = next();
  } while (v >= limit);
  return v % n;
}

IntPoly Rng::ternary(int n, int hamming_weight) {
  IntPoly s(n, 0);
  int placed = 0;
  while (placed < hamming_weight) {
    uint64_t pos = below(uint64_t(n));
    if (s[pos] != 0) continue;
    s[pos] = (next() & 1) ? 1 : -1;
    placed++;
  }
  return s;
}

IntPoly Rng::binomial(int n, int eta) {
  IntPoly e(n);
  for (int i = 0; i < n; i++) {
    uint64_t bits = next();
    int a = __builtin_popcountll(bits & ((uint64_t(1) << eta) - 1));
    int b = __builtin_popcountll((bits >> 32) & ((uint64_t(1) << eta) - 1));
    e[i] = a - b;
  }
  return e;
}

IntPoly negacyclic_mul(const IntPoly& a, const IntPoly& b) {
  const size_t n = a.size();
  IntPoly r(n, 0);
  for (size_t i = 0; i < n; i++) {
    if (a[i] == 0) continue;
    for (size_t j = 0; j < n; j++) {
      if (b[j] == 0) continue;
      size_t e = i + j;
      if (e < n) {
        r[e] += a[i] * b[j];
      } else {
        r[e - n] -= a[i] * b[j];
      }
    }
  }
  return r;
}

Limb to_ntt_limb(const Image& img, int m, const IntPoly& a) {
  const uint64_t q = img.q(m);
  const int64_t qs = int64_t(q);
  Limb limb(a.size());
  for (size_t i = 0; i < a.size(); i++) {
    int64_t v = a[i] % qs;
    limb[i] = uint64_t(v < 0 ? v + qs : v);
  }
  ntt(limb, q, img.prime[m].psi, img.logn);
  return limb;
}

// One digit's b limbs from NTT-form secret, target and error limbs
static Poly key_b_from_ntt(const Image& img, int keyset, int digit, const Poly& secret,
                           const Poly& target, const Poly& error) {
  const KeySetEntry& ks = img.keyset[keyset];
  const Digits key = digit_partition(ks.lmax, ks.dnum);
  std::vector<int> special;
  for (int k = 0; k < img.np; k++) special.push_back(img.p_index(k));

  Poly b(img.basis());
  for (int m = 0; m < img.basis(); m++) {
    const uint64_t q = img.q(m);
    Limb a = expand_key_a(img.prime[m].seed, keyset, digit, q, img.logn);
    Limb limb = limb_sub(error[m], limb_mul(a, secret[m], q), q);
    bool in_digit = m <= ks.lmax && m >= key.first(digit) && m < key.first(digit) + key.alpha;
    if (m < img.nq && in_digit) {
      limb = limb_add(limb, limb_scale(target[m], prod_mod(img, special, m), q), q);
    }
    b[m] = std::move(limb);
  }
  return b;
}

static Poly ntt_all(const Image& img, const IntPoly& a) {
  Poly limbs(img.basis());
  for (int m = 0; m < img.basis(); m++) limbs[m] = to_ntt_limb(img, m, a);
  return limbs;
}

Poly build_key_b(const Image& img, int keyset, int digit, const IntPoly& secret,
                 const IntPoly& s2, const IntPoly& error) {
  return key_b_from_ntt(img, keyset, digit, ntt_all(img, secret), ntt_all(img, s2),
                        ntt_all(img, error));
}

void store_keyset(Memory& mem, const Image& img, int keyset, const IntPoly& secret,
                  const IntPoly& s2, Rng& rng) {
  const KeySetEntry& ks = img.keyset[keyset];
  const uint64_t lb = limb_bytes(img.logn);
  const uint64_t base = ks.b_base & kAddrMask;
  const Poly secret_ntt = ntt_all(img, secret);
  const Poly target_ntt = ntt_all(img, s2);
  for (int j = 0; j < ks.dnum; j++) {
    IntPoly error = rng.binomial(img.n(), kErrorEta);
    Poly b = key_b_from_ntt(img, keyset, j, secret_ntt, target_ntt, ntt_all(img, error));
    for (int m = 0; m < img.basis(); m++) {
      mem.store_limb(base + (uint64_t(j) * img.basis() + m) * lb, b[m]);
    }
  }
}

}  // namespace gbm
