// Parameter unit testbench
#include <verilated.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <tuple>
#include <vector>

#include "Vgb_param.h"

namespace {

constexpr int kBeats = 520;
constexpr int kBurstBeats = 16, kBursts = (kBeats + kBurstBeats - 1) / kBurstBeats, kOutstanding = 32;
constexpr uint8_t kStOk = 0x00, kStAborted = 0x01, kStCrc = 0x0C, kStIllegal = 0x0D, kStRead = 0x0E;
constexpr int kPrdQ = 0, kPrdKeydir = 9;
constexpr int kLatency = 2;

using Line = std::array<uint8_t, 64>;
using Value = std::array<uint32_t, 8>;

Value parse_value(const std::string& hex) {
  Value v{};
  int word = 0;
  for (int end = int(hex.size()); end > 0 && word < 8; end -= 8, ++word) {
    int start = std::max(0, end - 8);
    v[word] = uint32_t(std::stoul(hex.substr(start, end - start), nullptr, 16));
  }
  return v;
}

struct Expected {
  uint8_t status = 0;
  uint32_t detail = 0;
};

struct Manifest {
  std::map<std::string, Expected> images;
  std::map<std::string, std::vector<Line>> data;
  std::map<std::string, std::vector<std::tuple<int, int, int, Value>>> consts;

  bool load(const std::string& dir) {
    std::ifstream in(dir + "/manifest.txt");
    if (!in) return false;
    std::string line;
    while (std::getline(in, line)) {
      std::istringstream ss(line);
      std::string tag, name;
      ss >> tag >> name;
      if (tag == "IMAGE") {
        unsigned status, detail;
        ss >> status >> detail;
        images[name] = Expected{uint8_t(status), detail};
        std::ifstream img(dir + "/" + name + ".hex");
        std::vector<Line> beats;
        std::string hex;
        while (std::getline(img, hex)) {
          Line l{};
          for (int i = 0; i < 64; ++i) l[i] = uint8_t(std::stoul(hex.substr(2 * i, 2), nullptr, 16));
          beats.push_back(l);
        }
        if (beats.size() != kBeats) return false;
        data[name] = beats;
      } else if (tag == "CONST") {
        int kind, a, b;
        std::string hex;
        ss >> kind >> a >> b >> hex;
        consts[name].push_back({kind, a, b, parse_value(hex)});
      }
    }
    return !images.empty();
  }
};

struct PrdRequest {
  int slot, image, kind, a, b;
  Value want;
};

struct Done {
  uint64_t cycle;
  int queue, slot;
  uint8_t status;
  uint32_t detail, gen;
};

class Bench {
 public:
  std::mt19937_64 rng;
  std::unique_ptr<Vgb_param> m;
  Manifest& man;
  int passed = 0, failed = 0;
  uint64_t cycle = 0;
  int reset_cycles = 0;

  Bench(Manifest& manifest, uint64_t seed) : rng(seed), m(new Vgb_param), man(manifest) {
    m->clk = 0;
    m->rst_n = 0;
    m->load_valid = 0;
    m->abort_valid = 0;
    m->abort_queue = 0;
    m->acq_valid = 0;
    m->rel_valid = 0;
    m->seq_prd_req_valid = 0;
    m->bconv_prd_req_valid = 0;
    m->img_beat_valid = 0;
    m->img_req_ready = 0;
    m->img_busy = 0;
    m->eval();
  }

  void check(bool ok, const std::string& what, uint64_t got = 0, uint64_t want = 0) {
    if (ok) {
      ++passed;
    } else {
      ++failed;
      if (failed < 40)
        std::printf("  FAIL at cycle %llu: %s (got 0x%llx, want 0x%llx)\n", (unsigned long long)cycle, what.c_str(),
                    (unsigned long long)got, (unsigned long long)want);
    }
  }
  uint32_t rand(uint32_t n) { return n ? uint32_t(rng() % n) : 0; }
  bool chance(int percent) { return int(rand(100)) < percent; }

  // Memory: image name at each address, beats that answer SLVERR
  std::map<uint64_t, std::string> memory;
  std::set<int> error_beats;

  // Image client model, as the DMA chapter describes it: bursts of 16 beats, at most 32 of
  // them outstanding, each returning after a latency. A cancel stops the issue, drops the beats
  // still to come and ends img_busy 2 cycles after the last beat of its bursts, and no sooner
  // than 2 cycles after the cancel.
  struct Burst {
    uint64_t ready;
    int beats;
  };
  bool img_busy = false;
  bool img_drop = false;
  int img_left = 0;
  int img_beat = 0;
  std::deque<Burst> img_bursts;
  bool beat_now = false;
  uint64_t img_addr = 0;
  uint64_t img_requests = 0;
  uint64_t img_taken_cycle = 0;
  uint64_t img_last_beat_cycle = 0;
  uint64_t img_cancel_cycle = 0;
  uint64_t img_fall_cycle = 0;
  int img_cancel_outstanding = 0;
  uint64_t img_cancels = 0;
  uint64_t dropped_requests = 0;
  int beat_gap_percent = 20;
  int latency_min = 4, latency_max = 24;
  int force_ready = -1;
  bool steady = false;

  // Queue of a cancelled read still draining, and the one whose ABORTED record may come
  int drain_queue = -1;
  bool drain_open = false;

  // Queue aborts, by cycle
  std::map<uint64_t, int> aborts;

  // Load driver
  struct LoadReq {
    int queue, slot;
    uint64_t addr;
  };
  std::deque<LoadReq> load_queue;
  std::vector<Done> dones;

  // Reference slots
  struct SlotRef {
    bool valid = false;
    int active = 0;
    uint32_t gen = 0;
    std::string name[2];
    std::string loading;
  };
  std::array<SlotRef, 8> slots;
  std::map<int, std::pair<int, std::string>> load_target;

