// AXI4 slave memory model with protocol checks
#include "axi_slave.h"

#include <cstdio>
#include <cstring>
#include <algorithm>

namespace gbtb {

AxiSlave::AxiSlave(const std::string& name, SparseMem& mem, bool has_write, uint64_t seed)
    : name_(name), mem_(mem), has_write_(has_write), rng_(seed) {}

uint32_t AxiSlave::latency() {
  std::uniform_int_distribution<uint32_t> d(cfg.lat_min, cfg.lat_max);
  return d(rng_);
}

void AxiSlave::fail(const std::string& msg) {
  char buf[64];
  std::snprintf(buf, sizeof buf, "%s cycle %llu: ", name_.c_str(), (unsigned long long)cycle);
  if (violations_.size() < 50) violations_.push_back(buf + msg);
}

uint32_t AxiSlave::error_resp(uint64_t addr, uint32_t bytes, bool write) {
  for (auto& e : errors_) {
    if (e.remaining == 0) continue;
    if (write ? !e.writes : !e.reads) continue;
    if (addr < e.hi && addr + bytes > e.lo) {
      if (e.remaining > 0) e.remaining--;
      error_bursts++;
      return e.resp;
    }
  }
  return 0;
}

void AxiSlave::check_request(const char* ch, uint32_t id, uint64_t addr, uint32_t len,
                             uint32_t size, uint32_t burst, uint32_t cache, uint32_t prot) {
  char buf[200];
  if (len > 15) {
    std::snprintf(buf, sizeof buf, "%s id %u addr %#llx: len %u above 15", ch, id,
                  (unsigned long long)addr, len);
    fail(buf);
  }
  if (size != 6) {
    std::snprintf(buf, sizeof buf, "%s addr %#llx: size %u, expected 6", ch,
                  (unsigned long long)addr, size);
    fail(buf);
  }
  if (burst != 1) {
    std::snprintf(buf, sizeof buf, "%s addr %#llx: burst type %u, expected INCR", ch,
                  (unsigned long long)addr, burst);
    fail(buf);
  }
  if (addr % 64) {
    std::snprintf(buf, sizeof buf, "%s addr %#llx: not 64-byte aligned", ch,
                  (unsigned long long)addr);
    fail(buf);
  }
  if ((addr % 4096) + uint64_t(len + 1) * 64 > 4096) {
    std::snprintf(buf, sizeof buf, "%s addr %#llx len %u: crosses 4 KiB", ch,
                  (unsigned long long)addr, len);
    fail(buf);
  }
  if (cache != cfg.cache || prot != cfg.prot) {
    std::snprintf(buf, sizeof buf, "%s addr %#llx: cache %u prot %u, expected %u and %u", ch,
                  (unsigned long long)addr, cache, prot, cfg.cache, cfg.prot);
    fail(buf);
  }
}

void AxiSlave::reset_state() {
  reads_.clear();
  writes_.clear();
  wq_.clear();
  bq_.clear();
  r_cur_ = -1;
  writes_open_ = 0;
  out_ = AxiSlaveOut();
  prev_ar_wait_ = prev_aw_wait_ = prev_w_wait_ = false;
}

void AxiSlave::drive(AxiSlaveOut& out, bool in_reset) {
  if (in_reset) {
    reset_state();
    out = out_;
    return;
  }
  std::bernoulli_distribution ar(cfg.arready_p), aw(cfg.awready_p), w(cfg.wready_p),
      rgap(cfg.rgap_p), bgap(cfg.bgap_p);
  uint32_t cap = 2 * cfg.max_outstanding;
  out_.arready = ar(rng_) && reads_.size() < cap;
  out_.awready = has_write_ && aw(rng_) && writes_open_ < cap;
  out_.wready = has_write_ && w(rng_) && wq_.size() < 16 * cap;

  // Choose a read beat unless one is held
  if (!out_.rvalid) {
    int pick = -1;
    if (!cfg.interleave && r_cur_ >= 0) {
      pick = r_cur_;
    } else {
      std::vector<int> ok;
      for (size_t i = 0; i < reads_.size(); i++) {
        if (reads_[i].ready_at > cycle) continue;
        bool older_same_id = false;
        for (size_t j = 0; j < i; j++) older_same_id |= reads_[j].id == reads_[i].id;
        if (!older_same_id) ok.push_back(int(i));
      }
      if (!ok.empty()) pick = ok[std::uniform_int_distribution<size_t>(0, ok.size() - 1)(rng_)];
    }
    bool gap = pick >= 0 && rgap(rng_);
    if (gap) r_gaps++;
    if (pick >= 0 && !gap) {
      Burst& b = reads_[pick];
      uint64_t a = b.addr + uint64_t(b.beat) * 64;
      out_.rvalid = true;
      out_.rid = b.id;
      out_.rresp = b.resp;
      out_.rlast = b.beat == b.len;
      if (b.resp) {
        for (int i = 0; i < 64; i++) out_.rdata[i] = uint8_t(rng_()) | cfg.error_data_ones[i];
      } else {
        mem_.read(a, out_.rdata, 64);
      }
      r_cur_ = pick;
    }
  }

  // Choose a write response unless one is held
  bool bgap_now = !out_.bvalid && bgap(rng_);
  if (bgap_now && !bq_.empty()) b_gaps++;
  if (!out_.bvalid && !bgap_now) {
    std::vector<int> ok;
    for (size_t i = 0; i < bq_.size(); i++) {
      if (bq_[i].ready_at > cycle) continue;
      bool older_same_id = false;
      for (size_t j = 0; j < i; j++) older_same_id |= bq_[j].id == bq_[i].id;
      if (!older_same_id) ok.push_back(int(i));
    }
    if (!ok.empty()) {
      int pick = ok[std::uniform_int_distribution<size_t>(0, ok.size() - 1)(rng_)];
      out_.bvalid = true;
      out_.bid = bq_[pick].id;
      out_.bresp = bq_[pick].resp;
      // Move the pick to the front; it is the oldest of its ID, so ID order holds
      Burst b = bq_[pick];
      bq_.erase(bq_.begin() + pick);
      bq_.insert(bq_.begin(), b);
    }
  }
  out = out_;
}

void AxiSlave::apply_write_beats() {
  char buf[160];
  while (!writes_.empty() && !wq_.empty()) {
    Burst& b = writes_.front();
    WBeat& w = wq_.front();
    uint64_t a = b.addr + uint64_t(b.beat) * 64;
    if (w.strb != ~0ull) {
      std::snprintf(buf, sizeof buf, "W addr %#llx: strobes %#llx, expected all ones",
                    (unsigned long long)a, (unsigned long long)w.strb);
      fail(buf);
    }
    bool last = b.beat == b.len;
    if (w.last != last) {
      std::snprintf(buf, sizeof buf, "W id %u addr %#llx beat %u of len %u: wlast %d", b.id,
                    (unsigned long long)a, b.beat, b.len, int(w.last));
      fail(buf);
    }
    if (!b.resp) {
      for (int i = 0; i < 64; i++)
        if ((w.strb >> i) & 1) mem_.write(a + i, &w.data[i], 1);
      for (auto& wr : watches_)
        if (a < wr.hi && a + 64 > wr.lo) {
          if (!wr.beats) wr.first_cycle = cycle;
          wr.beats++;
          wr.last_cycle = cycle;
        }
    }
    write_beats++;
    b.beat++;
    bool end = last || w.last;
    wq_.pop_front();
    if (end) {
      b.ready_at = cycle + latency();
      bq_.push_back(b);
      writes_.erase(writes_.begin());
    }
  }
}

void AxiSlave::sample(const AxiMasterOut& in, bool in_reset) {
  cycle++;
  if (in_reset) {
    if (in.arvalid || in.rready || in.awvalid || in.wvalid || in.bready)
      fail("master drives VALID or READY high in reset");
    reset_state();
    return;
  }

  // Payload held while VALID waits for READY
  if (prev_ar_wait_ &&
      (!in.arvalid || in.arid != prev_in_.arid || in.araddr != prev_in_.araddr ||
       in.arlen != prev_in_.arlen || in.arsize != prev_in_.arsize ||
       in.arburst != prev_in_.arburst || in.arcache != prev_in_.arcache ||
       in.arprot != prev_in_.arprot))
    fail("AR changed or dropped while waiting for ARREADY");
  if (prev_aw_wait_ &&
      (!in.awvalid || in.awid != prev_in_.awid || in.awaddr != prev_in_.awaddr ||
       in.awlen != prev_in_.awlen || in.awsize != prev_in_.awsize ||
       in.awburst != prev_in_.awburst || in.awcache != prev_in_.awcache ||
       in.awprot != prev_in_.awprot))
    fail("AW changed or dropped while waiting for AWREADY");
  if (prev_w_wait_ && (!in.wvalid || in.wstrb != prev_in_.wstrb || in.wlast != prev_in_.wlast ||
                       std::memcmp(in.wdata, prev_in_.wdata, 64) != 0))
    fail("W changed or dropped while waiting for WREADY");
  // Log a request in its first cycle of VALID
  if (tracing && in.arvalid && !prev_ar_wait_)
    trace.push_back({cycle, in.araddr, in.arlen & 15, EV_AR_VALID, false});
  if (tracing && has_write_ && in.awvalid && !prev_aw_wait_)
    trace.push_back({cycle, in.awaddr, in.awlen & 15, EV_AW_VALID, false});
  if (in.arvalid && !out_.arready) ar_stalls++;
  if (has_write_ && in.awvalid && !out_.awready) aw_stalls++;
  if (has_write_ && in.wvalid && !out_.wready) w_stalls++;
  prev_ar_wait_ = in.arvalid && !out_.arready;
  prev_aw_wait_ = has_write_ && in.awvalid && !out_.awready;
  prev_w_wait_ = has_write_ && in.wvalid && !out_.wready;
  prev_in_ = in;

  if (!has_write_ && (in.awvalid || in.wvalid)) fail("write channel used on a read-only port");

  // Read address
  if (in.arvalid && out_.arready) {
    check_request("AR", in.arid, in.araddr, in.arlen, in.arsize, in.arburst, in.arcache,
                  in.arprot);
    Burst b;
    b.id = in.arid;
    b.addr = in.araddr;
    b.len = in.arlen & 15;
    b.ready_at = cycle + latency();
    b.resp = error_resp(b.addr, (b.len + 1) * 64, false);
    reads_.push_back(b);
    read_bursts++;
    if (tracing) trace.push_back({cycle, b.addr, b.len, EV_AR_HS, false});
    for (auto& wr : request_watches)
      if (b.addr < wr.hi && b.addr + uint64_t(b.len + 1) * 64 > wr.lo) {
        if (!wr.beats) wr.first_cycle = cycle;
        wr.beats++;
        wr.last_cycle = cycle;
      }
    if (reads_.size() > max_reads_outstanding) max_reads_outstanding = uint32_t(reads_.size());
    if (reads_.size() > cfg.max_outstanding) fail("more than 32 read bursts outstanding");
  }

  // Read data
  if (out_.rvalid && in.rready) {
    Burst& b = reads_[r_cur_];
    read_beats++;
    if (tracing) trace.push_back({cycle, b.addr, b.beat, EV_R_BEAT, b.beat == b.len});
    if (out_.rresp) {
      if (!first_error_cycle) first_error_cycle = cycle;
      error_beats++;
    }
    for (auto& wr : read_watches) {
      uint64_t a = b.addr + uint64_t(b.beat) * 64;
      if (a < wr.hi && a + 64 > wr.lo) {
        if (!wr.beats) wr.first_cycle = cycle;
        wr.beats++;
        wr.last_cycle = cycle;
      }
    }
    if (b.beat == b.len) {
      reads_.erase(reads_.begin() + r_cur_);
      r_cur_ = -1;
    } else {
      b.beat++;
    }
    out_.rvalid = false;
  }

  // Write address and data
  if (has_write_) {
    if (in.awvalid && out_.awready) {
      check_request("AW", in.awid, in.awaddr, in.awlen, in.awsize, in.awburst, in.awcache,
                    in.awprot);
      Burst b;
      b.id = in.awid;
      b.addr = in.awaddr;
      b.len = in.awlen & 15;
      b.ready_at = 0;
      b.resp = error_resp(b.addr, (b.len + 1) * 64, true);
      writes_.push_back(b);
      write_bursts++;
      if (tracing) trace.push_back({cycle, b.addr, b.len, EV_AW_HS, false});
      writes_open_++;
      if (writes_open_ > max_writes_outstanding) max_writes_outstanding = writes_open_;
      if (writes_open_ > cfg.max_outstanding) fail("more than 32 write bursts outstanding");
    }
    if (in.wvalid && out_.wready) {
      WBeat w;
      std::memcpy(w.data, in.wdata, 64);
      w.strb = in.wstrb;
      w.last = in.wlast;
      wq_.push_back(w);
    }
    apply_write_beats();
    if (out_.bvalid && in.bready) {
      bq_.erase(bq_.begin());
      writes_open_--;
      out_.bvalid = false;
    }
  }
}

void AxiSlave::save(CheckpointWriter& w) const {
  w.tag(name_.c_str());
  w.pod(cfg);
  w.rng(rng_);
  w.pods(reads_);
  w.pods(writes_);
  w.pods(wq_);
  w.pods(bq_);
  w.pod(r_cur_);
  w.pod(writes_open_);
  w.pod(out_);
  w.pod(prev_in_);
  w.pod(prev_ar_wait_);
  w.pod(prev_aw_wait_);
  w.pod(prev_w_wait_);
  w.pods(errors_);
  w.pods(watches_);
  w.pods(read_watches);
  w.pods(request_watches);
  w.pod(tracing);
  w.pods(trace);
  w.strs(violations_);
  for (uint64_t v : {read_beats, write_beats, read_bursts, write_bursts, error_bursts, ar_stalls,
                     aw_stalls, w_stalls, r_gaps, b_gaps, error_beats, first_error_cycle, cycle})
    w.pod(v);
  w.pod(max_reads_outstanding);
  w.pod(max_writes_outstanding);
}

void AxiSlave::load(CheckpointReader& r) {
  r.tag(name_.c_str());
  r.pod(cfg);
  r.rng(rng_);
  r.pods(reads_);
  r.pods(writes_);
  r.pods(wq_);
  r.pods(bq_);
  r.pod(r_cur_);
  r.pod(writes_open_);
  r.pod(out_);
  r.pod(prev_in_);
  r.pod(prev_ar_wait_);
  r.pod(prev_aw_wait_);
  r.pod(prev_w_wait_);
  r.pods(errors_);
  r.pods(watches_);
  r.pods(read_watches);
  r.pods(request_watches);
  r.pod(tracing);
  r.pods(trace);
  r.strs(violations_);
  for (uint64_t* v : {&read_beats, &write_beats, &read_bursts, &write_bursts, &error_bursts,
                      &ar_stalls, &aw_stalls, &w_stalls, &r_gaps, &b_gaps, &error_beats,
                      &first_error_cycle, &cycle})
    r.pod(*v);
  r.pod(max_reads_outstanding);
  r.pod(max_writes_outstanding);
}

}  // namespace gbtb
