// Shared helpers of the top-level tests
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "top_env.h"
#include "top_tests.h"

namespace gbtb {

// Cycle budget of one quick test
constexpr uint64_t kQuickBudget = 400000;

struct KeyDef {
  int dnum, lmax;
};

struct Counters {
  uint64_t cycle = 0, ntt_busy = 0, idle = 0;
};

// Memory timing of a test, restored when it ends
class MemoryTiming {
 public:
  explicit MemoryTiming(Env& env) : env_(env) {
    for (int i = 0; i < 3; i++) saved_[i] = port(i).cfg;
  }
  ~MemoryTiming() {
    for (int i = 0; i < 3; i++) port(i).cfg = saved_[i];
  }
  AxiSlave& port(int i) { return i == 0 ? env_.ct : i == 1 ? env_.key0 : env_.key1; }

  // Fixed latency with the default random backpressure
  void fixed_latency(uint32_t cycles) {
    for (int i = 0; i < 3; i++) port(i).cfg.lat_min = port(i).cfg.lat_max = cycles;
  }
  // Fixed latency, every ready high and bursts returned in order, so runs repeat exactly
  void repeatable(uint32_t cycles) {
    fixed_latency(cycles);
    for (int i = 0; i < 3; i++) {
      AxiSlaveConfig& c = port(i).cfg;
      c.arready_p = c.awready_p = c.wready_p = 1.0;
      c.rgap_p = c.bgap_p = 0.0;
      c.interleave = false;
    }
  }

 private:
  Env& env_;
  AxiSlaveConfig saved_[3];
};

// Traffic and backpressure counts of one AXI port
struct PortCounts {
  uint64_t read_bursts = 0, read_beats = 0, write_bursts = 0, write_beats = 0;
  uint64_t ar_stalls = 0, aw_stalls = 0, w_stalls = 0, r_gaps = 0, b_gaps = 0;
};
using PortSnapshot = std::array<PortCounts, 3>;

// Counts of the ciphertext, key 0 and key 1 ports
PortSnapshot port_counts(Env& env);

// Print the backpressure since `before` and fail unless every channel of every port saw some
bool check_backpressure(Env& env, const PortSnapshot& before);

// Queue state field of Q_STATUS, and the two reference counts of a slot
uint32_t queue_state(Env& env, int q);
uint32_t slot_refs(Env& env, int s);

// Step until the predicate holds, checking it every `every` cycles
template <typename F>
bool step_until(Env& env, F pred, uint64_t limit, uint64_t every = 1) {
  uint64_t start = env.cycle;
  while (!pred()) {
    if (env.cycle - start > limit) return false;
    env.step(every);
  }
  return true;
}

// Step until the key ports have delivered `beats` beats inside [lo, hi)
bool wait_key_beats(Env& env, uint64_t lo, uint64_t hi, uint64_t beats, uint64_t limit = 400000);

void expect(Env& env, bool cond, const std::string& what);
void expect_eq(Env& env, uint64_t got, uint64_t want, const std::string& what);

// Mark a descriptor's expected record ABORTED, destination undefined
void expect_aborted(Env& env, int q, uint32_t index);
void progress(const char* fmt, uint64_t a = 0, uint64_t b = 0, uint64_t c = 0);

// Hexadecimal text of a value, for failure messages
std::string hex(uint64_t v);

// Let a bound checker's failure end only this test: the run goes on and the test fails
class CheckerErrors {
 public:
  explicit CheckerErrors(Env& env)
      : env_(env), count_(env.ctx.errorCount()), limit_(env.ctx.errorLimit()) {
    env.ctx.errorLimit(count_ + 1000000);
  }
  ~CheckerErrors() {
    if (env_.ctx.errorCount() != count_)
      env_.fail(std::to_string(env_.ctx.errorCount() - count_) +
                " bound checker assertion failures, printed above");
    env_.ctx.errorLimit(limit_);
  }

