// gb_auto testbench
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vgb_auto.h"
#include "tb_util.h"
#include "verilated.h"

typedef std::vector<uint64_t> Poly;

static const int kLineCoefs = 256;
static const int kCoefW = 36;
static const int kRdLat = 4;
static const int kMaxLogn = 16;
static const uint64_t kMask36 = (1ull << 36) - 1;

// Test prime and the block's NTT ordering, written from the arithmetic guide
struct Field {
  uint64_t q = 0;
  uint64_t psi_max = 0;  // primitive 2^17-th root of unity

  Field() {
    for (uint64_t c = (kMask36 >> (kMaxLogn + 1)); c > 0; c--) {
      uint64_t cand = (c << (kMaxLogn + 1)) + 1;
      if (cand < (1ull << 35)) break;
      if (is_prime(cand)) {
        q = cand;
        break;
      }
    }
    for (uint64_t g = 2;; g++) {
      uint64_t r = pow_mod(g, (q - 1) >> (kMaxLogn + 1), q);
      if (pow_mod(r, 1ull << kMaxLogn, q) == q - 1) {
        psi_max = r;
        break;
      }
    }
  }

  uint64_t psi(int logn) const { return pow_mod(psi_max, 1ull << (kMaxLogn - logn), q); }

  // Index j holds a(psi^(2*bitrev_n(j)+1))
  Poly ntt_form(const Poly &a, int logn) const {
    size_t n = a.size();
    uint64_t w = psi(logn);
    Poly x(n);
    uint64_t pw = 1;
    for (size_t i = 0; i < n; i++) {
      x[bit_reverse((uint32_t)i, logn)] = mul_mod(a[i], pw, q);
      pw = mul_mod(pw, w, q);
    }
    uint64_t omega = mul_mod(w, w, q);
    for (size_t len = 2; len <= n; len <<= 1) {
      uint64_t step = pow_mod(omega, n / len, q);
      for (size_t s = 0; s < n; s += len) {
        uint64_t t = 1;
        for (size_t i = 0; i < len / 2; i++) {
          uint64_t u = x[s + i];
          uint64_t v = mul_mod(x[s + i + len / 2], t, q);
          x[s + i] = (u + v) % q;
          x[s + i + len / 2] = (u + q - v) % q;
          t = mul_mod(t, step, q);
        }
      }
    }
    Poly out(n);
    for (size_t j = 0; j < n; j++) out[j] = x[bit_reverse((uint32_t)j, logn)];
    return out;
  }

  // sigma_k in coefficient form: coefficient i moves to i*k mod 2N, negated past N
  Poly automorphism(const Poly &a, uint32_t k) const {
    size_t n = a.size();
    Poly c(n, 0);
    for (size_t i = 0; i < n; i++) {
      uint64_t p = (uint64_t)i * k % (2 * n);
      if (p < n)
        c[p] = (c[p] + a[i]) % q;
      else
        c[p - n] = (c[p - n] + q - a[i]) % q;
    }
    return c;
  }
};

// Index rule in NTT form: 2*bit_reverse(j')+1 = k*(2*bit_reverse(j)+1) mod 2N
static Poly permute_by_rule(const Poly &in, int logn, uint32_t k) {
  size_t n = in.size();
  std::vector<uint32_t> from_exponent(2 * n, 0);
  for (uint32_t j = 0; j < n; j++) from_exponent[2 * bit_reverse(j, logn) + 1] = j;
  Poly out(n);
  for (uint32_t j = 0; j < n; j++) {
    uint64_t e = (uint64_t)k * (2 * bit_reverse(j, logn) + 1) % (2 * n);
    out[j] = in[from_exponent[e]];
  }
  return out;
}

static uint32_t inverse_mod_pow2(uint32_t k, int bits) {
  uint64_t inv = 1;
  for (int i = 0; i < 6; i++) inv = inv * (2 - (uint64_t)k * inv);
  return (uint32_t)(inv & ((1ull << bits) - 1));
}

struct Limb {
  int logn;
  Poly coef;
  Poly ntt;
};

struct Command {
  uint32_t tag = 0;
  int logn = 12;
  uint32_t k = 1;
  uint32_t src = 0;
  uint32_t dst = 0;
  std::shared_ptr<Limb> limb;
  std::string name;
  long accept_cycle = -1;
  long done_cycle = -1;
};

