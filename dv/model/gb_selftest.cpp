// Goby-FHE model self-tests
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>

#include "gb_model.h"

using namespace gbm;
using u128 = unsigned __int128;

namespace {

int g_passed = 0;
int g_failed = 0;

void check(const std::string& name, bool ok) {
  if (ok) {
    g_passed++;
  } else {
    g_failed++;
  }
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", name.c_str());
  std::fflush(stdout);
}

std::string hex(const std::vector<uint8_t>& bytes) {
  std::string s;
  char buf[3];
  for (uint8_t b : bytes) {
    std::snprintf(buf, sizeof(buf), "%02x", b);
    s += buf;
  }
  return s;
}

std::vector<uint8_t> unhex(const std::string& text) {
  std::vector<uint8_t> out;
  for (size_t i = 0; i + 1 < text.size(); i += 2) {
    out.push_back(uint8_t(std::strtoul(text.substr(i, 2).c_str(), nullptr, 16)));
  }
  return out;
}

Limb random_limb(Rng& rng, uint64_t q, int logn) {
  Limb a(size_t(1) << logn);
  for (auto& v : a) v = rng.below(q);
  return a;
}

Poly random_poly(Rng& rng, const Image& img, int limbs) {
  Poly p;
  for (int i = 0; i < limbs; i++) p.push_back(random_limb(rng, img.q(i), img.logn));
  return p;
}

// Barrett reduction
void test_barrett() {
  for (int logn = 12; logn <= 16; logn++) {
    std::vector<uint64_t> primes = find_ntt_primes(logn, 2, uint64_t(1) << 36);
    for (uint64_t q : primes) {
      uint64_t mu = barrett_mu(q);
      Rng rng(q);
      bool ok = true;
      int worst = 0;
      u128 top = u128(q - 1) * (q - 1);
      ok = ok && barrett_reduce(top, q, mu) == uint64_t(top % q);
      worst = std::max(worst, barrett_corrections(top, q, mu));
      for (int i = 0; i < 20000; i++) {
        u128 x = u128(rng.below(q)) * rng.below(q);
        ok = ok && barrett_reduce(x, q, mu) == uint64_t(x % q);
        worst = std::max(worst, barrett_corrections(x, q, mu));
      }
      check("barrett logn=" + std::to_string(logn) + " q=" + std::to_string(q) +
                " corrections=" + std::to_string(worst),
            ok && worst <= 2);
    }
  }
}

// Transforms
void test_ntt() {
  for (int logn = 12; logn <= 16; logn++) {
    uint64_t q = find_ntt_primes(logn, 1, uint64_t(1) << 36)[0];
    uint64_t psi = find_psi(q, logn);
    uint64_t psi_inv = inv_mod(psi, q);
    Rng rng(logn);
    Limb a = random_limb(rng, q, logn);
    Limb b = a;
    ntt(b, q, psi, logn);
    bool points = true;
    for (uint32_t j : {0u, 1u, 7u, (1u << logn) - 1}) {
      points = points && b[j] == ntt_point(a, q, psi, logn, j);
    }
    check("ntt evaluation points logn=" + std::to_string(logn), points);
    intt(b, q, psi_inv, logn);
    check("ntt then intt identity logn=" + std::to_string(logn), a == b);
    Limb top(size_t(1) << logn, q - 1);
    Limb c = top;
    intt(c, q, psi_inv, logn);
    ntt(c, q, psi, logn);
    check("intt then ntt identity at q-1 logn=" + std::to_string(logn), c == top);
  }

  // Negacyclic product
  const int logn = 12;
  const int n = 1 << logn;
  uint64_t q = find_ntt_primes(logn, 1, uint64_t(1) << 36)[0];
  uint64_t psi = find_psi(q, logn);
  Rng rng(99);
  IntPoly a = rng.ternary(n, 40);
  IntPoly b = rng.binomial(n, kErrorEta);
  IntPoly ab = negacyclic_mul(a, b);
  auto to_limb = [&](const IntPoly& p) {
    Limb l(n);
    for (int i = 0; i < n; i++) l[i] = uint64_t((p[i] % int64_t(q) + int64_t(q)) % int64_t(q));
    ntt(l, q, psi, logn);
    return l;
  };
  check("ntt product is negacyclic", limb_mul(to_limb(a), to_limb(b), q) == to_limb(ab));
}

// Packing, CRC and SHAKE128
void test_formats(const std::string& vectors) {
  Limb limb(4096, 0);
  limb[1] = 1;
  limb[127] = kCoefMask;
  std::vector<uint8_t> bytes(limb_bytes(12));
  pack_limb(limb, bytes.data());
  bool bits = bytes[4] == 0x10 && bytes[575] == 0xFF && bytes[571] == 0xF0 && bytes[576] == 0;
  check("pack bit positions", bits && unpack_limb(bytes.data(), 12) == limb);
  check("limb bytes 4.5N", limb_bytes(12) == 18432 && limb_bytes(16) == 294912);

  const char* digits = "123456789";
  check("crc32 check value", crc32(reinterpret_cast<const uint8_t*>(digits), 9) == 0xCBF43926u);

  const double cycles = expansion_cycles(3, 23, 8, 13, uint64_t(1) << 36);
  check("expansion time of the sustained case", cycles > 23405 && cycles < 23406);

  check("shake128 empty", hex(shake128(nullptr, 0, 32)) ==
                              "7f9c2ba4e88f827d616045507605853ed73b8093f6efbc88eb1a6eacfa66ef26");
  const uint8_t abc[] = {'a', 'b', 'c'};
  check("shake128 abc", hex(shake128(abc, 3, 32)) ==
                            "5881092dd818bf5cf8a3ddb793fbcba74097d5c526a6d35f97b83351940f2cc8");

  // Vectors from hashlib: seed keyset digit q logn bytes_used first-coefs...
  std::ifstream in(vectors);
  if (!in) {
    check("key expansion vectors readable: " + vectors, false);
    return;
  }
  std::string line;
  int count = 0;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream w(line);
    std::string seed_hex;
    int keyset = 0;
    int digit = 0;
    uint64_t q = 0;
    int logn = 0;
    uint64_t used = 0;
    uint64_t sum = 0;
    w >> seed_hex >> keyset >> digit >> q >> logn >> used >> sum;
    Seed seed;
    std::vector<uint8_t> raw = unhex(seed_hex);
    std::memcpy(seed.data(), raw.data(), 32);
    uint64_t got_used = 0;
    Limb a = expand_key_a(seed, keyset, digit, q, logn, &got_used);
    bool ok = got_used == used;
    uint64_t got_sum = 0;
    for (uint64_t v : a) got_sum = uint64_t((u128(got_sum) * 31 + v) % ((uint64_t(1) << 61) - 1));
    ok = ok && got_sum == sum;
    size_t idx = 0;
    uint64_t coef;
    while (w >> coef) ok = ok && idx < a.size() && a[idx++] == coef;
    check("key expansion vector " + std::to_string(count++), ok);
  }
  check("key expansion vectors present", count > 0);
}

