// Goby-FHE model arithmetic
#include <algorithm>
#include <cstring>
#include <stdexcept>

#include "gb_model.h"

namespace gbm {

using u128 = unsigned __int128;

// Barrett reduction with k = 36
static uint64_t barrett_core(u128 x, uint64_t q, uint64_t mu, int* corrections) {
  u128 estimate = ((x >> 35) * u128(mu)) >> 37;
  u128 r = x - estimate * q;
  int count = 0;
  while (r >= q) {
    r -= q;
    count++;
  }
  if (corrections != nullptr) *corrections = count;
  return static_cast<uint64_t>(r);
}

uint64_t barrett_reduce(u128 x, uint64_t q, uint64_t mu) {
  return barrett_core(x, q, mu, nullptr);
}

int barrett_corrections(u128 x, uint64_t q, uint64_t mu) {
  int count = 0;
  barrett_core(x, q, mu, &count);
  return count;
}

// Powers root^bitrev(i) for i < N
static std::vector<uint64_t> reversed_powers(uint64_t root, uint64_t q, int logn) {
  const uint32_t n = 1u << logn;
  std::vector<uint64_t> natural(n);
  natural[0] = 1;
  for (uint32_t i = 1; i < n; i++) natural[i] = mul_mod(natural[i - 1], root, q);
  std::vector<uint64_t> table(n);
  for (uint32_t i = 0; i < n; i++) table[i] = natural[bit_reverse(i, logn)];
  return table;
}

void ntt(Limb& a, uint64_t q, uint64_t psi, int logn) {
  const uint32_t n = 1u << logn;
  if (a.size() != n) throw std::runtime_error("ntt: limb size");
  const uint64_t mu = barrett_mu(q);
  std::vector<uint64_t> w = reversed_powers(psi, q, logn);
  uint32_t t = n;
  for (uint32_t m = 1; m < n; m <<= 1) {
    t >>= 1;
    for (uint32_t i = 0; i < m; i++) {
      const uint64_t s = w[m + i];
      const uint32_t base = 2 * i * t;
      for (uint32_t j = base; j < base + t; j++) {
        uint64_t u = a[j];
        uint64_t v = barrett_reduce(u128(a[j + t]) * s, q, mu);
        a[j] = add_mod(u, v, q);
        a[j + t] = sub_mod(u, v, q);
      }
    }
  }
}

static inline uint64_t half_mod(uint64_t x, uint64_t q) {
  return (x & 1) ? static_cast<uint64_t>((u128(x) + q) >> 1) : x >> 1;
}

void intt(Limb& a, uint64_t q, uint64_t psi_inv, int logn) {
  const uint32_t n = 1u << logn;
  if (a.size() != n) throw std::runtime_error("intt: limb size");
  const uint64_t mu = barrett_mu(q);
  std::vector<uint64_t> w = reversed_powers(psi_inv, q, logn);
  uint32_t t = 1;
  for (uint32_t m = n >> 1; m >= 1; m >>= 1) {
    for (uint32_t i = 0; i < m; i++) {
      const uint64_t s = w[m + i];
      const uint32_t base = 2 * i * t;
      for (uint32_t j = base; j < base + t; j++) {
        uint64_t u = a[j];
        uint64_t v = a[j + t];
        a[j] = half_mod(add_mod(u, v, q), q);
        a[j + t] = half_mod(barrett_reduce(u128(sub_mod(u, v, q)) * s, q, mu), q);
      }
    }
    t <<= 1;
  }
}

uint64_t ntt_point(const Limb& a, uint64_t q, uint64_t psi, int logn, uint32_t j) {
  uint64_t x = pow_mod(psi, 2 * uint64_t(bit_reverse(j, logn)) + 1, q);
  uint64_t acc = 0;
  for (size_t i = a.size(); i-- > 0;) acc = add_mod(mul_mod(acc, x, q), a[i], q);
  return acc;
}

Limb limb_mul(const Limb& a, const Limb& b, uint64_t q) {
  const uint64_t mu = barrett_mu(q);
  Limb r(a.size());
  for (size_t i = 0; i < a.size(); i++) r[i] = barrett_reduce(u128(a[i]) * b[i], q, mu);
  return r;
}

Limb limb_add(const Limb& a, const Limb& b, uint64_t q) {
  Limb r(a.size());
  for (size_t i = 0; i < a.size(); i++) r[i] = add_mod(a[i], b[i], q);
  return r;
}

Limb limb_sub(const Limb& a, const Limb& b, uint64_t q) {
  Limb r(a.size());
  for (size_t i = 0; i < a.size(); i++) r[i] = sub_mod(a[i], b[i], q);
  return r;
}

Limb limb_scale(const Limb& a, uint64_t s, uint64_t q) {
  const uint64_t mu = barrett_mu(q);
  Limb r(a.size());
  for (size_t i = 0; i < a.size(); i++) r[i] = barrett_reduce(u128(a[i]) * s, q, mu);
  return r;
}

// CRC-32, reflected polynomial 0xEDB88320
uint32_t crc32(const uint8_t* data, size_t len, uint32_t crc) {
  static uint32_t table[256];
  static bool ready = false;
  if (!ready) {
    for (uint32_t i = 0; i < 256; i++) {
      uint32_t c = i;
      for (int k = 0; k < 8; k++) c = (c & 1) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
      table[i] = c;
    }
    ready = true;
  }
  crc = ~crc;
  for (size_t i = 0; i < len; i++) crc = table[(crc ^ data[i]) & 0xFF] ^ (crc >> 8);
  return ~crc;
}

// Keccak-f[1600]
static const uint64_t kRoundConst[24] = {
    0x0000000000000001ull, 0x0000000000008082ull, 0x800000000000808Aull, 0x8000000080008000ull,
    0x000000000000808Bull, 0x0000000080000001ull, 0x8000000080008081ull, 0x8000000000008009ull,
    0x000000000000008Aull, 0x0000000000000088ull, 0x0000000080008009ull, 0x000000008000000Aull,
    0x000000008000808Bull, 0x800000000000008Bull, 0x8000000000008089ull, 0x8000000000008003ull,
    0x8000000000008002ull, 0x8000000000000080ull, 0x000000000000800Aull, 0x800000008000000Aull,
    0x8000000080008081ull, 0x8000000000008080ull, 0x0000000080000001ull, 0x8000000080008008ull};

static const int kRho[25] = {0,  1,  62, 28, 27, 36, 44, 6,  55, 20, 3,  10, 43,
                             25, 39, 41, 45, 15, 21, 8,  18, 2,  61, 56, 14};

static inline uint64_t rotl(uint64_t x, int r) { return r == 0 ? x : (x << r) | (x >> (64 - r)); }

static void keccak_f(uint64_t st[25]) {
  for (int round = 0; round < 24; round++) {
    uint64_t c[5];
    uint64_t d[5];
    uint64_t b[25];
    for (int x = 0; x < 5; x++) c[x] = st[x] ^ st[x + 5] ^ st[x + 10] ^ st[x + 15] ^ st[x + 20];
    for (int x = 0; x < 5; x++) d[x] = c[(x + 4) % 5] ^ rotl(c[(x + 1) % 5], 1);
    for (int i = 0; i < 25; i++) st[i] ^= d[i % 5];
    for (int x = 0; x < 5; x++) {
      for (int y = 0; y < 5; y++) {
        b[y + 5 * ((2 * x + 3 * y) % 5)] = rotl(st[x + 5 * y], kRho[x + 5 * y]);
      }
    }
    for (int x = 0; x < 5; x++) {
      for (int y = 0; y < 5; y++) {
        st[x + 5 * y] = b[x + 5 * y] ^ (~b[(x + 1) % 5 + 5 * y] & b[(x + 2) % 5 + 5 * y]);
      }
    }
    st[0] ^= kRoundConst[round];
  }
}

namespace {

// SHAKE128 squeezing one block of 168 bytes at a time
class Shake128 {
 public:
  static constexpr int kRate = 168;