struct Bench {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vgb_auto> dut;
  Field field;
  std::mt19937_64 rng;
  std::unordered_map<uint32_t, Poly> spad;
  std::deque<std::pair<long, Poly>> rsp_queue;
  std::deque<Command> to_issue;
  std::deque<Command> in_flight;
  long cycle = 0;
  int rd_grant_pct = 100;
  int wr_grant_pct = 100;
  int gap_pct = 0;
  int passed = 0;
  int failed = 0;
  int assert_seen = 0;
  long first_accept = -1;
  long last_done = -1;
  long lines_done = 0;
  long writes_seen = 0;
  long last_latency = 0;
  uint32_t next_tag = 1;

  Bench(int argc, char **argv) : rng(0x5eed0a17ull) {
    ctx.reset(new VerilatedContext);
    ctx->commandArgs(argc, argv);
    ctx->fatalOnError(false);
    ctx->errorLimit(1 << 30);
    dut.reset(new Vgb_auto(ctx.get()));
  }

  void result(bool ok, const std::string &what) {
    if (ok) {
      passed++;
    } else {
      failed++;
      printf("  FAIL %s\n", what.c_str());
      fflush(stdout);
    }
  }

  // Check that no assertion fired since the last call
  void check_assertions(const std::string &what) {
    int errors = ctx->errorCount();
    result(errors == assert_seen, what + ": no checker assertion");
    assert_seen = errors;
  }

  Poly &line(uint32_t slot) {
    auto it = spad.find(slot);
    if (it == spad.end()) {
      Poly fresh(kLineCoefs);
      for (auto &c : fresh) c = rng() & kMask36;
      it = spad.emplace(slot, fresh).first;
    }
    return it->second;
  }

  std::shared_ptr<Limb> make_limb(int logn) {
    auto limb = std::make_shared<Limb>();
    limb->logn = logn;
    limb->coef.resize(1u << logn);
    for (auto &c : limb->coef) c = rng() % field.q;
    limb->ntt = field.ntt_form(limb->coef, logn);
    return limb;
  }

  void load_limb(const Limb &limb, uint32_t base) {
    for (uint32_t l = 0; l < (1u << (limb.logn - 8)); l++)
      line(base + l) = Poly(limb.ntt.begin() + l * kLineCoefs, limb.ntt.begin() + (l + 1) * kLineCoefs);
  }

  Poly read_limb(uint32_t base, int logn) {
    Poly out;
    for (uint32_t l = 0; l < (1u << (logn - 8)); l++) {
      const Poly &p = line(base + l);
      out.insert(out.end(), p.begin(), p.end());
    }
    return out;
  }

  void drive_idle() {
    dut->cmd_valid = 0;
    dut->spad_rd_req_ready = 0;
    dut->spad_wr_req_ready = 0;
    dut->spad_rd_rsp_valid = 0;
  }

  // Hold reset with random inputs and check that every port stays quiet
  void reset(int cycles) {
    bool quiet = true;
    rsp_queue.clear();
    in_flight.clear();
    for (int i = 0; i < cycles; i++) {
      dut->rst_n = 0;
      dut->clk = 0;
      dut->cmd_valid = rng() & 1;
      dut->spad_rd_req_ready = rng() & 1;
      dut->spad_wr_req_ready = rng() & 1;
      dut->spad_rd_rsp_valid = 0;
      dut->eval();
      if (dut->cmd_ready || dut->done_valid || dut->spad_rd_req_valid || dut->spad_wr_req_valid) quiet = false;
      clock_edge();
    }
    dut->rst_n = 1;
    drive_idle();
    result(quiet, "ports quiet in reset");
  }

  void set_command(const Command &c) {
    u128 word = 0;
    word |= (u128)(c.tag & 0xfff);
    word |= (u128)(c.logn & 0x1f) << 12;
    word |= (u128)(c.k & 0x1ffff) << 17;
    word |= (u128)(c.src & 0xffff) << 34;
    word |= (u128)(c.dst & 0xffff) << 50;
    for (int i = 0; i < 3; i++) dut->cmd_data[i] = (uint32_t)(word >> (32 * i));
  }

