// Command unit testbench
#include <verilated.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "Vgb_cmd.h"

// Parameters of the model, those of gb_cmd's defaults unless the build sets them
#ifndef GB_TB_KSR
#define GB_TB_KSR 0
#endif
#ifndef GB_TB_SPAD_ROWS
#define GB_TB_SPAD_ROWS 4864
#endif

namespace {

// Register map
constexpr uint32_t kId = 0x000, kConfig = 0x004, kIrqStatus = 0x010, kIrqEnable = 0x014;
constexpr uint32_t kCycleLo = 0x020, kCycleHi = 0x024, kJobs = 0x038;
constexpr uint32_t kNttBusyLo = 0x028, kNttBusyHi = 0x02C, kIdleLo = 0x030, kIdleHi = 0x034;
constexpr uint32_t kQBase = 0x100, kQStride = 0x20;
constexpr uint32_t kQBaseLo = 0x00, kQBaseHi = 0x04, kQSize = 0x08, kQProd = 0x0C, kQCons = 0x10,
                   kQCtrl = 0x14, kQStatus = 0x18;
constexpr uint32_t kSBaseLo = 0x200, kSBaseHi = 0x204, kSSize = 0x208, kSProd = 0x20C, kSCons = 0x210;
constexpr uint32_t kPBase = 0x300;

// CONFIG holds SPAD_ROWS in bits 31:16 and KSR in bit 0
constexpr uint32_t kConfigValue = (uint32_t(GB_TB_SPAD_ROWS) << 16) | (GB_TB_KSR != 0 ? 1u : 0u);

constexpr uint32_t kRun = 1, kPause = 2, kDrain = 4, kAbort = 8;
constexpr uint32_t kStRunning = 1, kStPaused = 2, kStDraining = 4, kStAborting = 8, kStFetchError = 16;
constexpr uint32_t kIrqRecord = 1, kIrqError = 2, kIrqStopped = 4, kIrqRingFull = 8;

constexpr uint8_t kOpKs = 1, kOpRot = 2, kOpLoad = 3;
constexpr uint8_t kStOk = 0, kStAborted = 1, kStMemError = 2, kStBadOpcode = 4, kStDescError = 0x0B,
                  kStParamCrc = 0x0C;
constexpr int kQueues = 4;
constexpr uint64_t kStatBase = 0x8000'0000ull;

using Line = std::array<uint8_t, 64>;

uint64_t get_bits(const Line& line, int lo, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lo + i;
    value |= uint64_t((line[bit / 8] >> (bit % 8)) & 1) << i;
  }
  return value;
}

void set_bits(Line& line, int lo, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lo + i;
    if ((value >> i) & 1)
      line[bit / 8] |= uint8_t(1u << (bit % 8));
    else
      line[bit / 8] &= uint8_t(~(1u << (bit % 8)));
  }
}

template <std::size_t N>
Line from_wide(const VlWide<N>& wide) {
  Line line{};
  for (int i = 0; i < 64; ++i) line[i] = uint8_t(wide[i / 4] >> (8 * (i % 4)));
  return line;
}

template <std::size_t N>
void to_wide(VlWide<N>& wide, const Line& line) {
  for (std::size_t w = 0; w < N; ++w) wide[w] = 0;
  for (int i = 0; i < 64; ++i) wide[i / 4] |= uint32_t(line[i]) << (8 * (i % 4));
}

// One record as the reference builds it
struct Record {
  uint8_t status = 0, queue = 0, slot = 0, opcode = 0;
  uint32_t tag = 0, gen = 0, detail = 0, index = 0;
  uint64_t start = 0, end = 0;
  bool irq = false;
};

Line pack_record(const Record& r) {
  Line line{};
  set_bits(line, 0, 8, r.status);
  set_bits(line, 8, 2, r.queue);
  set_bits(line, 10, 3, r.slot);
  set_bits(line, 16, 8, r.opcode);
  set_bits(line, 32, 32, r.tag);
  set_bits(line, 64, 32, r.gen);
  set_bits(line, 96, 32, r.detail);
  set_bits(line, 128, 64, r.start);
  set_bits(line, 192, 64, r.end);
  set_bits(line, 256, 32, r.index);
  return line;
}

struct Job {
  int queue;
  uint32_t index;
  Line desc;
  uint64_t accept, finish;
  bool aborted = false;
  uint8_t status = kStOk;
};

struct Load {
  bool valid = false;
  bool aborted = false;
  uint64_t done_time = 0;
  uint8_t slot = 0;
  uint64_t addr = 0;
};

class Bench {
 public:
  std::mt19937_64 rng_;
  std::unique_ptr<Vgb_cmd> m_;
  explicit Bench(uint64_t seed) : rng_(seed), m_(new Vgb_cmd) {
    m_->clk = 0;
    m_->rst_n = 0;
    m_->s_axil_awvalid = 0;
    m_->s_axil_wvalid = 0;
    m_->s_axil_bready = 0;
    m_->s_axil_arvalid = 0;
    m_->s_axil_rready = 0;
    m_->eval();
  }

  // Checks
  int passed = 0, failed = 0;
  void check(bool ok, const char* what, uint64_t got = 0, uint64_t want = 0) {
    if (ok) {
      ++passed;
    } else {
      ++failed;
      if (failed < 40)
        std::printf("  FAIL at cycle %llu: %s (got 0x%llx, want 0x%llx)\n", (unsigned long long)cycle_, what,
                    (unsigned long long)got, (unsigned long long)want);
    }
  }

  uint32_t rand(uint32_t n) { return n ? uint32_t(rng_() % n) : 0; }
  bool chance(int percent) { return int(rand(100)) < percent; }

  // Behavioural knobs
  int job_min = 5, job_span = 60;
  int ctx_free_percent = 85;
  int ready_percent = 70;
  int host_consume = 1;
  bool stat_write_error = false;
  std::set<uint64_t> error_addrs;
  std::set<uint64_t> bad_images;
  int load_min = 3, load_span = 40;
  int abort_delay = 6;
  uint64_t abort_seen = 0;
  std::vector<std::pair<uint64_t, int>> load_dones;

  std::map<uint64_t, Line> mem;
  uint64_t cycle_ = 0;

  // Reference state of the host side
  struct QueueRef {
    uint64_t base = 0;
    uint32_t size = 0, prod = 0;
    std::map<uint32_t, Line> descs;
    uint32_t next_record = 0;
    std::deque<uint8_t> load_outcomes;
    std::deque<uint32_t> load_gens;
  };
  std::array<QueueRef, kQueues> qref;
  uint32_t s_size = 0, s_cons = 0;
  std::map<std::pair<int, uint32_t>, Record> job_records;
  uint32_t slot_gen[8] = {};
  uint64_t records_checked = 0;
  std::map<std::pair<int, uint32_t>, Line> seen_records;
  std::map<std::pair<int, uint32_t>, int> desc_error_records;
  std::array<uint64_t, kQueues> records_per_queue{};
  uint32_t jobs_ok = 0;

  // Sequencer model
  std::vector<Job> jobs;
  bool cpl_offer = false;
  size_t cpl_job = 0;
  bool cpl_irq = false;
  Line cpl_line{};
  std::vector<std::pair<uint64_t, int>> launches;

  // Parameter unit model
  std::array<Load, kQueues> loads;

  // DMA models
  bool desc_busy = false;
  uint64_t desc_due = 0, desc_addr = 0;
  int desc_min = 2, desc_span = 20;
  bool stat_busy = false;
  uint64_t stat_due = 0;
  int stat_min = 2, stat_span = 20;
  int stat_queue = 0;
  uint8_t stat_opcode = 0;

  // Loads whose record is not yet written, and the cycles of each load's launch and record
  std::array<bool, kQueues> load_unwritten{};
  uint64_t desc_requests = 0, stat_requests = 0;
  std::vector<std::pair<uint64_t, int>> load_launches;
  std::vector<std::pair<uint64_t, int>> load_writes;

  void reset(int cycles) {
    m_->rst_n = 0;
    cpl_offer = false;
    jobs.clear();
    for (auto& l : loads) l = Load{};
    desc_busy = stat_busy = false;
    load_unwritten.fill(false);
    for (int i = 0; i < cycles; ++i) {
      tick();
      check(!m_->s_axil_awready && !m_->s_axil_wready && !m_->s_axil_arready && !m_->s_axil_bvalid &&
                !m_->s_axil_rvalid && !m_->irq && !m_->desc_req_valid && !m_->stat_req_valid &&
                !m_->job_valid && !m_->load_valid,
            "ports quiet in reset");
    }
    m_->rst_n = 1;
    for (auto& q : qref) q = QueueRef{};
    s_size = s_cons = 0;
    job_records.clear();
    seen_records.clear();
    desc_error_records.clear();
    for (auto& g : slot_gen) g = 0;
    jobs_ok = 0;
  }

  // Advance one clock with every model, calling `sample` once the outputs of the low phase
  // have settled
  template <class F>
  void tick(F sample) {
    m_->clk = 0;
    drive_inputs();
    m_->eval();
    sample();
    sample_and_update();
    m_->clk = 1;
    m_->eval();
    ++cycle_;
  }
  void tick() { tick([] {}); }

  uint32_t queue_busy_mask() const {
    uint32_t mask = 0;
    for (auto& j : jobs) mask |= 1u << j.queue;
    return mask;
  }

  bool ctx_free_now = true;
  bool job_ready_now = true;
  bool load_ready_now = true;
  bool desc_ready_now = true;
  bool stat_ready_now = true;
  bool load_done_now = false;
  int load_done_queue = 0;