  Shake128(const uint8_t* in, size_t len) {
    std::memset(state_, 0, sizeof(state_));
    uint8_t block[kRate];
    while (len >= kRate) {
      absorb(in);
      in += kRate;
      len -= kRate;
    }
    std::memset(block, 0, kRate);
    std::memcpy(block, in, len);
    block[len] ^= 0x1F;
    block[kRate - 1] ^= 0x80;
    absorb(block);
    extract();
  }

  uint8_t next() {
    if (pos_ == kRate) {
      keccak_f(state_);
      extract();
    }
    return out_[pos_++];
  }

 private:
  void absorb(const uint8_t* block) {
    for (int i = 0; i < kRate / 8; i++) {
      uint64_t lane = 0;
      for (int b = 0; b < 8; b++) lane |= uint64_t(block[8 * i + b]) << (8 * b);
      state_[i] ^= lane;
    }
    keccak_f(state_);
  }

  void extract() {
    for (int i = 0; i < kRate; i++) out_[i] = uint8_t(state_[i / 8] >> (8 * (i % 8)));
    pos_ = 0;
  }

  uint64_t state_[25];
  uint8_t out_[kRate];
  int pos_ = 0;
};

}  // namespace

std::vector<uint8_t> shake128(const uint8_t* in, size_t len, size_t out_len) {
  Shake128 sponge(in, len);
  std::vector<uint8_t> out(out_len);
  for (size_t i = 0; i < out_len; i++) out[i] = sponge.next();
  return out;
}

Limb expand_key_a(const Seed& seed, int keyset, int digit, uint64_t q, int logn,
                  uint64_t* stream_bytes) {
  uint8_t msg[34];
  std::memcpy(msg, seed.data(), 32);
  msg[32] = uint8_t(keyset);
  msg[33] = uint8_t(digit);
  Shake128 sponge(msg, sizeof(msg));
  const size_t n = size_t(1) << logn;
  Limb out;
  out.reserve(n);
  uint64_t used = 0;
  while (out.size() < n) {
    uint64_t chunk = 0;
    for (int b = 0; b < 5; b++) chunk |= uint64_t(sponge.next()) << (8 * b);
    used += 5;
    chunk &= kCoefMask;
    if (chunk < q) out.push_back(chunk);
  }
  if (stream_bytes != nullptr) *stream_bytes = used;
  return out;
}

double expansion_cycles(int dnum, int l, int k, int logn, uint64_t q) {
  double limbs = double(dnum) * (l + 1 + k);
  double acceptance = double(q) / double(uint64_t(1) << 36);
  return limbs * double(uint64_t(1) << logn) * 5.0 / (168.0 * acceptance);
}

// Automorphisms
std::vector<uint32_t> automorphism_map(int logn, uint32_t k) {
  const uint64_t n = uint64_t(1) << logn;
  const uint64_t two_n = 2 * n;
  std::vector<uint32_t> map(n);
  for (uint32_t j = 0; j < n; j++) {
    uint64_t e = ((2 * uint64_t(bit_reverse(j, logn)) + 1) * (k % two_n)) % two_n;
    map[j] = bit_reverse(uint32_t((e - 1) / 2), logn);
  }
  return map;
}

Limb automorphism_ntt(const Limb& a, int logn, uint32_t k) {
  std::vector<uint32_t> map = automorphism_map(logn, k);
  Limb out(a.size());
  for (size_t j = 0; j < a.size(); j++) out[j] = a[map[j]];
  return out;
}

IntPoly automorphism_coeff(const IntPoly& a, uint32_t k) {
  const uint64_t n = a.size();
  IntPoly out(n, 0);
  for (uint64_t i = 0; i < n; i++) {
    uint64_t e = (i * k) % (2 * n);
    if (e < n) {
      out[e] += a[i];
    } else {
      out[e - n] -= a[i];
    }
  }
  return out;
}

// Digits
int Digits::count(int j) const { return std::min(alpha, l + 1 - j * alpha); }

Digits digit_partition(int l, int dnum) {
  Digits d;
  d.l = l;
  d.alpha = (l + 1 + dnum - 1) / dnum;
  d.beta = (l + 1 + d.alpha - 1) / d.alpha;
  return d;
}

std::vector<int> ext_basis(const Image& img, int l) {
  std::vector<int> basis;
  for (int i = 0; i <= l; i++) basis.push_back(i);
  for (int k = 0; k < img.np; k++) basis.push_back(img.p_index(k));
  return basis;
}

// Basis conversion constants, all products of table entries and residues
uint64_t prod_mod(const Image& img, const std::vector<int>& factors, int t) {
  const uint64_t q = img.q(t);
  uint64_t r = 1;
  for (int k : factors) r = mul_mod(r, img.q(k) % q, q);
  return r;
}

uint64_t prod_inv_mod(const Image& img, const std::vector<int>& factors, int t) {
  const uint64_t q = img.q(t);
  uint64_t r = 1;
  for (int k : factors) r = mul_mod(r, img.inv(k, t), q);
  return r;
}

static std::vector<int> others(const std::vector<int>& src, int i) {
  std::vector<int> rest;
  for (int k : src) {
    if (k != i) rest.push_back(k);
  }
  return rest;
}

uint64_t bconv_y_const(const Image& img, const std::vector<int>& src, int i) {
  return prod_inv_mod(img, others(src, i), i);
}

uint64_t bconv_t_const(const Image& img, const std::vector<int>& src, int i, int t) {
  return prod_mod(img, others(src, i), t);
}

Limb bconv_ystep(const Image& img, const std::vector<int>& src, int i, const Limb& x) {
  return limb_scale(x, bconv_y_const(img, src, i), img.q(i));
}

Limb bconv_target(const Image& img, const std::vector<int>& src, const std::vector<Limb>& y,
                  int t) {
  const uint64_t q = img.q(t);
  std::vector<uint64_t> c(src.size());
  for (size_t s = 0; s < src.size(); s++) c[s] = bconv_t_const(img, src, src[s], t);
  const size_t n = y[0].size();
  Limb out(n);
  for (size_t i = 0; i < n; i++) {
    u128 sum = 0;
    for (size_t s = 0; s < src.size(); s++) sum += u128(y[s][i]) * c[s];
    out[i] = static_cast<uint64_t>(sum % q);
  }
  return out;
}

// ModUp
Poly modup_digit(const Image& img, int l, int dnum, int j, const Poly& x_ntt, Poly* coeff) {
  const int logn = img.logn;
  Digits d = digit_partition(l, dnum);
  std::vector<int> src;
  for (int i = d.first(j); i < d.first(j) + d.count(j); i++) src.push_back(i);

  std::vector<Limb> x_coeff;
  std::vector<Limb> y;
  for (int i : src) {
    Limb x = x_ntt[i];
    intt(x, img.q(i), img.prime[i].psi_inv, logn);
    y.push_back(bconv_ystep(img, src, i, x));
    x_coeff.push_back(std::move(x));
  }

  std::vector<int> basis = ext_basis(img, l);
  Poly ext(basis.size());
  if (coeff != nullptr) coeff->assign(basis.size(), Limb());
  for (size_t pos = 0; pos < basis.size(); pos++) {
    int m = basis[pos];
    bool own = m >= src.front() && m <= src.back();
    if (own) {
      ext[pos] = x_ntt[m];
      if (coeff != nullptr) (*coeff)[pos] = x_coeff[m - src.front()];
    } else {
      Limb t = bconv_target(img, src, y, m);
      if (coeff != nullptr) (*coeff)[pos] = t;
      ntt(t, img.q(m), img.prime[m].psi, logn);
      ext[pos] = std::move(t);
    }
  }
  return ext;
}

void key_inner_product(const Image& img, int l, const Poly& ext, const Poly& key_b,
                       const Poly& key_a, Poly& acc0, Poly& acc1) {
  std::vector<int> basis = ext_basis(img, l);
  const size_t n = size_t(1) << img.logn;
  if (acc0.empty()) acc0.assign(basis.size(), Limb(n, 0));
  if (acc1.empty()) acc1.assign(basis.size(), Limb(n, 0));
  for (size_t pos = 0; pos < basis.size(); pos++) {
    uint64_t q = img.q(basis[pos]);
    acc0[pos] = limb_add(acc0[pos], limb_mul(ext[pos], key_b[pos], q), q);
    acc1[pos] = limb_add(acc1[pos], limb_mul(ext[pos], key_a[pos], q), q);
  }
}

static std::vector<int> special_indices(const Image& img) {
  std::vector<int> p;
  for (int k = 0; k < img.np; k++) p.push_back(img.p_index(k));
  return p;
}

Limb ql_prestep(const Image& img, int l, const Limb& acc_ql, const Limb& c_ql) {
  const uint64_t q = img.q(l);
  uint64_t p_mod = prod_mod(img, special_indices(img), l);
  return limb_add(acc_ql, limb_scale(c_ql, p_mod, q), q);
}

Poly moddown(const Image& img, int l, const Poly& acc, const Poly* c, bool fused) {
  const int logn = img.logn;
  const int k = img.np;
  std::vector<int> src = special_indices(img);
  std::vector<Limb> sources;
  for (int s = 0; s < k; s++) sources.push_back(acc[l + 1 + s]);
  if (fused) {
    src.push_back(l);
    sources.push_back(c != nullptr ? ql_prestep(img, l, acc[l], (*c)[l]) : acc[l]);
  }

  std::vector<Limb> y;
  for (size_t s = 0; s < src.size(); s++) {
    Limb x = sources[s];
    intt(x, img.q(src[s]), img.prime[src[s]].psi_inv, logn);
    y.push_back(bconv_ystep(img, src, src[s], x));
  }

  const int outputs = fused ? l : l + 1;
  Poly out(outputs);
  for (int i = 0; i < outputs; i++) {
    const uint64_t q = img.q(i);
    Limb conv = bconv_target(img, src, y, i);
    ntt(conv, q, img.prime[i].psi, logn);
    uint64_t scale = prod_inv_mod(img, src, i);
    Limb r = limb_scale(limb_sub(acc[i], conv, q), scale, q);
    if (c != nullptr) {
      Limb term = fused ? limb_scale((*c)[i], img.inv(l, i), q) : (*c)[i];
      r = limb_add(r, term, q);
    }
    out[i] = std::move(r);
  }
  return out;
}

// Footprint in limbs of N/256 lines
// A rotation job is sized for one accumulator pair and a ModUp per rotation, whatever R
int64_t footprint_limbs(bool rot, int l, int alpha, int k, int /*rots*/) {
  if (!rot) return 3 * int64_t(l + 1) + 2 * alpha + 3 * k + 5;
  return int64_t(l + 1) + 2 * alpha + 2 * int64_t(l + 1 + k) + k + 7;
}

bool too_large(bool rot, int l, int alpha, int k, int rots, int logn, int spad_rows) {
  int64_t lines = footprint_limbs(rot, l, alpha, k, rots) * ((int64_t(1) << logn) / kLineCoefs);
  return lines > int64_t(kSpadGroups) * spad_rows;
}

}  // namespace gbm