  void check_done(const Command &c) {
    Poly expect = field.ntt_form(field.automorphism(c.limb->coef, c.k), c.logn);
    Poly got = read_limb(c.dst, c.logn);
    size_t bad = 0;
    size_t first = 0;
    for (size_t j = 0; j < expect.size(); j++) {
      if (expect[j] != got[j]) {
        if (!bad) first = j;
        bad++;
      }
    }
    if (bad)
      printf("  %s: %zu of %zu coefficients differ, first at %zu (expect %llx, got %llx)\n", c.name.c_str(), bad,
             expect.size(), first, (unsigned long long)expect[first], (unsigned long long)got[first]);
    result(bad == 0, c.name);
  }

  // One clock cycle of the command driver and the scratchpad model
  void step() {
    dut->clk = 0;
    if (!rsp_queue.empty() && rsp_queue.front().first == cycle) {
      dut->spad_rd_rsp_valid = 1;
      const Poly &p = rsp_queue.front().second;
      for (int c = 0; c < kLineCoefs; c++) set_bits(dut->spad_rd_rsp_data, c * kCoefW, kCoefW, p[c]);
      rsp_queue.pop_front();
    } else {
      dut->spad_rd_rsp_valid = 0;
      for (int c = 0; c < kLineCoefs; c++) set_bits(dut->spad_rd_rsp_data, c * kCoefW, kCoefW, rng() & kMask36);
    }
    if (!dut->cmd_valid) {
      if (!to_issue.empty() && (int)(rng() % 100) >= gap_pct) {
        dut->cmd_valid = 1;
        set_command(to_issue.front());
      }
    }
    dut->spad_rd_req_ready = (int)(rng() % 100) < rd_grant_pct;
    dut->spad_wr_req_ready = (int)(rng() % 100) < wr_grant_pct;
    dut->eval();

    if (dut->done_valid) {
      if (in_flight.empty()) {
        result(false, "completion without a command");
      } else {
        Command c = in_flight.front();
        in_flight.pop_front();
        c.done_cycle = cycle;
        last_done = cycle;
        last_latency = c.done_cycle - c.accept_cycle;
        lines_done += 1 << (c.logn - 8);
        result(dut->done_tag == c.tag, c.name + ": tag in order");
        check_done(c);
      }
    }
    if (dut->spad_rd_req_valid && dut->spad_rd_req_ready)
      rsp_queue.emplace_back(cycle + kRdLat, line(dut->spad_rd_req_slot));
    if (dut->spad_wr_req_valid && dut->spad_wr_req_ready) {
      Poly p(kLineCoefs);
      for (int c = 0; c < kLineCoefs; c++) p[c] = get_bits(dut->spad_wr_req_wdata, c * kCoefW, kCoefW);
      line(dut->spad_wr_req_slot) = p;
      writes_seen++;
    }
    bool accepted = dut->cmd_valid && dut->cmd_ready;
    if (accepted) {
      Command c = to_issue.front();
      to_issue.pop_front();
      c.accept_cycle = cycle;
      if (first_accept < 0) first_accept = cycle;
      in_flight.push_back(c);
    }

    clock_edge();
    if (accepted) dut->cmd_valid = 0;
  }

  void clock_edge() {
    ctx->timeInc(1);
    dut->clk = 1;
    dut->eval();
    ctx->timeInc(1);
    cycle++;
  }

  bool run(long limit) {
    long start = cycle;
    while ((!to_issue.empty() || !in_flight.empty()) && cycle - start < limit) step();
    bool ok = to_issue.empty() && in_flight.empty();
    if (!ok) {
      // Stop the whole run at the first hang: later chunks would only wait out their own limits
      printf("  watchdog: no completion within %ld cycles, %zu commands waiting, %zu in flight\n", limit,
             to_issue.size(), in_flight.size());
      printf("%d passed, %d failed\n", passed, failed + 1);
      exit(1);
    }
    return ok;
  }

  void queue(int logn, uint32_t k, uint32_t src, uint32_t dst, std::shared_ptr<Limb> limb, const std::string &name) {
    Command c;
    c.tag = next_tag++ & 0xfff;
    c.logn = logn;
    c.k = k;
    c.src = src;
    c.dst = dst;
    c.limb = limb;
    c.name = name;
    to_issue.push_back(c);
  }

  void start_measure() {
    first_accept = -1;
    last_done = -1;
    lines_done = 0;
  }

