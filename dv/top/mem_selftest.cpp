// Memory model self-test
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "axi_slave.h"

using namespace gbtb;

namespace {

int g_pass = 0, g_fail = 0;

void report(const char* name, const std::vector<std::string>& errors) {
  if (errors.empty()) {
    g_pass++;
    std::printf("[%s] PASS\n", name);
  } else {
    g_fail++;
    std::printf("[%s] FAIL\n", name);
    for (size_t i = 0; i < errors.size() && i < 10; i++) std::printf("    %s\n", errors[i].c_str());
  }
  std::fflush(stdout);
}

// Random AXI4 master with a shadow memory
class Master {
 public:
  Master(SparseMem& shadow, uint64_t seed) : shadow_(shadow), rng_(seed) {}

  struct ReadBurst {
    uint32_t id;
    uint64_t addr;
    uint32_t len, beat;
    bool expect_error;
  };

  uint32_t max_out = 32;
  double issue_p = 0.5;
  uint64_t lo = 0x10000, hi = 0x50000;  // read and write region
  std::vector<std::string> errors;
  uint64_t reads_done = 0, writes_done = 0, out_of_order = 0, interleaved = 0, error_beats = 0;
  uint64_t err_lo = 0, err_hi = 0;

  void drive(AxiMasterOut& m) {
    std::bernoulli_distribution issue(issue_p), rdy(0.7);
    if (!m.arvalid && reads_.size() < max_out && issue(rng_)) {
      m.arvalid = true;
      m.arid = uint32_t(rng_() % 8);
      m.arlen = uint32_t(rng_() % 16);
      m.araddr = pick_addr(m.arlen);
      m.arsize = 6;
      m.arburst = 1;
      m.arcache = 3;
      m.arprot = 0;
    }
    if (!m.awvalid && w_pending_.size() < 4 && writes_open_ < max_out && issue(rng_)) {
      m.awvalid = true;
      m.awid = uint32_t(rng_() % 8);
      m.awlen = uint32_t(rng_() % 16);
      m.awaddr = pick_addr(m.awlen);
      m.awsize = 6;
      m.awburst = 1;
      m.awcache = 3;
      m.awprot = 0;
      // Data may lead its address
      w_pending_.push_back({m.awid, m.awaddr, m.awlen, 0, false});
    }
    if (!m.wvalid && !w_pending_.empty() && rdy(rng_)) {
      ReadBurst& w = w_pending_.front();
      m.wvalid = true;
      uint64_t a = w.addr + uint64_t(w.beat) * 64;
      for (int i = 0; i < 64; i++) m.wdata[i] = uint8_t(rng_());
      m.wstrb = ~0ull;
      m.wlast = w.beat == w.len;
      beat_addr_ = a;
    }
    m.rready = rdy(rng_);
    m.bready = rdy(rng_);
  }

  void update(const AxiSlaveOut& s, AxiMasterOut& m) {
    if (m.arvalid && s.arready) {
      bool err = m.araddr < err_hi && m.araddr + (m.arlen + 1) * 64 > err_lo;
      reads_.push_back({m.arid, m.araddr, m.arlen, 0, err});
      m.arvalid = false;
    }
    if (m.awvalid && s.awready) {
      writes_open_++;
      m.awvalid = false;
    }
    if (m.wvalid && s.wready) {
      ReadBurst& w = w_pending_.front();
      bool err = w.addr < err_hi && w.addr + (w.len + 1) * 64 > err_lo;
      if (!err) shadow_.write(beat_addr_, m.wdata, 64);
      if (w.beat == w.len) {
        w_pending_.pop_front();
        b_expect_.push_back({w.id, w.addr, w.len, 0, err});
      } else {
        w.beat++;
      }
      m.wvalid = false;
    }
    if (s.rvalid && m.rready) {
      int idx = -1;
      for (size_t i = 0; i < reads_.size(); i++)
        if (reads_[i].id == s.rid) {
          idx = int(i);
          break;
        }
      if (idx < 0) {
        errors.push_back("R beat for an ID with no burst");
      } else {
        ReadBurst& r = reads_[idx];
        if (idx > 0) out_of_order++;
        if (last_r_ >= 0 && last_r_id_ != s.rid && !last_was_last_) interleaved++;
        uint8_t want[64];
        shadow_.read(r.addr + uint64_t(r.beat) * 64, want, 64);
        if (r.expect_error) {
          if (s.rresp != 2) errors.push_back("missing SLVERR on an injected range");
          error_beats++;
        } else if (s.rresp != 0 || std::memcmp(want, s.rdata, 64) != 0) {
          errors.push_back("read data mismatch");
        }
        if (s.rlast != (r.beat == r.len)) errors.push_back("RLAST on the wrong beat");
        last_r_ = idx;
        last_r_id_ = s.rid;
        last_was_last_ = s.rlast;
        if (r.beat == r.len) {
          reads_.erase(reads_.begin() + idx);
          reads_done++;
        } else {
          r.beat++;
        }
      }
    }
    if (s.bvalid && m.bready) {
      int idx = -1;
      for (size_t i = 0; i < b_expect_.size(); i++)
        if (b_expect_[i].id == s.bid) {
          idx = int(i);
          break;
        }
      if (idx < 0) {
        errors.push_back("B for an ID with no complete burst");
      } else {
        if ((s.bresp != 0) != b_expect_[idx].expect_error) errors.push_back("wrong BRESP");
        b_expect_.erase(b_expect_.begin() + idx);
        writes_open_--;
        writes_done++;
      }
    }
  }

