// gb_bconv testbench
#include <algorithm>
#include <cstdio>
#include <memory>

#include "Vgb_bconv.h"
#include "unit_env.h"

using namespace unit_env;

static const int kBasis = 60;
static const int kQCount = 48;
static const int kOpSetup = 0;
static const int kOpYstep = 1;
static const int kOpTarget = 2;

// Command field positions
static const int kFOp = 0, kFTag = 2, kFBank = 14, kFLogn = 15, kFPslot = 20, kFPimage = 23;
static const int kFSrcFirst = 24, kFSrcCount = 30, kFExtraEn = 34, kFExtraIdx = 35, kFPos = 41;
static const int kFTgt = 45, kFSrcSlot = 51, kFDstSlot = 67, kFQ = 83, kFMu = 119;

// One parameter image as gb_param would serve it
struct ParamSet {
  std::vector<uint64_t> q, mu;
  std::vector<std::vector<uint64_t>> table;
  void build(const std::vector<uint64_t>& primes) {
    q = primes;
    mu.resize(q.size());
    for (size_t i = 0; i < q.size(); i++) mu[i] = barrett_mu(q[i]);
    table.assign(q.size(), std::vector<uint64_t>(q.size(), 0));
    for (size_t k = 0; k < q.size(); k++)
      for (size_t t = 0; t < q.size(); t++)
        if (k != t) table[k][t] = inverse(q[k] % q[t], q[t]);
  }
};

// Constant read port with fixed latency and in-order responses
struct Prd {
  std::mt19937_64 rng;
  double ready_p = 1.0;
  ParamSet* sets[8][2] = {};
  struct Rsp {
    uint64_t due;
    uint64_t value;
  };
  std::deque<Rsp> rsp;
  int errors = 0;
  uint64_t requests = 0;

  void drive(Vgb_bconv* top, uint64_t cycle) {
    top->prd_req_ready = top->prd_req_valid && (ready_p >= 1.0 || std::uniform_real_distribution<double>(0, 1)(rng) < ready_p);
    fill_random(top->prd_rsp_data, rng);
    top->prd_rsp_valid = 0;
    if (!rsp.empty() && rsp.front().due == cycle) {
      top->prd_rsp_valid = 1;
      fill_words(top->prd_rsp_data, 0);
      set_bits(top->prd_rsp_data, 0, 64, rsp.front().value);
      rsp.pop_front();
    }
  }

  void sample(Vgb_bconv* top, uint64_t cycle) {
    if (!(top->prd_req_valid && top->prd_req_ready)) return;
    requests++;
    ParamSet* set = sets[top->prd_req_slot][top->prd_req_image];
    int a = top->prd_req_index_a, b = top->prd_req_index_b;
    uint64_t value = 0;
    if (!set || a >= kBasis || b >= kBasis) {
      if (errors++ < 10) printf("ERROR: constant read of slot %d image %d index %d %d\n", top->prd_req_slot, top->prd_req_image, a, b);
    } else if (top->prd_req_kind == 0) {
      value = set->q[a];
    } else if (top->prd_req_kind == 1) {
      value = set->mu[a];
    } else if (top->prd_req_kind == 5 && a != b) {
      value = set->table[a][b];
    } else if (errors++ < 10) {
      printf("ERROR: constant read of kind %d index %d %d\n", top->prd_req_kind, a, b);
    }
    rsp.push_back({cycle + kPrdLat, value});
  }
};

// One conversion: a source set, its y steps and its targets
struct Conv {
  std::string name;
  ParamSet* set;
  int pslot, pimage, bank;
  int first, count;
  bool extra;
  int extra_idx;
  std::vector<int> targets;
  bool direct_y;   // y limbs preloaded, no y steps
  bool inplace;    // y steps overwrite their sources
  bool max_inputs;
  uint32_t x_base, y_base, t_base;
  std::vector<int> basis;
  std::vector<std::vector<Line>> x;  // [pos][line]
  std::vector<std::vector<Line>> y;
  std::vector<uint32_t> target_tags;
};

struct Bench : StreamBench<Vgb_bconv, 5> {
  Prd prd;
  uint32_t next_slot = 64;
  FILE* dump = nullptr;
  uint64_t verbose = 0;

  void drive_ports() override { prd.drive(top.get(), cycle); }
  void sample_ports() override { prd.sample(top.get(), cycle); }
  bool ports_idle() override { return !top->prd_req_valid; }
  void drop_ports() override { prd.rsp.clear(); }

