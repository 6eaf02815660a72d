// Top-level test environment
#include "top_env.h"

#include <malloc.h>

#include <chrono>
#include <csignal>
#include <cstdio>
#include <cstring>
#include <filesystem>
#include <fstream>

#if GB_TB_SAVABLE
#include "verilated_save.h"
#endif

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

// Set by SIGUSR1 (1, write a checkpoint) and SIGTERM (2, write one and stop)
volatile std::sig_atomic_t checkpoint_request = 0;

void on_checkpoint_signal(int sig) { checkpoint_request = sig == SIGTERM ? 2 : 1; }

// FNV-1a hash of the running binary, so a checkpoint is never restored into another build
uint64_t binary_hash() {
  std::ifstream f("/proc/self/exe", std::ios::binary);
  if (!f) throw CheckpointError("cannot read /proc/self/exe");
  uint64_t h = 0xcbf29ce484222325ull;
  std::vector<char> buf(1 << 20);
  while (f) {
    f.read(buf.data(), std::streamsize(buf.size()));
    for (std::streamsize i = 0; i < f.gcount(); i++) {
      h ^= uint8_t(buf[size_t(i)]);
      h *= 0x100000001b3ull;
    }
  }
  return h;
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
  top->s_axil_awprot = l.awprot;
  top->s_axil_wvalid = l.wvalid;
  top->s_axil_wdata = l.wdata;
  top->s_axil_wstrb = l.wstrb;
  top->s_axil_bready = l.bready;
  top->s_axil_arvalid = l.arvalid;
  top->s_axil_araddr = l.araddr & 0xFFF;
  top->s_axil_arprot = l.arprot;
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
    if (checkpoint_armed_ && cycle % 1000 == 0) checkpoint_poll();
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
  // Stop polling while the ring moves, so that the old size never reads the new ring
  s_size_ = 0;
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

void Env::wait_records_resumable(size_t total) {
  keep_expected_outputs_only();
  if (checkpoint_dir_.empty()) {
    wait_records(total);
    return;
  }
  struct sigaction sa = {};
  sa.sa_handler = on_checkpoint_signal;
  sigemptyset(&sa.sa_mask);
  sigaction(SIGUSR1, &sa, nullptr);
  sigaction(SIGTERM, &sa, nullptr);
  checkpoint_request = 0;
  checkpoint_armed_ = true;
  if (!resumed) save_checkpoint();
  checkpoint_time_ = std::chrono::steady_clock::now();
  try {
    wait_records(total);
  } catch (...) {
    checkpoint_armed_ = false;
    std::signal(SIGUSR1, SIG_DFL);
    std::signal(SIGTERM, SIG_DFL);
    throw;
  }
  checkpoint_armed_ = false;
  std::signal(SIGUSR1, SIG_DFL);
  std::signal(SIGTERM, SIG_DFL);
}

// Drop the model's memory except the outputs still to be compared, which is also all that a
// checkpoint carries of it, so a fresh and a resumed run compare the same bytes
void Env::keep_expected_outputs_only() {
  std::vector<std::pair<uint64_t, std::vector<uint8_t>>> keep;
  for (const auto& kv : expected_)
    if (!kv.second.seen)
      for (const auto& rg : kv.second.out_ranges)
        keep.push_back({rg.first, model_mem.read(rg.first, rg.second)});
  model_mem.clear();
  for (const auto& k : keep) model_mem.write(k.first, k.second);
  malloc_trim(0);
}

void Env::checkpoint_setup(const std::string& dir, double minutes) {
  checkpoint_dir_ = dir;
  checkpoint_minutes_ = minutes;
}

void Env::checkpoint_poll() {
  int request = checkpoint_request;
  if (cycle == stop_cycle) request = 2;
  for (uint64_t c : checkpoint_cycles)
    if (c == cycle && !request) request = 1;
  double minutes =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - checkpoint_time_).count() /
      60;
  if (!request && !(checkpoint_minutes_ > 0 && minutes >= checkpoint_minutes_)) return;
  checkpoint_request = 0;
  save_checkpoint();
  checkpoint_time_ = std::chrono::steady_clock::now();
  if (request == 2)
    throw Stopped("stopped at cycle " + std::to_string(cycle) + " after its checkpoint");
}