  // References
  struct Acq {
    uint64_t cycle;
    int slot;
    bool answered = false;
    bool ok = false;
    int image = 0;
    uint32_t gen = 0;
    bool hold = false;
    bool released = false;
  };
  std::deque<Acq> acqs;
  bool acq_now = false;
  int acq_slot_now = 0;
  std::deque<std::pair<int, int>> releases;
  bool acq_every_cycle = false;
  int acq_every_slot = 0;

  // Constant reads on two ports
  std::deque<PrdRequest> prd_todo[2];
  std::deque<std::pair<uint64_t, PrdRequest>> prd_wait[2];
  uint64_t prd_checked = 0;

  uint64_t addr_of(const std::string& name) {
    for (auto& [a, n] : memory)
      if (n == name) return a;
    uint64_t a = 0x1000'0000ull + 0x10000ull * memory.size();
    memory[a] = name;
    return a;
  }

  void reset() {
    m->rst_n = 0;
    reset_cycles = 0;
    for (int i = 0; i < 16; ++i) tick();
    m->rst_n = 1;
    slots = {};
    img_busy = false;
    img_drop = false;
    img_left = 0;
    img_bursts.clear();
    drain_queue = -1;
    drain_open = false;
    force_ready = -1;
    load_queue.clear();
    acqs.clear();
    releases.clear();
    aborts.clear();
    steady = false;
  }

  void tick() {
    m->clk = 0;
    drive();
    m->eval();
    sample();
    m->clk = 1;
    m->eval();
    ++cycle;
  }

  void drive() {
    bool run = m->rst_n;
    // Load requests
    m->load_valid = run && !load_queue.empty();
    if (!load_queue.empty()) {
      m->load_queue = load_queue.front().queue;
      m->load_slot = load_queue.front().slot;
      m->load_addr = load_queue.front().addr | rand(4096);
    }
    // Image client: issue a burst, then return a beat of the oldest burst once its latency is over
    m->img_busy = img_busy;
    m->img_req_ready = run && !img_busy && (force_ready < 0 ? (steady || chance(60)) : force_ready == 1);
    if (run && img_busy && img_left > 0 && int(img_bursts.size()) < kOutstanding && (steady || chance(70))) {
      int beats = img_left == 1 ? kBeats - (kBursts - 1) * kBurstBeats : kBurstBeats;
      uint64_t latency = uint64_t(latency_min) + (steady ? 0 : rand(uint32_t(latency_max - latency_min + 1)));
      img_bursts.push_back({cycle + latency, beats});
      --img_left;
    }
    beat_now = run && img_busy && !img_bursts.empty() && img_bursts.front().ready <= cycle &&
               (steady || !chance(beat_gap_percent));
    m->img_beat_valid = beat_now && !img_drop;
    // Queue abort
    auto abort = aborts.find(cycle);
    m->abort_valid = run && abort != aborts.end();
    m->abort_queue = abort != aborts.end() ? abort->second : 0;
    if (beat_now) {
      auto it = memory.find(img_addr);
      const Line& line = man.data[it == memory.end() ? std::string("base_ok") : it->second][img_beat];
      for (int w = 0; w < 16; ++w) {
        uint32_t v = 0;
        for (int b = 0; b < 4; ++b) v |= uint32_t(line[4 * w + b]) << (8 * b);
        m->img_beat_data[w] = v;
      }
      m->img_beat_last = img_beat == kBeats - 1;
      m->img_beat_resp = error_beats.count(img_beat) ? 2 : 0;
    }
    // Acquire and release
    acq_now = false;
    if (run && acq_every_cycle) {
      acq_now = true;
      acq_slot_now = acq_every_slot;
    }
    m->acq_valid = acq_now;
    m->acq_slot = acq_slot_now;
    m->rel_valid = run && !releases.empty();
    if (!releases.empty()) {
      m->rel_slot = releases.front().first;
      m->rel_image = releases.front().second;
    }
    // Constant reads
    for (int p = 0; p < 2; ++p) {
      bool valid = run && !prd_todo[p].empty() && chance(80);
      const PrdRequest* r = prd_todo[p].empty() ? nullptr : &prd_todo[p].front();
      if (p == 0) {
        m->seq_prd_req_valid = valid;
        if (r) {
          m->seq_prd_req_slot = r->slot;
          m->seq_prd_req_image = r->image;
          m->seq_prd_req_kind = r->kind;
          m->seq_prd_req_index_a = r->a;
          m->seq_prd_req_index_b = r->b;
        }
      } else {
        m->bconv_prd_req_valid = valid;
        if (r) {
          m->bconv_prd_req_slot = r->slot;
          m->bconv_prd_req_image = r->image;
          m->bconv_prd_req_kind = r->kind;
          m->bconv_prd_req_index_a = r->a;
          m->bconv_prd_req_index_b = r->b;
        }
      }
    }
  }

