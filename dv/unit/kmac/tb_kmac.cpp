// gb_kmac testbench
#include <cstdio>
#include <memory>

#include "Vgb_kmac.h"
#include "unit_env.h"

using namespace unit_env;

static const int kFTag = 0, kFFirst = 12, kFLogn = 13, kFQ = 18, kFMu = 54;
static const int kFX = 91, kFKb = 107, kFKa = 123, kFAcc0 = 139, kFAcc1 = 155;

struct Bench : StreamBench<Vgb_kmac, 6> {
  uint32_t next_slot = 32;
  uint32_t alloc() {
    uint32_t s = next_slot;
    next_slot += lines;
    return s;
  }

  std::vector<Line> limb(uint64_t q, bool max_value) {
    std::vector<Line> out;
    for (int l = 0; l < lines; l++) {
      Line line(kCoefs);
      for (auto& v : line) v = max_value ? q - 1 : rng() % q;
      out.push_back(line);
    }
    return out;
  }

  void store(uint32_t base, const std::vector<Line>& data) {
    for (int l = 0; l < lines; l++) spad.mem[base + l] = data[l];
  }

  // Several digits over several limbs, digit-major as the sequencer issues them
  void run_digits(const char* name, const std::vector<uint64_t>& primes, int digits, bool max_value, bool random, bool measure, int cut_after = 0) {
    spad.rd_grant_p = random ? 0.6 : 1.0;
    spad.wr_grant_p = random ? 0.6 : 1.0;
    cmd.issue_p = random ? 0.5 : 1.0;
    int m_count = primes.size();
    std::vector<uint32_t> acc0(m_count), acc1(m_count);
    std::vector<std::vector<Line>> want0(m_count), want1(m_count);
    for (int m = 0; m < m_count; m++) {
      acc0[m] = alloc();
      acc1[m] = alloc();
    }
    for (int j = 0; j < digits; j++) {
      for (int m = 0; m < m_count; m++) {
        uint64_t q = primes[m];
        auto x = limb(q, max_value), kb = limb(q, max_value), ka = limb(q, max_value);
        uint32_t xs = alloc(), bs = alloc(), as = alloc();
        store(xs, x);
        store(bs, kb);
        store(as, ka);
        if (j == 0) {
          want0[m].assign(lines, Line(kCoefs, 0));
          want1[m].assign(lines, Line(kCoefs, 0));
        }
        for (int l = 0; l < lines; l++)
          for (int c = 0; c < kCoefs; c++) {
            want0[m][l][c] = (want0[m][l][c] + mul_mod(x[l][c], kb[l][c], q)) % q;
            want1[m][l][c] = (want1[m][l][c] + mul_mod(x[l][c], ka[l][c], q)) % q;
          }
        VlWide<6> w;
        fill_words(w, 0);
        set_bits(w, kFTag, 12, next_tag);
        set_bits(w, kFFirst, 1, j == 0);
        set_bits(w, kFLogn, 5, logn);
        set_bits(w, kFQ, 36, q);
        set_bits(w, kFMu, 37, barrett_mu(q));
        set_bits(w, kFX, 16, xs);
        set_bits(w, kFKb, 16, bs);
        set_bits(w, kFKa, 16, as);
        set_bits(w, kFAcc0, 16, acc0[m]);
        set_bits(w, kFAcc1, 16, acc1[m]);
        // A digit's accumulation reads what the previous digit wrote
        cmd.push(w, next_tag++, j > 0 && m == 0);
      }
    }
    if (cut_after) {
      reset_mid_traffic(cut_after);
      return;
    }
    cmd.done_cycles.clear();
    uint64_t start = cycle;
    bool ok = run_until_idle(200000 + 200ull * lines * m_count * digits);
    check(ok, std::string(name) + " finished");
    check(cmd.errors == 0 && spad.errors == 0, std::string(name) + " protocol");
    cmd.errors = spad.errors = 0;
    int bad = 0;
    for (int m = 0; m < m_count; m++)
      for (int l = 0; l < lines; l++) {
        if (spad.read(acc0[m] + l) != want0[m][l]) bad++;
        if (spad.read(acc1[m] + l) != want1[m][l]) bad++;
      }
    check(bad == 0, std::string(name) + " accumulators");
    printf("%s: %d digits x %d limbs in %llu cycles, %s\n", name, digits, m_count,
           (unsigned long long)(cycle - start), bad ? "MISMATCH" : "match");
    if (measure) {
      // Completions within one digit run back to back
      auto& dc = cmd.done_cycles;
      double per_limb = double(dc[m_count - 1] - dc[0]) / (m_count - 1);
      double per_limb_acc = double(dc[2 * m_count - 1] - dc[m_count]) / (m_count - 1);
      printf("RATE %.2f cycles per line with FIRST, %.2f cycles per line accumulating\n", per_limb / lines,
             per_limb_acc / lines);
      check(per_limb_acc <= 5.0 * lines, std::string(name) + " cycles per accumulating line");
      check(per_limb <= 5.0 * lines, std::string(name) + " cycles per first line");
    }
    fflush(stdout);
  }
};

int main(int argc, char** argv) {
  Bench b;
  uint64_t seed = b.open(argc, argv);
  printf("gb_kmac test, N = 2^%d, seed %llu\n", b.logn, (unsigned long long)seed);
  auto top = make_primes(6, true, b.rng);
  auto spread = make_primes(6, false, b.rng);
  b.reset();

  b.run_digits("limits", {top[0], top[1]}, 3, true, true, false);
  b.run_digits("digits-spread", spread, 4, false, true, false);
  b.run_digits("digits-top", top, 3, false, true, false);
  b.run_digits("single-digit", {spread[2]}, 1, false, true, false);
  b.run_digits("cut", spread, 3, false, true, false, 400);
  b.run_digits("after-reset", {top[3], top[4]}, 2, false, false, false);
  b.run_digits("rate", top, 2, false, false, true);

  b.top->final();
  printf("%d passed, %d failed\n", b.passed, b.failed);
  return b.failed ? 1 : 0;
}