  void drive_inputs() {
    bool reset_active = !m_->rst_n;
    ctx_free_now = !reset_active && jobs.size() < 2 && chance(ctx_free_percent);
    m_->ctx_free = ctx_free_now;
    job_ready_now = ctx_free_now;
    m_->job_ready = job_ready_now;
    m_->queue_busy = queue_busy_mask();
    load_ready_now = !reset_active && chance(ready_percent);
    m_->load_ready = load_ready_now;
    desc_ready_now = !reset_active && chance(ready_percent);
    m_->desc_req_ready = desc_ready_now;
    stat_ready_now = !reset_active && chance(ready_percent);
    m_->stat_req_ready = stat_ready_now;
    m_->ntt_busy = chance(50);
    m_->dp_idle = chance(30);
    if (!reset_active) {
      busy_driven += m_->ntt_busy;
      idle_driven += m_->dp_idle;
    }

    // Offer a completion, oldest job of a random queue whose head is done
    if (!cpl_offer && !reset_active) {
      std::vector<size_t> heads;
      for (int q = 0; q < kQueues; ++q) {
        for (size_t i = 0; i < jobs.size(); ++i) {
          if (jobs[i].queue == q) {
            if (jobs[i].finish <= cycle_) heads.push_back(i);
            break;
          }
        }
      }
      if (!heads.empty() && chance(80)) {
        cpl_job = heads[rand(heads.size())];
        Job& j = jobs[cpl_job];
        Record r;
        r.status = j.aborted ? kStAborted : j.status;
        r.queue = uint8_t(j.queue);
        r.slot = uint8_t(get_bits(j.desc, 8, 3));
        r.opcode = uint8_t(get_bits(j.desc, 0, 8));
        r.tag = uint32_t(get_bits(j.desc, 384, 32));
        r.gen = 0x100 + j.queue;
        r.detail = r.status == kStMemError ? 0x2 : 0;
        r.start = j.accept;
        r.end = cycle_;
        r.index = j.index;
        cpl_line = pack_record(r);
        cpl_irq = get_bits(j.desc, 35, 1);
        job_records[{j.queue, j.index}] = r;
        cpl_offer = true;
      }
    }
    m_->cpl_valid = cpl_offer;
    if (cpl_offer) {
      m_->cpl_queue = jobs[cpl_job].queue;
      m_->cpl_irq = cpl_irq;
      to_wide(m_->cpl_record, cpl_line);
    }

    // Finish a parameter load
    load_done_now = false;
    for (int q = 0; q < kQueues && !load_done_now && !reset_active; ++q) {
      if (loads[q].valid && loads[q].done_time <= cycle_) {
        load_done_now = true;
        load_done_queue = q;
      }
    }
    m_->load_done_valid = load_done_now;
    if (load_done_now) {
      Load& l = loads[load_done_queue];
      bool ok = !bad_images.count(l.addr);
      uint8_t status = l.aborted ? kStAborted : ok ? kStOk : kStParamCrc;
      if (status == kStOk) ++slot_gen[l.slot];
      m_->load_done_queue = load_done_queue;
      m_->load_done_status = status;
      m_->load_done_detail = 0;
      m_->load_done_slot = l.slot;
      m_->load_done_gen = slot_gen[l.slot];
      qref[load_done_queue].load_outcomes.push_back(status);
      qref[load_done_queue].load_gens.push_back(slot_gen[l.slot]);
    }

    // Return a descriptor
    m_->desc_rsp_valid = 0;
    if (desc_busy && desc_due <= cycle_) {
      m_->desc_rsp_valid = 1;
      Line line = mem.count(desc_addr) ? mem[desc_addr] : Line{};
      to_wide(m_->desc_rsp_data, line);
      m_->desc_rsp_resp = error_addrs.count(desc_addr) ? 2 : 0;
    }
    m_->stat_done_valid = 0;
    if (stat_busy && stat_due <= cycle_) {
      m_->stat_done_valid = 1;
      m_->stat_done_resp = stat_write_error ? 2 : 0;
    }
    for (int s = 0; s < 8; ++s) {
      uint64_t state = (uint64_t(slot_gen[s]) << 32) | (slot_gen[s] ? 1 : 0) | (uint64_t(s & 1) << 1) |
                       (uint64_t(s) << 8);
      m_->slot_state[2 * s] = uint32_t(state);
      m_->slot_state[2 * s + 1] = uint32_t(state >> 32);
    }
  }

  void sample_and_update() {
    if (!m_->rst_n) return;
    // Sequencer launches
    if (m_->job_valid && job_ready_now) {
      int q = m_->job_queue;
      Job j;
      j.queue = q;
      j.index = m_->job_index;
      j.desc = from_wide(m_->job_desc);
      j.accept = cycle_;
      j.finish = cycle_ + job_min + rand(job_span);
      j.status = chance(8) ? kStMemError : kStOk;
      check(ctx_free_now, "job offered only with a free context");
      check(!get_bits(j.desc, 34, 1) || !(queue_busy_mask() >> q & 1), "fenced job waits for its queue");
      check(!load_unwritten[q], "job waits for the record of its queue's load", j.index);
      uint8_t op = uint8_t(get_bits(j.desc, 0, 8));
      check(op == kOpKs || op == kOpRot, "only KS and ROT reach the sequencer", op);
      auto it = qref[q].descs.find(j.index);
      check(it != qref[q].descs.end() && it->second == j.desc, "launched descriptor matches the ring",
            j.index);
      jobs.push_back(j);
      launches.push_back({cycle_, q});
    }
    if (m_->abort_valid) {
      abort_seen = cycle_;
      // The parameter unit cancels the queue's load unless it finishes now; one
      // that would finish in the next cycle may still commit
      Load& l = loads[m_->abort_queue];
      bool finishing = load_done_now && load_done_queue == m_->abort_queue;
      if (l.valid && !finishing && !(l.done_time <= cycle_ + 1 && chance(50))) {
        l.aborted = true;
        l.done_time = std::min<uint64_t>(l.done_time, cycle_ + 1 + rand(abort_delay));
      }
      for (auto& j : jobs) {
        if (j.queue == m_->abort_queue && !(cpl_offer && &j == &jobs[cpl_job])) {
          j.aborted = true;
          j.finish = std::min<uint64_t>(j.finish, cycle_ + 1 + rand(5));
        }
      }
    }
    if (cpl_offer && m_->cpl_ready) {
      jobs.erase(jobs.begin() + long(cpl_job));
      cpl_offer = false;
    }
    // Parameter loads
    if (m_->load_valid && load_ready_now) {
      int q = m_->load_queue;
      check(!loads[q].valid, "one load per queue");
      check(!(queue_busy_mask() >> q & 1), "load waits for its queue");
      check(!load_unwritten[q], "load waits for the record of its queue's last load");
      load_unwritten[q] = true;
      load_launches.push_back({cycle_, q});
      loads[q].valid = true;
      loads[q].aborted = false;
      loads[q].slot = m_->load_slot;
      loads[q].addr = m_->load_addr;
      loads[q].done_time = cycle_ + load_min + rand(load_span);
    }
    if (load_done_now) {
      loads[load_done_queue].valid = false;
      load_dones.push_back({cycle_, load_done_queue});
    }
    // Descriptor and status clients
    if (desc_busy && m_->desc_rsp_valid) desc_busy = false;
    if (m_->desc_req_valid && desc_ready_now) {
      ++desc_requests;
      check(!desc_busy, "one descriptor fetch outstanding");
      desc_busy = true;
      desc_addr = m_->desc_req_addr;
      desc_due = cycle_ + uint64_t(desc_min) + rand(uint32_t(desc_span));
    }
    if (stat_busy && m_->stat_done_valid) {
      stat_busy = false;
      if (stat_opcode == kOpLoad) {
        load_unwritten[stat_queue] = false;
        load_writes.push_back({cycle_, stat_queue});
      }
    }
    if (m_->stat_req_valid && stat_ready_now) {
      ++stat_requests;
      check(!stat_busy, "one record write outstanding");
      Line line = from_wide(m_->stat_req_data);
      mem[m_->stat_req_addr] = line;
      stat_busy = true;
      stat_due = cycle_ + uint64_t(stat_min) + rand(uint32_t(stat_span));
      stat_queue = int(get_bits(line, 8, 2));
      stat_opcode = uint8_t(get_bits(line, 16, 8));
    }
  }

