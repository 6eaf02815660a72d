// Scratchpad unit test
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <vector>

#include "Vtb_spad.h"
#include "verilated.h"

#ifndef TB_ROWS
#define TB_ROWS 4864
#endif

namespace {

constexpr int kRequesters = 13;
constexpr int kGroups = 12;
constexpr int kLineWords = 288;
constexpr int kReadLatency = 4;
constexpr int kAgeLimit = 16;
constexpr int kRows = TB_ROWS;
constexpr int kSlots = kGroups * kRows;
// Stated grant bound: the age limit, then every other requester once
constexpr int kGrantBound = kAgeLimit + kRequesters - 2;

using Line = std::array<uint32_t, kLineWords>;

struct Request {
  bool valid = false;
  bool write = false;
  uint32_t slot = 0;
  Line data{};
  uint64_t start = 0;
};

struct PendingRead {
  uint64_t due;
  bool known;
  uint32_t slot;
  Line data;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : context_(context), top_(new Vtb_spad(context)), rng_(20261220) {
    memory_.resize(kSlots);
    known_.assign(kSlots, false);
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  std::mt19937_64& rng() { return rng_; }
  Request& request(int r) { return requests_[r]; }
  uint64_t cycle() const { return cycle_; }
  uint64_t errors() const { return errors_; }
  uint64_t max_wait() const { return max_wait_; }
  uint64_t grants() const { return grants_; }
  uint64_t checked_reads() const { return checked_reads_; }
  void reset_stats() {
    max_wait_ = 0;
    grants_ = 0;
    checked_reads_ = 0;
  }

  Line random_line() {
    Line line;
    for (auto& word : line) word = static_cast<uint32_t>(rng_());
    return line;
  }

  void issue(int r, bool write, uint32_t slot) {
    Request& req = requests_[r];
    req.valid = true;
    req.write = write;
    req.slot = slot;
    if (write) req.data = random_line();
    req.start = cycle_;
  }

  // Hold reset for some cycles, dropping every request and response
  void reset(int cycles) {
    for (auto& req : requests_) req.valid = false;
    top_->rst_n = 0;
    for (int i = 0; i < cycles; i++) {
      for (int r = 0; r < kRequesters; r++) {
        // Requests offered during reset must not be taken
        if (rng_() % 2) issue(r, rng_() % 2, rng_() % kSlots);
      }
      drive();
      top_->clk = 0;
      top_->eval();
      if (top_->req_ready != 0 || top_->rsp_valid != 0) {
        error("port active during reset");
      }
      edge();
    }
    top_->rst_n = 1;
    for (auto& req : requests_) req.valid = false;
    for (auto& queue : pending_) queue.clear();
    // RAM contents are undefined after reset
    std::fill(known_.begin(), known_.end(), false);
  }

  // One clock cycle; policy offers new requests for the next cycle
  void step(const std::function<void(int)>& policy) {
    drive();
    top_->clk = 0;
    top_->eval();
    collect();
    edge();
    for (int r = 0; r < kRequesters; r++) {
      if (!requests_[r].valid) policy(r);
    }
  }

  bool drained() const {
    for (const auto& queue : pending_) {
      if (!queue.empty()) return false;
    }
    for (const auto& req : requests_) {
      if (req.valid) return false;
    }
    return true;
  }

  void error(const char* what) {
    if (errors_ < 20) std::printf("  ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what);
    errors_++;
  }

  Vtb_spad* top() { return top_.get(); }

 private:
  void drive() {
    uint32_t valid = 0;
    uint32_t write = 0;
    for (int r = 0; r < kRequesters; r++) {
      const Request& req = requests_[r];
      if (req.valid) valid |= 1u << r;
      if (req.write) write |= 1u << r;
      int bit = r * 16;
      uint32_t& word = top_->req_slot[bit / 32];
      word = (word & ~(0xFFFFu << (bit % 32))) | ((req.slot & 0xFFFFu) << (bit % 32));
      for (int i = 0; i < kLineWords; i++) top_->req_wdata[r * kLineWords + i] = req.data[i];
    }
    top_->req_valid = valid;
    top_->req_write = write;
  }

  void edge() {
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;
    // Count checker failures as test errors and keep running
    if (context_->gotError()) {
      error("checker assertion failed");
      context_->gotError(false);
    }
  }

  void collect() {
    uint32_t ready = top_->req_ready;
    uint32_t rsp_valid = top_->rsp_valid;
    for (int r = 0; r < kRequesters; r++) {
      Request& req = requests_[r];
      if (ready & (1u << r)) {
        if (!req.valid) {
          error("ready without a request");
          continue;
        }
        uint64_t wait = cycle_ - req.start;
        if (wait > max_wait_) max_wait_ = wait;
        if (wait > static_cast<uint64_t>(kGrantBound)) {
          char text[96];
          std::snprintf(text, sizeof text, "requester %d waited %llu cycles", r, (unsigned long long)wait);
          error(text);
        }
        grants_++;
        if (req.write) {
          memory_[req.slot] = req.data;
          known_[req.slot] = true;
        } else {
          pending_[r].push_back({cycle_ + kReadLatency, known_[req.slot], req.slot, memory_[req.slot]});
        }
        req.valid = false;
      }
      std::deque<PendingRead>& queue = pending_[r];
      bool expected = !queue.empty() && queue.front().due == cycle_;
      bool seen = rsp_valid & (1u << r);
      if (seen && !expected) {
        error("response without a read");
      } else if (expected && !seen) {
        error("read response missing");
        queue.pop_front();
      } else if (seen) {
        const PendingRead& read = queue.front();
        if (read.known) {
          checked_reads_++;
          for (int i = 0; i < kLineWords; i++) {
            if (top_->rsp_data[r * kLineWords + i] != read.data[i]) {
              char text[96];
              std::snprintf(text, sizeof text, "requester %d slot %u word %d mismatch", r, read.slot, i);
              error(text);
              break;
            }
          }
        }
        queue.pop_front();
      }
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_spad> top_;
  std::mt19937_64 rng_;
  std::array<Request, kRequesters> requests_{};
  std::array<std::deque<PendingRead>, kRequesters> pending_{};
  std::vector<Line> memory_;
  std::vector<bool> known_;
  uint64_t cycle_ = 0;
  uint64_t errors_ = 0;
  uint64_t max_wait_ = 0;
  uint64_t grants_ = 0;
  uint64_t checked_reads_ = 0;
};

int passed = 0;
int failed = 0;

void verdict(const char* name, bool ok) {
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", name);
  std::fflush(stdout);
  (ok ? passed : failed)++;
}

// Pick a slot from the pool, which covers the first and last rows
uint32_t pool_slot(Bench& bench, const std::vector<uint32_t>& pool) { return pool[bench.rng()() % pool.size()]; }

void run_traffic(Bench& bench, const char* name, int cycles, double rate, const std::vector<uint32_t>& pool) {
  uint64_t errors_before = bench.errors();
  bench.reset_stats();
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  auto policy = [&](int r) {
    if (coin(bench.rng()) < rate) bench.issue(r, bench.rng()() % 2, pool_slot(bench, pool));
  };
  for (int i = 0; i < cycles; i++) {
    bench.step(policy);
    if ((i + 1) % 10000 == 0) {
      std::printf("  %s: %d cycles, %llu grants, worst wait %llu\n", name, i + 1,
                  (unsigned long long)bench.grants(), (unsigned long long)bench.max_wait());
      std::fflush(stdout);
    }
  }
  for (int i = 0; i < 200 && !bench.drained(); i++) bench.step([](int) {});
  if (!bench.drained()) bench.error("traffic did not drain");
  std::printf("  %s: %llu grants, %llu reads checked, worst wait %llu of bound %d\n", name,
              (unsigned long long)bench.grants(), (unsigned long long)bench.checked_reads(),
              (unsigned long long)bench.max_wait(), kGrantBound);
  verdict(name, bench.errors() == errors_before);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench bench(context.get());
  std::mt19937_64& rng = bench.rng();
  std::printf("scratchpad test, %d rows, %d slots, grant bound %d\n", kRows, kSlots, kGrantBound);

  // Slot to group and row, every slot
  {
    uint64_t errors_before = bench.errors();
    for (uint32_t slot = 0; slot < static_cast<uint32_t>(kSlots); slot++) {
      bench.top()->map_slot = slot;
      bench.top()->eval();
      uint32_t code = (slot % 3) * 4 + slot % 4;
      if (bench.top()->map_select != 1u << (slot % kGroups) || bench.top()->map_group != code ||
          bench.top()->map_row != slot / kGroups) {
        char text[128];
        std::snprintf(text, sizeof text, "slot %u decoded to group select 0x%03x code %u row %u", slot,
                      bench.top()->map_select, bench.top()->map_group, bench.top()->map_row);
        bench.error(text);
      }
    }
    std::printf("  decoded %d slots\n", kSlots);
    verdict("slot_decode", bench.errors() == errors_before);
  }

  bench.reset(4);

  // Pools: random slots plus the first and last rows of every group
  std::vector<uint32_t> wide_pool;
  for (int i = 0; i < 232; i++) wide_pool.push_back(rng() % kSlots);
  for (int g = 0; g < kGroups; g++) {
    wide_pool.push_back(g);
    wide_pool.push_back(kSlots - kGroups + g);
  }
  std::vector<uint32_t> hot_pool;
  for (int i = 0; i < 24; i++) hot_pool.push_back(5 + kGroups * (rng() % kRows));
  for (int i = 0; i < 8; i++) hot_pool.push_back(rng() % kSlots);

  run_traffic(bench, "random_traffic", 60000, 0.5, wide_pool);
  run_traffic(bench, "hot_group", 60000, 0.9, hot_pool);

  // Worst case: requester 0 takes every grant while the others age
  {
    uint64_t errors_before = bench.errors();
    bench.reset_stats();
    for (int i = 0; i < 40; i++) bench.step([](int) {});
    const uint32_t group = 7;
    auto hot = [&]() { return group + kGroups * static_cast<uint32_t>(rng() % kRows); };
    for (int r = 0; r < kRequesters; r++) bench.issue(r, rng() % 2, hot());
    for (int i = 0; i < 60; i++) {
      bench.step([&](int r) {
        if (r == 0 && i < 20) bench.issue(0, true, hot());
      });
    }
    for (int i = 0; i < 50 && !bench.drained(); i++) bench.step([](int) {});
    std::printf("  worst_case: worst wait %llu, stated bound %d\n", (unsigned long long)bench.max_wait(),
                kGrantBound);
    if (bench.max_wait() != static_cast<uint64_t>(kGrantBound)) bench.error("worst case does not reach the bound");
    verdict("worst_case", bench.errors() == errors_before);
  }

  // Reset in mid-traffic, then requests in the first cycle after reset
  {
    uint64_t errors_before = bench.errors();
    std::uniform_real_distribution<double> coin(0.0, 1.0);
    for (int round = 0; round < 6; round++) {
      int length = 200 + static_cast<int>(rng() % 800);
      for (int i = 0; i < length; i++) {
        bench.step([&](int r) {
          if (coin(rng) < 0.7) bench.issue(r, rng() % 2, pool_slot(bench, hot_pool));
        });
      }
      bench.reset(1 + static_cast<int>(rng() % 5));
      for (int r = 0; r < kRequesters; r++) bench.issue(r, r % 2 == 0, pool_slot(bench, wide_pool));
      uint32_t first_ready = 0;
      bench.step([](int) {});
      for (int r = 0; r < kRequesters; r++) {
        if (!bench.request(r).valid) first_ready |= 1u << r;
      }
      if (first_ready == 0) bench.error("nothing granted in the first cycle after reset");
    }
    for (int i = 0; i < 2000; i++) {
      bench.step([&](int r) {
        if (coin(rng) < 0.6) bench.issue(r, rng() % 2, pool_slot(bench, wide_pool));
      });
    }
    for (int i = 0; i < 200 && !bench.drained(); i++) bench.step([](int) {});
    std::printf("  reset_traffic: 6 resets, %llu reads checked after them\n",
                (unsigned long long)bench.checked_reads());
    verdict("reset_traffic", bench.errors() == errors_before);
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