  double cycles_per_line() const { return lines_done ? (double)(last_done - first_accept) / lines_done : 0.0; }
};

static std::string kname(int logn, uint32_t k) { return "N=2^" + std::to_string(logn) + " k=" + std::to_string(k); }

// Galois elements every hoisted rotation uses: 5^r mod 2N and its conjugate
static std::vector<uint32_t> rotation_elements(int logn, int count) {
  std::vector<uint32_t> ks;
  uint64_t two_n = 2ull << logn;
  uint64_t g = 1;
  for (int r = 0; r < count; r++) {
    ks.push_back((uint32_t)g);
    g = g * 5 % two_n;
  }
  return ks;
}

static void test_reference(Bench &b) {
  printf("reference: index rule against the coefficient automorphism\n");
  for (int logn = 12; logn <= 16; logn++) {
    auto limb = b.make_limb(logn);
    std::vector<uint32_t> ks = {1, 3, 5, (2u << logn) - 1, (uint32_t)(b.rng() % (1u << logn)) * 2 + 1};
    for (uint32_t k : ks) {
      Poly by_coef = b.field.ntt_form(b.field.automorphism(limb->coef, k), logn);
      b.result(by_coef == permute_by_rule(limb->ntt, logn, k), "rule " + kname(logn, k));
    }
  }
}

// Every odd k at N = 2^12 from one source limb, back to back
static void test_all_k(Bench &b, bool long_run) {
  const int logn = 12;
  const uint32_t two_n = 2u << logn;
  printf("every odd k below 2N at N=2^12 (%u values)\n", two_n / 2);
  std::vector<uint32_t> ks;
  for (uint32_t k = 1; k < two_n; k += 2) ks.push_back(k);
  std::shuffle(ks.begin(), ks.end(), b.rng);
  std::vector<uint32_t> first = {1, 3, 5, two_n - 1};
  for (uint32_t k : rotation_elements(logn, 12))
    if (std::find(first.begin(), first.end(), k) == first.end()) first.push_back(k);
  for (uint32_t k : first) ks.erase(std::find(ks.begin(), ks.end(), k));
  ks.insert(ks.begin(), first.begin(), first.end());
  auto limb = b.make_limb(logn);
  b.load_limb(*limb, 0x100);
  const int chunk = 128;
  int before = b.failed;
  for (size_t base = 0; base < ks.size(); base += chunk) {
    int mode = (int)(base / chunk) % 4;
    b.rd_grant_pct = mode == 0 ? 100 : mode == 1 ? 50 : mode == 2 ? 85 : 25;
    b.wr_grant_pct = mode == 0 ? 100 : mode == 1 ? 60 : mode == 2 ? 30 : 90;
    b.gap_pct = mode == 3 ? 30 : 0;
    for (size_t i = base; i < std::min(ks.size(), base + chunk); i++)
      b.queue(logn, ks[i], 0x100, 0x1000 + (uint32_t)(i % 16) * 16, limb, kname(logn, ks[i]));
    b.result(b.run(200000), "all k chunk finished");
    printf("  %zu of %zu done, grants %d%%/%d%%, %d failed so far\n", std::min(ks.size(), base + chunk), ks.size(),
           b.rd_grant_pct, b.wr_grant_pct, b.failed - before);
    fflush(stdout);
  }
  if (long_run) {
    const int big = 13;
    const uint32_t big_two_n = 2u << big;
    printf("every odd k at N=2^13 (%u values)\n", big_two_n / 2);
    auto big_limb = b.make_limb(big);
    b.load_limb(*big_limb, 0x200);
    b.rd_grant_pct = 70;
    b.wr_grant_pct = 70;
    b.gap_pct = 0;
    for (uint32_t k = 1; k < big_two_n; k += 2) {
      b.queue(big, k, 0x200, 0x2000 + ((k >> 1) % 8) * 32, big_limb, kname(big, k));
      if (b.to_issue.size() >= 256 || k == big_two_n - 1) {
        b.result(b.run(400000), "N=2^13 chunk finished");
        printf("  up to k=%u done, %d failed so far\n", k, b.failed - before);
        fflush(stdout);
      }
    }
  }
  b.check_assertions("every odd k");
}

