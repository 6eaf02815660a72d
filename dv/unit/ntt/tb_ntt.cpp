// gb_ntt testbench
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

#include "Vgb_ntt.h"
#include "ntt_ref.h"
#include "verilated.h"

static const int kLineCoefs = 256;
static const int kRdLat = 4;
static const uint64_t kMask36 = (1ull << 36) - 1;
// Utilization floor of the burst stream shaped like use case 2
static const double kBurstFloor = 85.0;

struct Command {
  uint32_t tag;
  bool inverse;
  int logn;
  uint32_t src;
  uint32_t dst;
  Prime prime;
  std::vector<uint64_t> expect;
  std::string name;
  long issued_cycle = -1;
  long done_cycle = -1;
};

struct Bench {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vgb_ntt> dut;
  std::mt19937_64 rng;
  std::unordered_map<uint32_t, std::vector<uint64_t>> spad;
  std::deque<std::pair<long, std::vector<uint64_t>>> rsp_queue;
  std::deque<Command> to_issue;
  std::deque<Command> in_flight;
  std::vector<Command> finished;
  long cycle = 0;
  long busy_cycles = 0;
  std::vector<char> busy_log;
  int rd_grant_pct = 100;
  int wr_grant_pct = 100;
  int gap_pct = 0;
  long protocol_errors = 0;
  uint32_t next_tag = 1;

  explicit Bench(int argc, char **argv) : rng(0x9e3779b97f4a7c15ull) {
    ctx.reset(new VerilatedContext);
    ctx->commandArgs(argc, argv);
    dut.reset(new Vgb_ntt(ctx.get()));
    reset(8);
  }

  void reset(int cycles) {
    dut->rst_n = 0;
    dut->cmd_valid = 0;
    dut->spad_rd_req_ready = 0;
    dut->spad_wr_req_ready = 0;
    dut->spad_rd_rsp_valid = 0;
    for (int i = 0; i < cycles; i++) clock();
    dut->rst_n = 1;
    rsp_queue.clear();
    in_flight.clear();
  }

  void clock() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    ctx->timeInc(1);
  }

  std::vector<uint64_t> &line(uint32_t slot) {
    std::vector<uint64_t> &l = spad[slot];
    if (l.empty()) l.assign(kLineCoefs, 0);
    return l;
  }

  void store_limb(uint32_t base, const std::vector<uint64_t> &v) {
    for (size_t k = 0; k < v.size() / kLineCoefs; k++)
      for (int c = 0; c < kLineCoefs; c++) line(base + k)[c] = v[k * kLineCoefs + c];
  }

  std::vector<uint64_t> load_limb(uint32_t base, size_t n) {
    std::vector<uint64_t> v(n);
    for (size_t k = 0; k < n / kLineCoefs; k++)
      for (int c = 0; c < kLineCoefs; c++) v[k * kLineCoefs + c] = line(base + k)[c];
    return v;
  }

  bool chance(int pct) { return (int)(rng() % 100) < pct; }

  // One clock cycle with the scratchpad and command models around the DUT
  void step() {
    // Present this cycle's read response
    if (!rsp_queue.empty() && rsp_queue.front().first == cycle) {
      dut->spad_rd_rsp_valid = 1;
      const std::vector<uint64_t> &d = rsp_queue.front().second;
      for (int c = 0; c < kLineCoefs; c++) set_bits(dut->spad_rd_rsp_data, 36 * c, 36, d[c]);
      rsp_queue.pop_front();
    } else {
      dut->spad_rd_rsp_valid = 0;
      for (int c = 0; c < kLineCoefs; c++)
        set_bits(dut->spad_rd_rsp_data, 36 * c, 36, rng() & kMask36);
    }

    // Offer the next command
    if (!dut->cmd_valid && !to_issue.empty() && !chance(gap_pct)) {
      const Command &c = to_issue.front();
      for (int w = 0; w < 5; w++) dut->cmd_data[w] = 0;
      set_bits(dut->cmd_data, 0, 12, c.tag);
      set_bits(dut->cmd_data, 12, 1, c.inverse ? 1 : 0);
      set_bits(dut->cmd_data, 13, 5, c.logn);
      set_bits(dut->cmd_data, 18, 16, c.src);
      set_bits(dut->cmd_data, 34, 16, c.dst);
      set_bits(dut->cmd_data, 50, 36, c.prime.q);
      set_bits(dut->cmd_data, 86, 37, c.prime.mu);
      set_bits(dut->cmd_data, 123, 36, root_for(c.prime, c.logn, c.inverse));
      dut->cmd_valid = 1;
    }

    dut->clk = 0;
    dut->eval();

    // Grant requests at random
    dut->spad_rd_req_ready = dut->spad_rd_req_valid && chance(rd_grant_pct);
    dut->spad_wr_req_ready = dut->spad_wr_req_valid && chance(wr_grant_pct);
    dut->eval();

    if (dut->spad_rd_req_valid && dut->spad_rd_req_ready) {
      rsp_queue.push_back(std::make_pair(cycle + kRdLat, line(dut->spad_rd_req_slot)));
    }
    if (dut->spad_wr_req_valid && dut->spad_wr_req_ready) {
      std::vector<uint64_t> &l = line(dut->spad_wr_req_slot);
      for (int c = 0; c < kLineCoefs; c++) l[c] = get_bits(dut->spad_wr_req_wdata, 36 * c, 36);
    }
    bool accepted = dut->cmd_valid && dut->cmd_ready;
    if (dut->busy) busy_cycles++;
    busy_log.push_back(dut->busy ? 1 : 0);
    bool done = dut->done_valid;
    uint32_t done_tag = dut->done_tag;

    dut->clk = 1;
    dut->eval();
    ctx->timeInc(1);

    if (accepted) {
      to_issue.front().issued_cycle = cycle;
      in_flight.push_back(to_issue.front());
      to_issue.pop_front();
      dut->cmd_valid = 0;
    }
    if (done) {
      if (in_flight.empty() || in_flight.front().tag != done_tag) {
        std::printf("  unexpected completion tag %u at cycle %ld\n", done_tag, cycle);
        protocol_errors++;
      } else {
        in_flight.front().done_cycle = cycle;
        finished.push_back(in_flight.front());
        in_flight.pop_front();
      }
    }
    cycle++;
  }

  // Run until every command has completed or the budget runs out
  bool run(long budget) {
    long limit = cycle + budget;
    while ((!to_issue.empty() || !in_flight.empty()) && cycle < limit) step();
    if (!to_issue.empty() || !in_flight.empty()) {
      // Stop the whole run at the first hang: later cases would only wait out their own budgets
      std::printf("watchdog: %zu commands waiting and %zu in flight after %ld cycles\n", to_issue.size(),
                  in_flight.size(), budget);
      std::exit(1);
    }
    for (int i = 0; i < 8; i++) step();
    return true;
  }
};

