// Top-level test environment
#pragma once

#include <chrono>
#include <cstdint>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vgb_top.h"
#include "axi_slave.h"
#include "axil_master.h"
#include "checkpoint.h"
#include "gb_model.h"
#include "gb_regs.h"
#include "sparse_mem.h"
#include "verilated.h"

namespace gbtb {

// Lost slots by cause as the gb_perf_chk checker reports them: channel 0 is the ciphertext
// write channel, 1 and 2 the read channels of key ports 0 and 1, and 3 the idle cycles of the
// butterflies by what the older job's next transform waits for
using SlotCounts = std::map<std::string, uint64_t>;
extern SlotCounts slots_lost[4];

struct Timeout : std::runtime_error {
  explicit Timeout(const std::string& m) : std::runtime_error(m) {}
};

// A run stopped on request after writing its checkpoint
struct Stopped : std::runtime_error {
  explicit Stopped(const std::string& m) : std::runtime_error(m) {}
};

// One record as read from the status ring
struct SeenRecord {
  gbm::Record rec;
  uint32_t phase = 0;
  uint64_t start = 0, end = 0;
  uint32_t ring_index = 0;
  uint64_t cycle = 0;
};

// What the scoreboard expects of one descriptor
struct Expected {
  gbm::Record rec;
  gbm::Desc desc;
  std::vector<std::pair<uint64_t, uint64_t>> out_ranges;  // compared when the record arrives
  std::vector<size_t> watches;                            // must see no write beat
  bool seen = false;
  bool check_fields = true;  // false: the test checks the record itself
};

class Env {
 public:
  Env(int argc, char** argv, bool ksr, int spad_rows, uint64_t seed);
  ~Env();

  // Clock and reset
  void step(uint64_t n = 1);
  void reset_assert(uint64_t cycles = 16);
  void reset_release();
  void reset(uint64_t cycles = 16) {
    reset_assert(cycles);
    reset_release();
  }
  void set_deadline(uint64_t cycles_from_now) { deadline_ = cycle + cycles_from_now; }

  // Control port
  uint32_t csr_read(uint32_t addr, uint32_t* resp = nullptr);
  uint32_t csr_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);

  // Host memory: the design's memory and the model's are kept equal outside job outputs
  uint64_t alloc(uint64_t bytes);
  void sync_to_design(uint64_t addr, uint64_t len);
  void host_write(uint64_t addr, const std::vector<uint8_t>& bytes);
  bool compare_range(uint64_t addr, uint64_t len, std::string* why);

  // Rings
  void setup_status_ring(uint32_t size_log2);
  void setup_queue(int q, uint32_t size_log2);
  void queue_ctrl(int q, uint32_t bits) { csr_write(GB_REG_Q(q, GB_Q_CTRL), bits); }
  // Run the model on a descriptor, then place it in the ring without ringing the doorbell
  uint32_t enqueue(int q, const gbm::Desc& d, const gbm::ErrorOracle& oracle);
  uint32_t enqueue(int q, const gbm::Desc& d) { return enqueue(q, d, emap); }
  // Place a descriptor whose outcome depends on a race the test resolves itself
  uint32_t enqueue_unchecked(int q, const gbm::Desc& d);
  void doorbell(int q) { csr_write(GB_REG_Q(q, GB_Q_PROD), prod_[q]); }
  uint32_t submit(int q, const gbm::Desc& d) {
    uint32_t i = enqueue(q, d);
    doorbell(q);
    return i;
  }
  // Step until n more records have arrived, or the deadline
  void wait_records(size_t total);
  // The same, writing checkpoints while it waits when the run asks for them. Once it is
  // called, the model keeps only the outputs still to be compared, so the test must not
  // enqueue jobs after it
  void wait_records_resumable(size_t total);

  // Checkpoints: the design through VerilatedSave and the harness in its own file, in
  // DIR/latest with the one before in DIR/previous
  void checkpoint_setup(const std::string& dir, double minutes);
  // Also write one at each of these cycles, and stop after the one at stop_cycle (multiples of
  // 1,000), so two runs can be compared at the same cycle
  std::vector<uint64_t> checkpoint_cycles;
  uint64_t stop_cycle = 0;
  void save_checkpoint();
  // Restore DIR/latest and return the name of the test it belongs to
  std::string restore_checkpoint(const std::string& dir);
  std::string test_name;
  bool resumed = false;
  // Test progress that a resumed test reads back, by name
  std::map<std::string, uint64_t> marks;
  Expected& expected(int q, uint32_t index) { return expected_[{q, index}]; }
  // Drop what was expected of jobs that a reset ended
  void forget_jobs() {
    expected_.clear();
    last_index_.clear();
    records.clear();
  }

  // Address of descriptor index in queue q's ring
  uint64_t desc_addr(int q, uint32_t index) const {
    return q_base_[q] + uint64_t(index & ((1u << q_size_[q]) - 1)) * 64;
  }
  // Address of status record index in the status ring
  uint64_t status_addr(uint32_t index) const {
    return s_base_ + uint64_t(index & ((1u << s_size_) - 1)) * 64;
  }
  // Expect one more record for a descriptor that the block fetches again (after DESC_ERROR)
  void expect_again(int q, uint32_t index);

  // Parameter images and keys
  uint64_t place_image(const std::vector<uint8_t>& bytes);
  gbm::Desc load_desc(int slot, uint64_t image_addr, uint32_t tag);

  // Checks
  void fail(const std::string& m);
  bool ok() const { return failures_.empty(); }
  const std::vector<std::string>& failures() const { return failures_; }
  void collect_violations();
  void begin_test();

  VerilatedContext ctx;
  std::unique_ptr<Vgb_top> top;
  SparseMem mem;
  gbm::Memory model_mem;
  gbm::Engine engine;
  gbm::ErrorMap emap;
  AxiSlave ct, key0, key1;
  AxilMaster lite;
  std::vector<SeenRecord> records;
  bool auto_consume = true;
  bool in_reset = true;
  uint64_t cycle = 0;
  uint64_t cycle_base = 0;  // harness cycle in which CYCLE read zero
  bool ksr;
  int spad_rows;
  uint64_t seed;

 private:
  uint32_t place_desc(int q, const gbm::Desc& d, uint8_t* bytes);
  void poll_status_ring();
  void check_record(const SeenRecord& s);
  void drive_pins();
  void sample_pins();
  void checkpoint_poll();
  void keep_expected_outputs_only();
  void save_harness(CheckpointWriter& w) const;
  void load_harness(CheckpointReader& r);

  uint64_t deadline_ = 0;
  std::chrono::steady_clock::time_point beat_time_ = std::chrono::steady_clock::now();
  uint64_t heap_ = 0x100000000ull;
  uint64_t q_base_[4] = {};
  uint32_t q_size_[4] = {};
  uint32_t prod_[4] = {};
  uint64_t s_base_ = 0;
  uint32_t s_size_ = 0;
  uint32_t s_next_ = 0;
  uint32_t s_cons_written_ = 0;
  uint64_t s_cons_op_ = 0;
  std::map<std::pair<int, uint32_t>, Expected> expected_;
  std::map<int, uint32_t> last_index_;
  std::vector<std::string> failures_;

  std::string checkpoint_dir_;
  double checkpoint_minutes_ = 0;
  bool checkpoint_armed_ = false;
  std::chrono::steady_clock::time_point checkpoint_time_;
};

}  // namespace gbtb
