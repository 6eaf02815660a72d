// Shared helpers of the top-level tests
#include "top_util.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace gbtb {

std::string hex(uint64_t v) {
  char buf[24];
  std::snprintf(buf, sizeof buf, "%#llx", (unsigned long long)v);
  return buf;
}

uint32_t queue_state(Env& env, int q) {
  return env.csr_read(GB_REG_Q(q, GB_Q_STATUS)) & GB_QST_STATE_MASK;
}

uint32_t slot_refs(Env& env, int s) {
  return env.csr_read(GB_REG_P(s, GB_P_STATE)) & (GB_PSTATE_REFS0_MASK | GB_PSTATE_REFS1_MASK);
}

bool wait_key_beats(Env& env, uint64_t lo, uint64_t hi, uint64_t beats, uint64_t limit) {
  size_t w0 = env.key0.add_read_watch(lo, hi), w1 = env.key1.add_read_watch(lo, hi);
  return step_until(
      env, [&] { return env.key0.read_watches[w0].beats + env.key1.read_watches[w1].beats >= beats; },
      limit);
}

PortSnapshot port_counts(Env& env) {
  PortSnapshot snap;
  const AxiSlave* ports[3] = {&env.ct, &env.key0, &env.key1};
  for (int i = 0; i < 3; i++) {
    const AxiSlave& p = *ports[i];
    snap[i] = {p.read_bursts, p.read_beats, p.write_bursts, p.write_beats, p.ar_stalls,
               p.aw_stalls, p.w_stalls, p.r_gaps, p.b_gaps};
  }
  return snap;
}

bool check_backpressure(Env& env, const PortSnapshot& before) {
  static const char* const names[3] = {"ct", "key0", "key1"};
  PortSnapshot now = port_counts(env);
  bool ok = true;
  for (int i = 0; i < 3; i++) {
    PortCounts d;
    const PortCounts& a = before[i];
    const PortCounts& b = now[i];
    d.read_bursts = b.read_bursts - a.read_bursts;
    d.read_beats = b.read_beats - a.read_beats;
    d.write_bursts = b.write_bursts - a.write_bursts;
    d.write_beats = b.write_beats - a.write_beats;
    d.ar_stalls = b.ar_stalls - a.ar_stalls;
    d.aw_stalls = b.aw_stalls - a.aw_stalls;
    d.w_stalls = b.w_stalls - a.w_stalls;
    d.r_gaps = b.r_gaps - a.r_gaps;
    d.b_gaps = b.b_gaps - a.b_gaps;
    std::printf("  %-4s backpressure: %llu read bursts, %llu cycles of ARVALID without ARREADY; "
                "%llu read beats, %llu ready beats held back\n",
                names[i], (unsigned long long)d.read_bursts, (unsigned long long)d.ar_stalls,
                (unsigned long long)d.read_beats, (unsigned long long)d.r_gaps);
    bool port_ok = d.read_bursts && d.ar_stalls && d.r_gaps;
    if (i == 0) {
      std::printf("  %-4s backpressure: %llu write bursts, %llu cycles of AWVALID without AWREADY; "
                  "%llu write beats, %llu cycles of WVALID without WREADY; %llu responses held "
                  "back\n",
                  names[i], (unsigned long long)d.write_bursts, (unsigned long long)d.aw_stalls,
                  (unsigned long long)d.write_beats, (unsigned long long)d.w_stalls,
                  (unsigned long long)d.b_gaps);
      port_ok = port_ok && d.write_bursts && d.aw_stalls && d.w_stalls && d.b_gaps;
    }
    if (!port_ok) {
      env.fail(std::string("port ") + names[i] + " saw no backpressure on one of its channels");
      ok = false;
    }
  }
  std::fflush(stdout);
  return ok;
}

void expect(Env& env, bool cond, const std::string& what) {
  if (!cond) env.fail(what);
}

void expect_eq(Env& env, uint64_t got, uint64_t want, const std::string& what) {
  if (got != want) {
    char buf[200];
    std::snprintf(buf, sizeof buf, "%s: expected %#llx, seen %#llx", what.c_str(),
                  (unsigned long long)want, (unsigned long long)got);
    env.fail(buf);
  }
}

