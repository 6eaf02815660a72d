// Top-level test environment
#include "top_env.h"

#include <chrono>
#include <cstdio>
#include <cstring>

namespace gbtb {

SlotCounts slots_lost[4];

namespace {

// Copy a 512-bit bus between Verilator words and bytes
void bytes_to_wide(const uint8_t* b, VlWide<16>& w) {
  for (int i = 0; i < 16; i++) {
    uint32_t v;
    std::memcpy(&v, b + 4 * i, 4);
    w[i] = v;
  }
}

void wide_to_bytes(const VlWide<16>& w, uint8_t* b) {
  for (int i = 0; i < 16; i++) {
    uint32_t v = w[i];
    std::memcpy(b + 4 * i, &v, 4);
  }
}

bool is_error_detail_status(uint8_t st) {
  return st == gbm::ST_MEM_ERROR || st == gbm::ST_WRITE_ERROR || st == gbm::ST_DESC_ERROR ||
         st == gbm::ST_PARAM_READ;
}

}  // namespace

#define GB_DRIVE_READ(PFX, S)               \
  top->PFX##arready = S.arready;             \
  top->PFX##rvalid = S.rvalid;               \
  top->PFX##rid = S.rid;                     \
  bytes_to_wide(S.rdata, top->PFX##rdata);   \
  top->PFX##rresp = S.rresp;                 \
  top->PFX##rlast = S.rlast

#define GB_SAMPLE_READ(PFX, M)        \
  M.arvalid = top->PFX##arvalid;      \
  M.arid = top->PFX##arid;            \
  M.araddr = top->PFX##araddr;        \
  M.arlen = top->PFX##arlen;          \
  M.arsize = top->PFX##arsize;        \
  M.arburst = top->PFX##arburst;      \
  M.arcache = top->PFX##arcache;      \
  M.arprot = top->PFX##arprot;        \
  M.rready = top->PFX##rready

Env::Env(int argc, char** argv, bool ksr_build, int rows, uint64_t seed_value)
    : engine(ksr_build, rows),
      ct("ct", mem, true, seed_value * 7 + 1),
      key0("key0", mem, false, seed_value * 7 + 2),
      key1("key1", mem, false, seed_value * 7 + 3),
      lite(seed_value * 7 + 4),
      ksr(ksr_build),
      spad_rows(rows),
      seed(seed_value) {
  ctx.commandArgs(argc, argv);
  top = std::make_unique<Vgb_top>(&ctx, "gb_top");
  top->clk = 0;
  top->rst_n = 0;
  top->eval();
}

Env::~Env() { top->final(); }

void Env::drive_pins() {
  AxiSlaveOut s;
  ct.drive(s, in_reset);
  GB_DRIVE_READ(m_ct_, s);
  top->m_ct_awready = s.awready;
  top->m_ct_wready = s.wready;
  top->m_ct_bvalid = s.bvalid;
  top->m_ct_bid = s.bid;
  top->m_ct_bresp = s.bresp;
  key0.drive(s, in_reset);
  GB_DRIVE_READ(m_key0_, s);
  key1.drive(s, in_reset);
  GB_DRIVE_READ(m_key1_, s);

  AxilMasterOut l;
  lite.drive(l, in_reset);
  top->s_axil_awvalid = l.awvalid;
  top->s_axil_awaddr = l.awaddr & 0xFFF;
  top->s_axil_awprot = 0;
  top->s_axil_wvalid = l.wvalid;
  top->s_axil_wdata = l.wdata;
  top->s_axil_wstrb = l.wstrb;
  top->s_axil_bready = l.bready;
  top->s_axil_arvalid = l.arvalid;
  top->s_axil_araddr = l.araddr & 0xFFF;
  top->s_axil_arprot = 0;
  top->s_axil_rready = l.rready;
}

void Env::sample_pins() {
  AxiMasterOut m;
  GB_SAMPLE_READ(m_ct_, m);
  m.awvalid = top->m_ct_awvalid;
  m.awid = top->m_ct_awid;
  m.awaddr = top->m_ct_awaddr;
  m.awlen = top->m_ct_awlen;
  m.awsize = top->m_ct_awsize;
  m.awburst = top->m_ct_awburst;
  m.awcache = top->m_ct_awcache;
  m.awprot = top->m_ct_awprot;
  m.wvalid = top->m_ct_wvalid;
  wide_to_bytes(top->m_ct_wdata, m.wdata);
  m.wstrb = top->m_ct_wstrb;
  m.wlast = top->m_ct_wlast;
  m.bready = top->m_ct_bready;
  ct.sample(m, in_reset);

  AxiMasterOut k0, k1;
  GB_SAMPLE_READ(m_key0_, k0);
  key0.sample(k0, in_reset);
  GB_SAMPLE_READ(m_key1_, k1);
  key1.sample(k1, in_reset);

  AxilSlaveOut l;
  l.awready = top->s_axil_awready;
  l.wready = top->s_axil_wready;
  l.bvalid = top->s_axil_bvalid;
  l.bresp = top->s_axil_bresp;
  l.arready = top->s_axil_arready;
  l.rvalid = top->s_axil_rvalid;
  l.rdata = top->s_axil_rdata;
  l.rresp = top->s_axil_rresp;
  lite.sample(l, in_reset);

  if (in_reset && top->irq) fail("irq high in reset at cycle " + std::to_string(cycle));
}

void Env::step(uint64_t n) {
  for (uint64_t i = 0; i < n; i++) {
    top->clk = 0;
    top->rst_n = !in_reset;
    drive_pins();
    top->eval();
    sample_pins();
    top->clk = 1;
    top->eval();
    ctx.timeInc(1);
    cycle++;

    if (!in_reset) {
      poll_status_ring();
      if (s_cons_op_ && lite.done(s_cons_op_)) {
        lite.take(s_cons_op_);
        s_cons_op_ = 0;
      }
      if (auto_consume && !s_cons_op_ && s_cons_written_ != s_next_) {
        s_cons_written_ = s_next_;
        s_cons_op_ = lite.push_write(GB_REG_S_CONS, s_next_);
      }
    }
    if (cycle % 20000 == 0) {
      auto now = std::chrono::steady_clock::now();
      double secs = std::chrono::duration<double>(now - beat_time_).count();
      std::printf("    cycle %llu, %.0f cycles/s, %zu records\n", (unsigned long long)cycle,
                  20000 / secs, records.size());
      std::fflush(stdout);
      beat_time_ = now;
    }
    if (deadline_ && cycle > deadline_) {
      deadline_ = 0;
      char buf[200];
      std::snprintf(buf, sizeof buf,
                    "watchdog expired at cycle %llu with %zu records; AXI idle: ct %d key0 %d "
                    "key1 %d, control port idle %d",
                    (unsigned long long)cycle, records.size(), int(ct.idle()), int(key0.idle()),
                    int(key1.idle()), int(lite.idle()));
      throw Timeout(buf);
    }
  }
}

void Env::reset_assert(uint64_t cycles) {
  in_reset = true;
  s_size_ = 0;
  s_cons_op_ = 0;
  step(cycles);
}

void Env::reset_release() {
  in_reset = false;
  s_next_ = 0;
  s_cons_written_ = 0;
  for (int q = 0; q < 4; q++) prod_[q] = 0;
  step(1);
  cycle_base = cycle;
}

uint32_t Env::csr_read(uint32_t addr, uint32_t* resp) {
  uint64_t id = lite.push_read(addr);
  while (!lite.done(id)) step();
  AxilMaster::Result r = lite.take(id);
  if (resp) {
    *resp = r.resp;
  } else if (r.resp != GB_RESP_OKAY) {
    char buf[96];
    std::snprintf(buf, sizeof buf, "read of %#x got response %u", addr, r.resp);
    fail(buf);
  }
  return r.data;
}

uint32_t Env::csr_write(uint32_t addr, uint32_t data, uint32_t strb) {
  uint64_t id = lite.push_write(addr, data, strb);
  while (!lite.done(id)) step();
  return lite.take(id).resp;
}

uint64_t Env::alloc(uint64_t bytes) {
  uint64_t a = heap_;
  heap_ += (bytes + 0xFFF) & ~0xFFFull;
  heap_ += 0x1000;  // guard page between buffers
  return a;
}

void Env::sync_to_design(uint64_t addr, uint64_t len) {
  std::vector<uint8_t> b = model_mem.read(addr, len);
  mem.write(addr, b.data(), len);
}

void Env::host_write(uint64_t addr, const std::vector<uint8_t>& bytes) {
  model_mem.write(addr, bytes);
  mem.write(addr, bytes.data(), bytes.size());
}

bool Env::compare_range(uint64_t addr, uint64_t len, std::string* why) {
  std::vector<uint8_t> want = model_mem.read(addr, len);
  std::vector<uint8_t> got(len);
  mem.read(addr, got.data(), len);
  for (uint64_t i = 0; i < len; i++) {
    if (want[i] != got[i]) {
      char buf[160];
      std::snprintf(buf, sizeof buf,
                    "byte %#llx (offset %llu, coefficient %llu of the packed stream): "
                    "expected %02x, seen %02x",
                    (unsigned long long)(addr + i), (unsigned long long)i,
                    (unsigned long long)(i * 8 / 36), want[i], got[i]);
      if (why) *why = buf;
      return false;
    }
  }
  return true;
}

void Env::setup_status_ring(uint32_t size_log2) {
  uint64_t bytes = 64ull << size_log2;
  s_base_ = alloc(bytes);
  mem.fill_zero(s_base_, bytes);
  csr_write(GB_REG_S_BASE_LO, uint32_t(s_base_));
  csr_write(GB_REG_S_BASE_HI, uint32_t(s_base_ >> 32));
  csr_write(GB_REG_S_SIZE, size_log2);
  s_size_ = size_log2;
}

void Env::setup_queue(int q, uint32_t size_log2) {
  uint64_t bytes = 64ull << size_log2;
  q_base_[q] = alloc(bytes);
  q_size_[q] = size_log2;
  csr_write(GB_REG_Q(q, GB_Q_BASE_LO), uint32_t(q_base_[q]));
  csr_write(GB_REG_Q(q, GB_Q_BASE_HI), uint32_t(q_base_[q] >> 32));
  csr_write(GB_REG_Q(q, GB_Q_SIZE), size_log2);
}

uint32_t Env::place_desc(int q, const gbm::Desc& d, uint8_t* bytes) {
  d.encode(bytes);
  uint32_t index = prod_[q]++;
  uint64_t addr = q_base_[q] + uint64_t(index & ((1u << q_size_[q]) - 1)) * 64;
  mem.write(addr, bytes, 64);
  return index;
}

uint32_t Env::enqueue_unchecked(int q, const gbm::Desc& d) {
  uint8_t bytes[64];
  uint32_t index = place_desc(q, d, bytes);
  Expected e;
  e.desc = d;
  e.check_fields = false;
  expected_[{q, index}] = e;
  return index;
}

uint32_t Env::enqueue(int q, const gbm::Desc& d, const gbm::ErrorOracle& oracle) {
  uint8_t bytes[64];
  uint32_t index = place_desc(q, d, bytes);

  Expected e;
  e.desc = d;
  e.rec = engine.run_job(model_mem, bytes, q, index, oracle);

  // Compare outputs written whole; no write may touch the outputs of a failed read
  bool job = d.opcode == gbm::OP_KS || d.opcode == gbm::OP_ROT;
  if (job && engine.slot_valid(d.slot)) {
    uint64_t lb = gbm::limb_bytes(engine.image(d.slot).logn);
    uint64_t out_limbs = d.rescale ? d.level : d.level + 1u;
    uint64_t out_bytes = 2 * out_limbs * lb;
    int outputs = d.opcode == gbm::OP_ROT ? std::max(1, int(d.rots)) : 1;
    int whole = d.opcode == gbm::OP_ROT ? e.rec.rots_done : (e.rec.status == gbm::ST_OK);
    for (int r = 0; r < outputs && r < 8; r++) {
      uint64_t a = d.dest + uint64_t(r) * (d.opcode == gbm::OP_ROT ? d.stride : 0);
      if (r < whole) {
        e.out_ranges.push_back({a, out_bytes});
      } else if (e.rec.status != gbm::ST_ABORTED && e.rec.status != gbm::ST_WRITE_ERROR) {
        e.watches.push_back(ct.add_watch(a, a + out_bytes));
      }
    }
  }
  expected_[{q, index}] = e;
  return index;
}

void Env::expect_again(int q, uint32_t index) {
  uint8_t bytes[64];
  mem.read(desc_addr(q, index), bytes, 64);
  uint32_t prod = prod_[q];
  prod_[q] = index;
  enqueue(q, gbm::Desc::decode(bytes));
  prod_[q] = prod;
  if (index)
    last_index_[q] = index - 1;
  else
    last_index_.erase(q);
}

void Env::wait_records(size_t total) {
  while (records.size() < total) step();
}

uint64_t Env::place_image(const std::vector<uint8_t>& bytes) {
  uint64_t a = alloc(bytes.size());
  host_write(a, bytes);
  return a;
}

gbm::Desc Env::load_desc(int slot, uint64_t image_addr, uint32_t tag) {
  gbm::Desc d;
  d.opcode = gbm::OP_PARAM_LOAD;
  d.slot = uint8_t(slot);
  d.input = image_addr;
  d.host_tag = tag;
  return d;
}

void Env::poll_status_ring() {
  if (!s_size_) return;
  for (;;) {
    uint32_t mask = (1u << s_size_) - 1;
    uint8_t b[64];
    mem.read(s_base_ + uint64_t(s_next_ & mask) * 64, b, 64);
    uint32_t info;
    std::memcpy(&info, b, 4);
    uint32_t want_phase = GB_REC_PHASE_OF(s_next_, s_size_);
    if ((info >> 31) != want_phase) return;
    SeenRecord s;
    s.rec = gbm::Record::decode(b);
    s.phase = info >> 31;
    std::memcpy(&s.start, b + GB_REC_START_OFFSET, 8);
    std::memcpy(&s.end, b + GB_REC_END_OFFSET, 8);
    s.ring_index = s_next_;
    s.cycle = cycle;
    s_next_++;
    records.push_back(s);
    check_record(s);
  }
}

void Env::check_record(const SeenRecord& s) {
  const gbm::Record& r = s.rec;
  char head[96];
  std::snprintf(head, sizeof head, "record q%u index %u: ", r.queue, r.desc_index);
  auto it = expected_.find({int(r.queue), r.desc_index});
  if (it == expected_.end()) {
    fail(std::string(head) + "not expected: " + r.str());
    return;
  }
  Expected& e = it->second;
  if (e.seen) fail(std::string(head) + "duplicate");
  e.seen = true;

  // Queue order
  auto last = last_index_.find(r.queue);
  if (last != last_index_.end() && r.desc_index != last->second + 1)
    fail(std::string(head) + "out of order, previous index " + std::to_string(last->second));
  last_index_[r.queue] = r.desc_index;

  if (!e.check_fields) return;

  // Fields against the model
  gbm::Record want = e.rec;
  gbm::Record got = r;
  if (is_error_detail_status(want.status) && want.status == got.status) {
    uint32_t wport = (want.detail >> 2) & 3, gport = (got.detail >> 2) & 3;
    if (wport != 0 && gport != 0) {
      want.detail &= ~0xCu;
      got.detail &= ~0xCu;
    }
  }
  if (!(want == got))
    fail(std::string(head) + "expected " + e.rec.str() + ", seen " + r.str());
  if (s.start > s.end || s.end > s.cycle)
    fail(std::string(head) + "time stamps out of order: start " + std::to_string(s.start) +
         " end " + std::to_string(s.end) + " seen at " + std::to_string(s.cycle));

  // Outputs, which are in memory once the record is
  for (auto& rg : e.out_ranges) {
    std::string why;
    if (!compare_range(rg.first, rg.second, &why))
      fail(std::string(head) + "output mismatch at " + why);
  }
  for (size_t w : e.watches) {
    const WatchRange& wr = ct.watch(w);
    if (wr.beats)
      fail(std::string(head) + std::to_string(wr.beats) + " beats written to a destination " +
           "that must stay untouched");
  }
}

void Env::fail(const std::string& m) {
  if (failures_.size() < 40) failures_.push_back(m);
}

void Env::collect_violations() {
  for (auto* s : {&ct, &key0, &key1}) {
    for (auto& v : s->violations()) fail("protocol: " + v);
    s->clear_violations();
  }
  for (auto& v : lite.violations()) fail("protocol: " + v);
  lite.clear_violations();
}

void Env::begin_test() {
  failures_.clear();
  records.clear();
  expected_.clear();
  last_index_.clear();
  mem.clear();
  model_mem.clear();
  engine.reset();
  emap.clear();
  for (auto* s : {&ct, &key0, &key1}) {
    s->clear_errors();
    s->clear_watches();
    s->clear_violations();
    // Count traffic per test, so waits on beat counts start from zero
    s->read_beats = s->write_beats = s->read_bursts = s->write_bursts = 0;
    s->max_reads_outstanding = s->max_writes_outstanding = 0;
  }
  lite.clear_violations();
  heap_ = 0x100000000ull;
  s_size_ = 0;
  auto_consume = true;
  deadline_ = cycle + 5000000;
}

}  // namespace gbtb

// Count one lost slot from the checker
extern "C" void gb_tb_slot_lost(int channel, const char* cause) {
  if (channel >= 0 && channel < 4) gbtb::slots_lost[channel][cause]++;
}