// Prime search and roots against the Python generator's table
void test_primes(const std::string& path) {
  std::ifstream in(path);
  if (!in) {
    check("prime table readable: " + path, false);
    return;
  }
  std::vector<uint64_t> listed[kLogNMax + 1];
  std::vector<uint64_t> roots[kLogNMax + 1];
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream w(line);
    int logn = 0;
    uint64_t q = 0;
    uint64_t psi = 0;
    w >> logn >> q >> psi;
    if (logn >= kLogNMin && logn <= kLogNMax) {
      listed[logn].push_back(q);
      roots[logn].push_back(psi);
    }
  }
  for (int logn = kLogNMin; logn <= kLogNMax; logn++) {
    std::vector<uint64_t> found =
        listed[logn].empty() ? std::vector<uint64_t>()
                             : find_ntt_primes(logn, int(listed[logn].size()), uint64_t(1) << 36);
    bool ok = !found.empty() && found == listed[logn];
    for (size_t i = 0; ok && i < found.size(); i++) ok = find_psi(found[i], logn) == roots[logn][i];
    check("primes and roots logn=" + std::to_string(logn) + " match the table", ok);
  }
}

// Automorphism
void test_automorphism() {
  const int logn = 12;
  const int n = 1 << logn;
  uint64_t q = find_ntt_primes(logn, 1, uint64_t(1) << 36)[0];
  uint64_t psi = find_psi(q, logn);
  Rng rng(5);
  IntPoly a = rng.binomial(n, kErrorEta);
  for (uint32_t k : {1u, 3u, 5u, 25u, uint32_t(2 * n - 1)}) {
    std::vector<uint32_t> map = automorphism_map(logn, k);
    std::vector<bool> seen(n, false);
    bool perm = true;
    for (uint32_t v : map) {
      perm = perm && !seen[v];
      seen[v] = true;
    }
    auto to_limb = [&](const IntPoly& p) {
      Limb l(n);
      for (int i = 0; i < n; i++) l[i] = uint64_t((p[i] % int64_t(q) + int64_t(q)) % int64_t(q));
      ntt(l, q, psi, logn);
      return l;
    };
    bool same = automorphism_ntt(to_limb(a), logn, k) == to_limb(automorphism_coeff(a, k));
    check("automorphism k=" + std::to_string(k), perm && same);
  }
}