void expect_aborted(Env& env, int q, uint32_t index) {
  Expected& e = env.expected(q, index);
  e.rec.status = gbm::ST_ABORTED;
  e.out_ranges.clear();
  e.watches.clear();
}

void progress(const char* fmt, uint64_t a, uint64_t b, uint64_t c) {
  std::printf("  ");
  std::printf(fmt, (unsigned long long)a, (unsigned long long)b, (unsigned long long)c);
  std::printf("\n");
  std::fflush(stdout);
}

// Primes just under 2^36, shared by every image of a run
const std::vector<uint64_t>& primes(int logn) {
  static std::vector<uint64_t> cache[gbm::kLogNMax + 1];
  if (cache[logn].empty())
    cache[logn] = gbm::find_ntt_primes(logn, gbm::kBasisMax, uint64_t(1) << 36);
  return cache[logn];
}


// Image with nq Q primes, np P primes and the key sets given, keys stored in both memories
gbm::Image make_image(Env& env, int logn, int nq, int np, const std::vector<KeyDef>& keys,
                      uint64_t seed_base, bool store_keys, int first_prime) {
  gbm::ImageSpec spec;
  spec.logn = logn;
  auto first = primes(logn).begin() + first_prime;
  spec.q_primes.assign(first, first + nq);
  spec.p_primes.assign(first + nq, first + nq + np);
  spec.seed_base = seed_base;
  uint64_t lb = gbm::limb_bytes(logn);
  for (const KeyDef& k : keys) {
    gbm::KeySetEntry e;
    e.dnum = uint8_t(k.dnum);
    e.lmax = uint8_t(k.lmax);
    e.galois = 1;
    if (k.dnum) e.b_base = env.alloc(uint64_t(k.dnum) * (nq + np) * lb);
    spec.keysets.push_back(e);
  }
  gbm::Image img = gbm::build_image(spec);
  if (store_keys) {
    gbm::Rng rng(seed_base * 977 + 5);
    gbm::IntPoly s = rng.ternary(1 << logn, gbm::kSecretWeight);
    gbm::IntPoly s2 = rng.ternary(1 << logn, gbm::kSecretWeight);
    for (size_t e = 0; e < keys.size(); e++) {
      if (!keys[e].dnum || keys[e].lmax > nq - 1) continue;
      gbm::store_keyset(env.model_mem, img, int(e), s, s2, rng);
      env.sync_to_design(img.keyset[e].b_base, uint64_t(keys[e].dnum) * (nq + np) * lb);
    }
  }
  return img;
}

Uc1Keys uc1_keys(int nq, int np, const std::vector<int>& dnums) {
  Uc1Keys table;
  table.slots.resize(1);
  for (int dn : dnums) {
    for (int l = 1; l <= nq - 1; l++) {
      int alpha = (l + dn) / dn;
      if (alpha > np || table.where.count({dn, alpha})) continue;
      if (table.slots.back().keys.size() == gbm::kKeySets) table.slots.emplace_back();
      table.where[{dn, alpha}] = {int(table.slots.size() - 1), int(table.slots.back().keys.size())};
      table.slots.back().keys.push_back({dn, std::min(dn * alpha - 1, nq - 1)});
    }
  }
  return table;
}

// Random NTT-form polynomial of `limbs` limbs under the image's Q primes
uint64_t make_poly(Env& env, const gbm::Image& img, int limbs, std::mt19937_64& rng) {
  uint64_t lb = gbm::limb_bytes(img.logn);
  uint64_t a = env.alloc(limbs * lb);
  gbm::Poly p(limbs);
  for (int i = 0; i < limbs; i++) {
    p[i].resize(img.n());
    for (auto& c : p[i]) c = rng() % img.q(i);
  }
  env.model_mem.store_poly(a, p);
  env.sync_to_design(a, limbs * lb);
  return a;
}

// Destination of 2*(l+1) limbs, filled with a known pattern in both memories
uint64_t make_dest(Env& env, const gbm::Image& img, int l) {
  uint64_t bytes = 2 * uint64_t(l + 1) * gbm::limb_bytes(img.logn);
  uint64_t a = env.alloc(bytes);
  env.host_write(a, std::vector<uint8_t>(bytes, 0x5A));
  return a;
}

