// AXI4-Lite master driver with protocol checks
#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "checkpoint.h"

namespace gbtb {

struct AxilMasterOut {
  bool awvalid = false;
  uint32_t awaddr = 0;
  uint32_t awprot = 0;
  bool wvalid = false;
  uint32_t wdata = 0;
  uint32_t wstrb = 0;
  bool bready = false;
  bool arvalid = false;
  uint32_t araddr = 0;
  uint32_t arprot = 0;
  bool rready = false;
};

struct AxilSlaveOut {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rdata = 0;
  uint32_t rresp = 0;
};

class AxilMaster {
 public:
  // Cycles count samples, as AxiSlave::cycle does: a write is taken once both its address and
  // its data have been accepted, and b_cycle is the first cycle of BVALID for it
  struct Result {
    bool done = false;
    uint32_t resp = 0;
    uint32_t data = 0;
    uint64_t taken_cycle = 0;
    uint64_t b_cycle = 0;
  };
  uint64_t cycle = 0;

  explicit AxilMaster(uint64_t seed) : rng_(seed) {}

  double ready_p = 0.7;
  uint32_t max_delay = 3;
  // Give every access a random nonzero AxPROT; zero otherwise
  bool random_prot = false;
  // AW and AR handshakes by AxPROT value
  uint64_t prot_handshakes[2][8] = {};

  // Queue an access; with no delay its VALID goes high in the next driven cycle
  uint64_t push_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, bool no_delay = false) {
    Op op{next_id_++, true, addr, data, strb, no_delay};
    writes_.push_back(op);
    return op.id;
  }
  uint64_t push_read(uint32_t addr, bool no_delay = false) {
    Op op{next_id_++, false, addr, 0, 0, no_delay};
    reads_.push_back(op);
    return op.id;
  }
  bool done(uint64_t id) const {
    auto it = results_.find(id);
    return it != results_.end() && it->second.done;
  }
  Result take(uint64_t id) {
    Result r = results_[id];
    results_.erase(id);
    return r;
  }
  bool idle() const { return writes_.empty() && reads_.empty(); }

  void drive(AxilMasterOut& out, bool in_reset) {
    if (in_reset) {
      writes_.clear();
      reads_.clear();
      w_started_ = r_started_ = false;
      out_ = AxilMasterOut();
      out = out_;
      return;
    }
    std::bernoulli_distribution rdy(ready_p);
    std::uniform_int_distribution<uint32_t> delay(0, max_delay);
    std::uniform_int_distribution<uint32_t> prot(1, 7);

    // Start the next write
    if (!writes_.empty() && !w_started_) {
      const Op& op = writes_.front();
      w_started_ = true;
      aw_delay_ = op.no_delay ? 0 : delay(rng_);
      w_delay_ = op.no_delay ? 0 : delay(rng_);
      aw_done_ = w_done_ = false;
      out_.awaddr = op.addr;
      out_.awprot = random_prot ? prot(rng_) : 0;
      out_.wdata = op.data;
      out_.wstrb = op.strb;
    }
    if (w_started_) {
      out_.awvalid = !aw_done_ && aw_delay_ == 0;
      out_.wvalid = !w_done_ && w_delay_ == 0;
      if (aw_delay_) aw_delay_--;
      if (w_delay_) w_delay_--;
    }

    // Start the next read
    if (!reads_.empty() && !r_started_) {
      const Op& op = reads_.front();
      r_started_ = true;
      ar_delay_ = op.no_delay ? 0 : delay(rng_);
      ar_done_ = false;
      out_.araddr = op.addr;
      out_.arprot = random_prot ? prot(rng_) : 0;
    }
    if (r_started_) {
      out_.arvalid = !ar_done_ && ar_delay_ == 0;
      if (ar_delay_) ar_delay_--;
    }
    out_.bready = rdy(rng_);
    out_.rready = rdy(rng_);
    out = out_;
  }

