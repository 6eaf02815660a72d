// Shared testbench pieces for the scratchpad-streaming units
#pragma once
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "tb_util.h"
#include "verilated.h"

namespace unit_env {

static const int kCoefs = 256;
static const int kCoefW = 36;
static const int kRdLat = 4;
static const int kPrdLat = 2;
static const uint64_t kMask36 = (1ull << 36) - 1;

// Inverse by the extended Euclidean algorithm, independent of any table
inline uint64_t inverse(uint64_t a, uint64_t m) {
  __int128 t = 0, new_t = 1, r = m, new_r = a % m;
  while (new_r != 0) {
    __int128 quot = r / new_r;
    __int128 tmp = t - quot * new_t;
    t = new_t;
    new_t = tmp;
    tmp = r - quot * new_r;
    r = new_r;
    new_r = tmp;
  }
  if (t < 0) t += m;
  return (uint64_t)t;
}

// Primes q = 1 mod 2^17 in (2^35, 2^36), walking down from the top or drawn at random
inline std::vector<uint64_t> make_primes(int count, bool top, std::mt19937_64& rng) {
  std::vector<uint64_t> out;
  const uint64_t step = 1ull << 17;
  if (top) {
    for (uint64_t q = (1ull << 36) - step + 1; out.size() < (size_t)count; q -= step) {
      if (is_prime(q)) out.push_back(q);
    }
  } else {
    while (out.size() < (size_t)count) {
      uint64_t k = (rng() % ((1ull << 19) - 2)) + (1ull << 18) + 1;
      uint64_t q = k * step + 1;
      if (q <= (1ull << 35) || q >= (1ull << 36) || !is_prime(q)) continue;
      bool dup = false;
      for (uint64_t p : out) dup |= (p == q);
      if (!dup) out.push_back(q);
    }
  }
  return out;
}

typedef std::vector<uint64_t> Line;

template <std::size_t N>
inline void fill_words(VlWide<N>& w, uint32_t value) {
  for (std::size_t i = 0; i < N; i++) w[i] = value;
}

template <std::size_t N>
inline void fill_random(VlWide<N>& w, std::mt19937_64& rng) {
  for (std::size_t i = 0; i < N; i++) w[i] = (uint32_t)rng();
}

template <class W>
inline void pack_line(W& w, const Line& line) {
  for (int c = 0; c < kCoefs; c++) set_bits(w, c * kCoefW, kCoefW, line[c]);
}

template <class W>
inline Line unpack_line(const W& w) {
  Line line(kCoefs);
  for (int c = 0; c < kCoefs; c++) line[c] = get_bits(w, c * kCoefW, kCoefW);
  return line;
}

// Scratchpad behind one read and one write requester
struct Spad {
  std::unordered_map<uint32_t, Line> mem;
  std::mt19937_64 rng;
  double rd_grant_p = 1.0;
  double wr_grant_p = 1.0;
  struct Rsp {
    uint64_t due;
    Line data;
  };
  std::deque<Rsp> rsp;
  uint64_t reads = 0;
  uint64_t writes = 0;
  int errors = 0;

  bool draw(double p) { return p >= 1.0 || std::uniform_real_distribution<double>(0, 1)(rng) < p; }

  Line read(uint32_t slot) {
    auto it = mem.find(slot);
    if (it == mem.end()) {
      if (errors++ < 10) printf("ERROR: read of unwritten slot %u\n", slot);
      return Line(kCoefs, 0);
    }
    return it->second;
  }

  // Drive ready and response inputs for this cycle
  template <class T>
  void drive(T* top, uint64_t cycle) {
    top->spad_rd_req_ready = top->spad_rd_req_valid && draw(rd_grant_p);
    top->spad_wr_req_ready = top->spad_wr_req_valid && draw(wr_grant_p);
    if (!rsp.empty() && rsp.front().due == cycle) {
      top->spad_rd_rsp_valid = 1;
      pack_line(top->spad_rd_rsp_data, rsp.front().data);
      rsp.pop_front();
    } else {
      top->spad_rd_rsp_valid = 0;
      fill_random(top->spad_rd_rsp_data, rng);
    }
  }

  // Sample the handshakes after the inputs have settled
  template <class T>
  void sample(T* top, uint64_t cycle) {
    if (top->spad_rd_req_valid && top->spad_rd_req_ready) {
      rsp.push_back({cycle + kRdLat, read(top->spad_rd_req_slot)});
      reads++;
    }
    if (top->spad_wr_req_valid && top->spad_wr_req_ready) {
      mem[top->spad_wr_req_slot] = unpack_line(top->spad_wr_req_wdata);
      writes++;
    }
  }
};

// In-order command driver with barriers and completion checks
template <int WORDS>
struct CmdDriver {
  struct Cmd {
    VlWide<WORDS> data;
    uint32_t tag;
    bool barrier;
  };
  std::deque<Cmd> queue;
  std::deque<uint32_t> expected;
  std::mt19937_64 rng;
  double issue_p = 1.0;
  uint64_t done_count = 0;
  std::vector<uint64_t> done_cycles;
  int errors = 0;
  bool taken = false;

  void push(const VlWide<WORDS>& data, uint32_t tag, bool barrier) { queue.push_back({data, tag, barrier}); }
  bool idle() const { return queue.empty() && expected.empty(); }