gbm::Desc ks_desc(Env& env, const gbm::Image& img, int slot, int keyset, int l, bool rescale,
                  bool add_c1, uint32_t tag, std::mt19937_64& rng) {
  gbm::Desc d;
  d.opcode = gbm::OP_KS;
  d.slot = uint8_t(slot);
  d.keyset = uint8_t(keyset);
  d.level = uint8_t(l);
  d.rescale = rescale;
  d.add_c1 = add_c1;
  d.input = make_poly(env, img, l + 1, rng);
  d.c0 = make_poly(env, img, l + 1, rng);
  d.c1 = make_poly(env, img, l + 1, rng);
  d.dest = make_dest(env, img, l);
  d.host_tag = tag;
  return d;
}

int64_t spec_footprint(bool rot, int l, int dnum, int k) {
  int64_t n = l + 1, alpha = (n + dnum - 1) / dnum;
  return rot ? n + 2 * alpha + 2 * (n + k) + k + 7 : 3 * n + 2 * alpha + 3 * k + 5;
}

void expect_footprint(Env& env, bool rot, int logn, int l, int dnum, int k, int64_t want) {
  int64_t f = spec_footprint(rot, l, dnum, k);
  int64_t lines = f * ((int64_t(1) << logn) / 256), capacity = 12 * int64_t(env.spad_rows);
  std::printf("  %s job at N = 2^%d, l = %d, dnum %d, K = %d: F = %lld limbs, %lld of %lld lines\n",
              rot ? "ROT" : "KS", logn, l, dnum, k, (long long)f, (long long)lines,
              (long long)capacity);
  std::fflush(stdout);
  expect_eq(env, uint64_t(f), uint64_t(want), "footprint of the chosen shape");
}

// Reset, both ring kinds, every queue running
void standard_setup(Env& env, uint32_t status_log2, uint32_t queue_log2) {
  env.reset();
  env.setup_status_ring(status_log2);
  for (int q = 0; q < GB_NUM_QUEUES; q++) {
    env.setup_queue(q, queue_log2);
    env.queue_ctrl(q, GB_QCTRL_RUN);
  }
}

std::mt19937_64 start_test(Env& env, uint64_t deadline, uint64_t seed, uint32_t status_log2,
                           uint32_t queue_log2) {
  env.set_deadline(deadline);
  standard_setup(env, status_log2, queue_log2);
  return std::mt19937_64(env.seed + seed);
}

// Load an image and wait for its record
void load(Env& env, int q, int slot, const gbm::Image& img, uint32_t tag) {
  uint64_t a = env.place_image(img.encode());
  size_t n = env.records.size();
  env.submit(q, env.load_desc(slot, a, tag));
  env.wait_records(n + 1);
}


// Read a 64-bit counter as the register map asks: HI, LO, HI again until the HIs agree
uint64_t read_counter(Env& env, uint32_t lo_addr, uint32_t hi_addr) {
  for (;;) {
    uint32_t hi = env.csr_read(hi_addr);
    uint32_t lo = env.csr_read(lo_addr);
    if (env.csr_read(hi_addr) == hi) return (uint64_t(hi) << 32) | lo;
  }
}


Counters read_counters(Env& env) {
  Counters c;
  c.cycle = read_counter(env, GB_REG_CYCLE_LO, GB_REG_CYCLE_HI);
  c.ntt_busy = read_counter(env, GB_REG_NTT_BUSY_LO, GB_REG_NTT_BUSY_HI);
  c.idle = read_counter(env, GB_REG_IDLE_LO, GB_REG_IDLE_HI);
  return c;
}


// Value of the +NAME=value plusarg, or def
uint64_t plusarg_u64(Env& env, const char* name, uint64_t def) {
  std::string key = std::string(name) + "=";
  std::string arg = env.ctx.commandArgsPlusMatch(key.c_str());
  if (arg.size() <= key.size() + 1) return def;
  return std::strtoull(arg.c_str() + key.size() + 1, nullptr, 0);
}