void Env::save_checkpoint() {
#if GB_TB_SAVABLE
  namespace fs = std::filesystem;
  auto t0 = std::chrono::steady_clock::now();
  const fs::path dir(checkpoint_dir_);
  const fs::path next = dir / "next", latest = dir / "latest", previous = dir / "previous";

  // Write the new one beside the others, then rotate, so a kill never leaves none
  fs::remove_all(next);
  fs::create_directories(next);
  {
    CheckpointWriter w((next / "harness.bin").string());
    save_harness(w);
    w.close();
  }
  {
    VerilatedSave os;
    os.open((next / "design.bin").string());
    if (!os.isOpen()) throw CheckpointError("cannot create " + (next / "design.bin").string());
    os << &ctx;
    os << *top;
    os.close();
  }
  {
    std::ofstream info(next / "info.txt");
    info << "test " << test_name << "\ncycle " << cycle << "\nseed " << seed << "\nrecords "
         << records.size() << "\n";
    if (!info) throw CheckpointError("cannot write " + (next / "info.txt").string());
  }
  if (fs::exists(latest)) {
    fs::remove_all(previous);
    fs::rename(latest, previous);
  }
  fs::rename(next, latest);
  double secs = std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
  std::printf("    checkpoint at cycle %llu written to %s in %.0f s\n", (unsigned long long)cycle,
              latest.string().c_str(), secs);
  std::fflush(stdout);
#else
  throw CheckpointError("this build cannot write checkpoints; build it with --savable and "
                        "-DGB_TB_SAVABLE=1");
#endif
}

std::string Env::restore_checkpoint(const std::string& dir) {
#if GB_TB_SAVABLE
  const std::filesystem::path latest = std::filesystem::path(dir) / "latest";
  {
    CheckpointReader r((latest / "harness.bin").string());
    load_harness(r);
  }
  {
    VerilatedRestore is;
    is.open((latest / "design.bin").string());
    if (!is.isOpen()) throw CheckpointError("cannot open " + (latest / "design.bin").string());
    is >> &ctx;
    is >> *top;
    is.close();
  }
  resumed = true;
  beat_time_ = std::chrono::steady_clock::now();
  return test_name;
#else
  (void)dir;
  throw CheckpointError("this build cannot restore checkpoints; build it with --savable and "
                        "-DGB_TB_SAVABLE=1");
#endif
}

void Env::save_harness(CheckpointWriter& w) const {
  w.tag("harness");
  w.str(test_name);
  w.pod(binary_hash());
  w.pod(ksr);
  w.pod(spad_rows);
  w.pod(seed);

  // Clock, rings and queues
  for (uint64_t v : {cycle, cycle_base, deadline_, heap_, s_base_, s_cons_op_}) w.pod(v);
  for (bool b : {in_reset, auto_consume}) w.pod(b);
  for (int q = 0; q < 4; q++) {
    w.pod(q_base_[q]);
    w.pod(q_size_[q]);
    w.pod(prod_[q]);
  }
  for (uint32_t v : {s_size_, s_next_, s_cons_written_}) w.pod(v);

  // Scoreboard
  w.pods(records);
  w.pod(uint64_t(expected_.size()));
  for (const auto& kv : expected_) {
    w.pod(kv.first.first);
    w.pod(kv.first.second);
    const Expected& e = kv.second;
    w.pod(e.rec);
    w.pod(e.desc);
    w.pod(uint64_t(e.out_ranges.size()));
    for (const auto& rg : e.out_ranges) {
      w.pod(rg.first);
      w.pod(rg.second);
    }
    w.pods(e.watches);
    w.pod(e.seen);
    w.pod(e.check_fields);
  }
  w.pod(uint64_t(last_index_.size()));
  for (const auto& kv : last_index_) {
    w.pod(kv.first);
    w.pod(kv.second);
  }
  w.strs(failures_);
  w.pod(uint64_t(marks.size()));
  for (const auto& kv : marks) {
    w.str(kv.first);
    w.pod(kv.second);
  }
  for (const SlotCounts& counts : slots_lost) {
    w.pod(uint64_t(counts.size()));
    for (const auto& kv : counts) {
      w.str(kv.first);
      w.pod(kv.second);
    }
  }

  // Memories and ports
  mem.save(w);
  w.tag("expected outputs");
  for (const auto& kv : expected_) {
    if (kv.second.seen) continue;
    for (const auto& rg : kv.second.out_ranges) {
      std::vector<uint8_t> b = model_mem.read(rg.first, rg.second);
      w.bytes(b.data(), b.size());
    }
  }
  ct.save(w);
  key0.save(w);
  key1.save(w);
  lite.save(w);
  w.tag("end");
}