// Find NTT-friendly primes for every ring degree up to 2^16
static uint64_t prime_below(uint64_t start) {
  uint64_t step = 1ull << 17;
  uint64_t q = (start / step) * step + 1;
  if (q >= start) q -= step;
  while (!is_prime(q)) q -= step;
  return q;
}

static uint64_t prime_above(uint64_t start) {
  uint64_t step = 1ull << 17;
  uint64_t q = (start / step) * step + 1;
  while (q <= start || !is_prime(q)) q += step;
  return q;
}

struct Suite {
  Bench &b;
  int passed = 0;
  int failed = 0;
  uint32_t region = 0x100;
  std::vector<Prime> primes;

  explicit Suite(Bench &bench) : b(bench) {
    uint64_t top = 1ull << 36;
    uint64_t q = prime_below(top);
    primes.push_back(make_prime(q, b.rng));
    primes.push_back(make_prime(prime_below(q), b.rng));
    primes.push_back(make_prime(prime_above(1ull << 35), b.rng));
    for (int k = 0; k < 5; k++) {
      uint64_t start = (1ull << 35) + (b.rng() % (1ull << 35));
      primes.push_back(make_prime(prime_below(start), b.rng));
    }
  }

  void record(bool ok, const std::string &what) {
    std::printf("%-64s %s\n", what.c_str(), ok ? "ok" : "FAIL");
    std::fflush(stdout);
    ok ? passed++ : failed++;
  }

  uint32_t alloc(int logn) {
    uint32_t base = region;
    region += (1u << logn) / kLineCoefs;
    if (region > 0xF000) region = 0x100;
    return base;
  }

  std::vector<uint64_t> random_limb(int logn, const Prime &p, int kind) {
    std::vector<uint64_t> v(1u << logn);
    for (size_t i = 0; i < v.size(); i++) {
      if (kind == 1)
        v[i] = p.q - 1;
      else if (kind == 2)
        v[i] = (i % 3 == 0) ? 0 : ((i % 3 == 1) ? 1 : p.q - 1);
      else
        v[i] = b.rng() % p.q;
    }
    return v;
  }

