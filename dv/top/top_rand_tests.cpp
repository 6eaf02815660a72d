// Constrained-random soak of the top level
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "top_util.h"

#ifndef GB_TB_KSR
#define GB_TB_KSR 0
#endif
#ifndef GB_TB_SPAD_ROWS
#define GB_TB_SPAD_ROWS 4864
#endif

namespace gbtb {

namespace {

constexpr uint8_t kFill = 0x5A;
constexpr int kLateSlot = 4;    // first loaded in mid-run
constexpr int kEmptySlot = 7;   // never loaded
constexpr int kRotSet0 = 8;     // key sets 8 to 15 hold rotation keys
constexpr int kKeyRegions = 6;  // shared key b-half regions per slot

// Ring degree and basis of a slot, fixed for every image loaded into it
struct Shape {
  int logn = 12;
  int nq = 0;
  int np = 0;
  uint64_t lb() const { return gbm::limb_bytes(logn); }
};

// One image submitted for a slot
struct Version {
  int slot = 0;
  gbm::Image img;
  uint64_t addr = 0;
  uint8_t status = gbm::ST_OK;  // expected outcome of its load
  uint32_t detail = 0;
  std::string kind;
};

struct Output {
  uint64_t addr = 0, len = 0;
  size_t watch = 0;
};

// One descriptor as submitted
struct Job {
  int q = 0;
  uint32_t index = 0;
  gbm::Desc desc;
  uint8_t raw[64] = {};
  std::vector<Output> outputs;
  int version = -1;       // PARAM_LOAD: the image it carries
  bool desc_error = false;  // its first fetch gets an error response
  bool desc_error_seen = false;
  bool abortable = false;
  bool done = false;
  std::string what;
};

struct QueueState {
  enum Mode { kRun, kPause, kDrain, kAbort } mode = kRun;
  uint32_t size_log2 = 4;
  uint32_t prod = 0;
  uint32_t next = 0;  // index of the next final record
  uint64_t resume_at = 0;
  uint64_t poll_at = 0;
  uint32_t drain_target = 0;
  bool fetch_error = false;
  bool aborted = false;
  int last_ks = -1;  // job of this queue that a chained job may read
};

class Soak {
 public:
  Soak(Env& env, uint64_t seed, int jobs, uint64_t stall_cycles, bool trace, double abort_rate)
      : env_(env), seed_(seed), jobs_wanted_(jobs), stall_cycles_(stall_cycles), trace_(trace),
        abort_rate_(abort_rate), rng_(seed * 0x9E3779B97F4A7C15ull + 17),
        checker_(env.ksr, env.spad_rows) {}

  void run();
  void run_rot_case(int nq, int np, int dnum, int lmax, int rots, int level, bool rescale);
  void run_load_case(int loads, int same_slot);
  void summary() const;

 private:
  // Random draws
  uint64_t uni(uint64_t lo, uint64_t hi) {
    return std::uniform_int_distribution<uint64_t>(lo, hi)(rng_);
  }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }
  uint8_t err_resp() { return chance(0.5) ? gbm::RESP_SLVERR : gbm::RESP_DECERR; }

  void fail(const std::string& m);
  void step(uint64_t n = 1);
  void poll_ring();
  void manage_consumer();
  void randomize_memory();

  // Stimulus
  void setup();
  void make_key_pool(int slot);
  int new_version(int slot, bool legal);
  int submit_load(int q, int slot, bool legal);
  void submit_job(int q);
  void fill_ks(Job& j, int slot);
  void fill_rot(Job& j, int slot);
  uint64_t poly(const Shape& s, int limbs, int capacity);
  uint64_t fill_region(uint64_t bytes);
  void add_output(Job& j, uint64_t addr, uint64_t len);
  void inject_read(Job& j, uint64_t addr, uint64_t len);
  void inject_write(Job& j, uint64_t addr, uint64_t len);
  int pick_level(int dnum, int lmax, int big_l, bool rescale);
  int enqueue(int q, Job& j);
  bool ring_room(int q) const;

  // Queue control
  void control(int q);
  void resume(int q);
  void queue_stopped(int q, uint32_t status);

  // Scoreboard
  void on_record(const SeenRecord& s);
  void check_load(Job& j, const SeenRecord& s);
  bool check_job(const SeenRecord& s);
  void check_outputs(Job& j, const gbm::Record& want, const gbm::Record& got);
  void adopt(const Output& o);
  bool error_explained(const Job& j, const gbm::Record& got, int slot) const;
  void drain_checks();
  void dump_state();
  void final_checks();
  std::string job_str(const Job& j) const;

  Env& env_;
  uint64_t seed_;
  int jobs_wanted_;
  uint64_t stall_cycles_;  // cycles without a record that count as a hang
  bool trace_;             // print every descriptor, command and record
  double abort_rate_;      // chance of an abort per queue and control step
  std::mt19937_64 rng_;
  gbm::Engine checker_;
  gbm::ErrorMap oracle_;

  Shape shape_[gbm::kSlots];
  std::vector<uint64_t> key_pool_[gbm::kSlots];
  int latest_[gbm::kSlots];  // newest legal version submitted per slot, -1 if none
  std::vector<Version> versions_;
  std::map<uint32_t, int> committed_[gbm::kSlots];  // generation to version
  std::vector<Job> jobs_;
  std::map<std::pair<int, uint32_t>, int> by_index_;
  QueueState queue_[gbm::kQueues];
  std::deque<SeenRecord> pending_;  // job records in arrival order, checked when resolvable
  std::map<std::pair<int, int>, uint32_t> min_gen_;  // (queue, slot): lowest generation allowed

  uint64_t s_base_ = 0;
  uint32_t s_size_ = 0;
  uint32_t s_next_ = 0;
  uint64_t s_cons_op_ = 0;
  uint32_t s_cons_ = 0;
  uint64_t hold_until_ = 0;
  uint64_t next_memory_change_ = 0;
  uint64_t last_record_cycle_ = 0;
  bool stopping_ = false;