 private:
  Env& env_;
  int count_, limit_;
};

// Primes just under 2^36, shared by every image of a run
const std::vector<uint64_t>& primes(int logn);

// Image with nq Q primes and np P primes taken in order from index first_prime of
// primes(logn), and the key sets given, keys stored in both memories
gbm::Image make_image(Env& env, int logn, int nq, int np, const std::vector<KeyDef>& keys,
                      uint64_t seed_base, bool store_keys = true, int first_prime = 0);

// Use case 1's key sets, one per (dnum, alpha) with l_max = min(dnum*alpha - 1, L), in slots of
// up to 16 key sets whose images the test builds
struct Uc1Slot {
  std::vector<KeyDef> keys;
  gbm::Image img;
};
struct Uc1Keys {
  std::vector<Uc1Slot> slots;
  std::map<std::pair<int, int>, std::pair<int, int>> where;  // (dnum, alpha) -> (slot, key set)
};
Uc1Keys uc1_keys(int nq, int np, const std::vector<int>& dnums);

// Random NTT-form polynomial of `limbs` limbs under the image's Q primes
uint64_t make_poly(Env& env, const gbm::Image& img, int limbs, std::mt19937_64& rng);

// Polynomial of `limbs` limbs whose coefficients are below every prime in `bound`
uint64_t make_poly_below(Env& env, int logn, int limbs, uint64_t bound, std::mt19937_64& rng);

// Destination of 2*(l+1) limbs, filled with a known pattern in both memories
uint64_t make_dest(Env& env, const gbm::Image& img, int l);

gbm::Desc ks_desc(Env& env, const gbm::Image& img, int slot, int keyset, int l, bool rescale,
                  bool add_c1, uint32_t tag, std::mt19937_64& rng);

// Galois elements of up to eight rotations: 5^(2^r) mod 2N, then 2N-1
std::vector<uint32_t> galois_elements(int logn, int count);

struct RotSet {
  int dnum, lmax;
  uint32_t galois;
};

// Image whose first key sets are rotation keys, each with the target sigma_k(s); key sets in
// `extra` follow without stored keys
gbm::Image rot_image(Env& env, int logn, int nq, int np, const std::vector<RotSet>& sets,
                     uint64_t seed, const std::vector<KeyDef>& extra = {});

// The same with one dnum and l_max for every rotation key set
gbm::Image rot_image(Env& env, int logn, int nq, int np, int dnum, int lmax,
                     const std::vector<uint32_t>& galois, uint64_t seed,
                     const std::vector<KeyDef>& extra = {});

// Distance between successive rotation outputs
uint64_t rot_stride(const gbm::Image& img, int l);

// ROT descriptor whose destination of R outputs is filled with kRotDestFill in both memories
constexpr uint8_t kRotDestFill = 0x5A;
gbm::Desc rot_desc(Env& env, const gbm::Image& img, int slot, int keyset, int rots, int l,
                   bool rescale, uint32_t tag, std::mt19937_64& rng);

// Descriptor that a launch check rejects, and the status the register map gives it
struct LaunchCase {
  const char* name;
  gbm::Desc d;
  uint8_t status;
};

// Enqueue the cases on queue 0 with host tags from first_tag, ring once and check every
// record's status. With check_model, the model's status is checked as each case is enqueued
void run_launch_cases(Env& env, const std::vector<LaunchCase>& cases, uint32_t first_tag,
                      bool check_model);

// Footprint in limbs by the launch-check formulas
int64_t spec_footprint(bool rot, int l, int dnum, int k);

// Print a shape's footprint against the scratchpad and fail unless it is `want` limbs
void expect_footprint(Env& env, bool rot, int logn, int l, int dnum, int k, int64_t want);

// Reset, both ring kinds, every queue running
void standard_setup(Env& env, uint32_t status_log2 = 6, uint32_t queue_log2 = 4);

// Deadline and standard setup of a test, and its generator seeded from the run seed plus `seed`
std::mt19937_64 start_test(Env& env, uint64_t deadline, uint64_t seed, uint32_t status_log2 = 6,
                           uint32_t queue_log2 = 4);

// Load an image and wait for its record
void load(Env& env, int q, int slot, const gbm::Image& img, uint32_t tag);

// Read a 64-bit counter as the register map asks: HI, LO, HI again until the HIs agree
uint64_t read_counter(Env& env, uint32_t lo_addr, uint32_t hi_addr);
Counters read_counters(Env& env);

// Value of the +NAME=value plusarg, or def
uint64_t plusarg_u64(Env& env, const char* name, uint64_t def);

// Test lists of the other test files, appended to all_tests()
const std::vector<TestDef>& rot_tests();
const std::vector<TestDef>& uc_tests();
const std::vector<TestDef>& cov_tests();
const std::vector<TestDef>& review_tests();
const std::vector<TestDef>& probe_tests();

}  // namespace gbtb