  void sample() {
    if (!m->rst_n) {
      // Registers take their reset value at the first edge
      if (reset_cycles++ == 0) return;
      check(!m->load_ready && !m->img_req_valid && !m->load_done_valid && !m->seq_prd_req_ready &&
                !m->bconv_prd_req_ready,
            "ports quiet in reset");
      return;
    }
    // Loads accepted
    if (m->load_valid && m->load_ready) {
      LoadReq r = load_queue.front();
      load_queue.pop_front();
      load_target[r.queue] = {r.slot, memory[r.addr]};
    }
    // Image reads: a request offered in the cycle of a cancel is not started
    if (m->img_req_valid && m->img_req_ready && m->img_cancel) ++dropped_requests;
    if (m->img_req_valid && m->img_req_ready && !m->img_cancel) {
      check(!img_busy, "one image read at a time");
      check(img_bursts.empty(), "no burst left of an earlier read", img_bursts.size(), 0);
      img_busy = true;
      img_drop = false;
      img_left = kBursts;
      img_beat = 0;
      img_addr = m->img_req_addr;
      img_taken_cycle = cycle;
      check((img_addr & 0xFFF) == 0, "image address aligned", img_addr);
      ++img_requests;
    }
    if (beat_now) {
      img_last_beat_cycle = cycle;
      if (--img_bursts.front().beats == 0) img_bursts.pop_front();
      if (++img_beat == kBeats && !img_drop) {
        img_busy = false;
        img_fall_cycle = cycle + 1;
      }
    }
    // A cancel comes only in the cycle after an abort, and stops the read in progress
    if (m->img_cancel) {
      ++img_cancels;
      check(aborts.count(cycle - 1) != 0, "cancel only in the cycle after an abort");
      if (img_busy && !img_drop) {
        img_drop = true;
        img_left = 0;
        img_cancel_cycle = cycle;
        img_cancel_outstanding = int(img_bursts.size());
        drain_queue = aborts.count(cycle - 1) ? aborts[cycle - 1] : -1;
        drain_open = true;
      }
    }
    if (img_busy && img_drop && img_left == 0 && img_bursts.empty() &&
        cycle + 1 >= std::max(img_last_beat_cycle, img_cancel_cycle) + 2) {
      img_busy = false;
      img_fall_cycle = cycle + 1;
      drain_open = false;
    }
    // Load completions against the reference slots
    if (m->load_done_valid) {
      Done d{cycle, m->load_done_queue, m->load_done_slot, uint8_t(m->load_done_status), m->load_done_detail,
             m->load_done_gen};
      dones.push_back(d);
      auto target = load_target[d.queue];
      check(d.slot == target.first, "done slot", d.slot, target.first);
      // The record of a cancelled read waits until the image client has stopped it
      if (d.queue == drain_queue) {
        check(d.status == kStAborted, "cancelled read reports ABORTED", d.status, kStAborted);
        check(!drain_open && d.cycle > img_fall_cycle, "ABORTED record after img_busy fell", d.cycle,
              img_fall_cycle);
        drain_queue = -1;
      }
      SlotRef& s = slots[d.slot];
      if (d.status == kStOk) {
        s.valid = true;
        s.active ^= 1;
        s.name[s.active] = target.second;
        ++s.gen;
      }
      check(d.gen == s.gen, "done generation", d.gen, s.gen);
      uint64_t state = (uint64_t(m->slot_state[2 * d.slot + 1]) << 32) | m->slot_state[2 * d.slot];
      check((state & 1) == s.valid && ((state >> 1) & 1) == uint64_t(s.active) && (state >> 32) == s.gen,
            "slot state after done", state);
    }
    // Acquire responses, one cycle later
    for (auto& a : acqs) {
      if (!a.answered && a.cycle + 1 == cycle) {
        a.answered = true;
        a.ok = m->acq_ok;
        a.image = m->acq_image;
        a.gen = m->acq_gen;
      }
      if (a.answered && a.ok && !a.hold && !a.released && cycle >= a.cycle + 3) {
        a.released = true;
        releases.push_back({a.slot, a.image});
      }
    }
    if (acq_now) acqs.push_back(Acq{cycle, acq_slot_now});
    if (m->rel_valid) releases.pop_front();
    // Constant reads
    for (int p = 0; p < 2; ++p) {
      bool valid = p == 0 ? m->seq_prd_req_valid : m->bconv_prd_req_valid;
      bool ready = p == 0 ? m->seq_prd_req_ready : m->bconv_prd_req_ready;
      bool rsp = p == 0 ? m->seq_prd_rsp_valid : m->bconv_prd_rsp_valid;
      if (rsp) {
        if (prd_wait[p].empty()) {
          check(false, "response without a request");
        } else {
          auto [when, req] = prd_wait[p].front();
          prd_wait[p].pop_front();
          check(cycle == when + kLatency, "response latency", cycle - when, kLatency);
          Value got{};
          for (int w = 0; w < 8; ++w) got[w] = p == 0 ? m->seq_prd_rsp_data[w] : m->bconv_prd_rsp_data[w];
          check(got == req.want, "constant kind " + std::to_string(req.kind) + " index " + std::to_string(req.a) +
                                     "," + std::to_string(req.b),
                got[0], req.want[0]);
          ++prd_checked;
        }
      }
      if (valid && ready) {
        prd_wait[p].push_back({cycle, prd_todo[p].front()});
        prd_todo[p].pop_front();
      }
    }
  }

  void idle(int n) {
    for (int i = 0; i < n; ++i) tick();
  }

  // Run until every queued load is done
  bool run_loads(size_t count, int budget = 400000) {
    size_t target = dones.size() + count;
    for (int i = 0; i < budget && dones.size() < target; ++i) tick();
    return dones.size() >= target;
  }

  void load(int queue, int slot, const std::string& name) { load_queue.push_back({queue, slot, addr_of(name)}); }

  // Queue every constant of an image on both ports
  void read_constants(int slot, int image, const std::string& name, int limit = 1 << 30) {
    int n = 0;
    for (auto& [kind, a, b, v] : man.consts[name]) {
      if (n++ >= limit) break;
      prd_todo[rand(2)].push_back({slot, image, kind, a, b, v});
    }
  }

  bool drain_reads(int budget = 100000) {
    for (int i = 0; i < budget; ++i) {
      if (prd_todo[0].empty() && prd_todo[1].empty() && prd_wait[0].empty() && prd_wait[1].empty()) return true;
      tick();
    }
    return false;
  }

  // Count the records of one queue
  int dones_of(int queue, size_t from) {
    int n = 0;
    for (size_t i = from; i < dones.size(); ++i) n += dones[i].queue == queue;
    return n;
  }

  // Hold one reference on the active image of a slot
  Acq hold_active(int slot) {
    acq_every_cycle = true;
    acq_every_slot = slot;
    tick();
    acq_every_cycle = false;
    acqs.back().hold = true;
    idle(2);
    return acqs.back();
  }