// Parameter images
Image small_image(int logn, int nq, int np, uint64_t seed) {
  ImageSpec spec;
  spec.logn = logn;
  std::vector<uint64_t> primes = find_ntt_primes(logn, nq + np, uint64_t(1) << 36);
  spec.p_primes.assign(primes.begin(), primes.begin() + np);
  spec.q_primes.assign(primes.begin() + np, primes.end());
  spec.seed_base = seed;
  return build_image(spec);
}

void test_image() {
  Image img = small_image(12, 8, 4, 1);
  img.keyset[0] = {3, 7, 1, 0x10000000};
  std::vector<uint8_t> good = img.encode();
  check("image legal", check_image(good.data()).status == ST_OK);

  std::vector<uint8_t> bad = good;
  bad[100] ^= 1;
  check("image crc mismatch", check_image(bad.data()).status == ST_PARAM_CRC);

  struct Mutation {
    const char* name;
    uint8_t code;
    void (*apply)(Image&);
  };
  const Mutation mutations[] = {
      {"magic", ILL_MAGIC, [](Image& i) { i.version = 2; }},
      {"logn", ILL_LOGN, [](Image& i) { i.logn = 17; }},
      {"counts", ILL_COUNTS, [](Image& i) { i.np = 13; }},
      {"q range", ILL_Q_RANGE, [](Image& i) { i.prime[3].q = uint64_t(1) << 35; }},
      {"q mod", ILL_Q_MOD, [](Image& i) { i.prime[2].q += 2; }},
      {"barrett", ILL_BARRETT, [](Image& i) { i.prime[9].mu += 1; }},
      {"psi", ILL_PSI, [](Image& i) { i.prime[0].psi = 1; }},
      {"psi inv", ILL_PSI_INV, [](Image& i) { i.prime[11].psi_inv ^= 4; }},
      {"table", ILL_TABLE, [](Image& i) { i.inv(10, 3) += 1; }},
      {"keydir alpha", ILL_KEYDIR, [](Image& i) { i.keyset[5] = {1, 7, 1, 0}; }},
      {"keydir lmax", ILL_KEYDIR, [](Image& i) { i.keyset[5] = {4, 8, 1, 0}; }},
      {"keydir dnum", ILL_KEYDIR, [](Image& i) { i.keyset[5] = {7, 7, 1, 0}; }},
      {"keydir galois", ILL_KEYDIR, [](Image& i) { i.keyset[5] = {4, 7, 2, 0}; }},
      {"lowest code wins", ILL_Q_MOD, [](Image& i) {
         i.prime[2].q += 2;
         i.inv(1, 0) = 0;
       }},
  };
  for (const Mutation& m : mutations) {
    Image copy = img;
    m.apply(copy);
    std::vector<uint8_t> bytes = copy.encode();
    ImageCheck c = check_image(bytes.data());
    check(std::string("image illegal ") + m.name,
          c.status == ST_PARAM_ILLEGAL && c.detail == m.code);
  }
  Image unused = img;
  unused.prime[40].q = 7;
  unused.inv(50, 51) = 3;
  std::vector<uint8_t> bytes = unused.encode();
  check("image ignores unused records", check_image(bytes.data()).status == ST_OK);
}

// ModUp against a direct CRT of two sources
void test_modup() {
  Image img = small_image(12, 8, 4, 2);
  Rng rng(7);
  const int l = 5;
  const int dnum = 3;  // alpha 2, digits {0,1} {2,3} {4,5}
  Poly x = random_poly(rng, img, l + 1);
  for (int j = 0; j < 3; j++) {
    Poly coeff;
    Poly ext = modup_digit(img, l, dnum, j, x, &coeff);
    int a = 2 * j;
    int b = a + 1;
    u128 qa = img.q(a);
    u128 qb = img.q(b);
    u128 big_q = qa * qb;
    bool ok = ext.size() == size_t(l + 1 + img.np);
    for (size_t c = 0; c < 4096 && ok; c += 37) {
      u128 xa = coeff[a][c];
      u128 xb = coeff[b][c];
      u128 ya = (xa * inv_mod(img.q(b) % img.q(a), img.q(a))) % qa;
      u128 yb = (xb * inv_mod(img.q(a) % img.q(b), img.q(b))) % qb;
      u128 value = ya * qb + yb * qa;
      u128 reduced = value % big_q;
      u128 excess = (value - reduced) / big_q;
      ok = ok && excess < 2 && reduced % qa == xa && reduced % qb == xb;
      std::vector<int> basis = ext_basis(img, l);
      for (size_t pos = 0; pos < basis.size(); pos++) {
        ok = ok && coeff[pos][c] == uint64_t(value % img.q(basis[pos]));
      }
    }
    for (size_t pos = 0; pos < ext.size() && ok; pos++) {
      int m = ext_basis(img, l)[pos];
      Limb t = coeff[pos];
      ntt(t, img.q(m), img.prime[m].psi, img.logn);
      ok = t == ext[pos];
    }
    check("modup digit " + std::to_string(j) + " excess below alpha", ok);
  }
}