  template <class T>
  void drive(T* top) {
    if (taken) top->cmd_valid = 0;
    taken = false;
    bool can = !queue.empty() && (!queue.front().barrier || expected.empty());
    if (top->cmd_valid) return;  // hold until taken
    if (can && (issue_p >= 1.0 || std::uniform_real_distribution<double>(0, 1)(rng) < issue_p)) {
      top->cmd_valid = 1;
      top->cmd_data = queue.front().data;
    }
  }

  template <class T>
  void sample(T* top, uint64_t cycle) {
    if (top->cmd_valid && top->cmd_ready) {
      expected.push_back(queue.front().tag);
      queue.pop_front();
      taken = true;
    }
    if (top->done_valid) {
      if (expected.empty()) {
        if (errors++ < 10) printf("ERROR: completion with tag %u and no command\n", (unsigned)top->done_tag);
      } else {
        if (top->done_tag != expected.front() && errors++ < 10) {
          printf("ERROR: completion tag %u, expected %u\n", (unsigned)top->done_tag, expected.front());
        }
        expected.pop_front();
      }
      done_count++;
      done_cycles.push_back(cycle);
    }
  }
};

// Every port refuses transfers while reset is asserted
template <class T>
inline bool ports_quiet(T* top) {
  return !top->cmd_ready && !top->spad_rd_req_valid && !top->spad_wr_req_valid && !top->done_valid;
}

// Value of the +NAME=value plusarg, or dflt
inline std::string plusarg_str(const char* name, const std::string& dflt) {
  std::string key = std::string("+") + name + "=";
  const char* v = Verilated::commandArgsPlusMatch(key.c_str() + 1);
  if (v && *v) {
    std::string s(v);
    auto pos = s.find('=');
    if (pos != std::string::npos) return s.substr(pos + 1);
  }
  return dflt;
}

inline uint64_t plusarg_u64(const char* name, uint64_t dflt) {
  std::string v = plusarg_str(name, "");
  return v.empty() ? dflt : std::stoull(v);
}

// Clock, reset and completion loop of a unit behind one scratchpad and one command port.
// A unit with more ports drives, samples and drops them in the hooks.
template <class Top, int WORDS>
struct StreamBench {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Top> top;
  Spad spad;
  CmdDriver<WORDS> cmd;
  uint64_t cycle = 0;
  int logn = 12;
  int lines = 16;
  uint32_t next_tag = 1;
  int passed = 0, failed = 0;
  int reset_leaks = 0;
  std::mt19937_64 rng;

  virtual ~StreamBench() = default;
  virtual void drive_ports() {}
  virtual void sample_ports() {}
  virtual void trace() {}
  virtual bool ports_idle() { return true; }
  virtual void drop_ports() {}

  // Open the model, take N from +logn and seed the generators from +seed, which it returns
  uint64_t open(int argc, char** argv) {
    ctx.reset(new VerilatedContext);
    ctx->commandArgs(argc, argv);
    top.reset(new Top(ctx.get()));
    uint64_t seed = plusarg_u64("seed", 1);
    logn = int(plusarg_u64("logn", 12));
    lines = 1 << (logn - 8);
    rng.seed(seed);
    spad.rng.seed(seed * 3 + 1);
    cmd.rng.seed(seed * 7 + 3);
    return seed;
  }

  void check(bool ok, const std::string& what) {
    if (ok) {
      passed++;
    } else {
      failed++;
      printf("FAIL: %s\n", what.c_str());
    }
  }

  void tick() {
    top->clk = 0;
    top->eval();
    spad.drive(top.get(), cycle);
    drive_ports();
    cmd.drive(top.get());
    top->eval();
    if (top->rst_n) {
      spad.sample(top.get(), cycle);
      sample_ports();
      cmd.sample(top.get(), cycle);
    }
    trace();
    if (!top->rst_n && !(ports_quiet(top.get()) && ports_idle())) reset_leaks++;
    top->clk = 1;
    top->eval();
    cycle++;
  }

  void reset() {
    top->rst_n = 0;
    top->cmd_valid = 0;
    for (int i = 0; i < 8; i++) tick();
    top->rst_n = 1;
    tick();
  }

  // Reset in the middle of traffic, then drop everything in flight
  void reset_mid_traffic(int cycles_before) {
    for (int i = 0; i < cycles_before; i++) tick();
    bool busy = !cmd.idle();
    top->rst_n = 0;
    for (int i = 0; i < 5; i++) tick();
    spad.rsp.clear();
    drop_ports();
    cmd.queue.clear();
    cmd.expected.clear();
    cmd.taken = false;
    top->cmd_valid = 0;
    top->rst_n = 1;
    check(busy, "reset hit traffic");
    check(reset_leaks == 0, "ports quiet in reset");
    printf("reset after %d cycles of traffic\n", cycles_before);
  }

  bool run_until_idle(uint64_t limit) {
    uint64_t start = cycle;
    while (!cmd.idle() || !spad.rsp.empty()) {
      tick();
      if (cycle - start > limit) return false;
    }
    for (int i = 0; i < 4; i++) tick();
    return true;
  }
};

}  // namespace unit_env
