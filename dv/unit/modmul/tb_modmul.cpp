// gb_modmul testbench
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgb_modmul.h"
#include "tb_util.h"
#include "verilated.h"

static const int kLat = 8;
static const uint64_t kMask36 = (1ull << 36) - 1;

struct Modulus {
  std::string name;
  uint64_t q;
  uint64_t mu;
};

static Modulus make_modulus(const std::string &name, uint64_t q) {
  Modulus m;
  m.name = name;
  m.q = q;
  m.mu = barrett_mu(q);
  return m;
}

struct Input {
  bool valid;
  uint64_t a, b, q, mu;
};

struct Harness {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vgb_modmul> dut;
  std::deque<std::pair<bool, uint64_t>> pipe;  // model of the enabled-cycle pipe
  long mismatches = 0;
  long checked = 0;
  std::mt19937_64 rng;

  explicit Harness(int argc, char **argv) : rng(0x5eed0001) {
    ctx.reset(new VerilatedContext);
    ctx->commandArgs(argc, argv);
    dut.reset(new Vgb_modmul(ctx.get()));
    dut->clk = 0;
    dut->rst_n = 0;
    dut->en = 0;
    dut->in_valid = 0;
    dut->eval();
    for (int i = 0; i < 4; i++) tick(true, Input{false, 0, 0, 0, 0}, true);
    dut->rst_n = 1;
    reset_model();
  }

  void reset_model() {
    pipe.assign(kLat, std::make_pair(false, 0ull));
  }

  // Drive one cycle and compare the registered outputs after the edge
  void tick(bool en, const Input &in, bool in_reset = false) {
    dut->en = en;
    dut->in_valid = in.valid;
    dut->in_a = in.a;
    dut->in_b = in.b;
    dut->in_q = in.q;
    dut->in_mu = in.mu;
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    ctx->timeInc(1);
    if (in_reset) return;
    if (en) {
      uint64_t expect = in.valid ? (uint64_t)((u128)in.a * in.b % in.q) : 0;
      pipe.push_front(std::make_pair(in.valid, expect));
      pipe.pop_back();
    }
    const std::pair<bool, uint64_t> &head = pipe.back();
    bool valid = dut->out_valid;
    if (valid != head.first) {
      if (mismatches < 10)
        std::printf("  out_valid %d, expected %d\n", (int)valid, (int)head.first);
      mismatches++;
    } else if (valid) {
      if (en) checked++;
      uint64_t got = dut->out_r & kMask36;
      if (got != head.second) {
        if (mismatches < 10)
          std::printf("  out_r %llu, expected %llu\n", (unsigned long long)got,
                      (unsigned long long)head.second);
        mismatches++;
      }
    }
  }

  void drain() {
    for (int i = 0; i < kLat + 2; i++) tick(true, Input{false, 0, 0, 0, 0});
  }

  uint64_t below(uint64_t q) { return rng() % q; }
};

// Run a list of operand pairs under one modulus with optional stalls and gaps
static bool run_case(Harness &h, const std::string &name, const Modulus &m,
                     const std::vector<std::pair<uint64_t, uint64_t>> &ops, int stall_pct,
                     int gap_pct) {
  long before = h.mismatches;
  long checked_before = h.checked;
  size_t i = 0;
  std::uniform_int_distribution<int> pct(0, 99);
  while (i < ops.size()) {
    bool en = pct(h.rng) >= stall_pct;
    bool gap = pct(h.rng) < gap_pct;
    Input in{false, h.below(m.q), h.below(m.q), m.q, m.mu};
    if (!gap) {
      in.valid = true;
      in.a = ops[i].first;
      in.b = ops[i].second;
    }
    h.tick(en, in);
    if (en && !gap) i++;
  }
  h.drain();
  long bad = h.mismatches - before;
  long seen = h.checked - checked_before;
  bool ok = bad == 0 && seen == (long)ops.size();
  std::printf("%-56s %6ld results  %s\n", name.c_str(), seen, ok ? "ok" : "FAIL");
  return ok;
}