  // AXI4-Lite master, one access at a time
  uint32_t last_resp = 0;
  // Cycles with ntt_busy and dp_idle high, in total and before the last accepted read address
  uint64_t busy_driven = 0, idle_driven = 0;
  uint64_t busy_at_read = 0, idle_at_read = 0;
  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    bool aw_done = false, w_done = false;
    int aw_delay = rand(3), w_delay = rand(3);
    while (!aw_done || !w_done) {
      m_->s_axil_awvalid = !aw_done && aw_delay <= 0;
      m_->s_axil_awaddr = addr;
      m_->s_axil_awprot = 0;
      m_->s_axil_wvalid = !w_done && w_delay <= 0;
      m_->s_axil_wdata = data;
      m_->s_axil_wstrb = strb;
      m_->s_axil_bready = 0;
      bool aw_fire = false, w_fire = false;
      tick([&] {
        aw_fire = m_->s_axil_awvalid && m_->s_axil_awready;
        w_fire = m_->s_axil_wvalid && m_->s_axil_wready;
      });
      aw_done |= aw_fire;
      w_done |= w_fire;
      --aw_delay;
      --w_delay;
    }
    m_->s_axil_awvalid = 0;
    m_->s_axil_wvalid = 0;
    for (;;) {
      m_->s_axil_bready = chance(70);
      bool fire = false;
      tick([&] {
        fire = m_->s_axil_bvalid && m_->s_axil_bready;
        last_resp = m_->s_axil_bresp;
      });
      if (fire) break;
    }
    m_->s_axil_bready = 0;
  }

  uint32_t read(uint32_t addr, int delay = -1) {
    if (delay < 0) delay = int(rand(3));
    for (;;) {
      m_->s_axil_arvalid = delay <= 0;
      m_->s_axil_araddr = addr;
      m_->s_axil_arprot = 0;
      bool fire = false;
      tick([&] {
        fire = m_->s_axil_arvalid && m_->s_axil_arready;
        if (fire) {
          busy_at_read = busy_driven - m_->ntt_busy;
          idle_at_read = idle_driven - m_->dp_idle;
        }
      });
      --delay;
      if (fire) break;
    }
    m_->s_axil_arvalid = 0;
    uint32_t data = 0;
    for (;;) {
      m_->s_axil_rready = chance(70);
      bool fire = false;
      tick([&] {
        fire = m_->s_axil_rvalid && m_->s_axil_rready;
        data = m_->s_axil_rdata;
        last_resp = m_->s_axil_rresp;
      });
      if (fire) break;
    }
    m_->s_axil_rready = 0;
    return data;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

  // Host helpers
  uint32_t qreg(int q, uint32_t off) { return kQBase + kQStride * uint32_t(q) + off; }

  void setup_queue(int q, uint64_t base, uint32_t size) {
    qref[q].base = base;
    qref[q].size = size;
    write(qreg(q, kQBaseLo), uint32_t(base));
    write(qreg(q, kQBaseHi), uint32_t(base >> 32));
    write(qreg(q, kQSize), size);
  }

  // Address of the ring entry that holds a queue's descriptor index
  uint64_t desc_slot_addr(int q, uint32_t index) const {
    return qref[q].base + uint64_t(index % (1u << qref[q].size)) * 64;
  }

  void setup_ring(uint32_t size) {
    s_size = size;
    write(kSBaseLo, uint32_t(kStatBase));
    write(kSBaseHi, uint32_t(kStatBase >> 32));
    write(kSSize, size);
  }

  Line make_desc(uint8_t opcode, int q, uint32_t index) {
    Line d{};
    set_bits(d, 0, 8, opcode);
    set_bits(d, 8, 3, rand(8));
    set_bits(d, 34, 1, chance(20));
    set_bits(d, 35, 1, chance(25));
    set_bits(d, 64, 64, opcode == kOpLoad ? (chance(30) ? 0x5000'0000ull : 0x4000'0000ull) : 0x1000ull * rand(64));
    set_bits(d, 384, 32, (uint32_t(q) << 24) | index);
    return d;
  }

  // Submit one PARAM_LOAD for a given slot
  void submit_load(int q, int slot, bool ring = true) {
    QueueRef& r = qref[q];
    uint32_t index = r.prod;
    Line d = make_desc(kOpLoad, q, index);
    set_bits(d, 8, 3, uint64_t(slot));
    set_bits(d, 64, 64, 0x4000'0000ull + 0x1000ull * uint64_t(q));
    r.descs[index] = d;
    mem[desc_slot_addr(q, index)] = d;
    r.prod += 1;
    if (ring) write(qreg(q, kQProd), r.prod);
  }

  // Find the record of one descriptor in the status ring
  bool find_record(int q, uint32_t index, Line& out) {
    uint32_t entries = 1u << s_size;
    for (uint32_t i = 0; i < entries; ++i) {
      auto it = mem.find(kStatBase + uint64_t(i) * 64);
      if (it == mem.end()) continue;
      if (int(get_bits(it->second, 8, 2)) == q && uint32_t(get_bits(it->second, 256, 32)) == index &&
          uint8_t(get_bits(it->second, 16, 8)) == kOpLoad) {
        out = it->second;
        return true;
      }
    }
    return false;
  }

  uint8_t random_opcode() {
    uint32_t r = rand(100);
    if (r < 65) return kOpKs;
    if (r < 80) return kOpRot;
    if (r < 92) return kOpLoad;
    return uint8_t(4 + rand(200));
  }

  // Submit descriptors and ring the doorbell
  void submit(int q, int count, bool ring = true, int opcode = -1) {
    QueueRef& r = qref[q];
    for (int i = 0; i < count; ++i) {
      uint32_t index = r.prod + uint32_t(i);
      Line d = make_desc(opcode < 0 ? random_opcode() : uint8_t(opcode), q, index);
      r.descs[index] = d;
      mem[desc_slot_addr(q, index)] = d;
    }
    r.prod += uint32_t(count);
    if (ring) write(qreg(q, kQProd), r.prod);
  }

  // Read and check every new record
  void consume_records(int max = 1 << 30) {
    uint32_t prod = read(kSProd);
    uint32_t entries = 1u << s_size;
    int taken = 0;
    while (s_cons != prod && taken < max) {
      Line line = mem[kStatBase + uint64_t(s_cons % entries) * 64];
      check_record(line, s_cons);
      ++s_cons;
      ++taken;
    }
    write(kSCons, s_cons);
  }

  void check_record(const Line& line, uint32_t ring_index) {
    ++records_checked;
    uint32_t phase = uint32_t(get_bits(line, 31, 1));
    check(phase == (((ring_index >> s_size) & 1) ^ 1), "record PHASE", phase, ring_index);
    int q = int(get_bits(line, 8, 2));
    ++records_per_queue[q];
    QueueRef& r = qref[q];
    uint32_t index = uint32_t(get_bits(line, 256, 32));
    uint8_t status = uint8_t(get_bits(line, 0, 8));
    check(index == r.next_record, "records of a queue in descriptor order", index, r.next_record);
    Line body = line;
    set_bits(body, 31, 1, 0);
    seen_records[{q, index}] = line;
    if (status == kStDescError) {
      ++desc_error_records[{q, index}];
      Record want;
      want.status = kStDescError;
      want.queue = uint8_t(q);
      want.detail = 2;
      want.index = index;
      want.start = want.end = get_bits(line, 128, 64);
      check(body == pack_record(want), "DESC_ERROR record fields", q, index);
      return;
    }
    ++r.next_record;
    auto it = r.descs.find(index);
    if (it == r.descs.end()) {
      check(false, "record for an unknown descriptor", index);
      return;
    }
    const Line& d = it->second;
    uint8_t op = uint8_t(get_bits(d, 0, 8));
    if (op == kOpKs || op == kOpRot) {
      auto jr = job_records.find({q, index});
      check(jr != job_records.end() && body == pack_record(jr->second), "job record as completed", q, index);
      if (jr != job_records.end() && jr->second.status == kStOk) ++jobs_ok;
    } else if (op == kOpLoad) {
      Record want;
      check(!r.load_outcomes.empty(), "load record after a load");
      if (r.load_outcomes.empty()) return;
      want.status = r.load_outcomes.front();
      want.gen = r.load_gens.front();
      r.load_outcomes.pop_front();
      r.load_gens.pop_front();
      want.queue = uint8_t(q);
      want.slot = uint8_t(get_bits(d, 8, 3));
      want.opcode = op;
      want.tag = uint32_t(get_bits(d, 384, 32));
      want.index = index;
      want.start = get_bits(line, 128, 64);
      want.end = get_bits(line, 192, 64);
      check(want.end > want.start, "load record END after START", want.end, want.start);
      check(body == pack_record(want), "PARAM_LOAD record fields", q, index);
    } else {
      Record want;
      want.status = kStBadOpcode;
      want.queue = uint8_t(q);
      want.slot = uint8_t(get_bits(d, 8, 3));
      want.opcode = op;
      want.tag = uint32_t(get_bits(d, 384, 32));
      want.index = index;
      want.start = want.end = get_bits(line, 128, 64);
      check(body == pack_record(want), "BAD_OPCODE record fields", q, index);
    }
  }

  // Run until every queue has retired what it holds
  bool settle(int budget = 200000) {
    for (int i = 0; i < budget; i += 50) {
      idle(40);
      consume_records();
      bool done = true;
      for (int q = 0; q < kQueues; ++q) {
        uint32_t status = read(qreg(q, kQStatus));
        if (status & kStRunning) done &= (read(qreg(q, kQCons)) == qref[q].prod);
        if (status & (kStDraining | kStAborting)) done = false;
      }
      done &= jobs.empty() && !cpl_offer;
      for (auto& l : loads) done &= !l.valid;
      if (done) {
        idle(100);
        consume_records();
        return true;
      }
    }
    return false;
  }

  bool all_recorded() {
    for (int q = 0; q < kQueues; ++q)
      if (qref[q].next_record != qref[q].prod) return false;
    return true;
  }
};

// ---------------------------------------------------------------------------

void test_registers(Bench& b) {
  std::printf("registers: reset values, access types and responses\n");
  b.reset(20);
  // First access in the cycle after reset
  uint32_t id = b.read(kId, 0);
  b.check(id == 0x534B4247 && b.last_resp == 0, "ID right after reset", id, 0x534B4247);
  uint32_t config = b.read(kConfig);
  b.check(config == kConfigValue, "CONFIG value", config, kConfigValue);
  b.check(b.read(kIrqStatus) == 0 && b.read(kIrqEnable) == 0, "IRQ registers reset to zero");
  for (int q = 0; q < kQueues; ++q) {
    b.check(b.read(b.qreg(q, kQStatus)) == kStPaused, "queue paused after reset", q);
    for (uint32_t off : {kQBaseLo, kQBaseHi, kQSize, kQProd, kQCons, kQCtrl})
      b.check(b.read(b.qreg(q, off)) == 0 && b.last_resp == 0, "queue register zero after reset", off);
  }
  for (uint32_t a : {kSBaseLo, kSBaseHi, kSSize, kSProd, kSCons})
    b.check(b.read(a) == 0, "ring register zero after reset", a);
  for (int s = 0; s < 8; ++s) {
    b.read(kPBase + 0x10 * s);
    b.check(b.last_resp == 0, "slot state mapped");
    b.read(kPBase + 0x10 * s + 8);
    b.check(b.last_resp == 3, "slot +8 unmapped", b.last_resp, 3);
  }
  // Read-write registers and masks
  b.write(b.qreg(1, kQBaseLo), 0xFFFF'FFFF);
  b.check(b.last_resp == 0, "write OKAY");
  b.check(b.read(b.qreg(1, kQBaseLo)) == 0xFFFF'FFC0, "base low bits read zero");
  b.write(b.qreg(1, kQBaseHi), 0x1234'5678);
  b.check(b.read(b.qreg(1, kQBaseHi)) == 0x1234'5678, "base high");
  b.write(b.qreg(1, kQSize), 17);
  b.check(b.read(b.qreg(1, kQSize)) == 0, "size 17 ignored");
  b.write(b.qreg(1, kQSize), 16);
  b.check(b.read(b.qreg(1, kQSize)) == 16, "size 16 kept");
  b.write(b.qreg(1, kQSize), 0);
  b.check(b.read(b.qreg(1, kQSize)) == 16, "size 0 ignored");
  b.write(b.qreg(1, kQCons), 5);
  b.check(b.read(b.qreg(1, kQCons)) == 0, "CONS read only");
  b.write(kIrqEnable, 0xFF);
  b.check(b.read(kIrqEnable) == 0xF, "IRQ_ENABLE bits 3:0");
  b.write(kId, 0);
  b.check(b.last_resp == 0 && b.read(kId) == 0x534B4247, "ID write ignored with OKAY");
  // Responses
  b.read(0x001);
  b.check(b.last_resp == 2, "misaligned read SLVERR", b.last_resp, 2);
  b.check(b.read(0x002) == 0, "misaligned read data zero");
  b.read(0x008);
  b.check(b.last_resp == 3, "unmapped read DECERR", b.last_resp, 3);
  b.read(0x11C);
  b.check(b.last_resp == 3, "queue +0x1C unmapped", b.last_resp, 3);
  b.read(0xFFC);
  b.check(b.last_resp == 3, "top address unmapped", b.last_resp, 3);
  b.write(b.qreg(2, kQBaseHi), 0xAAAA'5555, 0x3);
  b.check(b.last_resp == 2, "partial strobes SLVERR", b.last_resp, 2);
  b.check(b.read(b.qreg(2, kQBaseHi)) == 0, "partial strobes have no effect");
  b.write(0x0FE, 1, 0x3);
  b.check(b.last_resp == 2, "misaligned partial write SLVERR");
  b.write(0x800, 1, 0x3);
  b.check(b.last_resp == 3, "unmapped partial write DECERR");
  // Counters run
  uint32_t c0 = b.read(kCycleLo);
  uint32_t c1 = b.read(kCycleLo);
  b.check(c1 > c0, "cycle counter runs", c1, c0);
  b.check(b.read(kCycleHi) == 0, "cycle high word");
  // RUN ignored without ring sizes
  b.write(b.qreg(0, kQCtrl), kRun);
  b.check(b.read(b.qreg(0, kQStatus)) == kStPaused, "RUN ignored while sizes are zero");
  b.write(kIrqEnable, 0);
}

void test_traffic(Bench& b, int per_queue) {
  std::printf("traffic: four queues, %d descriptors each, ring of 8 records\n", per_queue);
  b.reset(20);
  b.setup_ring(3);
  for (int q = 0; q < kQueues; ++q) {
    b.setup_queue(q, 0x1000'0000ull * (q + 1), q == 3 ? 1 : 3);
    b.write(b.qreg(q, kQCtrl), kRun);
    b.check(b.read(b.qreg(q, kQStatus)) == kStRunning, "queue running", q);
  }
  b.write(kIrqEnable, 0xF);
  int remaining[kQueues];
  for (int q = 0; q < kQueues; ++q) remaining[q] = per_queue;
  bool any = true;
  while (any) {
    any = false;
    for (int q = 0; q < kQueues; ++q) {
      if (!remaining[q]) continue;
      any = true;
      uint32_t cons = b.read(b.qreg(q, kQCons));
      uint32_t space = (1u << b.qref[q].size) - (b.qref[q].prod - cons);
      int n = std::min<int>(remaining[q], int(std::min<uint32_t>(space, 1 + b.rand(4))));
      if (n > 0) {
        b.submit(q, n);
        remaining[q] -= n;
      }
    }
    b.idle(int(b.rand(60)));
    if (b.chance(50)) b.consume_records(int(b.rand(4)));
  }
  b.check(b.settle(), "traffic settles");
  b.check(b.all_recorded(), "every descriptor has one record");
  uint32_t jobs = b.read(kJobs);
  b.check(jobs == b.jobs_ok, "JOBS counts KS and ROT records with OK", jobs, b.jobs_ok);
  uint32_t irq_status = b.read(kIrqStatus);
  b.check((irq_status & (kIrqRecord | kIrqError)) == (kIrqRecord | kIrqError), "RECORD and ERROR causes",
          irq_status);
  b.check(b.m_->irq == 1, "irq level with enabled causes");
  b.write(kIrqStatus, 0xF);
  b.check(b.read(kIrqStatus) == 0, "IRQ_STATUS write 1 to clear");
  b.check(b.m_->irq == 0, "irq low after clear");
}

void test_full_ring(Bench& b) {
  std::printf("full status ring: records held back, RING_FULL raised\n");
  b.reset(20);
  b.setup_ring(1);
  b.setup_queue(0, 0x1000'0000ull, 4);
  b.write(b.qreg(0, kQCtrl), kRun);
  b.submit(0, 6);
  b.idle(3000);
  uint32_t prod = b.read(kSProd);
  b.check(prod == 2, "ring of two holds two records", prod, 2);
  b.check(b.read(kIrqStatus) & kIrqRingFull, "RING_FULL cause");
  b.check(b.read(b.qreg(0, kQCons)) <= 6, "consumer index sane");
  b.check(b.settle(), "ring drains");
  b.check(b.all_recorded(), "every descriptor recorded after a full ring");
}

void test_pause_drain(Bench& b) {
  std::printf("pause, then drain with a doorbell during the drain\n");
  b.reset(20);
  b.setup_ring(4);
  b.setup_queue(1, 0x2000'0000ull, 5);
  b.setup_queue(2, 0x3000'0000ull, 5);
  b.write(b.qreg(1, kQCtrl), kRun);
  b.write(b.qreg(2, kQCtrl), kRun);
  b.submit(2, 10);
  b.submit(1, 6);
  b.idle(50);
  b.write(b.qreg(1, kQCtrl), kPause);
  b.check(b.read(b.qreg(1, kQStatus)) == kStPaused, "PAUSE takes effect");
  uint32_t cons = b.read(b.qreg(1, kQCons));
  b.submit(1, 4);
  b.idle(800);
  b.consume_records();
  b.check(b.read(b.qreg(1, kQCons)) == cons, "paused queue launches nothing", b.read(b.qreg(1, kQCons)), cons);
  // Drain to the doorbell value seen now
  b.write(kIrqStatus, 0xF);
  uint32_t target = b.qref[1].prod;
  b.write(b.qreg(1, kQCtrl), kDrain);
  b.submit(1, 3);
  bool paused = false;
  for (int i = 0; i < 400 && !paused; ++i) {
    b.idle(20);
    b.consume_records();
    paused = b.read(b.qreg(1, kQStatus)) == kStPaused;
  }
  b.check(paused, "drain ends paused");
  uint32_t cons_after = b.read(b.qreg(1, kQCons));
  b.check(cons_after == target, "drain stops at its target", cons_after, target);
  b.check(b.qref[1].next_record == target, "drained descriptors all recorded", b.qref[1].next_record, target);
  b.check(b.read(kIrqStatus) & kIrqStopped, "STOPPED after drain");
  b.write(b.qreg(1, kQCtrl), kRun);
  b.check(b.settle(), "doorbell kept for RUN");
  b.check(b.all_recorded(), "every descriptor recorded after drain");
}

void test_abort(Bench& b) {
  std::printf("abort of one queue with long jobs in flight\n");
  b.reset(20);
  b.setup_ring(4);
  b.setup_queue(0, 0x1000'0000ull, 4);
  b.setup_queue(3, 0x4000'0000ull, 4);
  b.write(b.qreg(0, kQCtrl), kRun);
  b.write(b.qreg(3, kQCtrl), kRun);
  b.job_min = 2000;
  b.job_span = 10;
  b.submit(0, 6);
  b.submit(3, 3);
  b.idle(200);
  b.write(kIrqStatus, 0xF);
  b.write(b.qreg(0, kQCtrl), kAbort);
  b.job_min = 5;
  b.job_span = 60;
  bool paused = false;
  for (int i = 0; i < 400 && !paused; ++i) {
    b.idle(20);
    b.consume_records();
    paused = b.read(b.qreg(0, kQStatus)) == kStPaused;
  }
  b.check(paused, "abort ends paused");
  b.check(b.read(kIrqStatus) & kIrqStopped, "STOPPED after abort");
  uint32_t cons = b.read(b.qreg(0, kQCons));
  b.check(b.qref[0].next_record == cons, "every launched descriptor of the aborted queue recorded",
          b.qref[0].next_record, cons);
  int aborted = 0;
  for (auto& [key, rec] : b.job_records)
    if (key.first == 0 && rec.status == kStAborted) ++aborted;
  b.check(aborted > 0, "ABORTED records written", aborted);
  b.write(b.qreg(0, kQCtrl), kRun);
  b.check(b.settle(), "aborted queue runs again");
  b.check(b.all_recorded(), "every descriptor recorded after abort");
}

void test_fetch_error(Bench& b) {
  std::printf("descriptor fetch error, then retry\n");
  b.reset(20);
  b.setup_ring(3);
  b.setup_queue(2, 0x3000'0000ull, 3);
  b.write(b.qreg(2, kQCtrl), kRun);
  b.submit(2, 3, false);
  uint64_t bad = 0x3000'0000ull + 2 * 64;
  b.error_addrs.insert(bad);
  b.write(b.qreg(2, kQProd), b.qref[2].prod);
  bool stopped = false;
  for (int i = 0; i < 200 && !stopped; ++i) {
    b.idle(20);
    stopped = b.read(b.qreg(2, kQStatus)) == (kStPaused | kStFetchError);
  }
  b.check(stopped, "fetch error pauses with FETCH_ERROR");
  b.idle(300);
  b.consume_records();
  b.check(b.read(b.qreg(2, kQCons)) == 2, "CONS stays at the failed index");
  b.check(b.read(kIrqStatus) & kIrqStopped, "STOPPED after a fetch error");
  b.error_addrs.clear();
  b.write(b.qreg(2, kQCtrl), kRun);
  b.check(b.read(b.qreg(2, kQStatus)) == kStRunning, "RUN clears FETCH_ERROR");
  b.check(b.settle(), "queue resumes after the error");
  b.check(b.all_recorded(), "every descriptor recorded after a fetch error");
}

void test_reset_midtraffic(Bench& b) {
  std::printf("reset in mid-traffic, access in the first cycle after\n");
  b.reset(20);
  b.setup_ring(3);
  for (int q = 0; q < kQueues; ++q) {
    b.setup_queue(q, 0x1000'0000ull * (q + 1), 3);
    b.write(b.qreg(q, kQCtrl), kRun);
    b.submit(q, 5);
  }
  b.idle(150);
  b.reset(16);
  // First read right after reset
  b.check(b.read(b.qreg(0, kQStatus), 0) == kStPaused, "paused after reset");
  b.check(b.read(kSProd) == 0 && b.read(b.qreg(3, kQProd)) == 0, "indices zero after reset");
  // Run again from scratch
  b.setup_ring(3);
  b.setup_queue(0, 0x1000'0000ull, 3);
  b.write(b.qreg(0, kQCtrl), kRun);
  b.submit(0, 5);
  b.check(b.settle(), "traffic after reset settles");
  b.check(b.all_recorded(), "every descriptor recorded after reset");
}

void test_abort_launch_race(Bench& b) {
  std::printf("abort racing the launch of its own descriptor and another queue's, 40 offsets\n");
  b.reset(20);
  b.setup_ring(4);
  b.setup_queue(0, 0x1000'0000ull, 4);
  b.setup_queue(1, 0x2000'0000ull, 4);
  b.write(b.qreg(1, kQCtrl), kRun);
  uint32_t launched = 0, left = 0;
  for (int offset = 0; offset < 40; ++offset) {
    // Ring both doorbells, then abort queue 0 while its fetch and both launches are near
    b.write(b.qreg(0, kQCtrl), kRun);
    uint32_t cons = b.read(b.qreg(0, kQCons));
    uint32_t other = b.qref[1].prod;
    b.job_min = 400;
    b.job_span = 10;
    b.submit(0, 1, true, kOpKs);
    b.submit(1, 1, true, kOpKs);
    b.idle(offset);
    b.write(b.qreg(0, kQCtrl), kAbort);
    b.job_min = 5;
    b.job_span = 60;
    bool paused = false;
    for (int i = 0; i < 200 && !paused; ++i) {
      b.idle(10);
      b.consume_records();
      paused = b.read(b.qreg(0, kQStatus)) == kStPaused;
    }
    b.check(paused, "abort ends paused", uint64_t(offset));
    b.consume_records();

    // Expect an ABORTED record for a taken job, or the descriptor still in the ring
    uint32_t after = b.read(b.qreg(0, kQCons));
    b.check(b.qref[0].next_record == after, "one record per launched descriptor", b.qref[0].next_record,
            after);
    if (after == cons + 1) {
      ++launched;
      auto it = b.job_records.find({0, cons});
      b.check(it != b.job_records.end() && it->second.status == kStAborted, "taken job ends ABORTED",
              uint64_t(offset));
    } else {
      ++left;
      b.check(after == cons, "dropped descriptor stays in the ring", after, cons);
    }

    // Run the queue again and check the other queue was not touched
    b.write(b.qreg(0, kQCtrl), kRun);
    b.check(b.settle(), "queues settle after the abort", uint64_t(offset));
    b.check(b.all_recorded(), "every descriptor recorded after the abort", uint64_t(offset));
    auto it = b.job_records.find({1, other});
    b.check(it != b.job_records.end() && it->second.status != kStAborted, "other queue not aborted",
            uint64_t(offset));
  }
  std::printf("  taken before the abort %u times, left in the ring %u times\n", launched, left);
  b.check(launched > 0 && left > 0, "offsets straddle the launch", launched, left);
}


// Abort the queue and wait for PAUSED, checking it stays ABORTING while its load is out
bool abort_and_wait(Bench& b, int q, int budget = 400) {
  b.write(b.qreg(q, kQCtrl), kAbort);
  for (int i = 0; i < budget; ++i) {
    b.idle(10);
    b.consume_records();
    uint32_t status = b.read(b.qreg(q, kQStatus));
    if (status & kStAborting) {
      b.check(true, "aborting");
      continue;
    }
    b.check(!b.loads[q].valid, "abort ends only after the load's done");
    b.consume_records();
    return status == kStPaused;
  }
  return false;
}

void test_abort_parked_load(Bench& b) {
  std::printf("abort of a queue whose parameter load is parked\n");
  b.reset(20);
  b.setup_ring(4);
  b.setup_queue(2, 0x3000'0000ull, 3);
  b.write(b.qreg(2, kQCtrl), kRun);
  // The load stays parked until the abort
  b.load_min = 100000;
  b.load_span = 1;
  uint32_t index = b.qref[2].prod;
  b.submit_load(2, 3);
  b.submit(2, 2, true, kOpKs);
  b.idle(200);
  b.check(b.loads[2].valid, "load taken and parked");
  b.check(b.read(b.qreg(2, kQCons)) == index + 1, "queue holds the descriptors after the load");
  uint32_t gen = b.slot_gen[3];
  // Report the cancel late, so the queue visibly waits for it
  b.abort_delay = 300;
  b.check(abort_and_wait(b, 2), "abort ends paused");
  b.abort_delay = 6;
  b.load_min = 3;
  b.load_span = 40;
  Line rec{};
  b.check(b.find_record(2, index, rec), "record of the aborted load");
  b.check(get_bits(rec, 0, 8) == kStAborted && get_bits(rec, 64, 32) == gen && get_bits(rec, 10, 3) == 3,
          "ABORTED record with the slot generation", get_bits(rec, 0, 8), kStAborted);
  b.check(b.read(b.qreg(2, kQCons)) == index + 1, "descriptors after the load stay in the ring");
  b.check(b.qref[2].next_record == index + 1, "one record for the load", b.qref[2].next_record, index + 1);
  b.write(b.qreg(2, kQCtrl), kRun);
  b.check(b.settle(), "queue runs again");
  b.check(b.all_recorded(), "every descriptor recorded after the abort");
}

void test_abort_running_load(Bench& b) {
  std::printf("abort swept over a running parameter load and its commit\n");
  b.reset(20);
  b.setup_ring(4);
  b.setup_queue(1, 0x2000'0000ull, 3);
  int outcome[2] = {0, 0};
  for (int offset = 0; offset < 40; ++offset) {
    b.write(b.qreg(1, kQCtrl), kRun);
    b.load_min = 30;
    b.load_span = 1;
    uint32_t index = b.qref[1].prod;
    uint32_t gen = b.slot_gen[5];
    size_t dones = b.load_dones.size();
    b.submit_load(1, 5);
    b.submit(1, 1, true, kOpKs);
    b.idle(offset);
    bool paused = abort_and_wait(b, 1);
    b.check(paused, "abort ends paused", uint64_t(offset));
    b.load_min = 3;
    b.load_span = 40;
    int count = 0;
    for (size_t i = dones; i < b.load_dones.size(); ++i) count += b.load_dones[i].second == 1;
    uint32_t after = b.read(b.qreg(1, kQCons));
    if (after == index) {
      b.check(count == 0, "no load when the descriptor stayed in the ring", uint64_t(count));
    } else {
      b.check(count == 1, "one done for the load", uint64_t(count), 1);
      Line rec{};
      b.check(b.find_record(1, index, rec), "record of the load", uint64_t(offset));
      uint8_t status = uint8_t(get_bits(rec, 0, 8));
      uint32_t rec_gen = uint32_t(get_bits(rec, 64, 32));
      if (status == kStOk) {
        ++outcome[0];
        b.check(rec_gen == gen + 1 && b.slot_gen[5] == gen + 1, "OK load committed", rec_gen, gen + 1);
      } else {
        ++outcome[1];
        b.check(status == kStAborted, "load record OK or ABORTED", status, kStAborted);
        b.check(rec_gen == gen && b.slot_gen[5] == gen, "ABORTED load keeps the generation", rec_gen, gen);
      }
    }
    b.check(b.qref[1].next_record == after, "one record per launched descriptor", b.qref[1].next_record, after);
    b.write(b.qreg(1, kQCtrl), kRun);
    b.check(b.settle(), "queue settles after the abort", uint64_t(offset));
    b.check(b.all_recorded(), "every descriptor recorded", uint64_t(offset));
  }
  std::printf("  %d committed, %d aborted\n", outcome[0], outcome[1]);
  b.check(outcome[0] > 0 && outcome[1] > 0, "offsets straddle the commit", outcome[0], outcome[1]);
}

// Two loads back to back on one queue, then jobs that use them
void run_load_pair(Bench& b, int slot0, int slot1, bool full_ring) {
  b.reset(20);
  b.setup_ring(full_ring ? 1 : 4);
  b.setup_queue(0, 0x1000'0000ull, 3);
  b.setup_queue(1, 0x2000'0000ull, 3);
  b.write(b.qreg(0, kQCtrl), kRun);
  b.write(b.qreg(1, kQCtrl), kRun);
  if (full_ring) {
    // Fill the ring of two with queue 1's records so the first load's record waits
    b.submit(1, 2, true, kOpKs);
    b.idle(400);
    b.check(b.read(kSProd) == 2, "ring full before the loads", b.read(kSProd), 2);
  }
  b.load_min = 30;
  b.load_span = 1;
  size_t launches = b.load_launches.size();
  size_t writes = b.load_writes.size();
  uint32_t gen0 = b.slot_gen[slot0], gen1 = b.slot_gen[slot1];
  uint32_t index = b.qref[0].prod;
  b.submit_load(0, slot0, false);
  b.submit_load(0, slot1, false);
  b.submit(0, 2, true, kOpKs);
  if (full_ring) {
    b.idle(1500);
    b.check(b.load_launches.size() == launches + 1, "second load held while the first record waits",
            b.load_launches.size() - launches, 1);
    b.check(b.read(b.qreg(0, kQCons)) == index + 1, "queue holds the second load", b.read(b.qreg(0, kQCons)),
            index + 1);
  }
  b.check(b.settle(), "queue settles after two loads");
  b.load_min = 3;
  b.load_span = 40;
  // Wait out the slow record writes that settle() does not see
  b.idle(2 * b.stat_min + 100);
  b.consume_records();
  b.check(b.all_recorded(), "every descriptor recorded after two loads");

  // Check the launch and record order of the two loads
  b.check(b.load_launches.size() == launches + 2, "two loads launched", b.load_launches.size() - launches, 2);
  b.check(b.load_writes.size() == writes + 2, "two load records written", b.load_writes.size() - writes, 2);
  if (b.load_launches.size() == launches + 2 && b.load_writes.size() == writes + 2) {
    b.check(b.load_launches[launches + 1].first > b.load_writes[writes].first,
            "second load launched after the first record", b.load_launches[launches + 1].first,
            b.load_writes[writes].first);
  }

  // Check the generation each record carries
  uint32_t want0 = gen0 + 1;
  uint32_t want1 = (slot1 == slot0 ? want0 : gen1) + 1;
  Line rec0 = b.seen_records[{0, index}];
  Line rec1 = b.seen_records[{0, index + 1}];
  b.check(get_bits(rec0, 16, 8) == kOpLoad && get_bits(rec0, 0, 8) == kStOk && get_bits(rec0, 64, 32) == want0,
          "first load commits", get_bits(rec0, 64, 32), want0);
  b.check(get_bits(rec1, 16, 8) == kOpLoad && get_bits(rec1, 0, 8) == kStOk && get_bits(rec1, 64, 32) == want1,
          "second load commits", get_bits(rec1, 64, 32), want1);
  b.check(get_bits(rec1, 128, 64) > get_bits(rec0, 192, 64), "second START after the first END",
          get_bits(rec1, 128, 64), get_bits(rec0, 192, 64));
}

void test_load_pair(Bench& b) {
  std::printf("two parameter loads back to back on one queue\n");
  for (int latency : {2, 200}) {
    b.stat_min = latency;
    b.stat_span = 4;
    run_load_pair(b, 4, 4, false);
    run_load_pair(b, 4, 6, false);
  }
  b.stat_min = 2;
  b.stat_span = 20;
  run_load_pair(b, 2, 2, true);
  run_load_pair(b, 2, 7, true);
}

void test_abort_reassign(Bench& b) {
  std::printf("slot handed to another queue after an abort of its parked load\n");
  b.reset(20);
  b.setup_ring(4);
  b.setup_queue(1, 0x2000'0000ull, 3);
  b.setup_queue(2, 0x3000'0000ull, 3);
  b.write(b.qreg(1, kQCtrl), kRun);
  b.write(b.qreg(2, kQCtrl), kRun);
  // Queue 2's load to slot 3 is parked behind a running job
  b.load_min = 100000;
  b.load_span = 1;
  uint32_t index2 = b.qref[2].prod;
  b.submit_load(2, 3);
  b.idle(150);
  b.check(b.loads[2].valid, "queue 2 load parked");
  uint32_t gen = b.slot_gen[3];
  b.check(abort_and_wait(b, 2), "queue 2 aborted");
  // Queue 1 loads its own image into slot 3 and submits jobs
  b.load_min = 20;
  b.load_span = 20;
  uint32_t index1 = b.qref[1].prod;
  b.submit_load(1, 3);
  b.submit(1, 4, true, kOpKs);
  b.check(b.settle(), "queue 1 runs");
  b.load_min = 3;
  b.load_span = 40;
  Line rec2{}, rec1{};
  b.check(b.find_record(2, index2, rec2) && get_bits(rec2, 0, 8) == kStAborted && get_bits(rec2, 64, 32) == gen,
          "queue 2 load ABORTED with the old generation");
  b.check(b.find_record(1, index1, rec1) && get_bits(rec1, 0, 8) == kStOk && get_bits(rec1, 64, 32) == gen + 1,
          "queue 1 load commits the next generation");
  b.idle(2000);
  b.consume_records();
  b.check(b.slot_gen[3] == gen + 1, "slot 3 committed once", b.slot_gen[3], gen + 1);
  b.check(b.qref[2].next_record == index2 + 1, "no further record of queue 2", b.qref[2].next_record, index2 + 1);
  b.check(b.all_recorded(), "every descriptor recorded");
}

// Wait until the queue is PAUSED with no load, job or completion of its own left
bool wait_stopped(Bench& b, int q, int budget = 600) {
  for (int i = 0; i < budget; ++i) {
    b.idle(10);
    b.consume_records();
    uint32_t status = b.read(b.qreg(q, kQStatus));
    bool own_jobs = false;
    for (auto& j : b.jobs) own_jobs |= j.queue == q;
    if ((status & kStPaused) && !b.loads[q].valid && !own_jobs) {
      b.idle(2 * b.stat_min + 2 * b.stat_span + 100);
      b.consume_records();
      return true;
    }
  }
  return false;
}

// Queue 3 on a four-entry ring, with descriptor fetches slow enough to be overtaken
void start_error_sweep(Bench& b) {
  b.reset(20);
  b.setup_ring(4);
  b.setup_queue(3, 0x4000'0000ull, 4);
  b.desc_min = 6;
  b.desc_span = 3;
}

// Restore the default fetch and record delays
void end_error_sweep(Bench& b) {
  b.desc_min = 2;
  b.desc_span = 20;
  b.stat_min = 2;
  b.stat_span = 20;
}

// The descriptor after an older one fails its fetch while the older one is still out
void run_error_after(Bench& b, int q, uint8_t older, int offset, int& before, int& after) {
  b.write(b.qreg(q, kQCtrl), kRun);
  uint32_t index = b.qref[q].prod;
  if (older == kOpLoad) {
    b.load_min = offset;
    b.load_span = 1;
    b.submit_load(q, 1 + offset % 6, false);
  } else {
    b.job_min = offset;
    b.job_span = 1;
    b.submit(q, 1, false, older);
  }
  b.submit(q, 1, false, kOpKs);
  uint64_t bad = b.desc_slot_addr(q, index + 1);
  b.error_addrs.insert(bad);
  size_t dones = b.load_dones.size();
  uint64_t start = b.cycle_;
  b.write(b.qreg(q, kQProd), b.qref[q].prod);
  b.check(wait_stopped(b, q), "queue stops after the fetch error", uint64_t(offset));
  if (older == kOpLoad && b.load_dones.size() > dones) {
    if (b.load_dones[dones].first < start + 40) ++before; else ++after;
  }
  b.check(b.read(b.qreg(q, kQStatus)) == (kStPaused | kStFetchError), "PAUSED with FETCH_ERROR",
          b.read(b.qreg(q, kQStatus)), uint64_t(offset));
  b.check(b.read(b.qreg(q, kQCons)) == index + 1, "CONS at the failed index", b.read(b.qreg(q, kQCons)),
          index + 1);
  b.check(b.qref[q].next_record == index + 1, "older descriptor recorded", b.qref[q].next_record, index + 1);
  b.check(b.desc_error_records[{q, index + 1}] == 1, "one DESC_ERROR record for the failed fetch",
          uint64_t(b.desc_error_records[{q, index + 1}]), uint64_t(offset));
  b.error_addrs.erase(bad);
  b.load_min = 3;
  b.load_span = 40;
  b.job_min = 5;
  b.job_span = 60;
  b.write(b.qreg(q, kQCtrl), kRun);
  b.check(b.settle(), "queue runs after the retry", uint64_t(offset));
  b.check(b.all_recorded(), "every descriptor recorded after the retry", uint64_t(offset));
}

void test_error_after_load(Bench& b) {
  std::printf("fetch error on the descriptor after a PARAM_LOAD, swept over the load's done\n");
  start_error_sweep(b);
  int before = 0, after = 0;
  for (int offset = 1; offset < 41; ++offset) {
    b.stat_min = 2 + offset % 4;
    b.stat_span = 3;
    run_error_after(b, 3, kOpLoad, offset, before, after);
  }
  std::printf("  load done within 40 cycles of the doorbell %d times, later %d times\n", before, after);
  end_error_sweep(b);
}

void test_error_after_others(Bench& b) {
  std::printf("fetch error on the descriptor after a KS job and after a BAD_OPCODE\n");
  start_error_sweep(b);
  int before = 0, after = 0;
  for (int offset = 1; offset < 31; ++offset) {
    b.stat_min = 2 + offset % 4;
    b.stat_span = 3;
    run_error_after(b, 3, kOpKs, offset, before, after);
    run_error_after(b, 3, 0x40, offset, before, after);
  }
  end_error_sweep(b);
}

void test_error_abort(Bench& b) {
  std::printf("abort swept over a fetch error behind a running PARAM_LOAD\n");
  start_error_sweep(b);
  int with_record = 0, without = 0;
  for (int offset = 0; offset < 40; ++offset) {
    b.write(b.qreg(3, kQCtrl), kRun);
    uint32_t index = b.qref[3].prod;
    b.load_min = 30;
    b.load_span = 1;
    b.submit_load(3, 2, false);
    b.submit(3, 1, false, kOpKs);
    uint64_t bad = b.desc_slot_addr(3, index + 1);
    b.error_addrs.insert(bad);
    b.write(b.qreg(3, kQProd), b.qref[3].prod);
    b.idle(offset);
    b.write(b.qreg(3, kQCtrl), kAbort);
    bool ended = false;
    for (int i = 0; i < 400 && !ended; ++i) {
      b.idle(10);
      b.consume_records();
      ended = !(b.read(b.qreg(3, kQStatus)) & kStAborting);
    }
    b.check(ended && (b.read(b.qreg(3, kQStatus)) & 0xF) == kStPaused, "abort ends paused", uint64_t(offset));
    b.check(!b.loads[3].valid, "abort ends only after the load's done");
    b.idle(2 * b.stat_min + 2 * b.stat_span + 100);
    b.consume_records();
    uint32_t status = b.read(b.qreg(3, kQStatus));
    uint32_t cons = b.read(b.qreg(3, kQCons));
    int errors = b.desc_error_records[{3, index + 1}];
    b.check(errors <= 1, "at most one DESC_ERROR record", uint64_t(errors), uint64_t(offset));
    b.check((errors == 1) == ((status & kStFetchError) != 0), "FETCH_ERROR with its record", status,
            uint64_t(errors));
    b.check(b.qref[3].next_record == cons, "one record per launched descriptor", b.qref[3].next_record, cons);
    if (errors) {
      ++with_record;
      b.check(cons == index + 1, "CONS at the failed index", cons, index + 1);
    } else {
      ++without;
    }
    b.error_addrs.erase(bad);
    b.load_min = 3;
    b.load_span = 40;
    b.write(b.qreg(3, kQCtrl), kRun);
    b.check(b.settle(), "queue runs after the abort", uint64_t(offset));
    b.check(b.all_recorded(), "every descriptor recorded after the abort", uint64_t(offset));
  }
  std::printf("  DESC_ERROR written %d times, fetch dropped by the abort %d times\n", with_record, without);
  b.check(with_record > 0 && without > 0, "offsets straddle the fetch error", with_record, without);
  end_error_sweep(b);
}

void test_error_twice(Bench& b) {
  std::printf("second fetch error on the same index after RUN, with the load's record pending\n");
  start_error_sweep(b);
  for (int offset = 0; offset < 20; ++offset) {
    b.write(b.qreg(3, kQCtrl), kRun);
    uint32_t index = b.qref[3].prod;
    b.load_min = 60 + offset;
    b.load_span = 1;
    b.submit_load(3, 4, false);
    b.submit(3, 1, false, kOpKs);
    uint64_t bad = b.desc_slot_addr(3, index + 1);
    b.error_addrs.insert(bad);
    b.write(b.qreg(3, kQProd), b.qref[3].prod);
    bool stopped = false;
    for (int i = 0; i < 100 && !stopped; ++i) {
      b.idle(2);
      stopped = b.read(b.qreg(3, kQStatus)) == (kStPaused | kStFetchError);
    }
    b.check(stopped, "first fetch error", uint64_t(offset));
    // RUN while the first DESC_ERROR record still waits for the load's record
    b.write(b.qreg(3, kQCtrl), kRun);
    b.check(wait_stopped(b, 3), "queue stops after the second fetch error", uint64_t(offset));
    b.check(b.read(b.qreg(3, kQStatus)) == (kStPaused | kStFetchError), "PAUSED with FETCH_ERROR again");
    b.check(b.desc_error_records[{3, index + 1}] == 2, "one DESC_ERROR record per failed fetch",
            uint64_t(b.desc_error_records[{3, index + 1}]), uint64_t(offset));
    b.check(b.qref[3].next_record == index + 1, "load recorded", b.qref[3].next_record, index + 1);
    b.error_addrs.erase(bad);
    b.load_min = 3;
    b.load_span = 40;
    b.write(b.qreg(3, kQCtrl), kRun);
    b.check(b.settle(), "queue runs after the retry", uint64_t(offset));
    b.check(b.all_recorded(), "every descriptor recorded after the retry", uint64_t(offset));
  }
  end_error_sweep(b);
}

void test_drain_zero_size(Bench& b) {
  std::printf("DRAIN while Q_SIZE or S_SIZE is zero\n");
  b.reset(20);
  b.write(kIrqStatus, 0xF);
  b.write(b.qreg(0, kQCtrl), kDrain);
  b.check(b.read(b.qreg(0, kQStatus)) == kStPaused, "DRAIN ignored with both sizes zero");

  // Doorbell ahead on a queue without Q_SIZE
  b.setup_ring(2);
  b.write(b.qreg(1, kQProd), 3);
  uint64_t fetches = b.desc_requests;
  b.write(b.qreg(1, kQCtrl), kDrain);
  b.idle(200);
  b.check(b.read(b.qreg(1, kQStatus)) == kStPaused, "DRAIN ignored while Q_SIZE is zero",
          b.read(b.qreg(1, kQStatus)), kStPaused);
  b.check(b.desc_requests == fetches && b.read(b.qreg(1, kQCons)) == 0, "nothing fetched without Q_SIZE");
  b.check(!(b.read(kIrqStatus) & kIrqStopped), "no STOPPED for an ignored DRAIN");

  // Descriptors ready on a queue, but no status ring
  b.reset(20);
  b.setup_queue(2, 0x3000'0000ull, 3);
  b.submit(2, 2, true, kOpKs);
  fetches = b.desc_requests;
  uint64_t writes = b.stat_requests;
  b.write(b.qreg(2, kQCtrl), kDrain);
  b.idle(300);
  b.check(b.read(b.qreg(2, kQStatus)) == kStPaused, "DRAIN ignored while S_SIZE is zero",
          b.read(b.qreg(2, kQStatus)), kStPaused);
  b.check(b.desc_requests == fetches && b.stat_requests == writes, "no fetch and no record without S_SIZE");
  b.check(b.read(b.qreg(2, kQCons)) == 0 && b.read(kSProd) == 0, "indices stay at zero");

  // The same DRAIN acts once the ring has a size
  b.setup_ring(3);
  b.write(b.qreg(2, kQCtrl), kDrain);
  b.check(wait_stopped(b, 2), "DRAIN ends once both sizes are set");
  b.check(b.read(b.qreg(2, kQCons)) == 2 && b.all_recorded(), "drained descriptors recorded");
}

void test_doorbell_abort(Bench& b) {
  std::printf("doorbell while the queue is aborting\n");
  b.reset(20);
  b.setup_ring(4);
  b.setup_queue(0, 0x1000'0000ull, 4);
  b.write(b.qreg(0, kQCtrl), kRun);
  // A parked load keeps the queue ABORTING until its late cancel
  b.load_min = 100000;
  b.load_span = 1;
  uint32_t index = b.qref[0].prod;
  b.submit_load(0, 5);
  b.submit(0, 1, true, kOpKs);
  b.idle(200);
  b.abort_delay = 300;
  b.write(b.qreg(0, kQCtrl), kAbort);
  size_t launches = b.launches.size();
  size_t load_launches = b.load_launches.size();
  b.submit(0, 3, true, kOpKs);
  uint64_t fetches = b.desc_requests;
  b.check(b.read(b.qreg(0, kQStatus)) == kStAborting, "doorbell written while ABORTING");
  b.check(b.read(b.qreg(0, kQProd)) == b.qref[0].prod, "doorbell kept", b.read(b.qreg(0, kQProd)),
          b.qref[0].prod);
  bool paused = false;
  for (int i = 0; i < 400 && !paused; ++i) {
    b.idle(10);
    b.consume_records();
    paused = b.read(b.qreg(0, kQStatus)) == kStPaused;
  }
  b.abort_delay = 6;
  b.load_min = 3;
  b.load_span = 40;
  b.check(paused, "abort ends paused");
  b.check(b.desc_requests == fetches, "nothing fetched while aborting", b.desc_requests - fetches);
  b.check(b.launches.size() == launches && b.load_launches.size() == load_launches, "nothing launched");
  b.check(b.read(b.qreg(0, kQCons)) == index + 1, "CONS after the load", b.read(b.qreg(0, kQCons)), index + 1);
  b.check(b.read(b.qreg(0, kQProd)) == b.qref[0].prod, "doorbell still held after the abort");
  b.idle(300);
  b.check(b.desc_requests == fetches, "doorbell waits for RUN");
  b.write(b.qreg(0, kQCtrl), kRun);
  b.check(b.settle(), "queue runs the doorbell's descriptors");
  b.check(b.all_recorded(), "every descriptor recorded after the abort");
}

void test_cons_ahead(Bench& b) {
  std::printf("S_CONS written ahead of S_PROD, and more than a ring behind it\n");
  b.reset(20);
  b.setup_ring(2);
  b.setup_queue(1, 0x2000'0000ull, 3);
  b.write(b.qreg(1, kQCtrl), kRun);
  b.submit(1, 3, true, kOpKs);
  b.check(b.settle(), "first records written");
  uint32_t prod = b.read(kSProd);
  b.check(prod == 3 && b.s_cons == 3, "three records taken", prod, 3);

  // Ahead of S_PROD: the value is kept and records go on
  for (uint32_t ahead : {2u, 0x8000'0000u}) {
    prod = b.read(kSProd);
    b.write(kSCons, prod + ahead);
    b.check(b.last_resp == 0 && b.read(kSCons) == prod + ahead, "S_CONS ahead of S_PROD kept", ahead);
    b.submit(1, 2, true, kOpKs);
    b.idle(600);
    b.check(b.read(kSProd) == prod + 2, "records written while S_CONS is ahead", b.read(kSProd), prod + 2);
    b.check(b.settle(), "queue settles", ahead);
    b.check(b.all_recorded(), "every descriptor recorded with S_CONS ahead", ahead);
  }

  // More than a ring behind: held like a full ring until a value in range
  prod = b.read(kSProd);
  b.write(kIrqStatus, 0xF);
  b.write(kSCons, prod - 5);
  b.check(b.read(kSCons) == prod - 5, "S_CONS behind S_PROD kept");
  b.submit(1, 1, true, kOpKs);
  b.idle(600);
  b.check(b.read(kSProd) == prod, "record held while S_CONS is a ring behind", b.read(kSProd), prod);
  b.check(b.read(kIrqStatus) & kIrqRingFull, "RING_FULL while held");
  b.write(kSCons, b.s_cons);
  b.check(b.settle(), "record written once S_CONS is back in range");
  b.check(b.all_recorded(), "every descriptor recorded");
}

// One AXI4-Lite clock with the master's signals as they are
void lite_cycle(Bench& b, bool& aw, bool& w, bool& ar, bool& bresp, bool& r) {
  auto& m = b.m_;
  b.tick([&] {
    aw = m->s_axil_awvalid && m->s_axil_awready;
    w = m->s_axil_wvalid && m->s_axil_wready;
    ar = m->s_axil_arvalid && m->s_axil_arready;
    bresp = m->s_axil_bvalid && m->s_axil_bready;
    r = m->s_axil_rvalid && m->s_axil_rready;
  });
}

void test_reset_during_access(Bench& b) {
  std::printf("reset with control port accesses in flight, access in the first cycle after\n");
  bool aw, w, ar, bresp, r;
  auto& m = b.m_;

  // Write response not yet taken
  b.reset(20);
  m->s_axil_awaddr = kSBaseHi;
  m->s_axil_wdata = 0x1234'5678;
  m->s_axil_wstrb = 0xF;
  m->s_axil_awvalid = 1;
  m->s_axil_wvalid = 1;
  m->s_axil_bready = 0;
  bool aw_done = false, w_done = false;
  for (int i = 0; i < 10 && !(aw_done && w_done); ++i) {
    lite_cycle(b, aw, w, ar, bresp, r);
    aw_done |= aw;
    w_done |= w;
    if (aw) m->s_axil_awvalid = 0;
    if (w) m->s_axil_wvalid = 0;
  }
  for (int i = 0; i < 4; ++i) lite_cycle(b, aw, w, ar, bresp, r);
  b.check(aw_done && w_done && m->s_axil_bvalid, "write waits for its response");
  m->s_axil_bready = 1;
  b.reset(16);
  bool answered = false;
  for (int i = 0; i < 30; ++i) {
    lite_cycle(b, aw, w, ar, bresp, r);
    answered |= m->s_axil_bvalid;
  }
  m->s_axil_bready = 0;
  b.check(!answered, "no response after reset for the dropped write");
  b.check(b.read(kSBaseHi) == 0, "register at its reset value after the dropped write");

  // Address taken, data not yet
  b.reset(20);
  m->s_axil_awaddr = kSBaseHi;
  m->s_axil_awvalid = 1;
  for (int i = 0; i < 10 && m->s_axil_awvalid; ++i) {
    lite_cycle(b, aw, w, ar, bresp, r);
    if (aw) m->s_axil_awvalid = 0;
  }
  b.check(!m->s_axil_awvalid, "address taken");
  b.reset(16);
  // Write in the first cycle after reset, with its own address
  m->s_axil_awaddr = kSBaseLo;
  m->s_axil_wdata = 0x0000'4000;
  m->s_axil_wstrb = 0xF;
  m->s_axil_awvalid = 1;
  m->s_axil_wvalid = 1;
  lite_cycle(b, aw, w, ar, bresp, r);
  b.check(aw && w, "write taken in the first cycle after reset");
  m->s_axil_awvalid = 0;
  m->s_axil_wvalid = 0;
  m->s_axil_bready = 1;
  bool done = false;
  for (int i = 0; i < 10 && !done; ++i) {
    lite_cycle(b, aw, w, ar, bresp, r);
    if (bresp) {
      done = true;
      b.check(m->s_axil_bresp == 0, "first write after reset OKAY", m->s_axil_bresp);
    }
  }
  m->s_axil_bready = 0;
  b.check(done, "first write after reset answered");
  b.check(b.read(kSBaseLo) == 0x4000 && b.read(kSBaseHi) == 0, "only the new write took effect");

  // Read data not yet taken, and a read held valid through the reset
  b.reset(20);
  m->s_axil_araddr = kId;
  m->s_axil_arvalid = 1;
  m->s_axil_rready = 0;
  for (int i = 0; i < 10 && m->s_axil_arvalid; ++i) {
    lite_cycle(b, aw, w, ar, bresp, r);
    if (ar) m->s_axil_arvalid = 0;
  }
  lite_cycle(b, aw, w, ar, bresp, r);
  b.check(m->s_axil_rvalid, "read data waits");
  m->s_axil_araddr = kSSize;
  m->s_axil_arvalid = 1;
  b.reset(16);
  lite_cycle(b, aw, w, ar, bresp, r);
  b.check(ar, "read taken in the first cycle after reset");
  m->s_axil_arvalid = 0;
  m->s_axil_rready = 1;
  int answers = 0;
  for (int i = 0; i < 20; ++i) {
    lite_cycle(b, aw, w, ar, bresp, r);
    if (r) {
      ++answers;
      b.check(m->s_axil_rdata == 0 && m->s_axil_rresp == 0, "first read after reset gets S_SIZE, not ID",
              m->s_axil_rdata);
    }
  }
  m->s_axil_rready = 0;
  b.check(answers == 1, "first read after reset answered once", uint64_t(answers), 1);
}

// NTT_BUSY and IDLE count the cycles the bench drives their inputs high
void test_counters(Bench& b) {
  std::printf("counters: NTT_BUSY and IDLE, their high words, slot generations and unmapped ring reads\n");
  b.reset(20);
  for (uint32_t lo : {kNttBusyLo, kIdleLo}) {
    uint64_t& driven = lo == kNttBusyLo ? b.busy_at_read : b.idle_at_read;
    uint32_t first = b.read(lo);
    uint64_t first_driven = driven;
    b.idle(100 + int(b.rand(200)));
    uint32_t second = b.read(lo);
    b.check(second - first == driven - first_driven, lo == kNttBusyLo ? "NTT_BUSY counts busy cycles"
                                                                      : "IDLE counts idle cycles",
            second - first, driven - first_driven);
    b.check(b.read(lo + 4) == 0 && b.last_resp == 0, "counter high word", lo + 4);
  }

  // Generation word of every slot
  for (int s = 0; s < 8; ++s) {
    uint32_t gen = b.read(kPBase + 0x10 * s + 4);
    b.check(gen == b.slot_gen[s] && b.last_resp == 0, "slot generation word", gen, b.slot_gen[s]);
  }

  // Unmapped offsets of the status ring block
  for (uint32_t a : {kSCons + 4, kSBaseLo + 0x7C}) {
    uint32_t value = b.read(a);
    b.check(b.last_resp == 3 && value == 0, "unmapped ring offset DECERR with zero data", a);
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench(0x5eed'0001);
  std::printf("gb_cmd with KSR = %d and SPAD_ROWS = %d\n", GB_TB_KSR, GB_TB_SPAD_ROWS);
  test_registers(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_traffic(bench, 40);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_full_ring(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_pause_drain(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_abort(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_fetch_error(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_reset_midtraffic(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_abort_launch_race(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_abort_parked_load(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_abort_running_load(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_load_pair(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_abort_reassign(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_error_after_load(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_error_after_others(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_error_abort(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_error_twice(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_drain_zero_size(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_doorbell_abort(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_cons_ahead(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_reset_during_access(bench);
  std::printf("  %d passed, %d failed so far\n", bench.passed, bench.failed);
  test_counters(bench);
  std::printf("records checked: %llu\n", (unsigned long long)bench.records_checked);
  std::printf("%d passed, %d failed\n", bench.passed, bench.failed);
  bench.m_->final();
  return bench.failed ? 1 : 0;
}