// Polynomial of `limbs` limbs whose coefficients are below every prime in `bound`
uint64_t make_poly_below(Env& env, int logn, int limbs, uint64_t bound, std::mt19937_64& rng) {
  uint64_t lb = gbm::limb_bytes(logn);
  uint64_t a = env.alloc(limbs * lb);
  gbm::Poly p(limbs);
  for (int i = 0; i < limbs; i++) {
    p[i].resize(size_t(1) << logn);
    for (auto& c : p[i]) c = rng() % bound;
  }
  env.model_mem.store_poly(a, p);
  env.sync_to_design(a, limbs * lb);
  return a;
}

std::vector<uint32_t> galois_elements(int logn, int count) {
  const uint64_t two_n = uint64_t(2) << logn;
  std::vector<uint32_t> k;
  uint64_t power = 5;
  for (int r = 0; r < count; r++) {
    k.push_back(r == 7 ? uint32_t(two_n - 1) : uint32_t(power));
    power = power * power % two_n;
  }
  return k;
}

gbm::Image rot_image(Env& env, int logn, int nq, int np, const std::vector<RotSet>& sets,
                     uint64_t seed, const std::vector<KeyDef>& extra) {
  std::vector<KeyDef> keys;
  for (const RotSet& r : sets) keys.push_back({r.dnum, r.lmax});
  keys.insert(keys.end(), extra.begin(), extra.end());
  gbm::Image img = make_image(env, logn, nq, np, keys, seed, false);
  gbm::Rng rng(seed * 31 + 7);
  gbm::IntPoly s = rng.ternary(img.n(), gbm::kSecretWeight);
  uint64_t lb = gbm::limb_bytes(logn);
  for (size_t r = 0; r < sets.size(); r++) {
    img.keyset[r].galois = sets[r].galois;
    gbm::store_keyset(env.model_mem, img, int(r), s, gbm::automorphism_coeff(s, sets[r].galois),
                      rng);
    env.sync_to_design(img.keyset[r].b_base, uint64_t(sets[r].dnum) * img.basis() * lb);
  }
  return img;
}

gbm::Image rot_image(Env& env, int logn, int nq, int np, int dnum, int lmax,
                     const std::vector<uint32_t>& galois, uint64_t seed,
                     const std::vector<KeyDef>& extra) {
  std::vector<RotSet> sets;
  for (uint32_t k : galois) sets.push_back({dnum, lmax, k});
  return rot_image(env, logn, nq, np, sets, seed, extra);
}

uint64_t rot_stride(const gbm::Image& img, int l) {
  return (2 * uint64_t(l + 1) * gbm::limb_bytes(img.logn) + 0xFFF) & ~0xFFFull;
}

gbm::Desc rot_desc(Env& env, const gbm::Image& img, int slot, int keyset, int rots, int l,
                   bool rescale, uint32_t tag, std::mt19937_64& rng) {
  gbm::Desc d;
  d.opcode = gbm::OP_ROT;
  d.slot = uint8_t(slot);
  d.keyset = uint8_t(keyset);
  d.rots = uint8_t(rots);
  d.level = uint8_t(l);
  d.rescale = rescale;
  d.input = make_poly(env, img, l + 1, rng);
  d.c0 = make_poly(env, img, l + 1, rng);
  d.stride = rot_stride(img, l);
  d.dest = env.alloc(d.stride * std::max(rots, 1));
  env.host_write(d.dest, std::vector<uint8_t>(d.stride * std::max(rots, 1), kRotDestFill));
  d.host_tag = tag;
  return d;
}

void run_launch_cases(Env& env, const std::vector<LaunchCase>& cases, uint32_t first_tag,
                      bool check_model) {
  size_t n = env.records.size();
  for (size_t i = 0; i < cases.size(); i++) {
    gbm::Desc d = cases[i].d;
    d.host_tag = first_tag + uint32_t(i);
    uint32_t index = env.enqueue(0, d);
    if (check_model) {
      expect(env, env.expected(0, index).rec.status == cases[i].status,
             std::string("model disagrees with the launch-check table on '") + cases[i].name +
                 "'");
    }
  }
  env.doorbell(0);
  env.wait_records(n + cases.size());
  for (size_t i = 0; i < cases.size(); i++) {
    const gbm::Record& r = env.records[n + i].rec;
    expect(env, r.status == cases[i].status,
           std::string("case '") + cases[i].name + "': status " + std::to_string(r.status) +
               ", spec says " + std::to_string(cases[i].status));
  }
}

}  // namespace gbtb