void Env::load_harness(CheckpointReader& r) {
  r.tag("harness");
  r.str(test_name);
  if (r.get<uint64_t>() != binary_hash())
    throw CheckpointError("the checkpoint was written by another build of the testbench");
  if (r.get<bool>() != ksr || r.get<int>() != spad_rows)
    throw CheckpointError("the checkpoint's KSR or SPAD_ROWS differs from this build's");
  r.pod(seed);

  for (uint64_t* v : {&cycle, &cycle_base, &deadline_, &heap_, &s_base_, &s_cons_op_}) r.pod(*v);
  for (bool* b : {&in_reset, &auto_consume}) r.pod(*b);
  for (int q = 0; q < 4; q++) {
    r.pod(q_base_[q]);
    r.pod(q_size_[q]);
    r.pod(prod_[q]);
  }
  for (uint32_t* v : {&s_size_, &s_next_, &s_cons_written_}) r.pod(*v);

  r.pods(records);
  expected_.clear();
  uint64_t n = r.get<uint64_t>();
  for (uint64_t i = 0; i < n; i++) {
    int q = r.get<int>();
    uint32_t index = r.get<uint32_t>();
    Expected& e = expected_[{q, index}];
    r.pod(e.rec);
    r.pod(e.desc);
    e.out_ranges.resize(r.get<uint64_t>());
    for (auto& rg : e.out_ranges) {
      r.pod(rg.first);
      r.pod(rg.second);
    }
    r.pods(e.watches);
    r.pod(e.seen);
    r.pod(e.check_fields);
  }
  last_index_.clear();
  n = r.get<uint64_t>();
  for (uint64_t i = 0; i < n; i++) {
    int q = r.get<int>();
    r.pod(last_index_[q]);
  }
  r.strs(failures_);
  marks.clear();
  n = r.get<uint64_t>();
  for (uint64_t i = 0; i < n; i++) {
    std::string k;
    r.str(k);
    r.pod(marks[k]);
  }
  for (SlotCounts& counts : slots_lost) {
    counts.clear();
    n = r.get<uint64_t>();
    for (uint64_t i = 0; i < n; i++) {
      std::string k;
      r.str(k);
      r.pod(counts[k]);
    }
  }

  mem.load(r);
  r.tag("expected outputs");
  model_mem.clear();
  engine.reset();
  for (const auto& kv : expected_) {
    if (kv.second.seen) continue;
    for (const auto& rg : kv.second.out_ranges) {
      std::vector<uint8_t> b(rg.second);
      r.bytes(b.data(), b.size());
      model_mem.write(rg.first, b);
    }
  }
  ct.load(r);
  key0.load(r);
  key1.load(r);
  lite.load(r);
  r.tag("end");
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
    s->tracing = false;
    s->trace.clear();
    // Count traffic per test, so waits on beat counts start from zero
    s->read_beats = s->write_beats = s->read_bursts = s->write_bursts = 0;
    s->max_reads_outstanding = s->max_writes_outstanding = 0;
  }
  lite.clear_violations();
  lite.random_prot = false;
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