// Decryption check of plain jobs, limb by limb: the centered error must agree over limbs
struct Setup {
  Image img;
  Memory mem;
  IntPoly secret;
};

double digit_spread(const Image& img, int l, int dnum) {
  Digits d = digit_partition(l, dnum);
  double log2_p = 0;
  for (int k = 0; k < img.np; k++) log2_p += std::log2(double(img.q(img.p_index(k))));
  double sum = 0;
  for (int j = 0; j < d.beta; j++) {
    double log2_qj = 0;
    for (int i = d.first(j); i < d.first(j) + d.count(j); i++) log2_qj += std::log2(double(img.q(i)));
    sum += d.count(j) * std::exp2(log2_qj - log2_p);
  }
  return sum;
}

double plain_bound(const Image& img, int l, int dnum) {
  return double(img.n()) * kErrorEta * digit_spread(img, l, dnum) + img.np * (1.0 + kSecretWeight);
}

double fused_bound(const Image& img, int l, int dnum) {
  return 0.5 + double(img.n()) * kErrorEta * digit_spread(img, l, dnum) / double(img.q(l)) +
         (img.np + 1) * (1.0 + kSecretWeight);
}

int64_t centered(uint64_t x, uint64_t q) {
  return x > q / 2 ? int64_t(x) - int64_t(q) : int64_t(x);
}

// Limb-by-limb check of c0' + c1'*s against T (NTT form over l+1 limbs), or against
// round(T/q_l) = (T - [T]_{q_l} centered)/q_l when fused. The centered error must agree
// over every output limb and stay within the bound.
bool decrypts(const Image& img, int l, bool fused, const IntPoly& secret, const Poly& out0,
              const Poly& out1, const Poly& expected, double bound, double* worst) {
  const int outputs = fused ? l : l + 1;
  std::vector<int64_t> remainder;
  if (fused) {
    Limb top = expected[l];
    intt(top, img.q(l), img.prime[l].psi_inv, img.logn);
    for (uint64_t v : top) remainder.push_back(centered(v, img.q(l)));
  }
  std::vector<int64_t> first;
  *worst = 0;
  for (int i = 0; i < outputs; i++) {
    const uint64_t q = img.q(i);
    Limb s = to_ntt_limb(img, i, secret);
    Limb phase = limb_add(out0[i], limb_mul(out1[i], s, q), q);
    Limb target = expected[i];
    intt(phase, q, img.prime[i].psi_inv, img.logn);
    intt(target, q, img.prime[i].psi_inv, img.logn);
    if (fused) {
      for (size_t c = 0; c < target.size(); c++) {
        int64_t r = remainder[c] % int64_t(q);
        uint64_t shifted = sub_mod(target[c], uint64_t(r < 0 ? r + int64_t(q) : r), q);
        target[c] = mul_mod(shifted, img.inv(l, i), q);
      }
    }
    std::vector<int64_t> error(phase.size());
    for (size_t c = 0; c < phase.size(); c++) {
      error[c] = centered(sub_mod(phase[c], target[c], q), q);
      *worst = std::max(*worst, std::fabs(double(error[c])));
    }
    if (i == 0) {
      first = error;
    } else if (error != first) {
      return false;
    }
  }
  return *worst <= bound;
}

