// gb_mdown testbench
#include <cstdio>
#include <memory>

#include "Vgb_mdown.h"
#include "unit_env.h"

using namespace unit_env;

static const int kFOp = 0, kFTag = 1, kFLogn = 13, kFFused = 18, kFUseC = 19, kFQ = 20, kFMu = 56;
static const int kFAcc = 93, kFConv = 109, kFC = 125, kFDst = 141, kFScaleA = 157, kFScaleB = 193;
static const int kQCount = 48;
static const int kPCount = 12;

struct Bench : StreamBench<Vgb_mdown, 8> {
  uint32_t next_slot = 32;
  std::vector<uint64_t> primes;

  uint32_t alloc() {
    uint32_t s = next_slot;
    next_slot += lines;
    return s;
  }

  uint32_t store_limb(uint64_t q, int style, std::vector<Line>& out) {
    uint32_t base = alloc();
    out.clear();
    for (int l = 0; l < lines; l++) {
      Line line(kCoefs);
      for (auto& v : line) v = style == 1 ? q - 1 : style == 2 ? (rng() & 1 ? q - 1 : 0) : rng() % q;
      spad.mem[base + l] = line;
      out.push_back(line);
    }
    return base;
  }

  VlWide<8> base_cmd(int op, bool fused, bool use_c, uint64_t q) {
    VlWide<8> w;
    fill_words(w, 0);
    set_bits(w, kFOp, 1, op);
    set_bits(w, kFTag, 12, next_tag);
    set_bits(w, kFLogn, 5, logn);
    set_bits(w, kFFused, 1, fused);
    set_bits(w, kFUseC, 1, use_c);
    set_bits(w, kFQ, 36, q);
    set_bits(w, kFMu, 37, barrett_mu(q));
    return w;
  }