  void sample(const AxilSlaveOut& in, bool in_reset) {
    cycle++;
    if (in_reset) {
      if (in.awready || in.wready || in.bvalid || in.arready || in.rvalid)
        fail("control port drives READY or VALID high in reset");
      prev_b_wait_ = prev_r_wait_ = false;
      return;
    }
    if (prev_b_wait_ && (!in.bvalid || in.bresp != prev_.bresp))
      fail("B changed or dropped while waiting for BREADY");
    if (prev_r_wait_ && (!in.rvalid || in.rdata != prev_.rdata || in.rresp != prev_.rresp))
      fail("R changed or dropped while waiting for RREADY");
    prev_b_wait_ = in.bvalid && !out_.bready;
    prev_r_wait_ = in.rvalid && !out_.rready;
    prev_ = in;

    if (out_.awvalid && in.awready) {
      aw_done_ = true;
      prot_handshakes[0][out_.awprot & 7]++;
    }
    if (out_.wvalid && in.wready) w_done_ = true;
    if (w_started_ && aw_done_ && w_done_ && !results_[writes_.front().id].taken_cycle)
      results_[writes_.front().id].taken_cycle = cycle;
    if (in.bvalid && w_started_ && !results_[writes_.front().id].b_cycle)
      results_[writes_.front().id].b_cycle = cycle;
    if (out_.arvalid && in.arready) {
      ar_done_ = true;
      prot_handshakes[1][out_.arprot & 7]++;
    }
    if (in.bvalid && out_.bready) {
      if (!w_started_ || !aw_done_ || !w_done_) {
        fail("B without a complete write");
      } else {
        Result& r = results_[writes_.front().id];
        r.done = true;
        r.resp = in.bresp;
        writes_.pop_front();
        w_started_ = false;
      }
    }
    if (in.rvalid && out_.rready) {
      if (!r_started_ || !ar_done_) {
        fail("R without a read address");
      } else {
        Result& r = results_[reads_.front().id];
        r.done = true;
        r.resp = in.rresp;
        r.data = in.rdata;
        reads_.pop_front();
        r_started_ = false;
      }
    }
    if (aw_done_) out_.awvalid = false;
    if (w_done_) out_.wvalid = false;
    if (ar_done_) out_.arvalid = false;
  }

  const std::vector<std::string>& violations() const { return violations_; }
  void clear_violations() { violations_.clear(); }

  void save(CheckpointWriter& w) const {
    w.tag("axil");
    w.pod(ready_p);
    w.pod(max_delay);
    w.pod(random_prot);
    w.pod(prot_handshakes);
    w.pod(cycle);
    w.rng(rng_);
    w.pod(next_id_);
    w.pods(writes_);
    w.pods(reads_);
    w.pod(uint64_t(results_.size()));
    for (const auto& r : results_) {
      w.pod(r.first);
      w.pod(r.second);
    }
    for (bool b : {w_started_, r_started_, aw_done_, w_done_, ar_done_, prev_b_wait_, prev_r_wait_})
      w.pod(b);
    for (uint32_t d : {aw_delay_, w_delay_, ar_delay_}) w.pod(d);
    w.pod(out_);
    w.pod(prev_);
    w.strs(violations_);
  }
  void load(CheckpointReader& r) {
    r.tag("axil");
    r.pod(ready_p);
    r.pod(max_delay);
    r.pod(random_prot);
    r.pod(prot_handshakes);
    r.pod(cycle);
    r.rng(rng_);
    r.pod(next_id_);
    r.pods(writes_);
    r.pods(reads_);
    results_.clear();
    uint64_t n = r.get<uint64_t>();
    for (uint64_t i = 0; i < n; i++) {
      uint64_t id = r.get<uint64_t>();
      r.pod(results_[id]);
    }
    for (bool* b : {&w_started_, &r_started_, &aw_done_, &w_done_, &ar_done_, &prev_b_wait_,
                    &prev_r_wait_})
      r.pod(*b);
    for (uint32_t* d : {&aw_delay_, &w_delay_, &ar_delay_}) r.pod(*d);
    r.pod(out_);
    r.pod(prev_);
    r.strs(violations_);
  }

 private:
  struct Op {
    uint64_t id;
    bool write;
    uint32_t addr, data, strb;
    bool no_delay;
  };

  void fail(const std::string& m) {
    if (violations_.size() < 50) violations_.push_back("axil: " + m);
  }

  std::mt19937_64 rng_;
  uint64_t next_id_ = 1;
  std::deque<Op> writes_, reads_;
  std::map<uint64_t, Result> results_;
  bool w_started_ = false, r_started_ = false;
  bool aw_done_ = false, w_done_ = false, ar_done_ = false;
  uint32_t aw_delay_ = 0, w_delay_ = 0, ar_delay_ = 0;
  AxilMasterOut out_;
  AxilSlaveOut prev_;
  bool prev_b_wait_ = false, prev_r_wait_ = false;
  std::vector<std::string> violations_;
};

}  // namespace gbtb