void test_engine() {
  const int logn = 12;
  const uint64_t lb = limb_bytes(logn);
  Image img = small_image(logn, 8, 4, 3);
  // key sets: 0 relin dnum 3 lmax 7, 1 relin dnum 1 lmax 3, 2..4 rotations dnum 2 lmax 7
  img.keyset[0] = {3, 7, 1, 0x1000000};
  img.keyset[1] = {1, 3, 1, 0x2000000};
  const uint32_t galois[3] = {5, 25, 2 * 4096 - 1};
  for (int r = 0; r < 3; r++) img.keyset[2 + r] = {2, 7, galois[r], 0x3000000 + 0x1000000ull * r};

  Memory mem;
  Rng rng(11);
  mem.write(0x100000, img.encode());
  Engine engine(true);
  Record load = engine.param_load(mem, 1, 2, 0x100000);
  check("param load commits generation 1", load.status == ST_OK && load.generation == 1 &&
                                               engine.generation(2) == 1 && engine.active_image(2) == 1);

  IntPoly s = rng.ternary(img.n(), kSecretWeight);
  IntPoly s2 = negacyclic_mul(s, s);
  store_keyset(mem, img, 0, s, s2, rng);
  store_keyset(mem, img, 1, s, s2, rng);
  for (int r = 0; r < 3; r++) store_keyset(mem, img, 2 + r, s, automorphism_coeff(s, galois[r]), rng);

  const uint64_t input = 0x8000000;
  const uint64_t c0_addr = 0x8100000;
  const uint64_t c1_addr = 0x8200000;
  const uint64_t dest = 0x9000000;

  struct Job {
    int keyset;
    int l;
    bool add_c1;
  };
  const Job jobs[] = {{0, 7, true}, {0, 6, true}, {0, 6, false}, {1, 3, true}, {1, 3, false}};
  for (const Job& job : jobs) {
    const int l = job.l;
    Poly x = random_poly(rng, img, l + 1);
    Poly c0 = random_poly(rng, img, l + 1);
    Poly c1 = random_poly(rng, img, l + 1);
    mem.store_poly(input, x);
    mem.store_poly(c0_addr, c0);
    mem.store_poly(c1_addr, c1);
    Desc d;
    d.opcode = OP_KS;
    d.slot = 2;
    d.keyset = uint8_t(job.keyset);
    d.level = uint8_t(l);
    d.add_c1 = job.add_c1;
    d.input = input;
    d.c0 = c0_addr;
    d.c1 = c1_addr;
    d.dest = dest;
    d.host_tag = 0xABC;
    uint8_t bytes[64];
    d.encode(bytes);
    Record rec = engine.run_job(mem, bytes, 3, 17);
    Poly out0 = mem.load_poly(dest, logn, l + 1);
    Poly out1 = mem.load_poly(dest + (l + 1) * lb, logn, l + 1);

    // expected c0 + c1*s + x*s^2 (without c1 term when add_c1 is clear: c0 + x*s^2)
    Poly expected(l + 1);
    for (int i = 0; i <= l; i++) {
      const uint64_t q = img.q(i);
      Limb si = to_ntt_limb(img, i, s);
      Limb e = limb_add(c0[i], limb_mul(x[i], limb_mul(si, si, q), q), q);
      if (job.add_c1) e = limb_add(e, limb_mul(c1[i], si, q), q);
      expected[i] = e;
    }
    double worst = 0;
    bool ok = rec.status == ST_OK && rec.generation == 1 && rec.host_tag == 0xABC &&
              rec.queue == 3 && rec.desc_index == 17;
    ok = ok && decrypts(img, l, false, s, out0, out1, expected,
                        plain_bound(img, l, img.keyset[job.keyset].dnum), &worst);
    check("ks job keyset " + std::to_string(job.keyset) + " l=" + std::to_string(l) +
              " decrypts, worst error " + std::to_string(int64_t(worst)),
          ok);
  }

  // Hoisted rotations against the plain decryption rule
  {
    const int l = 7;
    Poly c0 = random_poly(rng, img, l + 1);
    Poly c1 = random_poly(rng, img, l + 1);
    mem.store_poly(input, c1);
    mem.store_poly(c0_addr, c0);
    Desc d;
    d.opcode = OP_ROT;
    d.slot = 2;
    d.keyset = 2;
    d.rots = 3;
    d.level = uint8_t(l);
    d.input = input;
    d.c0 = c0_addr;
    d.dest = dest;
    d.stride = 0x100000;
    uint8_t bytes[64];
    d.encode(bytes);
    Record rec = engine.run_job(mem, bytes, 0, 1);
    check("rotation job status", rec.status == ST_OK && rec.rots_done == 3);
    for (int r = 0; r < 3; r++) {
      Poly out0 = mem.load_poly(dest + r * d.stride, logn, l + 1);
      Poly out1 = mem.load_poly(dest + r * d.stride + (l + 1) * lb, logn, l + 1);
      Poly expected(l + 1);
      for (int i = 0; i <= l; i++) {
        const uint64_t q = img.q(i);
        Limb sk = to_ntt_limb(img, i, automorphism_coeff(s, galois[r]));
        expected[i] = limb_add(automorphism_ntt(c0[i], logn, galois[r]),
                               limb_mul(automorphism_ntt(c1[i], logn, galois[r]), sk, q), q);
      }
      double worst = 0;
      check("rotation " + std::to_string(r) + " decrypts",
            decrypts(img, l, false, s, out0, out1, expected, plain_bound(img, l, 2), &worst));
    }

    // Key error in rotation 1 leaves rotation 0 written and rotation 1 untouched
    ErrorMap errors;
    uint64_t bad = img.keyset[3].b_base + 2 * lb;
    errors.add_read(PORT_KEY1, bad, lb, RESP_SLVERR);
    Memory copy = mem;
    Poly marker = random_poly(rng, img, 1);
    copy.store_poly(dest, marker);
    copy.store_poly(dest + d.stride, marker);
    rec = engine.run_job(copy, bytes, 0, 2, errors);
    bool ok = rec.status == ST_MEM_ERROR && rec.rots_done == 1 &&
              rec.detail == (RESP_SLVERR | (PORT_KEY0 << 2));
    ok = ok && copy.load_poly(dest, logn, 1) != marker && copy.load_poly(dest + d.stride, logn, 1) == marker;
    check("rotation key error after one output", ok);
  }

  // Read error writes nothing
  {
    Desc d;
    d.opcode = OP_KS;
    d.slot = 2;
    d.keyset = 0;
    d.level = 7;
    d.add_c1 = true;
    d.input = input;
    d.c0 = c0_addr;
    d.c1 = c1_addr;
    d.dest = dest;
    uint8_t bytes[64];
    d.encode(bytes);
    ErrorMap errors;
    errors.add_read(PORT_CT, c1_addr + 3 * lb + 1024, 1024, RESP_DECERR);
    Memory copy = mem;
    std::vector<uint8_t> before = copy.read(dest, 16 * lb);
    Record rec = engine.run_job(copy, bytes, 0, 3, errors);
    check("ks read error writes nothing", rec.status == ST_MEM_ERROR && rec.detail == RESP_DECERR &&
                                              copy.read(dest, 16 * lb) == before);
    errors.clear();
    errors.add_write(dest + lb, 1024, RESP_SLVERR);
    rec = engine.run_job(copy, bytes, 0, 4, errors);
    check("ks write error status", rec.status == ST_WRITE_ERROR && rec.detail == RESP_SLVERR);
  }

  // Launch checks in order
  struct Case {
    const char* name;
    uint8_t status;
    void (*apply)(Desc&);
  };
  const Case cases[] = {
      {"bad opcode", ST_BAD_OPCODE, [](Desc& d) { d.opcode = 9; }},
      {"bad slot", ST_BAD_SLOT, [](Desc& d) { d.slot = 5; }},
      {"bad keyset", ST_BAD_KEYSET, [](Desc& d) { d.keyset = 9; }},
      {"bad rots zero", ST_BAD_ROTS, [](Desc& d) {
         d.opcode = OP_ROT;
         d.keyset = 2;
         d.rots = 0;
       }},
      {"bad rots past 16", ST_BAD_ROTS, [](Desc& d) {
         d.opcode = OP_ROT;
         d.keyset = 2;
         d.rots = 15;
       }},
      {"bad level above L", ST_BAD_LEVEL, [](Desc& d) { d.level = 8; }},
      {"bad level above lmax", ST_BAD_LEVEL, [](Desc& d) {
         d.keyset = 1;
         d.level = 4;
       }},
      {"bad level rescale at 0", ST_BAD_LEVEL, [](Desc& d) {
         d.keyset = 1;
         d.level = 0;
         d.rescale = true;
       }},
      {"bad partition", ST_BAD_PARTITION, [](Desc& d) { d.level = 4; }},
      {"bad partition rotation sets", ST_BAD_PARTITION, [](Desc& d) {
         d.opcode = OP_ROT;
         d.keyset = 4;
         d.rots = 2;
       }},
      {"overlap", ST_OVERLAP, [](Desc& d) {
         d.opcode = OP_ROT;
         d.keyset = 2;
         d.rots = 2;
         d.stride = 0;
         d.dest = d.c0 + 0x1000;
       }},
      {"one rotation may overlap", ST_OK, [](Desc& d) {
         d.opcode = OP_ROT;
         d.keyset = 2;
         d.rots = 1;
         d.dest = d.c0;
       }},
  };
  for (const Case& c : cases) {
    Desc d;
    d.opcode = OP_KS;
    d.slot = 2;
    d.keyset = 0;
    d.level = 7;
    d.input = input;
    d.c0 = c0_addr;
    d.c1 = c1_addr;
    d.dest = dest;
    d.stride = 0x100000;
    c.apply(d);
    uint8_t bytes[64];
    d.encode(bytes);
    Memory copy = mem;
    Record rec = engine.run_job(copy, bytes, 0, 0);
    bool gen_ok = (c.status == ST_BAD_OPCODE || c.status == ST_BAD_SLOT) ? rec.generation == 0
                                                                         : rec.generation == 1;
    check(std::string("launch ") + c.name, rec.status == c.status && gen_ok);
  }

  Engine ks_only(false);
  ks_only.param_load(mem, 0, 2, 0x100000);
  {
    Desc d;
    d.opcode = OP_ROT;
    d.slot = 7;
    uint8_t bytes[64];
    d.encode(bytes);
    check("launch rotation in KS build", ks_only.run_job(mem, bytes, 0, 0).status == ST_UNSUPPORTED);
  }

  // Footprint limit
  check("footprint of the largest KS job fits",
        !too_large(false, 47, 12, 12, 1, 16, kSpadRowsFull) &&
            footprint_limbs(false, 47, 12, 12, 1) == 209);
  check("footprint limit of the layout configuration",
        too_large(false, 7, 3, 4, 1, 16, kSpadRowsPnr) && !too_large(false, 7, 3, 4, 1, 12, kSpadRowsPnr));

  // The largest rotation job fits at R = 1 and R = 8 with one accumulator pair
  check("footprint of the largest ROT job fits at R = 1 and 8",
        footprint_limbs(true, 47, 12, 12, 1) == 211 && footprint_limbs(true, 47, 12, 12, 8) == 211 &&
            !too_large(true, 47, 12, 12, 1, 16, kSpadRowsFull) &&
            !too_large(true, 47, 12, 12, 8, 16, kSpadRowsFull));
  check("ROT footprint is the same for every R",
        footprint_limbs(true, 23, 8, 8, 1) == 119 && footprint_limbs(true, 23, 8, 8, 2) == 119 &&
            footprint_limbs(true, 23, 8, 8, 8) == 119);
  check("ROT footprint limit of the layout configuration",
        !too_large(true, 23, 8, 8, 8, 12, kSpadRowsPnr) && too_large(true, 23, 8, 8, 1, 13, kSpadRowsPnr) &&
            !too_large(true, 47, 12, 12, 8, 12, kSpadRowsPnr) &&
            too_large(true, 47, 12, 12, 1, 16, kSpadRowsPnr));

  // Failed loads keep the old image and generation
  std::vector<uint8_t> image = img.encode();
  image[kImgCrcOffset] ^= 0xFF;
  mem.write(0x200000, image);
  Desc load_desc;
  load_desc.opcode = OP_PARAM_LOAD;
  load_desc.slot = 2;
  load_desc.input = 0x200000;
  load_desc.host_tag = 77;
  uint8_t bytes[64];
  load_desc.encode(bytes);
  Record rec = engine.run_job(mem, bytes, 2, 9);
  check("failed load keeps generation", rec.status == ST_PARAM_CRC && rec.generation == 1 &&
                                            rec.host_tag == 77 && engine.generation(2) == 1 &&
                                            engine.active_image(2) == 1);
  ErrorMap errors;
  errors.add_read(PORT_CT, 0x100000 + 64 * 300, 64, RESP_SLVERR);
  rec = engine.param_load(mem, 2, 2, 0x100000, errors);
  check("image read error", rec.status == ST_PARAM_READ && rec.detail == RESP_SLVERR &&
                                engine.generation(2) == 1);
  rec = engine.param_load(mem, 2, 2, 0x100000);
  check("second commit toggles image", rec.status == ST_OK && rec.generation == 2 &&
                                           engine.active_image(2) == 0);
}