  // Queue one transform of a fresh limb and return its command
  Command make(int logn, bool inverse, const Prime &p, int kind, bool in_place,
               const std::string &name) {
    Command c;
    c.tag = b.next_tag++ & 0xFFF;
    c.inverse = inverse;
    c.logn = logn;
    c.prime = p;
    c.src = alloc(logn);
    c.dst = in_place ? c.src : alloc(logn);
    std::vector<uint64_t> in = random_limb(logn, p, kind);
    b.store_limb(c.src, in);
    c.expect = in;
    uint64_t root = root_for(p, logn, inverse);
    if (inverse)
      ref_intt(c.expect, root, p.q);
    else
      ref_ntt(c.expect, root, p.q);
    c.name = name;
    return c;
  }

  bool check(const Command &c) {
    std::vector<uint64_t> got = b.load_limb(c.dst, c.expect.size());
    size_t bad = 0;
    for (size_t i = 0; i < got.size(); i++) {
      if (got[i] != c.expect[i]) {
        if (bad < 4)
          std::printf("  %s: coefficient %zu is %llu, expected %llu\n", c.name.c_str(), i,
                      (unsigned long long)got[i], (unsigned long long)c.expect[i]);
        bad++;
      }
    }
    if (bad) std::printf("  %s: %zu of %zu coefficients differ\n", c.name.c_str(), bad, got.size());
    return bad == 0;
  }

  // Run a batch and check every result against the reference
  void batch(std::vector<Command> cmds, long budget, const std::string &label) {
    b.finished.clear();
    for (Command &c : cmds) b.to_issue.push_back(c);
    bool completed = b.run(budget);
    if (!completed) {
      record(false, label + ": timed out");
      b.to_issue.clear();
      b.reset(8);
      return;
    }
    for (const Command &c : b.finished) record(check(c), label + ": " + c.name);
  }
};

static std::string describe(int logn, bool inverse, const std::string &prime) {
  return std::string(inverse ? "INTT" : "NTT") + " N=2^" + std::to_string(logn) + " " + prime;
}