// Several k at each larger ring degree
static void test_sizes(Bench &b, bool long_run) {
  for (int logn = 13; logn <= 16; logn++) {
    uint32_t two_n = 2u << logn;
    uint32_t lines = 1u << (logn - 8);
    std::vector<uint32_t> ks = {1, 3, 5, two_n - 1};
    std::vector<uint32_t> rotations = rotation_elements(logn, long_run ? 18 : 7);
    ks.insert(ks.end(), rotations.begin() + 2, rotations.end());
    int randoms = long_run ? 24 : 3;
    for (int i = 0; i < randoms; i++) ks.push_back((uint32_t)(b.rng() % (two_n / 2)) * 2 + 1);
    printf("N=2^%d: %zu values of k\n", logn, ks.size());
    auto limb = b.make_limb(logn);
    b.load_limb(*limb, 0x400);
    b.rd_grant_pct = 75;
    b.wr_grant_pct = 75;
    b.gap_pct = 10;
    for (size_t i = 0; i < ks.size(); i++)
      b.queue(logn, ks[i], 0x400, 0x800 + (uint32_t)(i % 4) * lines, limb, kname(logn, ks[i]));
    b.result(b.run(2000000), "N=2^" + std::to_string(logn) + " finished");
    fflush(stdout);
  }
  b.check_assertions("larger ring degrees");
}

// Commands of different sizes and k interleaved with no gap
static void test_mixed(Bench &b) {
  printf("mixed sizes back to back\n");
  std::vector<std::shared_ptr<Limb>> limbs;
  for (int logn = 12; logn <= 16; logn++) {
    limbs.push_back(b.make_limb(logn));
    b.load_limb(*limbs.back(), 0x3000 + (logn - 12) * 256);
  }
  b.rd_grant_pct = 90;
  b.wr_grant_pct = 90;
  b.gap_pct = 0;
  for (int i = 0; i < 40; i++) {
    int logn = 12 + (int)(b.rng() % 5);
    if (i % 3 != 2) logn = 12 + (int)(b.rng() % 2);
    uint32_t k = (uint32_t)(b.rng() % (1u << logn)) * 2 + 1;
    b.queue(logn, k, 0x3000 + (logn - 12) * 256, 0x5000 + (uint32_t)(i % 6) * 256, limbs[logn - 12],
            "mixed " + kname(logn, k));
  }
  b.result(b.run(400000), "mixed finished");
  b.check_assertions("mixed sizes");
}

// Steady-state rate with every grant given at once
static void test_rate(Bench &b) {
  printf("line rate with immediate grants\n");
  struct Case {
    int logn;
    int commands;
    double limit;
  };
  const Case cases[] = {{12, 64, 1.02}, {14, 32, 1.02}, {16, 8, 1.02}};
  b.rd_grant_pct = 100;
  b.wr_grant_pct = 100;
  b.gap_pct = 0;
  for (int logn = 12; logn <= 16; logn++) {
    auto limb = b.make_limb(logn);
    b.load_limb(*limb, 0x6000);
    b.queue(logn, 5, 0x6000, 0x7000, limb, "alone " + kname(logn, 5));
    b.result(b.run(10000), "single command finished");
    long lines = 1l << (logn - 8);
    printf("  N=2^%d alone: %ld cycles from accept to completion, %ld lines plus %ld\n", logn, b.last_latency, lines,
           b.last_latency - lines);
    b.result(b.last_latency <= lines + 20, "latency at N=2^" + std::to_string(logn));
  }
  for (const Case &c : cases) {
    auto limb = b.make_limb(c.logn);
    b.load_limb(*limb, 0x6000);
    b.start_measure();
    for (int i = 0; i < c.commands; i++) {
      uint32_t k = (uint32_t)(b.rng() % (1u << c.logn)) * 2 + 1;
      b.queue(c.logn, k, 0x6000, 0x7000 + (uint32_t)(i % 4) * 256, limb, "rate " + kname(c.logn, k));
    }
    b.result(b.run(100000), "rate run finished");
    double cpl = b.cycles_per_line();
    printf("  N=2^%d, %d commands back to back: %ld lines in %ld cycles, %.3f cycles per line\n", c.logn, c.commands,
           b.lines_done, b.last_done - b.first_accept, cpl);
    b.result(cpl <= c.limit, "rate at N=2^" + std::to_string(c.logn));
  }
  printf("line rate with random grants\n");
  b.rd_grant_pct = 80;
  b.wr_grant_pct = 80;
  auto limb = b.make_limb(13);
  b.load_limb(*limb, 0x6000);
  b.start_measure();
  for (int i = 0; i < 32; i++) {
    uint32_t k = (uint32_t)(b.rng() % (1u << 13)) * 2 + 1;
    b.queue(13, k, 0x6000, 0x7000 + (uint32_t)(i % 4) * 256, limb, "rate random " + kname(13, k));
  }
  b.result(b.run(100000), "random rate run finished");
  printf("  N=2^13, 80%% grants: %.3f cycles per line\n", b.cycles_per_line());
  b.check_assertions("line rate");
}

