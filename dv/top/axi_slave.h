// AXI4 slave memory model with protocol checks
#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "checkpoint.h"
#include "sparse_mem.h"

namespace gbtb {

// What the master drives
struct AxiMasterOut {
  bool arvalid = false;
  uint32_t arid = 0;
  uint64_t araddr = 0;
  uint32_t arlen = 0, arsize = 0, arburst = 0, arcache = 0, arprot = 0;
  bool rready = false;
  bool awvalid = false;
  uint32_t awid = 0;
  uint64_t awaddr = 0;
  uint32_t awlen = 0, awsize = 0, awburst = 0, awcache = 0, awprot = 0;
  bool wvalid = false;
  uint8_t wdata[64] = {};
  uint64_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
};

// What the slave drives
struct AxiSlaveOut {
  bool arready = false;
  bool rvalid = false;
  uint32_t rid = 0;
  uint8_t rdata[64] = {};
  uint32_t rresp = 0;
  bool rlast = false;
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bid = 0;
  uint32_t bresp = 0;
};

struct AxiSlaveConfig {
  uint32_t lat_min = 1;
  uint32_t lat_max = 300;
  double arready_p = 0.8;
  double awready_p = 0.8;
  double wready_p = 0.8;
  double rgap_p = 0.1;
  double bgap_p = 0.1;
  bool interleave = true;
  uint32_t max_outstanding = 32;
  // Expected constant attributes of every request
  uint32_t cache = 0x3;
  uint32_t prot = 0x0;
  // Bits forced to one in the random data of read beats with an error response
  uint8_t error_data_ones[64] = {};
};

struct ErrRange {
  uint64_t lo, hi;  // [lo, hi)
  uint32_t resp;
  bool reads, writes;
  int remaining;  // bursts still to hit, negative for no limit
};

// One event of a traced port: a request presented or accepted, a read beat, in sample cycles
enum AxiEventKind : uint8_t { EV_AR_VALID, EV_AR_HS, EV_R_BEAT, EV_AW_VALID, EV_AW_HS };
struct AxiEvent {
  uint64_t cycle;
  uint64_t addr;  // start address of the burst
  uint32_t len;   // AxLEN of a request, beat index of a read beat
  AxiEventKind kind;
  bool last;      // RLAST of a read beat
};

struct WatchRange {
  uint64_t lo, hi;
  uint64_t beats = 0;
  uint64_t last_cycle = 0;
  uint64_t first_cycle = 0;
};

class AxiSlave {
 public:
  AxiSlave(const std::string& name, SparseMem& mem, bool has_write, uint64_t seed);

  AxiSlaveConfig cfg;

  // Drive this cycle's outputs from the state left by the last clock edge
  void drive(AxiSlaveOut& out, bool in_reset);
  // Sample the handshakes of this cycle and advance to the next edge
  void sample(const AxiMasterOut& in, bool in_reset);

  void add_error(const ErrRange& r) { errors_.push_back(r); }
  void clear_errors() { errors_.clear(); }
  size_t add_watch(uint64_t lo, uint64_t hi) {
    watches_.push_back({lo, hi, 0, 0});
    return watches_.size() - 1;
  }
  const WatchRange& watch(size_t i) const { return watches_[i]; }
  void clear_watches() { watches_.clear(); }

  // Read beats delivered inside [lo, hi), for tests that act at a point of a transfer
  std::vector<WatchRange> read_watches;
  size_t add_read_watch(uint64_t lo, uint64_t hi) {
    read_watches.push_back({lo, hi, 0, 0});
    return read_watches.size() - 1;
  }

  // Read bursts requested inside [lo, hi), counted at the AR handshake
  std::vector<WatchRange> request_watches;
  size_t add_request_watch(uint64_t lo, uint64_t hi) {
    request_watches.push_back({lo, hi, 0, 0});
    return request_watches.size() - 1;
  }

  // Every AR and AW presented and accepted and every R beat, while tracing is set
  bool tracing = false;
  std::vector<AxiEvent> trace;

  const std::vector<std::string>& violations() const { return violations_; }
  void clear_violations() { violations_.clear(); }
  bool idle() const { return reads_.empty() && writes_.empty() && bq_.empty() && wq_.empty(); }

  // Every field but the name, the memory and the port kind, which the constructor sets
  void save(CheckpointWriter& w) const;
  void load(CheckpointReader& r);

  // Statistics since construction
  uint64_t read_beats = 0, write_beats = 0, read_bursts = 0, write_bursts = 0;
  uint64_t error_bursts = 0;
  // Backpressure: cycles with VALID waiting for READY, and ready read beats or write
  // responses held back by a gap
  uint64_t ar_stalls = 0, aw_stalls = 0, w_stalls = 0, r_gaps = 0, b_gaps = 0;
  // Read beats returned with an error response, and the cycle of the first since the test
  // last set it to zero
  uint64_t error_beats = 0, first_error_cycle = 0;
  uint32_t max_reads_outstanding = 0, max_writes_outstanding = 0;
  uint64_t cycle = 0;

 private:
  struct Burst {
    uint32_t id;
    uint64_t addr;
    uint32_t len;
    uint64_t ready_at;
    uint32_t beat = 0;
    uint32_t resp = 0;
  };
  struct WBeat {
    uint8_t data[64];
    uint64_t strb;
    bool last;
  };

  uint32_t latency();
  uint32_t error_resp(uint64_t addr, uint32_t bytes, bool write);
  void check_request(const char* ch, uint32_t id, uint64_t addr, uint32_t len, uint32_t size,
                     uint32_t burst, uint32_t cache, uint32_t prot);
  void fail(const std::string& msg);
  void reset_state();
  void apply_write_beats();

  std::string name_;
  SparseMem& mem_;
  bool has_write_;
  std::mt19937_64 rng_;

  std::vector<Burst> reads_;   // accepted, in request order
  std::vector<Burst> writes_;  // addressed, awaiting data, in request order
  std::deque<WBeat> wq_;       // data beats not yet matched to an address
  std::vector<Burst> bq_;      // complete, awaiting response
  int r_cur_ = -1;             // burst being returned when not interleaving
  uint32_t writes_open_ = 0;   // AW accepted and B not yet delivered

  AxiSlaveOut out_;
  AxiMasterOut prev_in_;
  bool prev_ar_wait_ = false, prev_aw_wait_ = false, prev_w_wait_ = false;

  std::vector<ErrRange> errors_;
  std::vector<WatchRange> watches_;
  std::vector<std::string> violations_;
};

}  // namespace gbtb