  // One ModDown at level l: the q_l pre-step when fused, then every combine
  void run_level(const char* name, int level, bool fused, bool use_c, int style, bool random, bool measure, int cut_after = 0) {
    spad.rd_grant_p = random ? 0.6 : 1.0;
    spad.wr_grant_p = random ? 0.6 : 1.0;
    cmd.issue_p = random ? 0.5 : 1.0;
    uint64_t ql = primes[level];
    std::vector<uint64_t> special(primes.begin() + kQCount, primes.begin() + kQCount + kPCount);
    struct Check {
      uint32_t slot;
      std::vector<Line> want;
    };
    std::vector<Check> checks;

    // Pre-step on q_l: acc + [P] c
    uint32_t pre_dst = 0;
    if (fused) {
      uint64_t p_mod = 1;
      for (uint64_t p : special) p_mod = mul_mod(p_mod, p % ql, ql);
      std::vector<Line> acc, c;
      uint32_t acc_slot = store_limb(ql, style, acc);
      uint32_t c_slot = store_limb(ql, style, c);
      pre_dst = alloc();
      auto w = base_cmd(0, true, use_c, ql);
      set_bits(w, kFAcc, 16, acc_slot);
      set_bits(w, kFC, 16, c_slot);
      set_bits(w, kFDst, 16, pre_dst);
      set_bits(w, kFScaleA, 36, p_mod);
      cmd.push(w, next_tag++, false);
      Check ch{pre_dst, {}};
      for (int l = 0; l < lines; l++) {
        Line want(kCoefs);
        for (int e = 0; e < kCoefs; e++)
          want[e] = (acc[l][e] + (use_c ? mul_mod(p_mod, c[l][e], ql) : 0)) % ql;
        ch.want.push_back(want);
      }
      checks.push_back(ch);
    }

    // Combines for i < l (fused) or i <= l (plain)
    int outputs = fused ? level : level + 1;
    std::vector<uint32_t> combine_tags;
    for (int i = 0; i < outputs; i++) {
      uint64_t q = primes[i];
      uint64_t p_mod = 1;
      for (uint64_t p : special) p_mod = mul_mod(p_mod, p % q, q);
      uint64_t p_inv = inverse(p_mod, q);
      uint64_t ql_inv = inverse(ql % q, q);
      std::vector<Line> acc, conv, c;
      uint32_t acc_slot = store_limb(q, style, acc);
      uint32_t conv_slot = store_limb(q, style, conv);
      uint32_t c_slot = store_limb(q, style, c);
      auto w = base_cmd(1, fused, use_c, q);
      set_bits(w, kFAcc, 16, acc_slot);
      set_bits(w, kFConv, 16, conv_slot);
      set_bits(w, kFC, 16, c_slot);
      set_bits(w, kFScaleA, 36, p_inv);
      set_bits(w, kFScaleB, 36, fused ? ql_inv : 0);
      combine_tags.push_back(next_tag);
      cmd.push(w, next_tag++, false);
      // (acc - conv) (P q_l)^-1 + c q_l^-1, or (acc - conv) P^-1 + c
      uint64_t s1 = fused ? mul_mod(p_inv, ql_inv, q) : p_inv;
      uint64_t s2 = fused ? ql_inv : 1;
      Check ch{acc_slot, {}};
      for (int l = 0; l < lines; l++) {
        Line want(kCoefs);
        for (int e = 0; e < kCoefs; e++) {
          uint64_t diff = (acc[l][e] + q - conv[l][e]) % q;
          want[e] = (mul_mod(diff, s1, q) + (use_c ? mul_mod(c[l][e], s2, q) : 0)) % q;
        }
        ch.want.push_back(want);
      }
      checks.push_back(ch);
    }

    if (cut_after) {
      reset_mid_traffic(cut_after);
      return;
    }
    cmd.done_cycles.clear();
    uint64_t start = cycle;
    bool ok = run_until_idle(100000 + 100ull * lines * (outputs + 1));
    check(ok, std::string(name) + " finished");
    check(cmd.errors == 0 && spad.errors == 0, std::string(name) + " protocol");
    cmd.errors = spad.errors = 0;
    int bad = 0;
    for (auto& ch : checks)
      for (int l = 0; l < lines; l++)
        if (spad.read(ch.slot + l) != ch.want[l]) {
          if (bad < 3) printf("  mismatch at slot %u\n", ch.slot + l);
          bad++;
        }
    check(bad == 0, std::string(name) + " output limbs");
    printf("%s: level %d, %s, %s c, %d limbs in %llu cycles, %s\n", name, level, fused ? "fused" : "plain",
           use_c ? "with" : "without", (int)checks.size(), (unsigned long long)(cycle - start), bad ? "MISMATCH" : "match");
    if (measure && outputs > 2) {
      auto& dc = cmd.done_cycles;
      int n = dc.size();
      double per_line = double(dc[n - 1] - dc[n - outputs]) / (outputs - 1) / lines;
      printf("RATE combine %s c: %.2f cycles per line\n", use_c ? "with" : "without", per_line);
      check(per_line <= (use_c ? 5.0 : 4.0), std::string(name) + " cycles per line");
    }
    fflush(stdout);
  }
};

int main(int argc, char** argv) {
  Bench b;
  uint64_t seed = b.open(argc, argv);
  printf("gb_mdown test, N = 2^%d, seed %llu\n", b.logn, (unsigned long long)seed);
  b.primes = make_primes(kQCount + kPCount, true, b.rng);
  b.reset();

  b.run_level("fused-l1", 1, true, true, 0, true, false);
  b.run_level("fused-l1-noc", 1, true, false, 0, true, false);
  b.run_level("plain-l1", 1, false, true, 0, true, false);
  b.run_level("plain-l1-noc", 1, false, false, 0, true, false);
  b.run_level("fused-limits", 3, true, true, 1, true, false);
  b.run_level("plain-extremes", 3, false, true, 2, true, false);
  b.run_level("cut", 20, true, true, 0, true, false, 500);
  b.run_level("after-reset", 2, true, true, 0, false, false);
  b.run_level("fused-top", kQCount - 1, true, true, 0, true, false);
  b.run_level("fused-top-noc", kQCount - 1, true, false, 0, false, true);
  b.run_level("plain-top", kQCount - 1, false, true, 0, false, true);
  b.run_level("plain-top-noc", kQCount - 1, false, false, 0, true, false);

  b.top->final();
  printf("%d passed, %d failed\n", b.passed, b.failed);
  return b.failed ? 1 : 0;
}