  std::map<std::string, int> counts_;
  uint64_t records_seen_ = 0;
  uint64_t jobs_ok_ = 0;
  uint64_t start_cycle_ = 0;
};

void Soak::fail(const std::string& m) {
  std::string line = "seed " + std::to_string(seed_) + ", cycle " + std::to_string(env_.cycle) +
                     ": " + m;
  std::printf("  error: %s\n", line.c_str());
  std::fflush(stdout);
  env_.fail(line);
}

std::string Soak::job_str(const Job& j) const {
  const gbm::Desc& d = j.desc;
  char b[400];
  std::snprintf(b, sizeof b,
                "q%d index %u (%s): opcode %u slot %u keyset %u rots %u level %u rescale %d "
                "add_c1 %d fence %d input %#llx c0 %#llx c1 %#llx dest %#llx stride %#llx tag "
                "%#x",
                j.q, j.index, j.what.c_str(), d.opcode, d.slot, d.keyset, d.rots, d.level,
                int(d.rescale), int(d.add_c1), int(d.fence), (unsigned long long)d.input,
                (unsigned long long)d.c0, (unsigned long long)d.c1, (unsigned long long)d.dest,
                (unsigned long long)d.stride, d.host_tag);
  return b;
}

// Step the clock, taking records and moving S_CONS as the host would
void Soak::step(uint64_t n) {
  for (uint64_t i = 0; i < n; i++) {
    env_.step();
    poll_ring();
    manage_consumer();
  }
}

// Random latency, backpressure and interleaving on all three ports
void Soak::randomize_memory() {
  for (AxiSlave* s : {&env_.ct, &env_.key0, &env_.key1}) {
    AxiSlaveConfig& c = s->cfg;
    static const uint32_t kLatMax[] = {8, 60, 300, 600};
    c.lat_max = kLatMax[uni(0, 3)];
    c.lat_min = uint32_t(uni(1, c.lat_max));
    c.arready_p = 0.3 + 0.7 * std::uniform_real_distribution<double>()(rng_);
    c.awready_p = 0.3 + 0.7 * std::uniform_real_distribution<double>()(rng_);
    c.wready_p = 0.3 + 0.7 * std::uniform_real_distribution<double>()(rng_);
    c.rgap_p = 0.5 * std::uniform_real_distribution<double>()(rng_);
    c.bgap_p = 0.5 * std::uniform_real_distribution<double>()(rng_);
    c.interleave = chance(0.7);
  }
  next_memory_change_ = env_.cycle + uni(10000, 60000);
}

// Take the records whose PHASE marks them new
void Soak::poll_ring() {
  if (!s_size_) return;
  for (;;) {
    uint32_t mask = (1u << s_size_) - 1;
    uint8_t b[64];
    env_.mem.read(s_base_ + uint64_t(s_next_ & mask) * 64, b, 64);
    uint32_t info;
    std::memcpy(&info, b, 4);
    if ((info >> 31) != GB_REC_PHASE_OF(s_next_, s_size_)) return;
    SeenRecord s;
    s.rec = gbm::Record::decode(b);
    s.phase = info >> 31;
    std::memcpy(&s.start, b + GB_REC_START_OFFSET, 8);
    std::memcpy(&s.end, b + GB_REC_END_OFFSET, 8);
    s.ring_index = s_next_;
    s.cycle = env_.cycle;
    s_next_++;
    records_seen_++;
    last_record_cycle_ = env_.cycle;
    if (trace_)
      std::printf("  record at cycle %llu: %s start %llu end %llu\n", (unsigned long long)env_.cycle,
                  s.rec.str().c_str(), (unsigned long long)s.start, (unsigned long long)s.end);
    on_record(s);
  }
}

// Move S_CONS up to the records taken, except while holding the ring full
void Soak::manage_consumer() {
  if (s_cons_op_) {
    if (!env_.lite.done(s_cons_op_)) return;
    env_.lite.take(s_cons_op_);
    s_cons_op_ = 0;
  }
  if (env_.cycle < hold_until_ || s_cons_ == s_next_) return;
  if (!stopping_ && chance(0.0002)) {
    hold_until_ = env_.cycle + uni(200, 4000);
    return;
  }
  s_cons_ = s_next_;
  s_cons_op_ = env_.lite.push_write(GB_REG_S_CONS, s_cons_);
}

// Random residues for dnum digits of every basis limb, shared by the images of a slot
void Soak::make_key_pool(int slot) {
  const Shape& s = shape_[slot];
  const std::vector<uint64_t>& p = primes(s.logn);
  int basis = s.nq + s.np;
  for (int r = 0; r < kKeyRegions; r++) {
    uint64_t base = env_.alloc(uint64_t(gbm::kDnumMax) * basis * s.lb());
    for (int j = 0; j < gbm::kDnumMax; j++) {
      for (int m = 0; m < basis; m++) {
        gbm::Limb limb(size_t(1) << s.logn);
        for (auto& c : limb) c = rng_() % p[m];
        env_.model_mem.store_limb(base + (uint64_t(j) * basis + m) * s.lb(), limb);
      }
    }
    env_.sync_to_design(base, uint64_t(gbm::kDnumMax) * basis * s.lb());
    key_pool_[slot].push_back(base);
  }
}

// A new image for a slot: random seeds and key directory, sometimes made illegal
int Soak::new_version(int slot, bool legal) {
  const Shape& s = shape_[slot];
  const std::vector<uint64_t>& p = primes(s.logn);
  const int big_l = s.nq - 1;
  gbm::ImageSpec spec;
  spec.logn = s.logn;
  spec.q_primes.assign(p.begin(), p.begin() + s.nq);
  spec.p_primes.assign(p.begin() + s.nq, p.begin() + s.nq + s.np);
  spec.seed_base = rng_();

  // Key sets: 0 to 7 for key switching, 8 to 15 for rotations sharing one partition
  auto valid_set = [&](int dnum) {
    gbm::KeySetEntry e;
    e.dnum = uint8_t(dnum);
    int top = std::min(big_l, dnum * s.np - 1);
    e.lmax = uint8_t(uni(std::min(top, 1), top));
    e.galois = uint32_t(2 * uni(0, (uint64_t(1) << s.logn) - 1) + 1);
    e.b_base = key_pool_[slot][uni(0, kKeyRegions - 1)];
    return e;
  };
  spec.keysets.resize(gbm::kKeySets);
  for (int e = 0; e < kRotSet0; e++)
    if (chance(0.92)) spec.keysets[e] = valid_set(int(uni(1, gbm::kDnumMax)));
  gbm::KeySetEntry rot = valid_set(int(uni(1, gbm::kDnumMax)));
  for (int e = kRotSet0; e < gbm::kKeySets; e++) {
    spec.keysets[e] = rot;
    spec.keysets[e].galois = uint32_t(2 * uni(0, (uint64_t(1) << s.logn) - 1) + 1);
    spec.keysets[e].b_base = key_pool_[slot][uni(0, kKeyRegions - 1)];
  }
  if (!spec.keysets[0].dnum) spec.keysets[0] = valid_set(int(uni(1, gbm::kDnumMax)));

  Version v;
  v.slot = slot;
  v.img = gbm::build_image(spec);
  v.kind = "legal";

  // One key set with a poisoned limb in a region of its own
  if (legal && chance(0.12)) {
    int e = int(uni(0, gbm::kKeySets - 1));
    gbm::KeySetEntry& k = v.img.keyset[e];
    if (k.dnum) {
      uint64_t bytes = uint64_t(k.dnum) * v.img.basis() * s.lb();
      uint64_t base = env_.alloc(bytes);
      std::vector<uint8_t> src = env_.model_mem.read(k.b_base, bytes);
      env_.host_write(base, src);
      k.b_base = base;
      uint64_t limb = uni(0, uint64_t(k.dnum) * v.img.basis() - 1);
      uint64_t a = base + limb * s.lb();
      uint8_t resp = err_resp();
      for (AxiSlave* port : {&env_.key0, &env_.key1})
        port->add_error({a, a + s.lb(), resp, true, false, -1});
      oracle_.add_read(gbm::PORT_KEY0, a, s.lb(), resp);
      v.kind = "poisoned key set " + std::to_string(e) + " limb " + std::to_string(limb);
      counts_["injected key read error"]++;
    }
  }

  std::vector<uint8_t> bytes;
  int flaw = legal ? 0 : int(uni(1, 4));
  if (flaw == 2) {
    v.img.prime[uni(0, s.nq - 1)].q += 2;
    v.kind = "q not 1 mod 2N";
  } else if (flaw == 3) {
    v.img.keyset[uni(0, gbm::kKeySets - 1)].dnum = 7;
    v.kind = "key set with dnum 7";
  }
  bytes = v.img.encode();
  if (flaw == 1) {
    bytes[uni(64, gbm::kImgCrcOffset - 1)] ^= uint8_t(1u << uni(0, 7));
    v.kind = "CRC mismatch";
  }
  v.addr = env_.place_image(bytes);
  if (flaw == 4) {
    uint8_t resp = err_resp();
    uint64_t a = v.addr + uni(0, gbm::kImgBeats - 1) * 64;
    env_.ct.add_error({a, a + 64, resp, true, false, -1});
    v.status = gbm::ST_PARAM_READ;
    v.detail = resp;
    v.kind = "read error";
  } else {
    gbm::ImageCheck c = gbm::check_image(bytes.data());
    v.status = c.status;
    v.detail = c.detail;
  }
  if (!legal && v.status == gbm::ST_OK) fail("image meant to be refused passes the model's checks");
  if (trace_) {
    std::printf("  image %zu for slot %d at %#llx (%s), key sets:", versions_.size(), slot,
                (unsigned long long)v.addr, v.kind.c_str());
    for (int e = 0; e < gbm::kKeySets; e++)
      if (v.img.keyset[e].dnum)
        std::printf(" %d: dnum %u l_max %u k %u;", e, v.img.keyset[e].dnum, v.img.keyset[e].lmax,
                    v.img.keyset[e].galois);
    std::printf("\n");
  }
  versions_.push_back(v);
  if (v.status == gbm::ST_OK) latest_[slot] = int(versions_.size()) - 1;
  return int(versions_.size()) - 1;
}

uint64_t Soak::fill_region(uint64_t bytes) {
  uint64_t a = env_.alloc(bytes);
  env_.host_write(a, std::vector<uint8_t>(bytes, kFill));
  return a;
}

// Random NTT-form polynomial with room for `capacity` limbs
uint64_t Soak::poly(const Shape& s, int limbs, int capacity) {
  const std::vector<uint64_t>& p = primes(s.logn);
  uint64_t a = fill_region(uint64_t(std::max(limbs, capacity)) * s.lb());
  for (int i = 0; i < std::min(limbs, s.nq); i++) {
    gbm::Limb limb(size_t(1) << s.logn);
    for (auto& c : limb) c = rng_() % p[i];
    env_.model_mem.store_limb(a + i * s.lb(), limb);
  }
  env_.sync_to_design(a, uint64_t(std::max(limbs, capacity)) * s.lb());
  return a;
}

void Soak::add_output(Job& j, uint64_t addr, uint64_t len) {
  Output o;
  o.addr = addr;
  o.len = len;
  o.watch = env_.ct.add_watch(addr, addr + len);
  j.outputs.push_back(o);
}

void Soak::inject_read(Job& j, uint64_t addr, uint64_t len) {
  uint8_t resp = err_resp();
  env_.ct.add_error({addr, addr + len, resp, true, false, -1});
  oracle_.add_read(gbm::PORT_CT, addr, len, resp);
  j.what += ", read error at " + hex(addr);
  counts_["injected read error"]++;
}

void Soak::inject_write(Job& j, uint64_t addr, uint64_t len) {
  uint8_t resp = err_resp();
  env_.ct.add_error({addr, addr + len, resp, false, true, -1});
  oracle_.add_write(addr, len, resp);
  j.what += ", write error at " + hex(addr);
  counts_["injected write error"]++;
}

// A level that suits the key set's partition, or now and then any level
int Soak::pick_level(int dnum, int lmax, int big_l, bool rescale) {
  if (dnum && chance(0.9)) {
    int alpha = (lmax + 1 + dnum - 1) / dnum;
    std::vector<int> ok;
    for (int l = rescale ? 1 : 0; l <= std::min(lmax, big_l); l++)
      if ((l + 1 + dnum - 1) / dnum == alpha) ok.push_back(l);
    if (!ok.empty()) return ok[uni(0, ok.size() - 1)];
  }
  return int(uni(0, big_l + 1));
}

void Soak::fill_ks(Job& j, int slot) {
  gbm::Desc& d = j.desc;
  const Shape& s = shape_[slot];
  const gbm::Image* img = latest_[slot] >= 0 ? &versions_[latest_[slot]].img : nullptr;
  d.opcode = gbm::OP_KS;
  d.slot = uint8_t(slot);
  d.keyset = uint8_t(chance(0.9) ? uni(0, kRotSet0 - 1) : uni(0, gbm::kKeySets - 1));
  d.rescale = chance(0.5);
  d.add_c1 = chance(0.5);
  d.fence = chance(0.15);
  int dnum = img ? img->keyset[d.keyset].dnum : 0;
  int lmax = img ? img->keyset[d.keyset].lmax : 0;
  d.level = uint8_t(pick_level(dnum, lmax, s.nq - 1, d.rescale));
  int l = d.level;
  int out_limbs = d.rescale ? l : l + 1;
  j.what = "KS";

  // Chain on the last KS job of this queue, behind a fence
  QueueState& qs = queue_[j.q];
  if (qs.last_ks >= 0 && chance(0.2)) {
    const Job& a = jobs_[qs.last_ks];
    int a_out = a.desc.rescale ? a.desc.level : a.desc.level + 1;
    if (a.desc.slot == slot && l + 1 <= a_out && l <= s.nq - 1) {
      d.input = a.desc.dest;
      d.fence = true;
      j.what += " chained on index " + std::to_string(a.index);
    }
  }
  if (!d.input) d.input = poly(s, l + 1, 2 * (l + 1));
  d.c0 = poly(s, l + 1, 2 * (l + 1));
  d.c1 = poly(s, l + 1, 2 * (l + 1));

  // Destination of its own, or over its own input or c0
  double where = std::uniform_real_distribution<double>()(rng_);
  if (where < 0.08 && !(j.what.find("chained") != std::string::npos)) {
    d.dest = d.input;
    j.what += " in place over its input";
  } else if (where < 0.14) {
    d.dest = d.c0;
    j.what += " in place over c0";
  } else {
    d.dest = fill_region(2 * uint64_t(l + 1) * s.lb());
  }
  add_output(j, d.dest, 2 * uint64_t(out_limbs) * s.lb());

  // An error response on one limb of a read or of the write-back
  if (chance(0.06)) {
    int which = int(uni(0, d.add_c1 ? 2 : 1));
    uint64_t base = which == 0 ? d.input : which == 1 ? d.c0 : d.c1;
    inject_read(j, base + uni(0, l) * s.lb(), s.lb());
  } else if (chance(0.04) && out_limbs > 0) {
    inject_write(j, d.dest + uni(0, 2 * out_limbs - 1) * s.lb(), s.lb());
  }
  if (d.dest != d.input && d.dest != d.c0 && j.what.find("error") == std::string::npos)
    qs.last_ks = int(jobs_.size());
}

void Soak::fill_rot(Job& j, int slot) {
  gbm::Desc& d = j.desc;
  const Shape& s = shape_[slot];
  const gbm::Image* img = latest_[slot] >= 0 ? &versions_[latest_[slot]].img : nullptr;
  d.opcode = gbm::OP_ROT;
  d.slot = uint8_t(slot);
  d.keyset = uint8_t(chance(0.9) ? uni(kRotSet0, gbm::kKeySets - 1) : uni(0, gbm::kKeySets - 1));
  int room = gbm::kKeySets - d.keyset;
  d.rots = uint8_t(chance(0.93) ? uni(1, std::min(room, gbm::kRotMax)) : uni(0, 15));
  d.rescale = chance(0.5);
  d.fence = chance(0.15);
  int dnum = img ? img->keyset[d.keyset].dnum : 0;
  int lmax = img ? img->keyset[d.keyset].lmax : 0;
  d.level = uint8_t(pick_level(dnum, lmax, s.nq - 1, d.rescale));
  int l = d.level;
  int out_limbs = d.rescale ? l : l + 1;
  uint64_t out_bytes = 2 * uint64_t(out_limbs) * s.lb();
  uint64_t in_bytes = uint64_t(l + 1) * s.lb();
  int outputs = std::max(1, std::min(int(d.rots), gbm::kRotMax));
  j.what = "ROT";

  d.stride = (std::max<uint64_t>(out_bytes, 1) + 0xFFF) & ~0xFFFull;
  d.stride += 0x1000 * uni(0, 2);
  d.input = poly(s, l + 1, l + 1);
  d.c0 = poly(s, l + 1, l + 1);
  double where = std::uniform_real_distribution<double>()(rng_);
  if (where < 0.1 && d.rots > 1) {
    // Overlap on purpose: the input or c0 inside one of the outputs
    uint64_t region = uint64_t(outputs) * d.stride + 2 * in_bytes;
    d.dest = fill_region(region);
    uint64_t inside = d.dest + uni(0, outputs - 1) * d.stride;
    uint64_t& moved = chance(0.5) ? d.input : d.c0;
    std::vector<uint8_t> bytes = env_.model_mem.read(moved, in_bytes);
    env_.host_write(inside, bytes);
    moved = inside;
    j.what += " overlapping";
  } else if (where < 0.16 && d.rots == 1) {
    d.dest = fill_region(std::max(out_bytes, in_bytes));
    env_.host_write(d.dest, env_.model_mem.read(d.input, in_bytes));
    d.input = d.dest;
    j.what += " in place over its input";
  } else {
    d.dest = fill_region(uint64_t(outputs) * d.stride);
  }
  for (int r = 0; r < outputs; r++) add_output(j, d.dest + r * d.stride, out_bytes);

  if (chance(0.05)) {
    inject_read(j, (chance(0.5) ? d.input : d.c0) + uni(0, l) * s.lb(), s.lb());
  } else if (chance(0.04) && out_limbs > 0) {
    int r = int(uni(0, outputs - 1));
    inject_write(j, d.dest + r * d.stride + uni(0, 2 * out_limbs - 1) * s.lb(), s.lb());
  }
}

bool Soak::ring_room(int q) const {
  const QueueState& qs = queue_[q];
  return qs.prod - qs.next < (1u << qs.size_log2);
}

int Soak::enqueue(int q, Job& j) {
  QueueState& qs = queue_[q];
  j.q = q;
  j.desc.host_tag = uint32_t(rng_());
  j.desc.irq = chance(0.2);
  j.desc.encode(j.raw);
  j.index = env_.enqueue_unchecked(q, j.desc);
  if (j.index != qs.prod) fail("harness and soak disagree on the producer index of queue " + std::to_string(q));
  qs.prod = j.index + 1;
  if (chance(0.02)) {
    uint64_t a = env_.desc_addr(q, j.index);
    env_.ct.add_error({a, a + 64, err_resp(), true, false, 1});
    j.desc_error = true;
    j.what += ", descriptor fetch error";
    counts_["injected descriptor fetch error"]++;
  }
  int id = int(jobs_.size());
  if (trace_) std::printf("  submit at cycle %llu: %s\n", (unsigned long long)env_.cycle, job_str(j).c_str());
  by_index_[{q, j.index}] = id;
  jobs_.push_back(j);
  counts_["submitted " + j.what.substr(0, j.what.find_first_of(" ,"))]++;
  return id;
}

int Soak::submit_load(int q, int slot, bool legal) {
  Job j;
  j.q = q;
  j.version = new_version(slot, legal);
  j.desc = env_.load_desc(slot, versions_[j.version].addr, 0);
  j.what = "PARAM_LOAD " + versions_[j.version].kind;
  return enqueue(q, j);
}

void Soak::submit_job(int q) {
  Job j;
  j.q = q;
  double kind = std::uniform_real_distribution<double>()(rng_);
  int slot = int(uni(0, 3));
  if (chance(0.06)) slot = kLateSlot;
  if (kind < 0.03) {
    j.desc.opcode = uint8_t(chance(0.5) ? 0 : uni(4, 255));
    j.desc.slot = uint8_t(uni(0, 7));
    j.desc.dest = fill_region(0x1000);
    add_output(j, j.desc.dest, 0x1000);
    j.what = "BAD_OPCODE";
  } else if (kind < 0.11) {
    submit_load(q, int(chance(0.2) ? kLateSlot : uni(0, 3)), chance(0.75));
    return;
  } else if (kind < 0.13) {
    fill_ks(j, 0);
    j.desc.slot = kEmptySlot;
    j.what = "KS on an empty slot";
  } else if (kind < (env_.ksr ? 0.45 : 0.16)) {
    fill_rot(j, slot);
  } else {
    fill_ks(j, slot);
  }
  enqueue(q, j);
}

// Queue commands at random, and their completion
void Soak::control(int q) {
  QueueState& qs = queue_[q];
  if (qs.mode == QueueState::kRun) {
    if (stopping_) return;
    double p = std::uniform_real_distribution<double>()(rng_);
    if (p < 0.0004) {
      env_.queue_ctrl(q, GB_QCTRL_PAUSE);
      uint32_t st = env_.csr_read(GB_REG_Q(q, GB_Q_STATUS)) & GB_QST_STATE_MASK;
      if (st != GB_QST_PAUSED) fail("queue " + std::to_string(q) + " not PAUSED after PAUSE, Q_STATUS " + hex(st));
      qs.mode = QueueState::kPause;
      qs.resume_at = env_.cycle + uni(500, 8000);
      counts_["pause"]++;
    } else if (p < 0.0007) {
      env_.queue_ctrl(q, GB_QCTRL_DRAIN);
      qs.mode = QueueState::kDrain;
      qs.drain_target = qs.prod;
      qs.fetch_error = false;
      qs.poll_at = env_.cycle + 200;
      counts_["drain"]++;
    } else if (p < 0.0007 + abort_rate_) {
      env_.queue_ctrl(q, GB_QCTRL_ABORT);
      qs.mode = QueueState::kAbort;
      qs.aborted = true;
      qs.poll_at = env_.cycle + 200;
      for (Job& j : jobs_)
        if (j.q == q && !j.done) j.abortable = true;
      counts_["abort"]++;
      progress("abort of queue %llu at cycle %llu", q, env_.cycle);
    }
    if (trace_ && qs.mode != QueueState::kRun) {
      static const char* kMode[] = {"RUN", "PAUSE", "DRAIN", "ABORT"};
      std::printf("  queue %d: %s at cycle %llu\n", q, kMode[qs.mode], (unsigned long long)env_.cycle);
    }
  } else if (qs.mode == QueueState::kPause) {
    if (env_.cycle >= qs.resume_at) resume(q);
  } else if (env_.cycle >= qs.poll_at) {
    uint32_t st = env_.csr_read(GB_REG_Q(q, GB_Q_STATUS));
    qs.poll_at = env_.cycle + 300;
    if ((st & GB_QST_STATE_MASK) == GB_QST_PAUSED) queue_stopped(q, st);
  }
}

// A drain or abort has ended in PAUSED; after a drain every descriptor below Q_CONS has its record
void Soak::queue_stopped(int q, uint32_t status) {
  QueueState& qs = queue_[q];

  // A fetch error pauses the queue at once, with older jobs still running
  if (status & GB_QST_FETCH_ERROR) qs.fetch_error = true;
  step(4);
  uint32_t cons = env_.csr_read(GB_REG_Q(q, GB_Q_CONS));
  step(4);
  std::string name = qs.mode == QueueState::kDrain ? "drain" : "abort";
  // A job that kept its own status may still wait for the ring after an abort
  if (cons != qs.next && qs.mode == QueueState::kDrain && !qs.fetch_error)
    fail("queue " + std::to_string(q) + " PAUSED after its " + name + " with Q_CONS " +
         std::to_string(cons) + " but records up to index " + std::to_string(qs.next));
  if (qs.mode == QueueState::kDrain && !qs.fetch_error && cons != qs.drain_target)
    fail("queue " + std::to_string(q) + " drain ended at Q_CONS " + std::to_string(cons) +
         ", target " + std::to_string(qs.drain_target));
  qs.mode = QueueState::kPause;
  qs.resume_at = env_.cycle + uni(0, 3000);
}

void Soak::resume(int q) {
  QueueState& qs = queue_[q];
  if (qs.aborted) {
    for (Job& j : jobs_)
      if (j.q == q && !j.done) j.abortable = false;
    qs.aborted = false;
  }
  env_.queue_ctrl(q, GB_QCTRL_RUN);
  qs.mode = QueueState::kRun;
  if (trace_) std::printf("  queue %d: RUN at cycle %llu\n", q, (unsigned long long)env_.cycle);
}

// Order, duplicates and descriptor errors at once; the rest when the generation is known
void Soak::on_record(const SeenRecord& s) {
  const gbm::Record& r = s.rec;
  auto it = by_index_.find({int(r.queue), r.desc_index});
  if (it == by_index_.end()) {
    fail("record of a descriptor never submitted: " + r.str());
    return;
  }
  Job& j = jobs_[it->second];
  QueueState& qs = queue_[r.queue];
  if (j.done) {
    fail("duplicate record: " + r.str() + " for " + job_str(j));
    return;
  }
  if (r.desc_index != qs.next)
    fail("record of queue " + std::to_string(r.queue) + " index " + std::to_string(r.desc_index) +
         " out of order, expected index " + std::to_string(qs.next) + ": " + r.str());

  if (r.status == gbm::ST_DESC_ERROR) {
    gbm::Record want;
    want.status = gbm::ST_DESC_ERROR;
    want.queue = r.queue;
    want.desc_index = r.desc_index;
    want.detail = r.detail & 3;
    if (!j.desc_error || j.desc_error_seen || !(r == want) || (r.detail & 3) < 2)
      fail("unexpected DESC_ERROR record " + r.str() + " for " + job_str(j));
    j.desc_error_seen = true;
    counts_["record DESC_ERROR"]++;
    if (qs.mode == QueueState::kRun) {
      qs.mode = QueueState::kPause;
      qs.resume_at = env_.cycle + uni(100, 2000);
    }
    qs.fetch_error = true;
    return;
  }
  j.done = true;
  qs.next = r.desc_index + 1;
  if (j.desc.opcode == gbm::OP_PARAM_LOAD) {
    check_load(j, s);
  } else {
    pending_.push_back(s);
  }
  drain_checks();
}

void Soak::check_load(Job& j, const SeenRecord& s) {
  const gbm::Record& r = s.rec;
  const Version& v = versions_[j.version];
  counts_[std::string("record PARAM_LOAD ") + (r.status == gbm::ST_OK ? "OK" : "status " + std::to_string(r.status))]++;
  gbm::Record want;
  want.status = v.status;
  want.queue = uint8_t(j.q);
  want.slot = j.desc.slot;
  want.opcode = gbm::OP_PARAM_LOAD;
  want.host_tag = j.desc.host_tag;
  want.desc_index = j.index;
  want.detail = v.detail;
  want.generation = r.generation;
  bool aborted_ok = j.abortable && r.status == gbm::ST_ABORTED;
  if (aborted_ok) {
    want.status = gbm::ST_ABORTED;
    want.detail = r.detail;
  }
  if (!(r == want)) fail("load record: expected " + want.str() + ", seen " + r.str() + " for " + job_str(j));

  std::map<uint32_t, int>& gens = committed_[v.slot];
  if (r.status == gbm::ST_OK) {
    if (r.generation == 0 || gens.count(r.generation))
      fail("committed load reports generation " + std::to_string(r.generation) + ", already used or zero: " + job_str(j));
    gens[r.generation] = j.version;
    uint32_t& floor = min_gen_[{j.q, v.slot}];
    floor = std::max(floor, r.generation);
  } else {
    uint32_t loads = 0;
    for (const Job& other : jobs_)
      if (other.desc.opcode == gbm::OP_PARAM_LOAD && other.desc.slot == v.slot) loads++;
    if (r.generation > loads)
      fail("failed load reports generation " + std::to_string(r.generation) + " beyond the loads of its slot");
  }
}

// Check job records in arrival order while their generation is known
void Soak::drain_checks() {
  while (!pending_.empty() && check_job(pending_.front())) pending_.pop_front();
}

bool Soak::check_job(const SeenRecord& s) {
  const gbm::Record& r = s.rec;
  Job& j = jobs_[by_index_[{int(r.queue), r.desc_index}]];
  int slot = j.desc.slot;

  // The image the record names; a record with generation 0 saw an empty slot
  checker_.reset();
  if (r.generation) {
    auto it = committed_[slot].find(r.generation);
    if (it == committed_[slot].end()) return false;
    checker_.param_load(env_.model_mem, j.q, slot, versions_[it->second].addr);
    uint32_t& floor = min_gen_[{j.q, slot}];
    if (r.generation < floor)
      fail("job uses generation " + std::to_string(r.generation) + " of slot " +
           std::to_string(slot) + " after generation " + std::to_string(floor) +
           " was committed or used on its queue: " + job_str(j));
    floor = std::max(floor, r.generation);
  }

  gbm::Record want;
  if (j.abortable && r.status == gbm::ST_ABORTED) {
    want = r;
    want.queue = uint8_t(j.q);
    want.slot = uint8_t(slot);
    want.opcode = j.desc.opcode;
    want.host_tag = j.desc.host_tag;
    want.desc_index = j.index;
    if (!(r == want)) fail("ABORTED record fields: expected " + want.str() + ", seen " + r.str());
    for (const Output& o : j.outputs) adopt(o);
    counts_["record ABORTED"]++;
    return true;
  }

  want = checker_.run_job(env_.model_mem, j.raw, j.q, j.index, oracle_);
  if (want.status != gbm::ST_BAD_OPCODE && want.status != gbm::ST_UNSUPPORTED &&
      want.status != gbm::ST_BAD_SLOT)
    want.generation = r.generation;
  else
    want.generation = 0;

  gbm::Record got = r;
  bool detail_status = want.status == gbm::ST_MEM_ERROR || want.status == gbm::ST_WRITE_ERROR;
  if (detail_status && got.status == want.status) {
    uint32_t wport = (want.detail >> 2) & 3, gport = (got.detail >> 2) & 3;
    if (wport && gport) {
      want.detail &= ~0xCu;
      got.detail &= ~0xCu;
    }
    if (want.detail != got.detail && error_explained(j, got, j.desc.slot)) want.detail = got.detail;
  }
  if (!(want == got))
    fail("record: expected " + want.str() + ", seen " + r.str() + " for " + job_str(j) +
         (r.generation ? ", image " + versions_[committed_[slot][r.generation]].kind : ""));
  bool rejected = want.status >= gbm::ST_BAD_OPCODE && want.status != gbm::ST_DESC_ERROR &&
                  want.status < gbm::ST_PARAM_CRC;
  rejected = rejected || want.status == gbm::ST_BAD_PARTITION || want.status == gbm::ST_OVERLAP;
  if (rejected && (s.start != s.end || r.detail))
    fail("launch rejection with START " + std::to_string(s.start) + " END " +
         std::to_string(s.end) + " DETAIL " + hex(r.detail) + ": " + job_str(j));
  if (s.start > s.end) fail("record START after END: " + job_str(j));
  counts_["record " + j.what.substr(0, j.what.find_first_of(" ,")) + " status " + std::to_string(want.status)]++;
  if (got.status == gbm::ST_OK) jobs_ok_++;
  check_outputs(j, want, got);
  return true;
}

// Take the design's bytes of an output whose contents are undefined
void Soak::adopt(const Output& o) {
  std::vector<uint8_t> b(o.len);
  env_.mem.read(o.addr, b.data(), o.len);
  env_.model_mem.write(o.addr, b);
}

// With errors on both a ciphertext read and a key read, DETAIL may name either
bool Soak::error_explained(const Job& j, const gbm::Record& got, int slot) const {
  uint32_t resp = got.detail & 3, port = (got.detail >> 2) & 3;
  if (resp < gbm::RESP_SLVERR || got.detail > 0xF) return false;
  if (port == 0) return j.what.find("read error") != std::string::npos;
  auto it = committed_[slot].find(got.generation);
  return it != committed_[slot].end() &&
         versions_[it->second].kind.find("poisoned") != std::string::npos;
}

// Outputs written whole match the model; outputs that must stay untouched saw no write
void Soak::check_outputs(Job& j, const gbm::Record& want, const gbm::Record& got) {
  int whole = j.desc.opcode == gbm::OP_ROT ? want.rots_done : want.status == gbm::ST_OK;
  bool undefined_rest = want.status == gbm::ST_WRITE_ERROR;
  if (want.status != got.status) undefined_rest = true;
  for (size_t r = 0; r < j.outputs.size(); r++) {
    const Output& o = j.outputs[r];
    const WatchRange& w = env_.ct.watch(o.watch);
    bool compare = int(r) < whole && want.status == got.status;
    if (compare) {
      counts_["outputs compared bit-exact"]++;
      std::string why;
      if (!env_.compare_range(o.addr, o.len, &why))
        fail("output " + std::to_string(r) + " mismatch at " + why + " for " + job_str(j));
    } else if (undefined_rest) {
      adopt(o);
    } else {
      std::string why;
      if (w.beats)
        fail(std::to_string(w.beats) + " beats written to output " + std::to_string(r) +
             " that must stay untouched (status " + std::to_string(want.status) + ") for " +
             job_str(j));
      else if (!env_.compare_range(o.addr, o.len, &why))
        fail("output " + std::to_string(r) + " changed although never written, " + why);
    }
  }
}

void Soak::setup() {
  std::printf("  seed %llu: KSR=%d SPAD_ROWS=%d, %d jobs\n", (unsigned long long)seed_,
              int(env_.ksr), env_.spad_rows, jobs_wanted_);
  env_.reset();
  randomize_memory();

  // Status ring, cleared so PHASE marks new records
  s_size_ = uint32_t(uni(2, 5));
  s_base_ = env_.alloc(64ull << s_size_);
  env_.mem.fill_zero(s_base_, 64ull << s_size_);
  env_.csr_write(GB_REG_S_BASE_LO, uint32_t(s_base_));
  env_.csr_write(GB_REG_S_BASE_HI, uint32_t(s_base_ >> 32));
  env_.csr_write(GB_REG_S_SIZE, s_size_);
  env_.csr_write(GB_REG_IRQ_ENABLE, GB_IRQ_ALL);
  for (int q = 0; q < gbm::kQueues; q++) {
    queue_[q].size_log2 = uint32_t(uni(1, 4));
    env_.setup_queue(q, queue_[q].size_log2);
  }
  progress("status ring of %llu records, queue rings of %llu to 16", 1ull << s_size_, 2);

  // Slot shapes: N = 2^13 in one slot when the scratchpad takes it
  for (int slot = 0; slot < gbm::kSlots; slot++) {
    Shape& s = shape_[slot];
    latest_[slot] = -1;
    s.logn = slot == 2 ? 13 : 12;
    if (s.logn == 13) {
      s.nq = int(uni(2, 5));
      s.np = int(uni(2, 3));
    } else if (slot == 1) {
      s.nq = int(uni(6, 14));
      s.np = int(uni((s.nq + 5) / 6, 6));
    } else {
      s.nq = int(uni(2, 8));
      s.np = int(uni(1, 4));
    }
    if (slot == kEmptySlot || slot > kLateSlot) continue;
    make_key_pool(slot);
    std::printf("  slot %d: N = 2^%d, %d Q and %d P primes\n", slot, s.logn, s.nq, s.np);
  }

  // Load slots 0 to 3 before any job, one load per queue
  for (int slot = 0; slot < 4; slot++) {
    submit_load(slot, slot, true);
    env_.doorbell(slot);
  }
  for (int q = 0; q < gbm::kQueues; q++) env_.queue_ctrl(q, GB_QCTRL_RUN);
  while (queue_[0].next + queue_[1].next + queue_[2].next + queue_[3].next < 4) {
    for (int q = 0; q < gbm::kQueues; q++) control(q);
    step(int(uni(1, 40)));
    if (env_.cycle - last_record_cycle_ > stall_cycles_) {
      fail("the first image loads have no records after " + std::to_string(stall_cycles_) + " cycles");
      dump_state();
      throw Timeout("no progress in the first loads");
    }
  }
  std::fflush(stdout);
}

void Soak::run() {
  setup();
  start_cycle_ = env_.cycle;
  last_record_cycle_ = env_.cycle;
  int submitted = 0;
  uint64_t next_report = env_.cycle + 50000;

  while (true) {
    // New descriptors, a few at a time per doorbell
    if (!stopping_ && submitted < jobs_wanted_) {
      for (int q = 0; q < gbm::kQueues; q++) {
        if (!chance(0.02)) continue;
        int burst = int(uni(1, 3));
        bool rang = false;
        for (int k = 0; k < burst && ring_room(q) && submitted < jobs_wanted_; k++) {
          submit_job(q);
          submitted++;
          rang = true;
        }
        if (rang) env_.doorbell(q);
      }
    }
    if (submitted >= jobs_wanted_) stopping_ = true;

    for (int q = 0; q < gbm::kQueues; q++) control(q);
    if (env_.cycle >= next_memory_change_ && !stopping_) randomize_memory();
    step(int(uni(1, 40)));

    if (env_.cycle >= next_report) {
      int done = 0;
      for (const Job& j : jobs_) done += j.done;
      progress("cycle %llu: %llu descriptors submitted, %llu with records", env_.cycle, jobs_.size(), done);
      next_report = env_.cycle + 50000;
    }

    bool all_done = true;
    for (const Job& j : jobs_) all_done = all_done && j.done;
    bool queues_idle = true;
    for (const QueueState& qs : queue_) queues_idle = queues_idle && qs.mode == QueueState::kRun;
    if (stopping_ && all_done && queues_idle) break;
    if (env_.cycle - last_record_cycle_ > stall_cycles_) {
      fail("no record for " + std::to_string(stall_cycles_) + " cycles");
      dump_state();
      for (const Job& j : jobs_)
        if (!j.done) fail("no record for " + job_str(j));
      break;
    }
    if (!env_.ok() && env_.failures().size() > 20) break;
  }
  final_checks();
}

// Registers and memory ports at a stall, for the failure report
void Soak::dump_state() {
  std::printf("  state at cycle %llu, seed %llu: S_PROD %u S_CONS %u, records taken %u\n",
              (unsigned long long)env_.cycle, (unsigned long long)seed_,
              env_.csr_read(GB_REG_S_PROD), env_.csr_read(GB_REG_S_CONS), s_next_);
  for (int q = 0; q < gbm::kQueues; q++)
    std::printf("    queue %d: Q_STATUS %#x Q_PROD %u Q_CONS %u, next record %u, soak mode %d\n", q,
                env_.csr_read(GB_REG_Q(q, GB_Q_STATUS)), env_.csr_read(GB_REG_Q(q, GB_Q_PROD)),
                env_.csr_read(GB_REG_Q(q, GB_Q_CONS)), queue_[q].next, int(queue_[q].mode));
  for (int slot = 0; slot < gbm::kSlots; slot++)
    std::printf("    slot %d: P_STATE %#x P_GEN %u\n", slot,
                env_.csr_read(GB_REG_P(slot, GB_P_STATE)), env_.csr_read(GB_REG_P(slot, GB_P_GEN)));
  std::printf("    AXI idle: ct %d key0 %d key1 %d; IRQ_STATUS %#x\n", int(env_.ct.idle()),
              int(env_.key0.idle()), int(env_.key1.idle()), env_.csr_read(GB_REG_IRQ_STATUS));
  std::fflush(stdout);
}

// One ROT job alone on queue 0, for reducing a failure of the mix
void Soak::run_rot_case(int nq, int np, int dnum, int lmax, int rots, int level, bool rescale) {
  std::printf("  seed %llu: one ROT job, N = 2^12, %d Q and %d P primes, dnum %d, l_max %d, R %d, "
              "level %d, rescale %d\n",
              (unsigned long long)seed_, nq, np, dnum, lmax, rots, level, int(rescale));
  env_.reset();
  s_size_ = 4;
  s_base_ = env_.alloc(64ull << s_size_);
  env_.mem.fill_zero(s_base_, 64ull << s_size_);
  env_.csr_write(GB_REG_S_BASE_LO, uint32_t(s_base_));
  env_.csr_write(GB_REG_S_BASE_HI, uint32_t(s_base_ >> 32));
  env_.csr_write(GB_REG_S_SIZE, s_size_);
  queue_[0].size_log2 = 2;
  env_.setup_queue(0, 2);
  env_.queue_ctrl(0, GB_QCTRL_RUN);
  shape_[0] = {12, nq, np};
  for (int slot = 0; slot < gbm::kSlots; slot++) latest_[slot] = -1;
  make_key_pool(0);

  // Image with every rotation key set on one partition
  const std::vector<uint64_t>& p = primes(12);
  gbm::ImageSpec spec;
  spec.logn = 12;
  spec.q_primes.assign(p.begin(), p.begin() + nq);
  spec.p_primes.assign(p.begin() + nq, p.begin() + nq + np);
  spec.seed_base = seed_;
  spec.keysets.resize(gbm::kKeySets);
  for (int e = kRotSet0; e < gbm::kKeySets; e++) {
    spec.keysets[e].dnum = uint8_t(dnum);
    spec.keysets[e].lmax = uint8_t(lmax);
    spec.keysets[e].galois = uint32_t(2 * uni(0, 4095) + 1);
    spec.keysets[e].b_base = key_pool_[0][uni(0, kKeyRegions - 1)];
  }
  Version v;
  v.img = gbm::build_image(spec);
  v.kind = "rotation keys only";
  v.addr = env_.place_image(v.img.encode());
  versions_.push_back(v);
  latest_[0] = 0;
  Job load;
  load.version = 0;
  load.desc = env_.load_desc(0, v.addr, 0);
  load.what = "PARAM_LOAD";
  enqueue(0, load);
  env_.doorbell(0);

  Job j;
  gbm::Desc& d = j.desc;
  d.opcode = gbm::OP_ROT;
  d.keyset = kRotSet0;
  d.rots = uint8_t(rots);
  d.level = uint8_t(level);
  d.rescale = rescale;
  const Shape& sh = shape_[0];
  uint64_t out_bytes = 2 * uint64_t(rescale ? level : level + 1) * sh.lb();
  d.stride = (out_bytes + 0xFFF) & ~0xFFFull;
  d.input = poly(sh, level + 1, level + 1);
  d.c0 = poly(sh, level + 1, level + 1);
  d.dest = fill_region(uint64_t(rots) * d.stride);
  for (int r = 0; r < rots; r++) add_output(j, d.dest + r * d.stride, out_bytes);
  j.what = "ROT";
  enqueue(0, j);
  env_.doorbell(0);

  start_cycle_ = env_.cycle;
  last_record_cycle_ = env_.cycle;
  stopping_ = true;
  while (queue_[0].next < 2) {
    control(0);
    step(16);
    if (env_.cycle - last_record_cycle_ > stall_cycles_) {
      fail("no record for " + std::to_string(stall_cycles_) + " cycles");
      dump_state();
      fail("no record for " + job_str(jobs_.back()));
      break;
    }
  }
  if (queue_[0].next == 2)
    progress("ROT record after %llu cycles", env_.cycle - start_cycle_);
  final_checks();
}

// Image loads back to back on queue 0, for reducing a failure of the mix
void Soak::run_load_case(int loads, int same_slot) {
  std::printf("  seed %llu: %d loads back to back on queue 0, %s\n", (unsigned long long)seed_,
              loads, same_slot ? "one slot" : "slots 0, 1, ...");
  env_.reset();
  s_size_ = 4;
  s_base_ = env_.alloc(64ull << s_size_);
  env_.mem.fill_zero(s_base_, 64ull << s_size_);
  env_.csr_write(GB_REG_S_BASE_LO, uint32_t(s_base_));
  env_.csr_write(GB_REG_S_BASE_HI, uint32_t(s_base_ >> 32));
  env_.csr_write(GB_REG_S_SIZE, s_size_);
  env_.csr_write(GB_REG_IRQ_ENABLE, GB_IRQ_ALL);
  queue_[0].size_log2 = 4;
  env_.setup_queue(0, 4);
  for (int slot = 0; slot < gbm::kSlots; slot++) {
    latest_[slot] = -1;
    shape_[slot] = {12, 4, 2};
  }
  for (int k = 0; k < loads; k++) {
    int slot = same_slot ? 0 : k % gbm::kSlots;
    if (key_pool_[slot].empty()) make_key_pool(slot);
    submit_load(0, slot, true);
  }
  env_.doorbell(0);
  env_.queue_ctrl(0, GB_QCTRL_RUN);

  start_cycle_ = env_.cycle;
  last_record_cycle_ = env_.cycle;
  stopping_ = true;
  while (queue_[0].next < uint32_t(loads)) {
    control(0);
    step(16);
    if (env_.cycle - last_record_cycle_ > stall_cycles_) {
      fail("no record for " + std::to_string(stall_cycles_) + " cycles");
      dump_state();
      break;
    }
  }
  final_checks();
}

void Soak::final_checks() {
  // Let the last record writes get their responses, which move S_PROD and JOBS
  for (int i = 0; i < 20000 && !env_.ct.idle(); i++) step();
  step(50);
  if (!pending_.empty()) {
    for (const SeenRecord& s : pending_)
      fail("record names generation " + std::to_string(s.rec.generation) +
           " that no load of slot " + std::to_string(s.rec.slot) + " committed: " + s.rec.str());
  }
  uint32_t prod = env_.csr_read(GB_REG_S_PROD);
  if (prod != s_next_)
    fail("S_PROD is " + std::to_string(prod) + " but " + std::to_string(s_next_) +
         " records were seen with the right PHASE");
  uint32_t jobs = env_.csr_read(GB_REG_JOBS);
  if (jobs != jobs_ok_)
    fail("JOBS is " + std::to_string(jobs) + ", expected " + std::to_string(jobs_ok_) +
         " KS and ROT jobs with status OK");
  for (int slot = 0; slot < gbm::kSlots; slot++) {
    uint32_t n = uint32_t(committed_[slot].size());
    if (n && committed_[slot].rbegin()->first != n)
      fail("slot " + std::to_string(slot) + " generations are not 1 to " + std::to_string(n));
    uint32_t gen = env_.csr_read(GB_REG_P(slot, GB_P_GEN));
    uint32_t state = env_.csr_read(GB_REG_P(slot, GB_P_STATE));
    if (gen != n) fail("slot " + std::to_string(slot) + " P_GEN " + std::to_string(gen) + ", expected " + std::to_string(n));
    if (state & (GB_PSTATE_LOADING | GB_PSTATE_PARKED | GB_PSTATE_REFS0_MASK | GB_PSTATE_REFS1_MASK))
      fail("slot " + std::to_string(slot) + " P_STATE " + hex(state) + " with no job in flight");
  }
  // Interrupt causes gathered over the run, every cause enabled
  uint32_t irq = env_.csr_read(GB_REG_IRQ_STATUS);
  bool want_record = false, want_error = false;
  for (const Job& j : jobs_) {
    want_record = want_record || (j.done && j.desc.irq);
    want_error = want_error || j.desc_error_seen;
  }
  want_error = want_error || counts_.count("record ABORTED");
  for (const auto& c : counts_)
    if (c.first.rfind("record ", 0) == 0 && c.first.find(" status 0") == std::string::npos &&
        c.first.find(" OK") == std::string::npos)
      want_error = true;
  if (bool(irq & GB_IRQ_RECORD) != want_record)
    fail("IRQ_STATUS " + hex(irq) + ": RECORD cause does not match the IRQ flags of the records");
  if (bool(irq & GB_IRQ_ERROR) != want_error)
    fail("IRQ_STATUS " + hex(irq) + ": ERROR cause does not match the statuses of the records");
  bool want_stopped = counts_.count("record DESC_ERROR") || counts_.count("drain") || counts_.count("abort");
  if (bool(irq & GB_IRQ_STOPPED) != want_stopped)
    fail("IRQ_STATUS " + hex(irq) + ": STOPPED cause does not match the drains, aborts and fetch errors");
  if (bool(env_.top->irq) != bool(irq & GB_IRQ_ALL))
    fail("irq is " + std::to_string(int(env_.top->irq)) + " with IRQ_STATUS " + hex(irq));

  for (int q = 0; q < gbm::kQueues; q++) {
    uint32_t cons = env_.csr_read(GB_REG_Q(q, GB_Q_CONS));
    if (cons != queue_[q].prod)
      fail("queue " + std::to_string(q) + " Q_CONS " + std::to_string(cons) + ", expected " +
           std::to_string(queue_[q].prod));
  }
}

void Soak::summary() const {
  std::printf("  seed %llu: %zu descriptors, %llu records, %llu cycles\n",
              (unsigned long long)seed_, jobs_.size(), (unsigned long long)records_seen_,
              (unsigned long long)(env_.cycle - start_cycle_));
  for (const auto& c : counts_) std::printf("    %-40s %d\n", c.first.c_str(), c.second);
}

}  // namespace

}  // namespace gbtb

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int jobs = 48;
  uint64_t stall = 400000;
  bool trace = false;
  double abort_rate = 0.0002;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+jobs=", 6)) jobs = std::atoi(argv[i] + 6);
    if (!std::strcmp(argv[i], "+trace=1")) trace = true;
    if (!std::strncmp(argv[i], "+abort_rate=", 12)) abort_rate = std::strtod(argv[i] + 12, nullptr);
    if (!std::strncmp(argv[i], "+stall=", 7)) stall = std::strtoull(argv[i] + 7, nullptr, 0);
  }
  std::printf("gb_top random soak: KSR=%d SPAD_ROWS=%d seed %llu\n", GB_TB_KSR, GB_TB_SPAD_ROWS,
              (unsigned long long)seed);
  std::fflush(stdout);

  gbtb::Env env(argc, argv, GB_TB_KSR != 0, GB_TB_SPAD_ROWS, seed);
  env.begin_test();
  env.set_deadline(uint64_t(jobs) * 200000 + 2000000);
  gbtb::Soak soak(env, seed, jobs, stall, trace, abort_rate);
  auto arg = [&](const char* name, int def) {
    std::string key = std::string("+") + name + "=";
    for (int i = 1; i < argc; i++)
      if (!std::strncmp(argv[i], key.c_str(), key.size())) return std::atoi(argv[i] + key.size());
    return def;
  };
  try {
    if (arg("load_case", 0))
      soak.run_load_case(arg("loads", 2), arg("same_slot", 0));
    else if (arg("rot_case", 0))
      soak.run_rot_case(arg("nq", 13), arg("np", 5), arg("dnum", 5), arg("lmax", 11),
                        arg("rots", 4), arg("level", 10), arg("rescale", 0) != 0);
    else
      soak.run();
  } catch (const gbtb::Timeout& e) {
    env.fail("seed " + std::to_string(seed) + ": " + e.what());
  } catch (const std::exception& e) {
    env.fail("seed " + std::to_string(seed) + ": exception: " + e.what());
  }
  env.collect_violations();
  soak.summary();
  if (env.ok()) {
    std::printf("[top_rand] seed %llu PASS (%llu cycles)\n", (unsigned long long)seed,
                (unsigned long long)env.cycle);
    return 0;
  }
  std::printf("[top_rand] seed %llu FAIL\n", (unsigned long long)seed);
  for (const std::string& f : env.failures())
    std::printf("    %s%s\n", f.rfind("seed ", 0) == 0 ? "" : ("seed " + std::to_string(seed) + ": ").c_str(), f.c_str());
  return 1;
}