// Relinearization with fused rescale over every level 1 to 24 and dnum 1, 2, 3, 4, 6
void sweep(int logn) {
  const int nq = 25;
  const int np = 12;
  const uint64_t lb = limb_bytes(logn);
  std::vector<uint64_t> primes = find_ntt_primes(logn, nq + np, uint64_t(1) << 36);
  const int dnums[] = {1, 2, 3, 4, 6};

  // Collect one key set per dnum and alpha, sixteen per slot
  struct Set {
    int dnum;
    int alpha;
    int lmax;
  };
  std::vector<Set> sets;
  for (int dnum : dnums) {
    for (int alpha = 1; alpha <= np; alpha++) {
      int lmax = std::min(nq - 1, alpha * dnum - 1);
      if (lmax >= 1 && digit_partition(lmax, dnum).alpha == alpha) sets.push_back({dnum, alpha, lmax});
    }
  }
  Rng rng(uint64_t(logn) * 1000 + 3);
  IntPoly secret = rng.ternary(1 << logn, kSecretWeight);
  IntPoly square = negacyclic_mul(secret, secret);
  Engine engine(false, kSpadRowsFull);
  Memory mem;
  std::vector<Image> images;
  const int slots = int(sets.size() + kKeySets - 1) / kKeySets;
  for (int slot = 0; slot < slots; slot++) {
    ImageSpec spec;
    spec.logn = logn;
    spec.q_primes.assign(primes.begin(), primes.begin() + nq);
    spec.p_primes.assign(primes.begin() + nq, primes.end());
    spec.seed_base = uint64_t(slot) + 40;
    for (int e = 0; e < kKeySets && slot * kKeySets + e < int(sets.size()); e++) {
      const Set& set = sets[slot * kKeySets + e];
      uint64_t base = 0x100000000ull + uint64_t(slot * kKeySets + e) * 0x1000000ull;
      spec.keysets.push_back({uint8_t(set.dnum), uint8_t(set.lmax), 1, base});
    }
    images.push_back(build_image(spec));
    mem.write(0x100000ull * uint64_t(slot + 1), images.back().encode());
    Record rec = engine.param_load(mem, 0, slot, 0x100000ull * uint64_t(slot + 1));
    check("sweep logn=" + std::to_string(logn) + " load slot " + std::to_string(slot),
          rec.status == ST_OK);
    for (size_t e = 0; e < spec.keysets.size(); e++) {
      store_keyset(mem, images.back(), int(e), secret, square, rng);
    }
    std::printf("keys of slot %d stored\n", slot);
    std::fflush(stdout);
  }

  const uint64_t input = 0x8000000;
  const uint64_t c0_addr = 0x9000000;
  const uint64_t c1_addr = 0xA000000;
  const uint64_t dest = 0xB000000;
  for (int dnum : dnums) {
    for (int l = 1; l <= nq - 1; l++) {
      int alpha = digit_partition(l, dnum).alpha;
      int index = -1;
      int widest = -1;
      for (size_t i = 0; i < sets.size(); i++) {
        if (sets[i].dnum != dnum) continue;
        if (sets[i].alpha == alpha) index = int(i);
        if (widest < 0 || sets[i].lmax > sets[widest].lmax) widest = int(i);
      }
      const bool legal = index >= 0;
      const int chosen = legal ? index : widest;
      const int slot = chosen / kKeySets;
      const Image& img = images[slot];
      Poly x = random_poly(rng, img, l + 1);
      Poly c0 = random_poly(rng, img, l + 1);
      Poly c1 = random_poly(rng, img, l + 1);
      mem.store_poly(input, x);
      mem.store_poly(c0_addr, c0);
      mem.store_poly(c1_addr, c1);
      Desc d;
      d.opcode = OP_KS;
      d.slot = uint8_t(slot);
      d.keyset = uint8_t(chosen % kKeySets);
      d.level = uint8_t(l);
      d.rescale = true;
      d.add_c1 = true;
      d.input = input;
      d.c0 = c0_addr;
      d.c1 = c1_addr;
      d.dest = dest;
      uint8_t bytes[64];
      d.encode(bytes);
      Record rec = engine.run_job(mem, bytes, 0, 0);
      std::string name = "sweep logn=" + std::to_string(logn) + " dnum=" + std::to_string(dnum) +
                         " l=" + std::to_string(l);
      if (!legal) {
        check(name + " rejected, alpha " + std::to_string(alpha) + " above K",
              rec.status == ST_BAD_LEVEL);
        continue;
      }
      Poly out0 = mem.load_poly(dest, logn, l);
      Poly out1 = mem.load_poly(dest + uint64_t(l) * lb, logn, l);
      Poly expected(l + 1);
      for (int i = 0; i <= l; i++) {
        const uint64_t q = img.q(i);
        Limb si = to_ntt_limb(img, i, secret);
        expected[i] = limb_add(limb_add(c0[i], limb_mul(c1[i], si, q), q),
                               limb_mul(x[i], limb_mul(si, si, q), q), q);
      }
      double worst = 0;
      double limit = fused_bound(img, l, dnum);
      bool ok = rec.status == ST_OK &&
                decrypts(img, l, true, secret, out0, out1, expected, limit, &worst);
      check(name + " error " + std::to_string(int64_t(worst)) + " bound " +
                std::to_string(int64_t(limit)),
            ok);
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  if (argc == 3 && std::string(argv[1]) == "--sweep") {
    sweep(std::atoi(argv[2]));
    std::printf("%d passed, %d failed\n", g_passed, g_failed);
    return g_failed == 0 ? 0 : 1;
  }
  std::string cases = argc > 1 ? argv[1] : "dv/tests/cases";
  test_barrett();
  test_ntt();
  test_formats(cases + "/kexp_vectors.txt");
  test_primes(cases + "/primes.txt");
  test_automorphism();
  test_image();
  test_modup();
  test_engine();
  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