  void trace() override {
    if (verbose && cycle < verbose)
      printf("c%llu cmd %d/%d prd %d/%d k%d a%d b%d rsp %d rd %d/%d slot %d wr %d/%d slot %d done %d\n", (unsigned long long)cycle,
             top->cmd_valid, top->cmd_ready, top->prd_req_valid, top->prd_req_ready, top->prd_req_kind,
             top->prd_req_index_a, top->prd_req_index_b, top->prd_rsp_valid, top->spad_rd_req_valid,
             top->spad_rd_req_ready, top->spad_rd_req_slot, top->spad_wr_req_valid, top->spad_wr_req_ready,
             top->spad_wr_req_slot, top->done_valid);
  }

  VlWide<5> base_cmd(int op, int bank) {
    VlWide<5> w;
    fill_words(w, 0);
    set_bits(w, kFOp, 2, op);
    set_bits(w, kFTag, 12, next_tag);
    set_bits(w, kFBank, 1, bank);
    set_bits(w, kFLogn, 5, logn);
    return w;
  }

  uint32_t alloc(int limbs) {
    uint32_t s = next_slot;
    next_slot += limbs * lines;
    if (next_slot > (1u << 16)) check(false, "test slots fit the slot field");
    return s;
  }

  void prepare(Conv& c) {
    c.basis.clear();
    for (int i = 0; i < c.count; i++) c.basis.push_back(c.first + i);
    if (c.extra) c.basis.push_back(c.extra_idx);
    int s = c.basis.size();
    c.x_base = alloc(s);
    c.y_base = c.inplace ? c.x_base : alloc(s);
    c.t_base = alloc(c.targets.size());
    c.x.assign(s, {});
    c.y.assign(s, {});
    for (int i = 0; i < s; i++) {
      uint64_t q = c.set->q[c.basis[i]];
      for (int l = 0; l < lines; l++) {
        Line line(kCoefs);
        for (auto& v : line) v = c.max_inputs ? q - 1 : rng() % q;
        if (c.direct_y) {
          c.y[i].push_back(line);
          spad.mem[c.y_base + i * lines + l] = line;
        } else {
          c.x[i].push_back(line);
          spad.mem[c.x_base + i * lines + l] = line;
        }
      }
    }
  }

  void push_setup(Conv& c) {
    auto w = base_cmd(kOpSetup, c.bank);
    set_bits(w, kFPslot, 3, c.pslot);
    set_bits(w, kFPimage, 1, c.pimage);
    set_bits(w, kFSrcFirst, 6, c.first);
    set_bits(w, kFSrcCount, 4, c.count);
    set_bits(w, kFExtraEn, 1, c.extra);
    set_bits(w, kFExtraIdx, 6, c.extra_idx);
    cmd.push(w, next_tag++, false);
  }

  void push_ysteps(Conv& c, bool barrier) {
    if (c.direct_y) return;
    for (size_t i = 0; i < c.basis.size(); i++) {
      auto w = base_cmd(kOpYstep, c.bank);
      uint64_t q = c.set->q[c.basis[i]];
      set_bits(w, kFPos, 4, i);
      set_bits(w, kFSrcSlot, 16, c.x_base + i * lines);
      set_bits(w, kFDstSlot, 16, c.y_base + i * lines);
      set_bits(w, kFQ, 36, q);
      set_bits(w, kFMu, 37, c.set->mu[c.basis[i]]);
      cmd.push(w, next_tag++, barrier && i == 0);
    }
  }

  void push_target(Conv& c, size_t t, bool barrier) {
    auto w = base_cmd(kOpTarget, c.bank);
    int tgt = c.targets[t];
    set_bits(w, kFTgt, 6, tgt);
    set_bits(w, kFSrcSlot, 16, c.y_base);
    set_bits(w, kFDstSlot, 16, c.t_base + t * lines);
    set_bits(w, kFQ, 36, c.set->q[tgt]);
    set_bits(w, kFMu, 37, c.set->mu[tgt]);
    c.target_tags.push_back(next_tag);
    cmd.push(w, next_tag++, barrier);
  }

  void push_targets(Conv& c, bool barrier) {
    for (size_t t = 0; t < c.targets.size(); t++) push_target(c, t, barrier && t == 0);
  }