int main(int argc, char **argv) {
  Harness h(argc, argv);
  int passed = 0, failed = 0;
  auto record = [&](bool ok) { ok ? passed++ : failed++; };

  // Collect moduli at both ends of the range, NTT-friendly and random
  std::vector<Modulus> moduli;
  {
    uint64_t q = (1ull << 36) - 1;
    while (!is_prime(q)) q -= 2;
    moduli.push_back(make_modulus("largest prime below 2^36", q));
    uint64_t q2 = q - 2;
    while (!is_prime(q2)) q2 -= 2;
    moduli.push_back(make_modulus("second prime below 2^36", q2));
    q = (1ull << 35) + 1;
    while (!is_prime(q)) q += 2;
    moduli.push_back(make_modulus("smallest prime above 2^35", q));
    q = ((1ull << 36) >> 17 << 17) + 1;
    while (!is_prime(q)) q -= 1ull << 17;
    moduli.push_back(make_modulus("prime 1 mod 2^17 below 2^36", q));
    q = (1ull << 35) + (1ull << 17) + 1;
    while (!is_prime(q)) q += 1ull << 17;
    moduli.push_back(make_modulus("prime 1 mod 2^17 above 2^35", q));
    moduli.push_back(make_modulus("odd modulus 2^36 - 1", (1ull << 36) - 1));
    moduli.push_back(make_modulus("odd modulus 2^35 + 1", (1ull << 35) + 1));
    for (int k = 0; k < 4; k++) {
      uint64_t r = (1ull << 35) + 1 + h.rng() % ((1ull << 35) - 2);
      r |= 1;
      while (!is_prime(r)) r += 2;
      moduli.push_back(make_modulus("random prime " + std::to_string(k), r));
    }
  }

  // Edge operands for every modulus
  for (const Modulus &m : moduli) {
    uint64_t q = m.q;
    std::vector<std::pair<uint64_t, uint64_t>> ops = {
        {q - 1, q - 1}, {0, 0},         {0, q - 1},     {q - 1, 0},     {1, 1},
        {1, q - 1},     {q - 1, 1},     {q - 2, q - 1}, {q - 1, q - 2}, {2, q - 1},
        {q / 2, 2},     {q / 2 + 1, 2}, {(q - 1) / 2, (q - 1) / 2}};
    // Add operands around sqrt(q) and around the limb boundaries of the datapath
    uint64_t root = (uint64_t)std::sqrt((double)q);
    for (int d = -2; d <= 2; d++) ops.push_back({root + d, root + d});
    for (int bit : {17, 18, 19, 35}) {
      uint64_t v = (1ull << bit) - 1;
      if (v < q) {
        ops.push_back({v, v});
        ops.push_back({v, q - 1});
      }
    }
    record(run_case(h, "edge: " + m.name, m, ops, 0, 0));
  }

  // Random operands with stalls and gaps
  for (const Modulus &m : moduli) {
    std::vector<std::pair<uint64_t, uint64_t>> ops;
    for (int i = 0; i < 20000; i++) ops.push_back({h.below(m.q), h.below(m.q)});
    record(run_case(h, "random, stalls and gaps: " + m.name, m, ops, 30, 20));
  }

  // Change the modulus on every input
  {
    long before = h.mismatches;
    long seen_before = h.checked;
    int count = 20000;
    std::uniform_int_distribution<int> pct(0, 99);
    for (int i = 0; i < count;) {
      const Modulus &m = moduli[h.rng() % moduli.size()];
      bool en = pct(h.rng) >= 10;
      uint64_t a = (h.rng() & 3) == 0 ? m.q - 1 : h.below(m.q);
      uint64_t b = (h.rng() & 3) == 0 ? m.q - 1 : h.below(m.q);
      h.tick(en, Input{true, a, b, m.q, m.mu});
      if (en) i++;
    }
    h.drain();
    bool ok = h.mismatches == before && h.checked - seen_before == count;
    std::printf("%-56s %6ld results  %s\n", "modulus changing every input", h.checked - seen_before,
                ok ? "ok" : "FAIL");
    record(ok);
  }

  // Reset in mid-traffic, then an input in the first cycle after reset
  {
    long before = h.mismatches;
    const Modulus &m = moduli[0];
    for (int i = 0; i < 5; i++) h.tick(true, Input{true, m.q - 1, m.q - 1, m.q, m.mu});
    h.dut->rst_n = 0;
    for (int i = 0; i < 2; i++) h.tick(i == 0, Input{true, m.q - 1, 1, m.q, m.mu}, true);
    h.dut->rst_n = 1;
    h.reset_model();
    h.tick(true, Input{true, m.q - 1, m.q - 1, m.q, m.mu});
    for (int i = 0; i < kLat + 2; i++) h.tick(true, Input{false, 0, 0, m.q, m.mu});
    bool ok = h.mismatches == before;
    std::printf("%-56s %6s          %s\n", "reset in mid-traffic", "", ok ? "ok" : "FAIL");
    record(ok);
  }

  h.dut->final();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