// k followed by its inverse modulo 2N returns the source
static void test_inverse(Bench &b) {
  printf("k then its inverse\n");
  b.rd_grant_pct = 70;
  b.wr_grant_pct = 70;
  b.gap_pct = 0;
  for (int logn = 12; logn <= 16; logn++) {
    uint32_t two_n = 2u << logn;
    std::vector<uint32_t> ks = {5, two_n - 1, (uint32_t)(b.rng() % (two_n / 2)) * 2 + 1};
    for (uint32_t k : ks) {
      uint32_t inv = inverse_mod_pow2(k, logn + 1);
      auto limb = b.make_limb(logn);
      b.load_limb(*limb, 0x8000);
      b.queue(logn, k, 0x8000, 0x9000, limb, "forward " + kname(logn, k));
      b.result(b.run(100000), "forward finished");
      auto mid = std::make_shared<Limb>();
      mid->logn = logn;
      mid->coef = b.field.automorphism(limb->coef, k);
      b.queue(logn, inv, 0x9000, 0xa000, mid, "inverse " + kname(logn, inv));
      b.result(b.run(100000), "inverse finished");
      b.result(b.read_limb(0xa000, logn) == limb->ntt, "identity " + kname(logn, k) + " then " + std::to_string(inv));
    }
  }
  b.check_assertions("inverse");
}

// Reset in mid-traffic, then a command in the first cycle after reset
static void test_reset(Bench &b) {
  printf("reset under traffic\n");
  auto limb = b.make_limb(13);
  b.load_limb(*limb, 0xb000);
  for (int trial = 0; trial < 6; trial++) {
    b.rd_grant_pct = 60;
    b.wr_grant_pct = 60;
    b.gap_pct = 0;
    for (int i = 0; i < 4; i++)
      b.queue(13, (uint32_t)(b.rng() % 8192) * 2 + 1, 0xb000, 0xc000 + i * 32, limb, "aborted");
    long stop = 5 + (long)(b.rng() % (20 + trial * 40));
    for (long i = 0; i < stop; i++) b.step();
    b.to_issue.clear();
    b.reset(1 + (int)(b.rng() % 4));
    long writes_before = b.writes_seen;
    uint32_t k = (uint32_t)(b.rng() % 8192) * 2 + 1;
    b.queue(13, k, 0xb000, 0xd000, limb, "after reset " + kname(13, k));
    b.dut->cmd_valid = 1;
    b.set_command(b.to_issue.front());
    b.dut->clk = 0;
    b.dut->eval();
    b.result(b.dut->cmd_ready, "command taken in the first cycle after reset");
    b.result(b.run(100000), "after reset finished");
    b.result(b.writes_seen - writes_before == 32, "after reset wrote its lines only");
  }
  b.check_assertions("reset");
}

int main(int argc, char **argv) {
  Bench b(argc, argv);
  bool long_run = false;
  for (int i = 1; i < argc; i++)
    if (!strcmp(argv[i], "+long")) long_run = true;
  printf("prime q = %llu, psi of order 2^17 = %llu\n", (unsigned long long)b.field.q,
         (unsigned long long)b.field.psi_max);
  b.reset(5);
  test_reference(b);
  test_rate(b);
  test_all_k(b, long_run);
  test_sizes(b, long_run);
  test_mixed(b);
  test_inverse(b);
  test_reset(b);
  b.dut->final();
  printf("%d cycles simulated\n", (int)b.cycle);
  printf("%d passed, %d failed\n", b.passed, b.failed);
  return b.failed ? 1 : 0;
}