  // Independent reference and comparison
  void verify(Conv& c) {
    int s = c.basis.size();
    std::vector<uint64_t> p(s);
    for (int i = 0; i < s; i++) p[i] = c.set->q[c.basis[i]];
    int bad_y = 0;
    if (!c.direct_y) {
      for (int i = 0; i < s; i++) {
        uint64_t prod = 1;
        for (int k = 0; k < s; k++)
          if (k != i) prod = mul_mod(prod, p[k] % p[i], p[i]);
        uint64_t ycon = inverse(prod, p[i]);
        c.y[i].clear();
        for (int l = 0; l < lines; l++) {
          Line want(kCoefs);
          for (int e = 0; e < kCoefs; e++) want[e] = mul_mod(c.x[i][l][e], ycon, p[i]);
          c.y[i].push_back(want);
          const Line got = spad.read(c.y_base + i * lines + l);
          if (got != want) {
            if (bad_y < 3) printf("  y mismatch %s pos %d line %d: got %llx want %llx\n", c.name.c_str(), i, l,
                                   (unsigned long long)got[0], (unsigned long long)want[0]);
            bad_y++;
          }
        }
      }
      check(bad_y == 0, c.name + " y limbs");
    }
    int bad_t = 0;
    std::vector<std::vector<Line>> outs;
    for (size_t t = 0; t < c.targets.size(); t++) {
      uint64_t qt = c.set->q[c.targets[t]];
      std::vector<uint64_t> cst(s);
      for (int i = 0; i < s; i++) {
        uint64_t prod = 1 % qt;
        for (int k = 0; k < s; k++)
          if (k != i) prod = mul_mod(prod, p[k] % qt, qt);
        cst[i] = prod;
      }
      std::vector<Line> limb;
      for (int l = 0; l < lines; l++) {
        Line want(kCoefs);
        for (int e = 0; e < kCoefs; e++) {
          u128 sum = 0;
          for (int i = 0; i < s; i++) sum += (u128)c.y[i][l][e] * cst[i];
          want[e] = (uint64_t)(sum % qt);
        }
        const Line got = spad.read(c.t_base + t * lines + l);
        if (got != want) {
          if (bad_t < 3) printf("  target mismatch %s tgt %d line %d: got %llx want %llx\n", c.name.c_str(),
                                 c.targets[t], l, (unsigned long long)got[0], (unsigned long long)want[0]);
          bad_t++;
        }
        limb.push_back(got);
      }
      outs.push_back(limb);
    }
    check(bad_t == 0, c.name + " target limbs");
    printf("  %s: %d sources, %zu targets, %s\n", c.name.c_str(), s, c.targets.size(),
           (bad_y == 0 && bad_t == 0) ? "match" : "MISMATCH");
    if (dump && !c.direct_y) {
      fprintf(dump, "case %s %d %d\n", c.name.c_str(), s, lines * kCoefs);
      for (int i = 0; i < s; i++) {
        fprintf(dump, "src %llu", (unsigned long long)p[i]);
        for (int l = 0; l < lines; l++)
          for (int e = 0; e < kCoefs; e++) fprintf(dump, " %llu", (unsigned long long)c.x[i][l][e]);
        fprintf(dump, "\n");
      }
      for (size_t t = 0; t < c.targets.size(); t++) {
        fprintf(dump, "tgt %llu", (unsigned long long)c.set->q[c.targets[t]]);
        for (int l = 0; l < lines; l++)
          for (int e = 0; e < kCoefs; e++) fprintf(dump, " %llu", (unsigned long long)outs[t][l][e]);
        fprintf(dump, "\n");
      }
      fprintf(dump, "end\n");
    }
  }

  // Phases are checked one by one, so each starts again at the bottom of the scratchpad
  void phase_check(const char* name, std::vector<Conv>& convs, uint64_t limit) {
    uint64_t start = cycle;
    bool ok = run_until_idle(limit);
    check(ok, std::string(name) + " finished");
    check(cmd.errors == 0 && spad.errors == 0 && prd.errors == 0, std::string(name) + " protocol");
    cmd.errors = spad.errors = prd.errors = 0;
    printf("%s: %llu cycles\n", name, (unsigned long long)(cycle - start));
    for (auto& c : convs) verify(c);
    next_slot = 64;
    fflush(stdout);
  }