  uint64_t slot_state(int s) { return (uint64_t(m->slot_state[2 * s + 1]) << 32) | m->slot_state[2 * s]; }

  // Slot state without the running and parked flags: valid, active, references and generation
  std::array<uint64_t, 8> kept_state() {
    std::array<uint64_t, 8> k{};
    for (int s = 0; s < 8; ++s) k[s] = slot_state(s) & ~uint64_t(0xC);
    return k;
  }

  // Run until a queue has its record
  bool wait_record(int queue, size_t from, int budget) {
    for (int i = 0; i < budget && dones_of(queue, from) == 0; ++i) tick();
    return dones_of(queue, from) != 0;
  }

  // Check that a cancelled load has exactly one record, ABORTED with the slot's old generation;
  // where names the abort point in the messages
  const Done* aborted_record(int queue, size_t from, uint32_t gen, const std::string& where = "") {
    check(dones_of(queue, from) == 1, "one record for the cancelled load" + where, dones_of(queue, from), 1);
    if (dones.size() <= from) return nullptr;
    const Done& d = dones.back();
    check(d.status == kStAborted && d.gen == gen, "cancelled load reports ABORTED" + where,
          (uint64_t(d.status) << 32) | d.gen, (uint64_t(kStAborted) << 32) | gen);
    return &d;
  }