  void reset() {
    reads_.clear();
    w_pending_.clear();
    b_expect_.clear();
    writes_open_ = 0;
    last_r_ = -1;
  }
  bool idle() const { return reads_.empty() && w_pending_.empty() && b_expect_.empty(); }

 private:
  uint64_t pick_addr(uint32_t len) {
    for (;;) {
      uint64_t a = lo + (rng_() % ((hi - lo) / 64)) * 64;
      bool busy = false;
      for (auto& w : w_pending_) busy |= a < w.addr + 1024 && a + 1024 > w.addr;
      for (auto& w : b_expect_) busy |= a < w.addr + 1024 && a + 1024 > w.addr;
      for (auto& r : reads_) busy |= a < r.addr + 1024 && a + 1024 > r.addr;
      if (a % 4096 + (len + 1) * 64 <= 4096 && !busy) return a;
    }
  }

  SparseMem& shadow_;
  std::mt19937_64 rng_;
  std::vector<ReadBurst> reads_;
  std::deque<ReadBurst> w_pending_;
  std::vector<ReadBurst> b_expect_;
  uint64_t beat_addr_ = 0;
  uint32_t writes_open_ = 0;
  int last_r_ = -1;
  uint32_t last_r_id_ = 0;
  bool last_was_last_ = true;
};

void run(AxiSlave& s, Master& m, AxiMasterOut& mo, uint64_t cycles, bool rst = false) {
  for (uint64_t c = 0; c < cycles; c++) {
    AxiSlaveOut so;
    s.drive(so, rst);
    if (rst) {
      mo = AxiMasterOut();
      m.reset();
    } else {
      m.drive(mo);
    }
    s.sample(mo, rst);
    if (!rst) m.update(so, mo);
  }
}

void drain(AxiSlave& s, Master& m, AxiMasterOut& mo) {
  double p = m.issue_p;
  m.issue_p = 0;
  for (int i = 0; i < 100000 && !(m.idle() && s.idle()); i++) run(s, m, mo, 1);
  if (!m.idle()) m.errors.push_back("bursts left after draining");
  m.issue_p = p;
}

// Random traffic with full shadow checks
void test_traffic(uint32_t lat_max, bool interleave) {
  SparseMem mem, shadow;
  AxiSlave s("mem", mem, true, 11 + lat_max);
  s.cfg.lat_max = lat_max;
  s.cfg.interleave = interleave;
  Master m(shadow, 5 + lat_max);
  m.issue_p = 0.9;
  AxiMasterOut mo;
  // Shadow starts as the memory's fill pattern
  std::vector<uint8_t> init(m.hi - m.lo);
  mem.read(m.lo, init.data(), init.size());
  shadow.write(m.lo, init.data(), init.size());
  run(s, m, mo, 60000);
  drain(s, m, mo);
  std::vector<std::string> e = m.errors;
  for (auto& v : s.violations()) e.push_back(v);
  if (m.reads_done < 500 || m.writes_done < 500) e.push_back("too little traffic");
  if (s.max_reads_outstanding < 32) e.push_back("never reached 32 outstanding reads");
  if (!m.out_of_order) e.push_back("responses never returned out of order");
  if (interleave && !m.interleaved) e.push_back("read data never interleaved");
  if (!interleave && m.interleaved) e.push_back("read data interleaved when disabled");
  std::printf("  latency 1..%u: %llu reads, %llu writes, %llu out of order, %llu interleaved, "
              "max outstanding %u/%u\n",
              lat_max, (unsigned long long)m.reads_done, (unsigned long long)m.writes_done,
              (unsigned long long)m.out_of_order, (unsigned long long)m.interleaved,
              s.max_reads_outstanding, s.max_writes_outstanding);
  std::string name = "traffic_lat" + std::to_string(lat_max) + (interleave ? "_interleave" : "");
  report(name.c_str(), e);
}

// Error ranges answer SLVERR and drop writes
void test_errors() {
  SparseMem mem, shadow;
  AxiSlave s("mem", mem, true, 3);
  s.cfg.lat_max = 40;
  Master m(shadow, 4);
  m.err_lo = 0x20000;
  m.err_hi = 0x21000;
  s.add_error({m.err_lo, m.err_hi, 2, true, true, -1});
  AxiMasterOut mo;
  std::vector<uint8_t> init(m.hi - m.lo);
  mem.read(m.lo, init.data(), init.size());
  shadow.write(m.lo, init.data(), init.size());
  run(s, m, mo, 200000);
  drain(s, m, mo);
  std::vector<std::string> e = m.errors;
  for (auto& v : s.violations()) e.push_back(v);
  if (!m.error_beats) e.push_back("no error beat returned");
  report("error_injection", e);
}

// Reset mid-traffic discards every open transaction
void test_reset() {
  SparseMem mem, shadow;
  AxiSlave s("mem", mem, true, 7);
  s.cfg.lat_max = 300;
  Master m(shadow, 8);
  m.issue_p = 0.9;
  AxiMasterOut mo;
  std::vector<uint8_t> init(m.hi - m.lo);
  mem.read(m.lo, init.data(), init.size());
  shadow.write(m.lo, init.data(), init.size());
  run(s, m, mo, 3000);
  std::vector<std::string> e;
  if (s.idle()) e.push_back("no traffic open at reset");
  run(s, m, mo, 16, true);
  if (!s.idle()) e.push_back("transactions kept through reset");

  // Half-written bursts may have landed; resynchronize the shadow
  mem.read(m.lo, init.data(), init.size());
  shadow.write(m.lo, init.data(), init.size());
  run(s, m, mo, 20000);
  drain(s, m, mo);
  for (auto& v : m.errors) e.push_back(v);
  for (auto& v : s.violations()) e.push_back(v);
  report("reset_mid_traffic", e);
}

// The checker flags what a master must not do
void test_checker() {
  SparseMem mem;
  std::vector<std::string> e;
  struct Case {
    const char* name;
    void (*bad)(AxiMasterOut&, int);
  };
  const Case cases[] = {
      {"4 KiB crossing", [](AxiMasterOut& m, int c) {
         m.arvalid = c == 0;
         m.araddr = 0x1F00;
         m.arlen = 15;
         m.arsize = 6;
         m.arburst = 1;
         m.arcache = 3;
       }},
      {"length above 16", [](AxiMasterOut& m, int c) {
         m.arvalid = c == 0;
         m.araddr = 0x1000;
         m.arlen = 16;
         m.arsize = 6;
         m.arburst = 1;
         m.arcache = 3;
       }},
      {"wrong size", [](AxiMasterOut& m, int c) {
         m.arvalid = c == 0;
         m.araddr = 0x1000;
         m.arlen = 0;
         m.arsize = 5;
         m.arburst = 1;
         m.arcache = 3;
       }},
      {"address changed while waiting", [](AxiMasterOut& m, int c) {
         m.arvalid = c < 2;
         m.araddr = 0x1000 + 64 * c;
         m.arsize = 6;
         m.arburst = 1;
         m.arcache = 3;
       }},
      {"valid dropped while waiting", [](AxiMasterOut& m, int c) {
         m.awvalid = c == 0;
         m.awaddr = 0x1000;
         m.awsize = 6;
         m.awburst = 1;
         m.awcache = 3;
       }},
      {"early WLAST", [](AxiMasterOut& m, int c) {
         m.awvalid = c == 0;
         m.awaddr = 0x1000;
         m.awlen = 3;
         m.awsize = 6;
         m.awburst = 1;
         m.awcache = 3;
         m.wvalid = c >= 1 && c < 3;
         m.wstrb = ~0ull;
         m.wlast = c == 2;
       }},
      {"partial strobes", [](AxiMasterOut& m, int c) {
         m.awvalid = c == 0;
         m.awaddr = 0x1000;
         m.awsize = 6;
         m.awburst = 1;
         m.awcache = 3;
         m.wvalid = c == 1;
         m.wstrb = 0xFF;
         m.wlast = true;
       }},
      {"valid in reset", [](AxiMasterOut& m, int c) { m.rready = c == 0; }},
  };
  for (const Case& k : cases) {
    AxiSlave s("chk", mem, true, 9);
    s.cfg.arready_p = std::string(k.name).find("waiting") != std::string::npos ? 0.0 : 1.0;
    s.cfg.awready_p = s.cfg.arready_p;
    s.cfg.wready_p = 1.0;
    bool in_reset = std::string(k.name) == "valid in reset";
    for (int c = 0; c < 8; c++) {
      AxiSlaveOut so;
      AxiMasterOut mo;
      s.drive(so, in_reset);
      k.bad(mo, c);
      s.sample(mo, in_reset);
    }
    if (s.violations().empty()) e.push_back(std::string("not flagged: ") + k.name);
  }
  report("protocol_checker", e);
}

}  // namespace

int main() {
  test_traffic(300, false);
  test_traffic(500, true);
  test_traffic(20, true);
  test_errors();
  test_reset();
  test_checker();
  std::printf("%d passed, %d failed\n", g_pass, g_fail);
  return g_fail ? 1 : 0;
}