  void set_delays(bool random) {
    spad.rd_grant_p = random ? 0.6 : 1.0;
    spad.wr_grant_p = random ? 0.6 : 1.0;
    prd.ready_p = random ? 0.7 : 1.0;
    cmd.issue_p = random ? 0.5 : 1.0;
  }
};

static Conv modup(ParamSet* set, int pslot, int pimage, int bank, int first, int alpha, std::vector<int> targets, const char* tag) {
  Conv c;
  c.name = tag;
  c.set = set;
  c.pslot = pslot;
  c.pimage = pimage;
  c.bank = bank;
  c.first = first;
  c.count = alpha;
  c.extra = false;
  c.extra_idx = 0;
  c.targets = targets;
  c.direct_y = false;
  c.inplace = false;
  c.max_inputs = false;
  return c;
}

int main(int argc, char** argv) {
  Bench b;
  uint64_t seed = b.open(argc, argv);
  std::string suite = plusarg_str("suite", "quick");
  std::string dump_path = plusarg_str("dump", "");
  b.verbose = plusarg_u64("verbose", 0);
  b.prd.rng.seed(seed * 5 + 2);
  if (!dump_path.empty()) b.dump = fopen(dump_path.c_str(), "w");
  printf("gb_bconv test, suite %s, N = 2^%d, seed %llu\n", suite.c_str(), b.logn, (unsigned long long)seed);

  // Two parameter images: primes just under 2^36, and primes spread over (2^35, 2^36)
  ParamSet top_set, spread_set;
  top_set.build(make_primes(kBasis, true, b.rng));
  spread_set.build(make_primes(kBasis, false, b.rng));
  b.prd.sets[3][1] = &top_set;
  b.prd.sets[5][0] = &spread_set;
  b.reset();
  bool quick = (suite == "quick");

  // Small conversion for bring-up
  if (suite == "smoke") {
    b.set_delays(plusarg_u64("random", 0) != 0);
    std::vector<Conv> convs;
    convs.push_back(modup(&top_set, 3, 1, 0, 4, 2, {0, 1}, "smoke"));
    for (auto& x : convs) b.prepare(x);
    b.push_setup(convs[0]);
    b.push_ysteps(convs[0], false);
    b.push_targets(convs[0], true);
    b.phase_check("smoke", convs, 20000);
    b.top->final();
    printf("%d passed, %d failed\n", b.passed, b.failed);
    return b.failed ? 1 : 0;
  }

  // Every input at q-1, 13 sources, fused ModDown source set
  {
    b.set_delays(true);
    std::vector<Conv> convs;
    Conv c = modup(&top_set, 3, 1, 0, kQCount, 12, {0, 1, 2, 22, 46}, "limit-y");
    c.extra = true;
    c.extra_idx = 23;
    c.direct_y = true;
    c.max_inputs = true;
    convs.push_back(c);
    Conv d = modup(&top_set, 3, 1, 1, kQCount, 12, {0, 5, 22}, "limit-x-inplace");
    d.extra = true;
    d.extra_idx = 23;
    d.max_inputs = true;
    d.inplace = true;
    convs.push_back(d);
    for (auto& x : convs) b.prepare(x);
    for (auto& x : convs) {
      b.push_setup(x);
      b.push_ysteps(x, false);
      b.push_targets(x, true);
    }
    b.phase_check("limits", convs, 400000);
  }

  // ModUp digits for alpha 1 to 12, alternating banks and images
  {
    b.set_delays(true);
    std::vector<Conv> convs;
    for (int alpha = 1; alpha <= 12; alpha++) {
      ParamSet* set = (alpha & 1) ? &spread_set : &top_set;
      int pslot = (alpha & 1) ? 5 : 3;
      int pimage = (alpha & 1) ? 0 : 1;
      int first = (alpha * 2 <= kQCount) ? alpha : 0;
      std::vector<int> targets;
      size_t q_targets = quick ? 6 : 2;
      for (int t = 0; t < kQCount && targets.size() < q_targets; t += 7)
        if (t < first || t >= first + alpha) targets.push_back(t);
      for (int t = kQCount; t < (quick ? kBasis : kQCount + 4); t++) targets.push_back(t);
      char name[32];
      snprintf(name, sizeof name, "modup-alpha%d", alpha);
      convs.push_back(modup(set, pslot, pimage, alpha & 1, first, alpha, targets, name));
    }
    for (auto& x : convs) b.prepare(x);
    for (auto& x : convs) {
      b.push_setup(x);
      b.push_ysteps(x, false);
      b.push_targets(x, true);
    }
    b.phase_check("modup sweep", convs, 2000000ull * b.lines / 16);
  }

  // ModDown source set and two banks in use back to back
  {
    b.set_delays(true);
    std::vector<Conv> convs;
    Conv md = modup(&spread_set, 5, 0, 0, kQCount, 8, {0, 3, 9, 17}, "moddown-k8-ql17");
    md.extra = true;
    md.extra_idx = 17;
    md.targets = {0, 3, 9, 16};
    convs.push_back(md);
    convs.push_back(modup(&top_set, 3, 1, 1, 8, 4, {0, 1, 30, 48, 59}, "bank1-alpha4"));
    for (auto& x : convs) b.prepare(x);
    b.push_setup(convs[0]);
    b.push_setup(convs[1]);
    b.push_ysteps(convs[0], false);
    b.push_ysteps(convs[1], false);
    for (size_t t = 0; t < 5; t++) {
      if (t < convs[0].targets.size()) b.push_target(convs[0], t, t == 0);
      b.push_target(convs[1], t, false);
    }
    b.phase_check("two banks", convs, 400000);
  }

  // Reset in mid-traffic, then a conversion offered in the first cycle after it
  {
    b.set_delays(true);
    Conv cut = modup(&top_set, 3, 1, 0, 20, 6, {0, 1, 2, 3, 48, 49}, "cut");
    b.prepare(cut);
    b.push_setup(cut);
    b.push_ysteps(cut, false);
    b.push_targets(cut, true);
    b.reset_mid_traffic(700);
    std::vector<Conv> convs;
    convs.push_back(modup(&spread_set, 5, 0, 1, 30, 3, {0, 1, 50}, "after-reset"));
    b.prepare(convs[0]);
    b.push_setup(convs[0]);
    b.push_ysteps(convs[0], false);
    b.push_targets(convs[0], true);
    b.cmd.issue_p = 1.0;
    b.phase_check("after reset", convs, 200000);
  }

  // Cycles per target with no scratchpad contention
  {
    b.set_delays(false);
    std::vector<int> sizes = quick ? std::vector<int>{1, 2, 3, 4, 5, 8, 12, 13} : std::vector<int>{1, 4, 8, 13};
    for (int s : sizes) {
      std::vector<Conv> convs;
      Conv c = modup(&top_set, 3, 1, s & 1, kQCount - 2 * (s > 12), std::min(s, 12), {}, "rate");
      if (s == 13) {
        c.first = kQCount;
        c.extra = true;
        c.extra_idx = 10;
      }
      c.first = (s == 13) ? kQCount : 14;
      int n_targets = quick ? 6 : 3;
      for (int t = 0; t < n_targets; t++) c.targets.push_back(t);
      char name[32];
      snprintf(name, sizeof name, "rate-s%d", s);
      c.name = name;
      convs.push_back(c);
      b.prepare(convs[0]);
      b.push_setup(convs[0]);
      b.push_ysteps(convs[0], false);
      b.push_targets(convs[0], true);
      b.cmd.done_cycles.clear();
      uint64_t phase_start = b.cycle;
      b.phase_check(name, convs, 4000000);
      auto& dc = b.cmd.done_cycles;
      int total = dc.size();
      int ys = convs[0].basis.size();
      // Completions: setup, y steps, then targets
      double ystep = (ys > 1) ? double(dc[ys] - dc[1]) / (ys - 1) : 0;
      double per_target = double(dc[total - 1] - dc[total - n_targets]) / (n_targets - 1);
      int bound = b.lines * std::max(s, 4);
      printf("RATE sources %d: %.1f cycles per target (bound %d), %.1f cycles per y step, setup done %llu cycles after start, first target %llu cycles after the last y step\n",
             s, per_target, bound, ystep, (unsigned long long)(dc[0] - phase_start),
             (unsigned long long)(dc[total - n_targets] - dc[ys]));
      b.check(per_target <= bound, std::string(name) + " cycles per target");
    }
  }

  if (b.dump) fclose(b.dump);
  b.top->final();
  printf("%d passed, %d failed\n", b.passed, b.failed);
  return b.failed ? 1 : 0;
}