  // Load small_b into the slot from queue 3, check that it commits the next generation with
  // one image read, and queue reads of its first constants
  void check_next_load(int slot, uint32_t gen, int constants = 60) {
    uint64_t requests = img_requests;
    load(3, slot, "small_b");
    check(run_loads(1), "next load");
    check(dones.back().queue == 3 && dones.back().status == kStOk && dones.back().gen == gen + 1,
          "next load commits", dones.back().gen, gen + 1);
    check(img_requests == requests + 1, "next load read once", img_requests - requests, 1);
    read_constants(slot, slots[slot].active, "small_b", constants);
  }
};

void test_legal(Bench& b) {
  std::printf("legal images and constant reads\n");
  b.reset();
  uint64_t start = b.cycle;
  b.load(0, 0, "small_a");
  b.check(b.run_loads(1), "small image loads");
  b.check(b.dones.back().status == kStOk, "small image OK", b.dones.back().status);
  b.check(b.dones.back().gen == 1, "first commit is generation 1", b.dones.back().gen);
  std::printf("  small image load: %llu cycles\n", (unsigned long long)(b.cycle - start));
  b.read_constants(0, b.slots[0].active, "small_a");
  b.check(b.drain_reads(), "constant reads finish");
  start = b.cycle;
  b.load(1, 3, "full");
  b.check(b.run_loads(1), "full-size image loads");
  b.check(b.dones.back().status == kStOk, "full-size image OK", b.dones.back().status);
  std::printf("  full-size image load (N=2^16, 48+12 primes): %llu cycles\n", (unsigned long long)(b.cycle - start));
  b.read_constants(3, b.slots[3].active, "full");
  b.check(b.drain_reads(), "full-size constant reads finish");
  std::printf("  constants checked so far: %llu\n", (unsigned long long)b.prd_checked);
}

void test_illegal(Bench& b) {
  std::printf("illegal images, CRC mismatch and read error keep the old image\n");
  b.reset();
  b.load(0, 0, "small_a");
  b.check(b.run_loads(1), "good image loads");
  for (auto& [name, want] : b.man.images) {
    if (want.status == kStOk) continue;
    b.load(int(b.rand(4)), 0, name);
    b.check(b.run_loads(1), "load of " + name + " finishes");
    const Done& d = b.dones.back();
    b.check(d.status == want.status && d.detail == want.detail, name + " status and detail",
            (uint64_t(d.status) << 32) | d.detail, (uint64_t(want.status) << 32) | want.detail);
    b.check(d.gen == 1, name + " keeps the generation", d.gen, 1);
    b.check((b.slot_state(0) >> 32) == 1 && (b.slot_state(0) & 3) == 3, name + " keeps the active image",
            b.slot_state(0));
  }
  b.read_constants(0, b.slots[0].active, "small_a");
  b.check(b.drain_reads(), "old constants read back");
  // Read error on one beat
  b.error_beats = {100, 300};
  b.load(2, 0, "small_b");
  b.check(b.run_loads(1), "load with a read error finishes");
  b.check(b.dones.back().status == kStRead && b.dones.back().detail == 2, "read error gives PARAM_READ",
          b.dones.back().status, kStRead);
  b.check(b.dones.back().gen == 1, "read error keeps the generation");
  b.error_beats.clear();
  b.read_constants(0, b.slots[0].active, "small_a", 40);
  b.check(b.drain_reads(), "old constants intact after a read error");
}

void test_two_queues(Bench& b) {
  std::printf("two loads to one slot from two queues\n");
  b.reset();
  b.load(1, 2, "small_b");
  b.load(2, 2, "mid");
  bool parked_seen = false;
  size_t target = b.dones.size() + 2;
  for (int i = 0; i < 400000 && b.dones.size() < target; ++i) {
    b.tick();
    uint64_t st = b.slot_state(2);
    if ((st & 4) && (st & 8)) parked_seen = true;
  }
  b.check(b.dones.size() == target, "both loads finish");
  b.check(parked_seen, "second load parked while the first runs");
  b.check(b.dones[target - 2].status == kStOk && b.dones[target - 1].status == kStOk, "both commit");
  b.check(b.dones[target - 1].gen == 2, "generation advanced by two", b.dones[target - 1].gen, 2);
  b.check(b.img_requests >= 2, "two image reads");
  b.read_constants(2, b.slots[2].active, b.slots[2].name[b.slots[2].active]);
  b.read_constants(2, b.slots[2].active ^ 1, b.slots[2].name[b.slots[2].active ^ 1], 60);
  b.check(b.drain_reads(), "both images readable");
}

void test_parked(Bench& b) {
  std::printf("load parked behind a reference, other slots not held back\n");
  b.reset();
  b.load(0, 4, "small_a");
  b.check(b.run_loads(1), "first load");
  // Hold one reference on the active image
  b.acq_every_cycle = true;
  b.acq_every_slot = 4;
  b.tick();
  b.acq_every_cycle = false;
  b.acqs.back().hold = true;
  b.idle(2);
  const auto held = b.acqs.back();
  b.check(held.answered && held.ok && held.gen == 1, "acquire answers the active image", held.gen, 1);
  b.load(1, 4, "small_b");
  b.check(b.run_loads(1), "second load uses the free image");
  b.check(b.dones.back().status == kStOk && b.dones.back().gen == 2, "second load commits");
  uint64_t requests = b.img_requests;
  b.load(2, 4, "mid");
  b.idle(200);
  b.check((b.slot_state(4) & 8) != 0, "third load parked", b.slot_state(4));
  b.check(b.img_requests == requests, "parked load reads nothing");
  b.check(((b.slot_state(4) >> (8 + 4 * held.image)) & 0xF) == 1, "one reference on the old image");
  b.load(3, 5, "small_b");
  b.check(b.run_loads(1), "other slot loads while one is parked");
  b.check(b.dones.back().slot == 5 && b.dones.back().status == kStOk, "other slot commits");
  b.releases.push_back({4, held.image});
  b.check(b.run_loads(1), "parked load released");
  b.check(b.dones.back().slot == 4 && b.dones.back().gen == 3, "parked load commits after release",
          b.dones.back().gen, 3);
  b.read_constants(4, b.slots[4].active, "mid");
  b.check(b.drain_reads(), "released load readable");
}

void test_commit_race(Bench& b) {
  std::printf("acquire in the commit cycle, its reference parks the next load\n");
  b.reset();
  b.load(0, 6, "small_a");
  b.check(b.run_loads(1), "first load");
  b.acqs.clear();
  b.acq_every_cycle = true;
  b.acq_every_slot = 6;
  b.load(1, 6, "small_b");
  size_t target = b.dones.size() + 1;
  for (int i = 0; i < 400000 && b.dones.size() < target; ++i) b.tick();
  // Pin the reference taken in the commit cycle and load again at once
  uint64_t done_cycle = b.dones.back().cycle;
  b.acq_every_cycle = false;
  for (auto& a : b.acqs)
    if (a.cycle + 1 == done_cycle) a.hold = true;
  uint64_t requests = b.img_requests;
  b.load(2, 6, "mid");
  b.idle(3);
  bool met = false;
  for (auto& a : b.acqs) {
    if (!a.answered) continue;
    if (a.cycle + 1 <= done_cycle) {
      b.check(a.ok && a.gen == 1 && a.image == 1, "acquire up to the commit cycle gets the old image", a.gen, 1);
      met |= a.cycle + 1 == done_cycle;
    } else {
      b.check(a.ok && a.gen == 2 && a.image == 0, "acquire after the commit gets the new image", a.gen, 2);
    }
  }
  b.check(met, "an acquire met the commit cycle");
  b.idle(300);
  b.check((b.slot_state(6) & 8) != 0, "load parked behind the commit-cycle reference", b.slot_state(6));
  b.check(b.img_requests == requests, "parked load reads nothing");
  b.check(((b.slot_state(6) >> 12) & 0xF) == 1 && ((b.slot_state(6) >> 8) & 0xF) == 0,
          "only the pinned reference remains", b.slot_state(6));
  b.releases.push_back({6, 1});
  b.check(b.run_loads(1), "released load commits");
  b.check(b.dones.back().status == kStOk && b.dones.back().gen == 3, "third commit", b.dones.back().gen, 3);
  b.read_constants(6, b.slots[6].active, "mid", 50);
  b.check(b.drain_reads(), "new image readable");
}

void test_contention(Bench& b) {
  std::printf("both read ports on one slot\n");
  b.reset();
  b.load(0, 1, "mid");
  b.check(b.run_loads(1), "load");
  for (int r = 0; r < 4; ++r) {
    for (auto& [kind, a, x, v] : b.man.consts["mid"]) {
      b.prd_todo[0].push_back({1, b.slots[1].active, kind, a, x, v});
      b.prd_todo[1].push_back({1, b.slots[1].active, kind, a, x, v});
    }
  }
  uint64_t start = b.cycle;
  b.check(b.drain_reads(), "contended reads finish");
  std::printf("  %zu reads per port in %llu cycles\n", b.man.consts["mid"].size() * 4,
              (unsigned long long)(b.cycle - start));
}

void test_reset(Bench& b) {
  std::printf("reset in mid-load\n");
  b.reset();
  b.load(0, 0, "full");
  b.idle(700);
  b.reset();
  b.img_busy = false;
  b.check(b.slot_state(0) == 0, "slot empty after reset", b.slot_state(0));
  b.load(0, 0, "small_a");
  b.check(b.run_loads(1), "load after reset");
  b.check(b.dones.back().status == kStOk && b.dones.back().gen == 1, "load after reset commits generation 1");
}


void test_abort_parked(Bench& b) {
  std::printf("abort of a queue whose load is parked\n");
  b.reset();
  b.load(0, 3, "small_a");
  b.check(b.run_loads(1), "first load");
  const auto held = b.hold_active(3);
  b.load(1, 3, "small_b");
  b.check(b.run_loads(1), "second load commits");
  b.check(b.slots[3].gen == 2 && (b.slots[3].active ^ 1) == held.image, "held reference is on the inactive image");
  uint64_t requests = b.img_requests;
  size_t first = b.dones.size();
  b.load(2, 3, "mid");
  b.idle(100);
  b.check((b.slot_state(3) & 8) != 0, "load parked behind the reference", b.slot_state(3));
  b.aborts[b.cycle + 5] = 2;
  b.idle(40);
  b.check(b.dones_of(2, first) == 1, "one record for the aborted load", b.dones_of(2, first), 1);
  if (b.dones.size() > first) {
    const Done& d = b.dones.back();
    b.check(d.status == kStAborted && d.slot == 3 && d.gen == 2, "parked load reports ABORTED with the slot generation",
            (uint64_t(d.status) << 32) | d.gen, (uint64_t(kStAborted) << 32) | 2);
  }
  b.check((b.slot_state(3) & 8) == 0, "nothing parked after the abort", b.slot_state(3));
  b.releases.push_back({3, held.image});
  b.idle(3000);
  b.check(b.dones.size() == first + 1, "aborted load never runs after the release", b.dones.size() - first, 1);
  b.check(b.img_requests == requests, "aborted load reads nothing", b.img_requests - requests, 0);
  b.check((b.slot_state(3) >> 32) == 2, "generation kept", b.slot_state(3) >> 32, 2);
  b.read_constants(3, b.slots[3].active, "small_b");
  b.check(b.drain_reads(), "old image readable");
  // The queue takes a new load after its record
  b.load(2, 3, "small_a");
  b.check(b.run_loads(1), "new load of the aborted queue");
  b.check(b.dones.back().status == kStOk && b.dones.back().gen == 3, "new load commits", b.dones.back().gen, 3);
}

void test_abort_running(Bench& b) {
  std::printf("abort of a queue whose load is running\n");
  b.reset();
  b.load(0, 5, "small_a");
  b.check(b.run_loads(1), "first load");
  // Beat reached at the abort, or past the last beat the cycles into the checks
  const int offsets[] = {-1, 0, 60, 300, 519, 520, 521, 522, 523, 524, 520 + 150, 520 + 2500};
  for (int beat : offsets) {
    size_t first = b.dones.size();
    uint64_t requests = b.img_requests;
    uint32_t gen = b.slots[5].gen;
    int active = b.slots[5].active;
    std::string name = b.slots[5].name[active];
    b.load(1, 5, "full");
    // Abort before the image read is taken, or after some beats arrived
    if (beat < 0) {
      int guard = 0;
      while (!b.m->img_req_valid && guard++ < 100) b.tick();
    } else if (beat < kBeats) {
      int guard = 0;
      while (!(b.img_busy && b.img_beat >= beat) && guard++ < 20000) b.tick();
    } else {
      int guard = 0;
      while (!(b.img_busy && b.img_beat == kBeats - 1) && guard++ < 20000) b.tick();
      while (b.img_busy && guard++ < 20000) b.tick();
      b.idle(beat - kBeats);
    }
    b.check((b.slot_state(5) & 4) != 0, "load running at the abort", b.slot_state(5));
    uint64_t abort_cycle = b.cycle;
    b.aborts[abort_cycle] = 1;
    // The record waits for the end of a cancelled read, or for the checks to stop
    b.wait_record(1, first, 4000);
    bool drained = b.img_cancel_cycle == abort_cycle + 1;
    if (const Done* d = b.aborted_record(1, first, gen, " at beat " + std::to_string(beat))) {
      if (drained) {
        b.check(d->cycle == b.img_fall_cycle + 3, "record three cycles after img_busy falls",
                d->cycle - b.img_fall_cycle, 3);
      } else {
        b.check(d->cycle <= abort_cycle + 16, "record soon after an abort outside the read", d->cycle - abort_cycle,
                16);
      }
    }
    b.check(beat < 0 || b.img_requests == requests + 1, "aborted load's read taken before the abort",
            b.img_requests - requests, 1);
    b.check(beat < 0 || beat >= kBeats - 1 || drained, "abort during the read cancels it");
    b.check((b.slot_state(5) & 0xC) == 0, "slot free after the abort", b.slot_state(5));
    // Another queue's load to the same slot follows the end of the old read, which reads no more
    b.check_next_load(5, gen, 80);
    b.check(b.dones_of(1, first) == 1, "aborted load never commits", b.dones_of(1, first), 1);
    b.read_constants(5, active, name, 40);
    b.check(b.drain_reads(), "new and previous images readable");
  }
}

// Abort a running load in the cycle after its request is first offered, with the request
// taken in the cancel cycle or left waiting, and check that no read starts
void test_cancel_request(Bench& b) {
  std::printf("load cancelled in the cycle of its image request\n");
  b.reset();
  b.load(0, 2, "small_a");
  b.check(b.run_loads(1), "first load");
  for (int ready : {1, 0, 1}) {
    size_t first = b.dones.size();
    uint64_t requests = b.img_requests, dropped = b.dropped_requests, cancels = b.img_cancels;
    uint32_t gen = b.slots[2].gen;
    auto kept = b.kept_state();
    b.force_ready = 0;
    b.load(1, 2, "mid");
    int guard = 0;
    while (!b.m->img_req_valid && guard++ < 100) b.tick();
    b.idle(int(b.rand(3)));
    uint64_t abort_cycle = b.cycle;
    b.aborts[abort_cycle] = 1;
    b.tick();
    // Offer ready in the cancel cycle, then hold it low to catch a request that stays
    b.force_ready = ready;
    b.check(b.m->img_req_valid && b.m->img_cancel, "request offered in the cancel cycle");
    b.tick();
    b.force_ready = 0;
    b.check(!b.m->img_req_valid, "request withdrawn after the cancel");
    b.check(b.img_cancels == cancels + 1, "one cancel", b.img_cancels - cancels, 1);
    b.check(b.dropped_requests == dropped + uint64_t(ready), "request taken in the cancel cycle dropped",
            b.dropped_requests - dropped, uint64_t(ready));
    b.wait_record(1, first, 100);
    if (const Done* d = b.aborted_record(1, first, gen))
      b.check(d->cycle == abort_cycle + 4, "record four cycles after the abort", d->cycle - abort_cycle, 4);
    b.check(b.kept_state() == kept, "no slot state changed");
    b.force_ready = -1;
    b.idle(300);
    b.check(b.img_requests == requests && !b.img_busy, "cancelled load read nothing", b.img_requests - requests, 0);
    b.check(b.dones_of(1, first) == 1, "no further record", b.dones_of(1, first), 1);
    b.check(b.kept_state() == kept, "no slot state changed later");
    // The next load reads and commits its own image
    b.check_next_load(2, gen);
    b.read_constants(2, b.slots[2].active ^ 1, b.slots[2].name[b.slots[2].active ^ 1], 30);
    b.check(b.drain_reads(), "new and previous images readable");
  }
}

// Abort a load in mid-read while bursts of a slow memory are outstanding
void test_cancel_reading(Bench& b) {
  std::printf("load cancelled in mid-read with bursts outstanding\n");
  b.reset();
  b.load(0, 6, "small_a");
  b.check(b.run_loads(1), "first load");
  b.latency_min = 30;
  b.latency_max = 120;
  const int beats[] = {0, 16, 100, 333, 480, 505};
  for (int beat : beats) {
    size_t first = b.dones.size();
    uint64_t requests = b.img_requests;
    uint32_t gen = b.slots[6].gen;
    auto kept = b.kept_state();
    b.load(2, 6, "full");
    int guard = 0;
    while (!(b.img_busy && b.img_beat >= beat && !b.img_bursts.empty() && b.img_beat + 4 <= kBeats) &&
           guard++ < 40000)
      b.tick();
    uint64_t abort_cycle = b.cycle;
    b.aborts[abort_cycle] = 2;
    b.idle(2);
    b.check(b.img_cancel_cycle == abort_cycle + 1, "cancel stops the read at beat " + std::to_string(beat));
    b.check(b.img_cancel_outstanding > 0, "bursts outstanding at the cancel", b.img_cancel_outstanding);
    b.wait_record(2, first, 4000);
    if (const Done* d = b.aborted_record(2, first, gen)) {
      b.check(!b.img_busy && d->cycle == b.img_fall_cycle + 3 && b.img_fall_cycle > b.img_cancel_cycle,
              "record three cycles after img_busy fell", d->cycle - b.img_fall_cycle, 3);
      std::printf("  cancel at beat %d with %d bursts outstanding: record %llu cycles after the abort\n", beat,
                  b.img_cancel_outstanding, (unsigned long long)(d->cycle - abort_cycle));
    }
    b.check(b.kept_state() == kept, "no slot state changed");
    b.check(b.img_requests == requests + 1, "cancelled load read once", b.img_requests - requests, 1);
    b.check_next_load(6, gen);
    b.check(b.drain_reads(), "next load's image readable");
  }
  b.latency_min = 4;
  b.latency_max = 24;
}

// Abort a load after its last beat, while the checker runs
void test_cancel_checking(Bench& b) {
  std::printf("load cancelled after its last beat while the checker runs\n");
  b.reset();
  b.load(0, 1, "small_a");
  b.check(b.run_loads(1), "first load");
  const int delays[] = {0, 1, 2, 3, 4, 40, 900, 3000};
  for (int delay : delays) {
    size_t first = b.dones.size();
    uint64_t requests = b.img_requests;
    uint32_t gen = b.slots[1].gen;
    auto kept = b.kept_state();
    b.load(2, 1, "full");
    int guard = 0;
    while (!(b.img_busy && b.img_beat == kBeats - 1) && guard++ < 40000) b.tick();
    while (b.img_busy && guard++ < 40000) b.tick();
    b.idle(delay);
    b.check((b.slot_state(1) & 4) != 0, "load running at the abort", b.slot_state(1));
    uint64_t abort_cycle = b.cycle;
    b.aborts[abort_cycle] = 2;
    b.wait_record(2, first, 200);
    if (const Done* d = b.aborted_record(2, first, gen)) {
      b.check(d->cycle > b.img_fall_cycle && d->cycle >= abort_cycle + 4, "record after the read and the cancel",
              d->cycle - abort_cycle, 4);
      std::printf("  cancel %d cycles after the read: record %llu cycles after the abort\n", delay,
                  (unsigned long long)(d->cycle - abort_cycle));
    }
    b.check(b.img_cancel_cycle < abort_cycle, "no read in progress at the cancel");
    b.check(b.kept_state() == kept, "no slot state changed");
    b.check(b.img_requests == requests + 1, "cancelled load read once", b.img_requests - requests, 1);
    b.check_next_load(1, gen);
    b.check(b.drain_reads(), "next load's image readable");
  }
}

void test_abort_commit_window(Bench& b) {
  std::printf("abort swept over the commit cycle\n");
  b.reset();
  b.steady = true;
  b.load(0, 7, "small_a");
  b.check(b.run_loads(1), "first load");
  // Time both images with a steady image client
  std::map<std::string, int> spans;
  for (std::string name : {"small_b", "small_a"}) {
    b.idle(5);
    uint64_t start = b.cycle;
    b.load(1, 7, name);
    b.check(b.run_loads(1), "timed load");
    spans[name] = int(b.dones.back().cycle - start);
    std::printf("  %s: record %d cycles after the load is offered\n", name.c_str(), spans[name]);
  }
  int aborted = 0, committed = 0;
  size_t window = b.dones.size();
  for (int step = -12; step <= 2; ++step) {
    b.idle(5);
    size_t first = b.dones.size();
    uint32_t gen = b.slots[7].gen;
    int active = b.slots[7].active;
    std::string old_name = b.slots[7].name[active];
    std::string new_name = old_name == "small_a" ? "small_b" : "small_a";
    int span = spans[new_name];
    int offset = span + step;
    uint64_t offered = b.cycle;
    b.load(2, 7, new_name);
    b.aborts[offered + offset] = 2;
    b.idle(span + 40);
    b.check(b.dones_of(2, first) == 1, "one record at offset " + std::to_string(offset - span),
            b.dones_of(2, first), 1);
    if (b.dones.size() <= first) continue;
    const Done& d = b.dones.back();
    uint64_t state = b.slot_state(7);
    std::printf("  abort %+d cycles from the timed record: %s, record after %d cycles\n", offset - span,
                d.status == kStOk ? "OK" : "ABORTED", int(d.cycle - offered));
    if (d.status == kStOk) {
      ++committed;
      b.check(d.gen == gen + 1 && (state >> 32) == gen + 1 && ((state >> 1) & 1) == uint64_t(active ^ 1),
              "OK record committed the new image", state >> 32, gen + 1);
      b.read_constants(7, active ^ 1, new_name, 40);
    } else {
      ++aborted;
      b.check(d.status == kStAborted, "record is OK or ABORTED", d.status, kStAborted);
      b.check(d.gen == gen && (state >> 32) == gen && ((state >> 1) & 1) == uint64_t(active),
              "ABORTED record keeps the image and generation", state >> 32, gen);
      b.read_constants(7, active, old_name, 40);
    }
    // An abort that came after the record cannot cancel the load
    if (offered + offset > d.cycle) b.check(d.status == kStOk, "abort after the record leaves it OK", d.status, kStOk);
    if (step <= -8) b.check(d.status == kStAborted, "abort well before the commit cancels", d.status);
    b.check(b.drain_reads(), "constants after the window case");
  }
  std::printf("  %d aborted, %d committed\n", aborted, committed);
  b.check(aborted > 0 && committed > 0, "both outcomes seen in the window");
  b.idle(2000);
  b.check(b.dones_of(2, window) == 15, "no late record", b.dones_of(2, window), 15);
  b.steady = false;
}

void test_abort_reassign(Bench& b) {
  std::printf("slot handed to another queue after an abort of its parked load\n");
  b.reset();
  // A job holds the image that becomes inactive
  b.load(0, 3, "small_a");
  b.check(b.run_loads(1), "queue 0 load");
  const auto held = b.hold_active(3);
  b.load(0, 3, "small_b");
  b.check(b.run_loads(1), "queue 0 second load");
  size_t first = b.dones.size();
  uint64_t requests = b.img_requests;
  // Queue 2's load parks; the host aborts queue 2 and gives the slot to queue 1
  b.load(2, 3, "full");
  b.idle(50);
  b.check((b.slot_state(3) & 8) != 0, "queue 2 load parked", b.slot_state(3));
  b.aborts[b.cycle + 2] = 2;
  b.idle(20);
  b.check(b.dones_of(2, first) == 1 && b.dones.back().status == kStAborted, "queue 2 load aborted");
  b.load(1, 3, "mid");
  b.idle(50);
  b.check((b.slot_state(3) & 8) != 0, "queue 1 load parked behind the job", b.slot_state(3));
  // The job ends and queue 1's load runs
  b.releases.push_back({3, held.image});
  b.check(b.run_loads(1), "queue 1 load finishes");
  b.check(b.dones.back().queue == 1 && b.dones.back().status == kStOk && b.dones.back().gen == 3,
          "queue 1 load commits", b.dones.back().gen, 3);
  // Jobs of queue 1 see its image, and queue 2's never lands
  b.idle(20000);
  b.check(b.dones.size() == first + 2, "no record after queue 1's commit", b.dones.size() - first, 2);
  b.check(b.img_requests == requests + 1, "only queue 1's image was read", b.img_requests - requests, 1);
  b.check((b.slot_state(3) >> 32) == 3, "generation of queue 1's commit", b.slot_state(3) >> 32, 3);
  const auto job = b.hold_active(3);
  b.check(job.ok && job.gen == 3 && job.image == b.slots[3].active, "launch gets queue 1's image", job.gen, 3);
  b.read_constants(3, job.image, "mid");
  b.check(b.drain_reads(), "queue 1's constants");
  b.releases.push_back({3, job.image});
  b.idle(5);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string dir = "build/param/images";
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+images=", 0) == 0) dir = arg.substr(8);
  }
  Manifest man;
  if (!man.load(dir)) {
    std::printf("cannot read images from %s\n0 passed, 1 failed\n", dir.c_str());
    return 1;
  }
  Bench b(man, 0x5eed'0002);
  test_legal(b);
  std::printf("  %d passed, %d failed so far\n", b.passed, b.failed);
  test_illegal(b);
  std::printf("  %d passed, %d failed so far\n", b.passed, b.failed);
  test_two_queues(b);
  std::printf("  %d passed, %d failed so far\n", b.passed, b.failed);
  test_parked(b);
  std::printf("  %d passed, %d failed so far\n", b.passed, b.failed);
  test_commit_race(b);
  std::printf("  %d passed, %d failed so far\n", b.passed, b.failed);
  test_contention(b);
  std::printf("  %d passed, %d failed so far\n", b.passed, b.failed);
  test_reset(b);
  std::printf("  %d passed, %d failed so far\n", b.passed, b.failed);
  test_abort_parked(b);
  std::printf("  %d passed, %d failed so far\n", b.passed, b.failed);
  test_abort_running(b);
  std::printf("  %d passed, %d failed so far\n", b.passed, b.failed);
  test_cancel_request(b);
  std::printf("  %d passed, %d failed so far\n", b.passed, b.failed);
  test_cancel_reading(b);
  std::printf("  %d passed, %d failed so far\n", b.passed, b.failed);
  test_cancel_checking(b);
  std::printf("  %d passed, %d failed so far\n", b.passed, b.failed);
  test_abort_commit_window(b);
  std::printf("  %d passed, %d failed so far\n", b.passed, b.failed);
  test_abort_reassign(b);
  std::printf("constants checked: %llu\n", (unsigned long long)b.prd_checked);
  std::printf("%d passed, %d failed\n", b.passed, b.failed);
  b.m->final();
  return b.failed ? 1 : 0;
}