int main(int argc, char **argv) {
  Bench b(argc, argv);
  Suite s(b);
  bool long_run = false;
  for (int i = 1; i < argc; i++)
    if (!std::strcmp(argv[i], "+long")) long_run = true;
  int mixed = long_run ? 120 : 12;
  int max_mixed_logn = long_run ? 16 : 13;

  // Check the reference against direct evaluation once
  {
    const Prime &p = s.primes[0];
    std::vector<uint64_t> a(4096);
    for (auto &x : a) x = b.rng() % p.q;
    std::vector<uint64_t> fast = a;
    ref_ntt(fast, root_for(p, 12, false), p.q);
    bool ok = fast == direct_ntt(a, root_for(p, 12, false), p.q);
    std::vector<uint64_t> back = fast;
    ref_intt(back, root_for(p, 12, true), p.q);
    s.record(ok && back == a, "reference NTT against direct evaluation, and its inverse");
  }

  // Single transforms at every ring degree, edge and random primes
  b.rd_grant_pct = 70;
  b.wr_grant_pct = 70;
  for (int logn = 12; logn <= 16; logn++) {
    for (int dir = 0; dir < 2; dir++) {
      std::vector<Command> cmds;
      cmds.push_back(s.make(logn, dir, s.primes[0], 0, false,
                            describe(logn, dir, "largest prime below 2^36")));
      cmds.push_back(s.make(logn, dir, s.primes[4], 0, true,
                            describe(logn, dir, "random prime, in place")));
      s.batch(cmds, 200000, "single");
    }
  }

  // Edge operands
  {
    std::vector<Command> cmds;
    cmds.push_back(s.make(12, false, s.primes[0], 1, false, "NTT of all q-1, largest prime"));
    cmds.push_back(s.make(12, true, s.primes[0], 1, false, "INTT of all q-1, largest prime"));
    cmds.push_back(s.make(12, false, s.primes[2], 2, false, "NTT of 0, 1, q-1, smallest prime"));
    cmds.push_back(s.make(13, true, s.primes[1], 1, false, "INTT of all q-1 at 2^13"));
    s.batch(cmds, 200000, "edge");
  }

  // Identity: NTT then INTT through the DUT at every ring degree
  for (int logn = 12; logn <= 16; logn++) {
    const Prime &p = s.primes[(logn + 3) % s.primes.size()];
    Command fwd = s.make(logn, false, p, 0, false, "forward");
    std::vector<uint64_t> original = b.load_limb(fwd.src, 1u << logn);
    s.batch({fwd}, 200000, "identity " + std::to_string(logn));
    Command inv;
    inv.tag = b.next_tag++ & 0xFFF;
    inv.inverse = true;
    inv.logn = logn;
    inv.prime = p;
    inv.src = fwd.dst;
    inv.dst = fwd.dst;
    inv.expect = original;
    inv.name = "NTT then INTT is the identity at N=2^" + std::to_string(logn);
    s.batch({inv}, 200000, "identity");
  }

  // Back-to-back limbs of different primes and directions
  {
    std::vector<Command> cmds;
    for (int k = 0; k < mixed; k++) {
      int logn = (k % 3 == 2) ? 12 + (int)(b.rng() % (max_mixed_logn - 11)) : 12;
      bool inverse = (b.rng() & 1) != 0;
      const Prime &p = s.primes[b.rng() % s.primes.size()];
      cmds.push_back(s.make(logn, inverse, p, 0, (k % 4) == 1,
                            "mixed " + std::to_string(k) + " " + describe(logn, inverse, "")));
    }
    s.batch(cmds, 400000 + 40000l * mixed, "interleaved");
  }

  // Latency of one isolated limb, and steady-state utilization of back-to-back limbs
  b.rd_grant_pct = 85;
  b.wr_grant_pct = 85;
  for (int logn = 12; logn <= 13; logn++) {
    std::vector<Command> one = {s.make(logn, false, s.primes[1], 0, false, "latency")};
    s.batch(one, 200000, "latency " + std::to_string(logn));
    long latency = b.finished.empty() ? -1 : b.finished[0].done_cycle - b.finished[0].issued_cycle;
    std::printf("latency from command to done at N=2^%d: %ld cycles\n", logn, latency);

    int limbs = 32;
    std::vector<Command> cmds;
    for (int k = 0; k < limbs; k++) {
      bool inverse = (k & 1) != 0;
      cmds.push_back(s.make(logn, inverse, s.primes[k % s.primes.size()], 0, false,
                            "stream " + std::to_string(k)));
    }
    long busy_before = b.busy_cycles;
    long start = b.cycle;
    s.batch(cmds, 400000, "stream " + std::to_string(logn));
    // Measure busy over total in the middle half of the stream, away from its ramps
    long first = b.finished[limbs / 4].done_cycle;
    long last = b.finished[3 * limbs / 4].done_cycle;
    long busy_window = 0;
    for (long t = first; t < last; t++) busy_window += b.busy_log[t];
    long busy_total = b.busy_cycles - busy_before;
    long ideal = (1l << logn) / 2 * logn / 128;
    long per_limb = busy_window ? (last - first) * ideal / busy_window : 0;
    double util = 100.0 * busy_window / (double)(last - first);
    std::printf("N=2^%d: %d limbs in %ld cycles, %ld busy; %ld cycles per limb in steady state, "
                "%ld butterfly cycles each; utilization %.1f %%\n",
                logn, limbs, b.cycle - start, busy_total, per_limb, ideal, util);
    s.record(busy_total == (long)limbs * ideal, "busy cycles equal the butterfly work at N=2^" +
                                                    std::to_string(logn));
    s.record(util >= 95.0, "steady-state utilization at least 95 % at N=2^" + std::to_string(logn));
  }

  // Bursts of one to three limbs at N=2^13, each offered once at most one limb is left in flight
  {
    int limbs = 48;
    std::vector<Command> cmds;
    for (int k = 0; k < limbs; k++) {
      bool inverse = (b.rng() % 3) == 0;
      cmds.push_back(s.make(13, inverse, s.primes[b.rng() % s.primes.size()], 0, (k % 5) == 2,
                            "burst " + std::to_string(k)));
    }
    b.finished.clear();
    long busy_before = b.busy_cycles;
    long start = b.cycle;
    size_t next = 0;
    long gap_end = 0;
    long first = -1;
    long budget_end = b.cycle + 400000;
    while ((next < cmds.size() || !b.to_issue.empty() || !b.in_flight.empty()) &&
           b.cycle < budget_end) {
      if (next < cmds.size() && b.to_issue.size() + b.in_flight.size() <= 1 && b.cycle >= gap_end) {
        size_t burst = 1 + b.rng() % 3;
        for (size_t i = 0; i < burst && next < cmds.size(); i++) b.to_issue.push_back(cmds[next++]);
        gap_end = b.cycle + 1 + (long)(b.rng() % 256);
      }
      if (first < 0 && b.finished.size() == 4) first = b.cycle;
      b.step();
    }
    bool completed = b.to_issue.empty() && b.in_flight.empty();
    for (int i = 0; i < 8; i++) b.step();
    for (const Command &c : b.finished) s.record(s.check(c), "bursts: " + c.name);
    long last = completed ? b.finished[limbs - 5].done_cycle : b.cycle;
    long busy_window = 0;
    for (long t = first; t < last; t++) busy_window += b.busy_log[t];
    double util = 100.0 * busy_window / (double)(last - first);
    std::printf("N=2^13 bursts: %d limbs in %ld cycles, %ld busy; utilization %.1f %% between "
                "completions 4 and %d\n",
                limbs, b.cycle - start, b.busy_cycles - busy_before, util, limbs - 5);
    s.record(completed, "bursts: every limb completes");
    s.record(util >= kBurstFloor, "bursts: utilization at least " + std::to_string((int)kBurstFloor) +
                                     " % at N=2^13");
  }

  // Reset in mid-traffic, then a command in the first cycle after reset
  {
    b.rd_grant_pct = 70;
    b.wr_grant_pct = 70;
    Command c = s.make(13, false, s.primes[3], 0, false, "aborted");
    b.to_issue.push_back(c);
    for (int i = 0; i < 700; i++) b.step();
    b.to_issue.clear();
    b.reset(3);
    bool idle = !b.dut->spad_rd_req_valid && !b.dut->spad_wr_req_valid && !b.dut->busy;
    s.record(idle, "no scratchpad request while and right after reset");
    s.batch({s.make(12, true, s.primes[5], 0, false, "command right after reset")}, 200000,
            "reset");
  }

  // Reset at chosen points of a resident N=2^13 limb, then a command in the first cycle after
  // reset and back-to-back limbs in the same buffers
  {
    b.rd_grant_pct = 85;
    b.wr_grant_pct = 85;
    struct Point {
      bool inverse;
      long busy;
      long extra;
      const char *where;
    };
    const Point points[] = {
        {false, 1, 0, "first cross window"},
        {false, 24, 0, "second cross window"},
        {false, 32, 6, "idle window"},
        {false, 200, 0, "row stages"},
        {true, 390, 0, "first cross window of an inverse limb"},
        {true, 410, 0, "last cross window of an inverse limb"},
        {false, 416, 30, "drain"},
    };
    int index = 0;
    for (const Point &pt : points) {
      std::string where = pt.where;
      b.finished.clear();
      b.to_issue.push_back(
          s.make(13, pt.inverse, s.primes[index % s.primes.size()], 0, (index & 1) != 0, "victim"));
      long busy_start = b.busy_cycles;
      long limit = b.cycle + 20000;
      while (b.busy_cycles - busy_start < pt.busy && b.cycle < limit) b.step();
      for (long i = 0; i < pt.extra; i++) b.step();
      bool reached = b.busy_cycles - busy_start >= pt.busy && b.finished.empty();
      b.to_issue.clear();
      b.reset(3);
      bool idle = !b.dut->spad_rd_req_valid && !b.dut->spad_wr_req_valid && !b.dut->busy;
      s.record(reached && idle, "reset in the " + where + ", engine quiet after it");

      // Reuse the freed buffers at once, in place and out of place, in both directions
      std::vector<Command> after;
      after.push_back(s.make(13, !pt.inverse, s.primes[(index + 1) % s.primes.size()], 0, true,
                             "command right after a reset in the " + where));
      after.push_back(s.make(13, pt.inverse, s.primes[(index + 2) % s.primes.size()], 0, false,
                             "second limb after a reset in the " + where));
      after.push_back(s.make(12, !pt.inverse, s.primes[(index + 3) % s.primes.size()], 0, false,
                             "N=2^12 limb after a reset in the " + where));
      s.batch(after, 200000, "resident reset");
      index++;
    }
  }

  // Slow drains keep all four block buffers full, so that resident limbs wait for two free
  // buffers between single blocks and four-step limbs
  {
    b.rd_grant_pct = 100;
    b.wr_grant_pct = 5;
    const int sizes[] = {12, 13, 12, 12, 13, 14, 13, 12, 13, 13, 12, 14};
    std::vector<Command> cmds;
    int k = 0;
    for (int logn : sizes) {
      bool inverse = (b.rng() & 1) != 0;
      cmds.push_back(s.make(logn, inverse, s.primes[b.rng() % s.primes.size()], 0, (k % 3) == 1,
                            "slow drain " + std::to_string(k) + " " + describe(logn, inverse, "")));
      k++;
    }
    s.batch(cmds, 400000, "full buffers");
    b.rd_grant_pct = 70;
    b.wr_grant_pct = 70;
  }

  if (b.protocol_errors) s.record(false, "completion order and tags");
  b.dut->final();
  std::printf("%d passed, %d failed\n", s.passed, s.failed);
  return s.failed == 0 ? 0 : 1;
}
