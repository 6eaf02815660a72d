// Top-level probes of the port and register rules
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <random>
#include <set>

#include "top_tests.h"
#include "top_util.h"

namespace gbtb {

namespace {

const std::vector<KeyDef> kProbeKeys = {{2, 3}, {1, 1}, {0, 0}, {2, 1}};
constexpr int kEmptySlot = 7;

uint32_t irq_status(Env& env) { return env.csr_read(GB_REG_IRQ_STATUS); }
void clear_irq(Env& env) { env.csr_write(GB_REG_IRQ_STATUS, GB_IRQ_ALL); }

bool wait_state(Env& env, int q, uint32_t state, uint64_t limit = 200000) {
  return step_until(env, [&] { return queue_state(env, q) == state; }, limit, 10);
}

// A KS descriptor that launch check 3 refuses with BAD_SLOT
gbm::Desc rejected(uint32_t tag, bool irq = false) {
  gbm::Desc d;
  d.opcode = gbm::OP_KS;
  d.slot = kEmptySlot;
  d.host_tag = tag;
  d.irq = irq;
  return d;
}

const SeenRecord* find_record(Env& env, int q, uint32_t index) {
  for (const SeenRecord& r : env.records)
    if (r.rec.queue == q && r.rec.desc_index == index) return &r;
  return nullptr;
}

bool wait_record(Env& env, int q, uint32_t index, uint64_t limit = 300000) {
  return step_until(env, [&] { return find_record(env, q, index) != nullptr; }, limit);
}

// Step until S_PROD counts `records`, which it does once each record's write response is back
bool wait_s_prod(Env& env, uint32_t records) {
  bool ok = step_until(env, [&] { return env.csr_read(GB_REG_S_PROD) >= records; }, 5000, 10);
  env.step(4);
  return ok;
}

uint64_t key_beats(Env& env) { return env.key0.read_beats + env.key1.read_beats; }

bool wait_key_traffic(Env& env, uint64_t beats) {
  uint64_t base = key_beats(env);
  return step_until(env, [&] { return key_beats(env) >= base + beats; }, 300000);
}

// Address map: mapped registers with their reset values; counters are checked apart
struct Reg {
  uint32_t addr;
  uint32_t reset;
  bool fixed;  // false: a counter whose value moves
};

std::vector<Reg> register_map(Env& env) {
  std::vector<Reg> m = {
      {GB_REG_ID, GB_ID_VALUE, true},
      {GB_REG_CONFIG, (uint32_t(env.spad_rows) << GB_CONFIG_SPAD_ROWS_SHIFT) | (env.ksr ? 1u : 0u),
       true},
      {GB_REG_IRQ_STATUS, 0, true},
      {GB_REG_IRQ_ENABLE, 0, true},
      {GB_REG_CYCLE_LO, 0, false},
      {GB_REG_CYCLE_HI, 0, true},
      {GB_REG_NTT_BUSY_LO, 0, true},
      {GB_REG_NTT_BUSY_HI, 0, true},
      {GB_REG_IDLE_LO, 0, false},
      {GB_REG_IDLE_HI, 0, true},
      {GB_REG_JOBS, 0, true},
      {GB_REG_S_BASE_LO, 0, true},
      {GB_REG_S_BASE_HI, 0, true},
      {GB_REG_S_SIZE, 0, true},
      {GB_REG_S_PROD, 0, true},
      {GB_REG_S_CONS, 0, true},
  };
  for (int q = 0; q < GB_NUM_QUEUES; q++) {
    for (uint32_t o : {GB_Q_BASE_LO, GB_Q_BASE_HI, GB_Q_SIZE, GB_Q_PROD, GB_Q_CONS, GB_Q_CTRL})
      m.push_back({GB_REG_Q(q, o), 0, true});
    m.push_back({GB_REG_Q(q, GB_Q_STATUS), GB_QST_PAUSED, true});
  }
  for (int s = 0; s < GB_NUM_SLOTS; s++) {
    m.push_back({GB_REG_P(s, GB_P_STATE), 0, true});
    m.push_back({GB_REG_P(s, GB_P_GEN), 0, true});
  }
  return m;
}

bool is_mapped(Env& env, uint32_t addr) {
  for (const Reg& r : register_map(env))
    if (r.addr == addr) return true;
  return false;
}

// Every register at its reset value; a cycle counter at most the cycles since `reset_end`
void check_reset_values(Env& env, const std::string& when, uint64_t reset_end) {
  for (const Reg& r : register_map(env)) {
    uint32_t resp = 0;
    uint32_t v = env.csr_read(r.addr, &resp);
    uint64_t since = env.cycle - reset_end + 2;
    expect_eq(env, resp, GB_RESP_OKAY, when + ": response of " + hex(r.addr));
    if (r.fixed)
      expect_eq(env, v, r.reset, when + ": value of " + hex(r.addr));
    else
      expect(env, v <= since, when + ": counter " + hex(r.addr) + " reads " + std::to_string(v) +
                                  " after at most " + std::to_string(since) + " cycles");
  }
}

}  // namespace

// Response and reset value of every address, no aliasing, reserved bits and strobes
// Read-write fields with the bits that hold a value
struct RwField {
  uint32_t addr, ones;
};

std::vector<RwField> rw_fields() {
  std::vector<RwField> rw = {{GB_REG_IRQ_ENABLE, 0xF},
                             {GB_REG_S_BASE_LO, 0xFFFFFFC0},
                             {GB_REG_S_BASE_HI, 0xFFFFFFFF},
                             {GB_REG_S_CONS, 0xFFFFFFFF}};
  for (int q = 0; q < GB_NUM_QUEUES; q++) {
    rw.push_back({GB_REG_Q(q, GB_Q_BASE_LO), 0xFFFFFFC0});
    rw.push_back({GB_REG_Q(q, GB_Q_BASE_HI), 0xFFFFFFFF});
    rw.push_back({GB_REG_Q(q, GB_Q_PROD), 0xFFFFFFFF});
  }
  return rw;
}

void test_probe_csr_map(Env& env) {
  env.set_deadline(200000);
  env.reset();
  uint64_t start = env.cycle;

  // Read every aligned address
  int mapped = 0;
  for (uint32_t a = 0; a < 0x1000; a += 4) {
    if (is_mapped(env, a)) {
      mapped++;
      continue;
    }
    uint32_t resp = 0;
    uint32_t v = env.csr_read(a, &resp);
    expect_eq(env, resp, GB_RESP_DECERR, "read response of unmapped " + hex(a));
    expect_eq(env, v, 0, "read data of unmapped " + hex(a));
  }
  check_reset_values(env, "after reset", start);
  progress("%llu mapped addresses, the other %llu answer DECERR", mapped, 1024 - mapped);

  // An idle block counts IDLE with CYCLE and leaves NTT_BUSY at zero
  Counters c0 = read_counters(env);
  env.step(3000);
  Counters c1 = read_counters(env);
  uint64_t dc = c1.cycle - c0.cycle, di = c1.idle - c0.idle;
  progress("idle block: CYCLE advanced %llu, IDLE %llu, NTT_BUSY %llu", dc, di, c1.ntt_busy);
  expect(env, di + 16 >= dc && di <= dc + 16, "IDLE does not follow CYCLE on an idle block");
  expect_eq(env, c1.ntt_busy, 0, "NTT_BUSY on an idle block");

  // Writes to every unmapped address leave the mapped ones alone
  for (uint32_t a = 0; a < 0x1000; a += 4) {
    if (is_mapped(env, a)) continue;
    expect_eq(env, env.csr_write(a, 0x5A5A5A50 | (a & 0xF00)), GB_RESP_DECERR,
              "write response of unmapped " + hex(a));
  }
  check_reset_values(env, "after writes to unmapped addresses", start);

  // Read-only registers take writes with OKAY and keep their values
  for (uint32_t a : {GB_REG_ID, GB_REG_CONFIG, GB_REG_CYCLE_LO, GB_REG_CYCLE_HI,
                     GB_REG_NTT_BUSY_LO, GB_REG_NTT_BUSY_HI, GB_REG_IDLE_LO, GB_REG_IDLE_HI,
                     GB_REG_JOBS, GB_REG_S_PROD})
    expect_eq(env, env.csr_write(a, 0xFFFFFFFF), GB_RESP_OKAY, "write response of RO " + hex(a));
  for (int q = 0; q < GB_NUM_QUEUES; q++)
    for (uint32_t o : {GB_Q_CONS, GB_Q_STATUS})
      expect_eq(env, env.csr_write(GB_REG_Q(q, o), 0xFFFFFFFF), GB_RESP_OKAY,
                "write response of RO " + hex(GB_REG_Q(q, o)));
  for (int s = 0; s < GB_NUM_SLOTS; s++)
    for (uint32_t o : {GB_P_STATE, GB_P_GEN})
      expect_eq(env, env.csr_write(GB_REG_P(s, o), 0xFFFFFFFF), GB_RESP_OKAY,
                "write response of RO " + hex(GB_REG_P(s, o)));
  expect_eq(env, env.csr_write(GB_REG_IRQ_STATUS, 0xFFFFFFFF), GB_RESP_OKAY, "IRQ_STATUS write");
  check_reset_values(env, "after writes to read-only registers", start);

  // Writes and reads with address and data far apart and responses held back
  env.lite.max_delay = 40;
  env.lite.ready_p = 0.1;
  std::mt19937_64 rng(env.seed + 901);
  for (int i = 0; i < 24; i++) {
    uint32_t a = i % 3 == 0 ? GB_REG_S_CONS : GB_REG_Q(i % 4, GB_Q_BASE_HI);
    uint32_t v = uint32_t(rng());
    uint64_t w = env.lite.push_write(a, v);
    uint64_t r = env.lite.push_read(GB_REG_ID);
    while (!env.lite.done(w) || !env.lite.done(r)) env.step();
    expect_eq(env, env.lite.take(w).resp, GB_RESP_OKAY, "slow write response");
    AxilMaster::Result rr = env.lite.take(r);
    expect_eq(env, rr.data, GB_ID_VALUE, "ID read beside a slow write");
    expect_eq(env, env.csr_read(a), v, "register after a slow write to " + hex(a));
  }
  env.lite.max_delay = 3;
  env.lite.ready_p = 0.7;

  // Read-write fields and their reserved bits
  for (const RwField& r : rw_fields()) {
    env.csr_write(r.addr, 0xFFFFFFFF);
    expect_eq(env, env.csr_read(r.addr), r.ones, "all ones written to " + hex(r.addr));
    env.csr_write(r.addr, 0xA5A5A5A5);
    expect_eq(env, env.csr_read(r.addr), 0xA5A5A5A5 & r.ones,
              "0xa5a5a5a5 written to " + hex(r.addr));
    env.csr_write(r.addr, 0);
    expect_eq(env, env.csr_read(r.addr), 0, "zero written to " + hex(r.addr));
  }
  expect(env, !env.top->irq, "irq high with nothing pending");
  for (uint32_t a : {GB_REG_Q(3, GB_Q_SIZE), GB_REG_S_SIZE}) {
    env.csr_write(a, 0xFFFFFFFF);
    expect_eq(env, env.csr_read(a), 0, "all ones written to size " + hex(a));
    env.csr_write(a, 1);
    expect_eq(env, env.csr_read(a), 1, "1 written to size " + hex(a));
    env.csr_write(a, 16);
    expect_eq(env, env.csr_read(a), 16, "16 written to size " + hex(a));
  }

  // Size writes take bits 4:0 only, and a value outside 1 to 16 changes nothing
  struct SizeWrite {
    uint32_t data, size;
  };
  const SizeWrite size_writes[] = {{0x25, 5},       {0x20, 5},       {0x11, 5},
                                   {0x1F, 5},       {0xFFFFFFE1, 1}, {0xFFFFFFE0, 1},
                                   {0x80000030, 16}, {0x37, 16},     {0x5A5A5A47, 7}};
  for (uint32_t a : {GB_REG_Q(3, GB_Q_SIZE), GB_REG_S_SIZE}) {
    for (const SizeWrite& w : size_writes) {
      env.csr_write(a, w.data);
      expect_eq(env, env.csr_read(a), w.size, hex(w.data) + " written to size " + hex(a));
    }
  }

  // Misaligned and partial-strobe accesses, in the order of the response table
  uint32_t resp = 0;
  for (uint32_t a : {0x001u, 0x016u, 0x10Fu, 0x009u, 0x3FDu, 0xFFEu, 0x11Du}) {
    uint32_t v = env.csr_read(a, &resp);
    expect_eq(env, resp, GB_RESP_SLVERR, "read response of misaligned " + hex(a));
    expect_eq(env, v, 0, "read data of misaligned " + hex(a));
    expect_eq(env, env.csr_write(a, 0xF, 0xF), GB_RESP_SLVERR, "misaligned write to " + hex(a));
    expect_eq(env, env.csr_write(a, 0xF, 0x3), GB_RESP_SLVERR,
              "misaligned write with partial strobes to " + hex(a));
  }
  for (uint32_t strb : {0x0u, 0x1u, 0x7u, 0x8u, 0xEu}) {
    expect_eq(env, env.csr_write(GB_REG_IRQ_ENABLE, 0xF, strb), GB_RESP_SLVERR,
              "IRQ_ENABLE write with strobes " + hex(strb));
    expect_eq(env, env.csr_write(GB_REG_ID, 0, strb), GB_RESP_SLVERR,
              "ID write with strobes " + hex(strb));
    expect_eq(env, env.csr_write(0x40C, 0, strb), GB_RESP_DECERR,
              "unmapped write with strobes " + hex(strb));
  }
  expect_eq(env, env.csr_read(GB_REG_IRQ_ENABLE), 0, "IRQ_ENABLE after partial-strobe writes");

  // A partial-strobe RUN has no effect on a queue that could run
  env.setup_status_ring(4);
  env.setup_queue(2, 4);
  expect_eq(env, env.csr_write(GB_REG_Q(2, GB_Q_CTRL), GB_QCTRL_RUN, 0x1), GB_RESP_SLVERR,
            "Q_CTRL write with one strobe");
  expect_eq(env, queue_state(env, 2), GB_QST_PAUSED, "Q_STATUS after a partial-strobe RUN");
  env.queue_ctrl(2, GB_QCTRL_RUN);
  expect_eq(env, env.csr_read(GB_REG_Q(2, GB_Q_STATUS)), GB_QST_RUNNING, "Q_STATUS after RUN");
  expect_eq(env, env.csr_read(GB_REG_Q(2, GB_Q_CTRL)), 0, "Q_CTRL reads zero");

  // Rings sized through reserved bits: a two-entry status ring and a four-entry queue, each
  // written first with a larger size, then with the size in bits 4:0, then with ignored sizes
  env.queue_ctrl(2, GB_QCTRL_PAUSE);
  env.setup_status_ring(1);
  env.setup_queue(2, 2);
  for (uint32_t v : {0x5u, 0xFFFFFFE1u, 0x20u, 0x31u})
    env.csr_write(GB_REG_S_SIZE, v);
  for (uint32_t v : {0x6u, 0x80000022u, 0xE0u, 0x3Fu})
    env.csr_write(GB_REG_Q(2, GB_Q_SIZE), v);
  expect_eq(env, env.csr_read(GB_REG_S_SIZE), 1, "S_SIZE after 0xffffffe1, 0x20 and 0x31");
  expect_eq(env, env.csr_read(GB_REG_Q(2, GB_Q_SIZE)), 2, "Q_SIZE after 0x80000022, 0xe0, 0x3f");
  env.queue_ctrl(2, GB_QCTRL_RUN);
  expect_eq(env, queue_state(env, 2), GB_QST_RUNNING, "RUN after ignored size writes");
  size_t n = env.records.size();
  for (uint32_t i = 0; i < 7; i++) {
    // Keep at most four descriptors outstanding, the size of the queue
    if (i >= 4)
      expect(env, step_until(env, [&] { return env.records.size() >= n + i - 3; }, 5000, 10),
             "record " + std::to_string(i - 4) + " missing over rings sized through reserved bits");
    env.submit(2, rejected(0x7100 + i));
  }
  expect(env, step_until(env, [&] { return env.records.size() == n + 7; }, 20000, 10),
         "records missing over rings sized through reserved bits");
  progress("%llu records over a 4-entry queue and a 2-entry status ring", env.records.size() - n);
}

// Reset in mid-traffic with control accesses held open, every register after it, a write and
// a read in the first cycle, writes cut by reset at swept points, then an exact run
void test_probe_reset(Env& env) {
  CheckerErrors guard(env);
  std::mt19937_64 rng = start_test(env, 400000, 902);
  gbm::Image img = make_image(env, 12, 4, 2, kProbeKeys, 902);
  load(env, 0, 0, img, 0xB000);

  // Traffic, a load in progress and a pending interrupt
  env.csr_write(GB_REG_IRQ_ENABLE, GB_IRQ_ALL);
  size_t n = env.records.size();
  env.submit(0, rejected(0xB001, true));
  env.wait_records(n + 1);
  bool taken = step_until(env, [&] { return env.csr_read(GB_REG_S_PROD) == n + 1; }, 2000);
  env.step(4);
  expect(env, taken && env.top->irq, "irq low with RECORD and ERROR pending and enabled");
  env.submit(1, ks_desc(env, img, 0, 0, 3, true, true, 0xB002, rng));
  env.submit(2, ks_desc(env, img, 0, 0, 3, false, false, 0xB003, rng));
  expect(env, wait_key_traffic(env, 300), "no key traffic before the reset");
  env.enqueue_unchecked(3, env.load_desc(1, env.place_image(img.encode()), 0xB004));
  env.doorbell(3);
  env.step(40);

  // A write and a read whose responses are held when reset comes
  env.lite.ready_p = 0.0;
  env.lite.push_write(GB_REG_Q(0, GB_Q_BASE_HI), 0xDEADBEEF);
  env.lite.push_read(GB_REG_ID);
  env.step(30);
  expect(env, env.top->s_axil_bvalid && env.top->s_axil_rvalid, "responses not held before reset");
  progress("reset at cycle %llu with responses held and %llu key beats read", env.cycle,
           key_beats(env));
  env.reset_assert(16);
  env.lite.ready_p = 0.7;
  env.forget_jobs();
  env.engine.reset();

  // A write and a read presented in the first cycle after reset
  uint64_t w = env.lite.push_write(GB_REG_IRQ_ENABLE, 0x5, 0xF, true);
  uint64_t r = env.lite.push_read(GB_REG_Q(0, GB_Q_BASE_HI), true);
  env.reset_release();
  uint64_t released = env.cycle;
  expect(env, env.top->s_axil_awvalid && env.top->s_axil_wvalid && env.top->s_axil_arvalid,
         "write and read not presented in the first cycle");
  while (!env.lite.done(w) || !env.lite.done(r)) env.step();
  AxilMaster::Result wr = env.lite.take(w), rr = env.lite.take(r);
  expect_eq(env, wr.resp, GB_RESP_OKAY, "first-cycle write response");
  expect_eq(env, rr.resp, GB_RESP_OKAY, "first-cycle read response");
  expect_eq(env, rr.data, 0, "Q_BASE_HI after reset, with the held write dropped");
  expect_eq(env, env.csr_read(GB_REG_IRQ_ENABLE), 0x5, "IRQ_ENABLE written in the first cycle");
  expect(env, !env.top->irq, "irq high after reset");
  env.csr_write(GB_REG_IRQ_ENABLE, 0);
  check_reset_values(env, "after the mid-traffic reset", released);
  uint64_t bursts = env.ct.read_bursts + env.ct.write_bursts + env.key0.read_bursts +
                    env.key1.read_bursts;
  env.step(2000);
  expect_eq(env,
            env.ct.read_bursts + env.ct.write_bursts + env.key0.read_bursts + env.key1.read_bursts,
            bursts, "AXI bursts after reset with nothing programmed");

  // Writes cut by reset at swept points of their address and data phases
  env.lite.max_delay = 24;
  for (uint32_t k = 0; k < 30; k += 2) {
    env.lite.push_write(GB_REG_Q(1, GB_Q_BASE_HI), 0x12345678);
    env.step(k);
    env.reset(16);
    uint32_t resp = 0;
    uint32_t v = env.csr_read(GB_REG_Q(1, GB_Q_BASE_HI), &resp);
    expect_eq(env, resp, GB_RESP_OKAY,
              "read after a write cut " + std::to_string(k) + " cycles in");
    expect_eq(env, v, 0, "Q_BASE_HI after a write cut " + std::to_string(k) + " cycles in");
  }
  env.lite.max_delay = 3;

  // A clean run gives exact results
  env.setup_status_ring(6);
  env.setup_queue(0, 4);
  env.queue_ctrl(0, GB_QCTRL_RUN);
  load(env, 0, 0, img, 0xB010);
  n = env.records.size();
  env.submit(0, ks_desc(env, img, 0, 0, 3, true, true, 0xB011, rng));
  env.wait_records(n + 1);
}

// Queue commands from every state, several bits in one write, and ignored commands
void test_probe_queue_ctrl(Env& env) {
  env.set_deadline(400000);
  std::mt19937_64 rng(env.seed + 903);
  env.reset();
  const int q = 1;
  auto stopped = [&] { return (irq_status(env) & GB_IRQ_STOPPED) != 0; };

  // DRAIN is ignored while S_SIZE is zero
  env.setup_queue(q, 4);
  env.queue_ctrl(q, GB_QCTRL_DRAIN);
  env.step(300);
  expect_eq(env, queue_state(env, q), GB_QST_PAUSED, "DRAIN with S_SIZE zero");
  expect(env, !stopped(), "STOPPED set by a DRAIN with S_SIZE zero");

  env.setup_status_ring(6);
  env.setup_queue(0, 4);
  env.queue_ctrl(0, GB_QCTRL_RUN);
  gbm::Image img = make_image(env, 12, 4, 2, kProbeKeys, 903);
  load(env, 0, 0, img, 0xC000);

  // An idle PAUSED queue
  clear_irq(env);
  env.queue_ctrl(q, GB_QCTRL_PAUSE);
  expect_eq(env, queue_state(env, q), GB_QST_PAUSED, "PAUSE from PAUSED");
  env.queue_ctrl(q, GB_QCTRL_RUN | GB_QCTRL_PAUSE);
  env.step(100);
  expect_eq(env, queue_state(env, q), GB_QST_PAUSED, "RUN|PAUSE from PAUSED, PAUSE acts");
  expect(env, !stopped(), "STOPPED set by PAUSE");
  env.queue_ctrl(q, GB_QCTRL_DRAIN);
  expect(env, wait_state(env, q, GB_QST_PAUSED, 5000), "drain of an empty queue did not end");
  expect(env, stopped(), "STOPPED not set at the end of a drain of an empty queue");
  clear_irq(env);
  env.queue_ctrl(q, GB_QCTRL_ABORT);
  expect(env, wait_state(env, q, GB_QST_PAUSED, 5000), "abort of an idle queue did not end");
  expect(env, stopped(), "STOPPED not set at the end of an abort of an idle queue");
  clear_irq(env);
  env.queue_ctrl(q, GB_QCTRL_RUN | GB_QCTRL_DRAIN);
  env.step(300);
  expect_eq(env, queue_state(env, q), GB_QST_PAUSED, "RUN|DRAIN from PAUSED, DRAIN acts");
  expect(env, stopped(), "RUN|DRAIN from PAUSED: STOPPED not set");
  clear_irq(env);
  env.queue_ctrl(q, GB_QCTRL_RUN);
  expect_eq(env, queue_state(env, q), GB_QST_RUNNING, "RUN from PAUSED");
  env.queue_ctrl(q, GB_QCTRL_PAUSE | GB_QCTRL_DRAIN);
  env.step(300);
  expect_eq(env, queue_state(env, q), GB_QST_PAUSED, "PAUSE|DRAIN from RUNNING ends PAUSED");
  expect(env, stopped(), "PAUSE|DRAIN from RUNNING: STOPPED not set, so PAUSE acted");
  clear_irq(env);
  env.queue_ctrl(q, GB_QCTRL_RUN);
  env.queue_ctrl(q, 0xF);
  env.step(300);
  expect_eq(env, queue_state(env, q), GB_QST_PAUSED, "all four bits from RUNNING end PAUSED");
  expect(env, stopped(), "all four bits from RUNNING: STOPPED not set, so ABORT did not act");
  clear_irq(env);

  // DRAIN is ignored while Q_SIZE is zero
  env.queue_ctrl(2, GB_QCTRL_DRAIN);
  env.step(300);
  expect_eq(env, queue_state(env, 2), GB_QST_PAUSED, "DRAIN with Q_SIZE zero");
  expect(env, !stopped(), "STOPPED set by a DRAIN that must be ignored");

  // PAUSE while a job runs and a fenced one waits: PAUSED at once, the job finishes
  env.queue_ctrl(q, GB_QCTRL_RUN);
  size_t n = env.records.size();
  uint32_t j1 = env.enqueue(q, ks_desc(env, img, 0, 0, 3, true, true, 0xC001, rng));
  gbm::Desc fenced = ks_desc(env, img, 0, 1, 1, false, true, 0xC002, rng);
  fenced.fence = true;
  uint32_t j2 = env.enqueue(q, fenced);
  env.doorbell(q);
  expect(env, wait_key_traffic(env, 200), "no key traffic of the first job");
  env.queue_ctrl(q, GB_QCTRL_PAUSE);
  expect_eq(env, queue_state(env, q), GB_QST_PAUSED, "PAUSE with a job in flight");
  expect(env, wait_record(env, q, j1), "no record of the job in flight at PAUSE");
  env.step(4000);
  expect(env, !find_record(env, q, j2), "a fenced job launched after PAUSE");
  expect_eq(env, env.csr_read(GB_REG_Q(q, GB_Q_CONS)), j2, "Q_CONS while paused");
  expect(env, !stopped(), "STOPPED set by PAUSE");
  env.queue_ctrl(q, GB_QCTRL_RUN);
  env.wait_records(n + 2);

  // RUN, PAUSE and DRAIN are ignored while ABORTING, and a doorbell waits for RUN
  {
    MemoryTiming timing(env);
    timing.fixed_latency(300);
    clear_irq(env);
    uint32_t j3 = env.submit(q, ks_desc(env, img, 0, 0, 3, false, true, 0xC003, rng));
    expect_aborted(env, q, j3);
    expect(env, wait_key_traffic(env, 200), "no key traffic of the job to abort");
    env.queue_ctrl(q, GB_QCTRL_ABORT);
    env.queue_ctrl(q, GB_QCTRL_RUN);
    uint32_t s1 = queue_state(env, q);
    env.queue_ctrl(q, GB_QCTRL_DRAIN);
    env.queue_ctrl(q, GB_QCTRL_PAUSE);
    uint32_t s2 = queue_state(env, q);
    uint32_t r = env.enqueue(q, rejected(0xC004));
    size_t watch = env.ct.add_request_watch(env.desc_addr(q, r), env.desc_addr(q, r) + 64);
    env.doorbell(q);
    expect(env, s1 == GB_QST_ABORTING || s1 == GB_QST_PAUSED,
           "Q_STATUS after RUN during an abort: " + hex(s1));
    expect(env, s2 == GB_QST_ABORTING || s2 == GB_QST_PAUSED,
           "Q_STATUS after DRAIN and PAUSE during an abort: " + hex(s2));
    progress("states after RUN and after DRAIN, PAUSE: %llu, %llu", s1, s2);
    expect(env, wait_record(env, q, j3), "no ABORTED record");
    expect(env, wait_state(env, q, GB_QST_PAUSED), "abort did not end in PAUSED");
    expect(env, stopped(), "STOPPED not set by the abort");
    expect(env, irq_status(env) & GB_IRQ_ERROR, "ERROR not set by an ABORTED record");
    env.step(3000);
    expect_eq(env, env.ct.request_watches[watch].beats, 0,
              "descriptor fetched while ABORTING or PAUSED after it");
    expect(env, !find_record(env, q, r), "a record for a doorbell written during the abort");
    env.queue_ctrl(q, GB_QCTRL_RUN);
    expect(env, wait_record(env, q, r), "the descriptor of the doorbell did not run after RUN");
  }

  // DRAIN then RUN: the queue keeps running; DRAIN then PAUSE: PAUSED at once
  clear_irq(env);
  uint32_t j4 = env.submit(q, ks_desc(env, img, 0, 0, 3, true, false, 0xC005, rng));
  expect(env, wait_key_traffic(env, 200), "no key traffic of the drained job");
  env.queue_ctrl(q, GB_QCTRL_DRAIN);
  expect_eq(env, queue_state(env, q), GB_QST_DRAINING, "DRAIN from RUNNING with a job in flight");
  env.queue_ctrl(q, GB_QCTRL_RUN);
  expect_eq(env, queue_state(env, q), GB_QST_RUNNING, "RUN from DRAINING");
  expect(env, wait_record(env, q, j4), "no record of the drained job");
  env.step(2000);
  expect_eq(env, queue_state(env, q), GB_QST_RUNNING, "state after a drain cancelled by RUN");
  expect(env, !stopped(), "STOPPED set by a drain that RUN cancelled");
  uint32_t j5 = env.submit(q, ks_desc(env, img, 0, 0, 3, true, true, 0xC006, rng));
  gbm::Desc after = rejected(0xC007);
  after.fence = true;
  uint32_t r2 = env.submit(q, after);
  expect(env, wait_key_traffic(env, 200), "no key traffic of the second drained job");
  env.queue_ctrl(q, GB_QCTRL_DRAIN);
  env.queue_ctrl(q, GB_QCTRL_PAUSE);
  expect_eq(env, queue_state(env, q), GB_QST_PAUSED, "PAUSE from DRAINING");
  expect(env, wait_record(env, q, j5), "no record of the job paused in a drain");
  env.step(3000);
  expect(env, !find_record(env, q, r2), "fenced descriptor launched after PAUSE from DRAINING");
  expect(env, !stopped(), "STOPPED set by PAUSE from DRAINING");
  env.queue_ctrl(q, GB_QCTRL_RUN);
  expect(env, wait_record(env, q, r2), "fenced descriptor did not run after RUN");

  // PAUSE from DRAINING after Q_CONS has reached the target, before the last record
  clear_irq(env);
  uint32_t j6 = env.submit(q, ks_desc(env, img, 0, 0, 3, true, true, 0xC008, rng));
  expect(env, wait_key_traffic(env, 200), "no key traffic of the last drained job");
  env.queue_ctrl(q, GB_QCTRL_DRAIN);
  uint32_t cons = env.csr_read(GB_REG_Q(q, GB_Q_CONS));
  env.queue_ctrl(q, GB_QCTRL_PAUSE);
  bool pending = !find_record(env, q, j6);
  expect_eq(env, cons, j6 + 1, "Q_CONS at the drain target");
  expect_eq(env, queue_state(env, q), GB_QST_PAUSED, "PAUSE from DRAINING at the target");
  expect(env, pending, "record of the last drained job written before PAUSE, case not reached");
  expect(env, wait_record(env, q, j6), "no record of the job paused at the drain target");
  env.step(3000);
  expect_eq(env, queue_state(env, q), GB_QST_PAUSED, "state after the last record of the drain");
  expect(env, !stopped(), "STOPPED set by the last record of a drain that PAUSE ended");
  env.queue_ctrl(q, GB_QCTRL_RUN);
}

// A fetch whose response is outstanding at an abort is dropped with its error; a fetch error
// pauses the queue, and DRAIN clears FETCH_ERROR and fetches the same index again
void test_probe_fetch_abort(Env& env) {
  env.set_deadline(300000);
  MemoryTiming timing(env);
  timing.fixed_latency(300);
  env.reset();
  env.setup_status_ring(6);
  const int q = 2;
  env.setup_queue(q, 4);
  env.queue_ctrl(q, GB_QCTRL_RUN);
  clear_irq(env);

  // SLVERR on a fetch that the abort overtakes
  uint32_t i0 = env.enqueue(q, rejected(0xD000));
  uint64_t a0 = env.desc_addr(q, i0);
  env.ct.add_error({a0, a0 + 64, GB_RESP_SLVERR, true, false, -1});
  size_t watch = env.ct.add_request_watch(a0, a0 + 64);
  env.doorbell(q);
  expect(env, step_until(env, [&] { return env.ct.request_watches[watch].beats > 0; }, 2000),
         "descriptor not fetched");
  uint64_t asked = env.ct.request_watches[watch].first_cycle;
  env.queue_ctrl(q, GB_QCTRL_ABORT);
  progress("abort written %llu cycles after the fetch request, response due at 300",
           env.cycle - asked);
  expect(env, wait_state(env, q, GB_QST_PAUSED, 5000),
         "abort with a fetch outstanding did not end");
  env.step(600);
  expect_eq(env, env.records.size(), 0, "records after an abort that overtook a failing fetch");
  uint32_t st = env.csr_read(GB_REG_Q(q, GB_Q_STATUS));
  expect_eq(env, st & GB_QST_FETCH_ERROR, 0, "FETCH_ERROR after an abort that overtook the fetch");
  expect(env, irq_status(env) & GB_IRQ_STOPPED, "STOPPED not set by the abort");
  expect_eq(env, env.csr_read(GB_REG_Q(q, GB_Q_CONS)), i0, "Q_CONS after the abort");

  // The same index runs after RUN once the memory answers
  env.ct.clear_errors();
  env.queue_ctrl(q, GB_QCTRL_RUN);
  expect(env, wait_record(env, q, i0, 5000), "descriptor not fetched again after RUN");

  // A fetch error that lands: DESC_ERROR, FETCH_ERROR, PAUSED, and the next index waits
  clear_irq(env);
  uint32_t i1 = env.enqueue_unchecked(q, rejected(0xD001));
  uint32_t i2 = env.enqueue(q, rejected(0xD002));
  uint64_t a1 = env.desc_addr(q, i1);
  env.ct.add_error({a1, a1 + 64, GB_RESP_DECERR, true, false, 1});
  env.doorbell(q);
  expect(env, wait_record(env, q, i1, 5000), "no DESC_ERROR record");
  const SeenRecord* d = find_record(env, q, i1);
  if (d) {
    expect_eq(env, d->rec.status, gbm::ST_DESC_ERROR, "status of the failed fetch");
    expect_eq(env, d->rec.detail, (GB_PORT_CT << 2) | GB_RESP_DECERR, "DETAIL of DESC_ERROR");
    expect_eq(env, d->start, d->end, "START and END of DESC_ERROR");
  }
  expect(env, wait_state(env, q, GB_QST_PAUSED, 5000), "fetch error did not pause the queue");
  st = env.csr_read(GB_REG_Q(q, GB_Q_STATUS));
  expect_eq(env, st, GB_QST_PAUSED | GB_QST_FETCH_ERROR, "Q_STATUS after the fetch error");
  expect(env, irq_status(env) & GB_IRQ_STOPPED, "STOPPED not set by the fetch error");
  env.step(1500);
  expect(env, !find_record(env, q, i2), "the next descriptor ran after a fetch error");
  expect_eq(env, env.csr_read(GB_REG_Q(q, GB_Q_CONS)), i1, "Q_CONS after the fetch error");

  // DRAIN clears FETCH_ERROR, fetches the same index and stops at the target
  clear_irq(env);
  env.expect_again(q, i1);
  env.queue_ctrl(q, GB_QCTRL_DRAIN);
  expect_eq(env, env.csr_read(GB_REG_Q(q, GB_Q_STATUS)) & GB_QST_FETCH_ERROR, 0,
            "FETCH_ERROR after DRAIN");
  expect(env, wait_record(env, q, i2, 5000), "drain did not run the descriptors again");
  expect(env, wait_state(env, q, GB_QST_PAUSED, 5000), "drain did not end");
  expect(env, irq_status(env) & GB_IRQ_STOPPED, "STOPPED not set by the drain");

  // DESC_ERROR of descriptors with IRQ set, each right after a record that sets RECORD. The
  // error beats carry random data with the IRQ flag and one bit each of OPCODE, SLOT and
  // HOST_TAG forced to one, so that a cause or field taken from them fails every round.
  env.queue_ctrl(q, GB_QCTRL_RUN);
  env.ct.cfg.error_data_ones[0] = 0x01;
  env.ct.cfg.error_data_ones[1] = 0x01;
  env.ct.cfg.error_data_ones[GB_DESC_IRQ_BIT / 8] = 1u << (GB_DESC_IRQ_BIT % 8);
  env.ct.cfg.error_data_ones[48] = 0x01;
  for (uint32_t k = 0; k < 6; k++) {
    std::string round = " in round " + std::to_string(k);
    uint32_t good = env.submit(q, rejected(0xD010 + k, true));
    expect(env, wait_record(env, q, good, 5000), "no record of the rejection" + round);
    expect(env, wait_s_prod(env, env.records.size()), "S_PROD behind" + round);
    expect(env, irq_status(env) & GB_IRQ_RECORD, "RECORD not set by a rejection with IRQ" + round);
    clear_irq(env);

    uint32_t bad = env.enqueue_unchecked(q, rejected(0xD020 + k, true));
    uint64_t a = env.desc_addr(q, bad);
    uint32_t resp = k % 2 ? GB_RESP_SLVERR : GB_RESP_DECERR;
    env.ct.add_error({a, a + 64, resp, true, false, 1});

    // Every field of the record from the Job status section
    Expected& want = env.expected(q, bad);
    want.check_fields = true;
    want.rec = gbm::Record();
    want.rec.status = gbm::ST_DESC_ERROR;
    want.rec.queue = uint8_t(q);
    want.rec.detail = (GB_PORT_CT << 2) | resp;
    want.rec.desc_index = bad;
    env.doorbell(q);
    expect(env, wait_record(env, q, bad, 5000), "no DESC_ERROR record" + round);
    const SeenRecord* e = find_record(env, q, bad);
    if (e) expect_eq(env, e->rec.status, gbm::ST_DESC_ERROR, "status of the failed fetch" + round);
    expect(env, wait_s_prod(env, env.records.size()), "S_PROD behind the DESC_ERROR" + round);
    expect(env, wait_state(env, q, GB_QST_PAUSED, 5000), "fetch error did not pause" + round);
    expect_eq(env, irq_status(env), GB_IRQ_STOPPED | GB_IRQ_ERROR,
              "IRQ_STATUS after a DESC_ERROR record" + round);

    // Fetch the same index again, now without the error
    clear_irq(env);
    env.ct.clear_errors();
    size_t n = env.records.size();
    env.expect_again(q, bad);
    env.queue_ctrl(q, GB_QCTRL_RUN);
    expect(env, step_until(env, [&] { return env.records.size() > n; }, 5000),
           "descriptor not fetched again after RUN" + round);
    if (!env.ok()) break;
  }
  std::memset(env.ct.cfg.error_data_ones, 0, sizeof env.ct.cfg.error_data_ones);
}

// S_CONS ahead of S_PROD counts as room, far behind as full; the ring wraps with PHASE; the
// interrupt causes, their enables and W1C
void test_probe_status_ring(Env& env) {
  env.set_deadline(200000);
  env.reset();
  env.auto_consume = false;
  env.setup_status_ring(1);
  const int q = 0;
  env.setup_queue(q, 4);
  env.queue_ctrl(q, GB_QCTRL_RUN);
  auto s_prod = [&] { return env.csr_read(GB_REG_S_PROD); };

  // Two records fill the ring, with IRQ set on the first only
  env.submit(q, rejected(0xE000, true));
  env.submit(q, rejected(0xE001));
  env.wait_records(2);
  for (const SeenRecord& r : env.records)
    expect_eq(env, r.start, r.end, "START and END of a launch rejection");
  expect(env, wait_s_prod(env, 2), "S_PROD did not reach 2");
  uint32_t irq = irq_status(env);
  expect_eq(env, irq, GB_IRQ_RECORD | GB_IRQ_ERROR, "IRQ_STATUS after two rejections");

  // Interrupt enables and W1C
  expect(env, !env.top->irq, "irq high with every cause disabled");
  env.csr_write(GB_REG_IRQ_ENABLE, GB_IRQ_STOPPED | GB_IRQ_RING_FULL);
  env.step(2);
  expect(env, !env.top->irq, "irq high with only clear causes enabled");
  env.csr_write(GB_REG_IRQ_ENABLE, GB_IRQ_ERROR);
  env.step(2);
  expect(env, env.top->irq, "irq low with ERROR pending and enabled");
  env.csr_write(GB_REG_IRQ_STATUS, 0);
  expect_eq(env, irq_status(env), GB_IRQ_RECORD | GB_IRQ_ERROR, "IRQ_STATUS after writing 0");
  env.csr_write(GB_REG_IRQ_STATUS, GB_IRQ_RECORD);
  expect_eq(env, irq_status(env), GB_IRQ_ERROR, "IRQ_STATUS after clearing RECORD");
  env.step(2);
  expect(env, env.top->irq, "irq low with ERROR still pending");
  env.csr_write(GB_REG_IRQ_STATUS, GB_IRQ_ERROR);
  env.step(2);
  expect(env, !env.top->irq, "irq high after clearing ERROR");
  env.csr_write(GB_REG_IRQ_ENABLE, 0);

  // A full ring holds three more records back
  env.submit(q, rejected(0xE002));
  env.submit(q, rejected(0xE003));
  env.submit(q, rejected(0xE004));
  env.step(2000);
  expect_eq(env, env.records.size(), 2, "records written into a full ring");
  expect_eq(env, s_prod(), 2, "S_PROD with the ring full");
  expect(env, irq_status(env) & GB_IRQ_RING_FULL, "RING_FULL not set");
  expect_eq(env, env.csr_read(GB_REG_JOBS), 0, "JOBS after rejections");

  // S_CONS three ahead of S_PROD is room for all three
  env.csr_write(GB_REG_S_CONS, 5);
  expect(env, step_until(env, [&] { return env.records.size() == 5; }, 5000),
         "records held back with S_CONS ahead of S_PROD");
  expect(env, step_until(env, [&] { return s_prod() == 5; }, 2000),
         "S_PROD did not reach 5 after S_CONS was set ahead");

  // Two more fill the ring again; S_CONS far behind counts as full
  env.submit(q, rejected(0xE005));
  env.submit(q, rejected(0xE006));
  expect(env, step_until(env, [&] { return env.records.size() == 7; }, 5000),
         "records held back with S_PROD equal to S_CONS");
  clear_irq(env);
  env.csr_write(GB_REG_S_CONS, 1);
  env.submit(q, rejected(0xE007));
  env.step(2000);
  expect_eq(env, env.records.size(), 7, "records written with S_CONS six behind S_PROD");
  expect(env, irq_status(env) & GB_IRQ_RING_FULL, "RING_FULL not set with S_CONS far behind");
  env.csr_write(GB_REG_S_CONS, 7);
  expect(env, step_until(env, [&] { return env.records.size() == 8; }, 5000),
         "record not written after S_CONS came back in range");
  expect(env, step_until(env, [&] { return s_prod() == 8; }, 2000), "S_PROD did not reach 8");
  for (const SeenRecord& r : env.records)
    expect_eq(env, r.phase, GB_REC_PHASE_OF(r.ring_index, 1),
              "PHASE of record " + std::to_string(r.ring_index));

  // S_PROD - S_CONS = 2^31 is room, 2^31 - 1 is full
  env.csr_write(GB_REG_S_CONS, 8u - 0x80000000u);
  env.submit(q, rejected(0xE008));
  expect(env, step_until(env, [&] { return env.records.size() == 9; }, 5000),
         "record held back with S_PROD - S_CONS = 2^31");
  expect(env, step_until(env, [&] { return s_prod() == 9; }, 2000), "S_PROD did not reach 9");
  env.csr_write(GB_REG_S_CONS, 9u - 0x7FFFFFFFu);
  env.submit(q, rejected(0xE009));
  env.step(2000);
  expect_eq(env, env.records.size(), 9, "records written with S_PROD - S_CONS = 2^31 - 1");
  env.csr_write(GB_REG_S_CONS, 9);
  expect(env, step_until(env, [&] { return env.records.size() == 10; }, 5000),
         "record not written after S_CONS came back to S_PROD");
  expect(env, step_until(env, [&] { return s_prod() == 10; }, 2000), "S_PROD did not reach 10");

  // Both rings at the largest size, 2^16 entries
  env.auto_consume = true;
  env.csr_write(GB_REG_S_CONS, 10);
  env.queue_ctrl(q, GB_QCTRL_PAUSE);
  env.setup_status_ring(16);
  env.setup_queue(1, 16);
  env.queue_ctrl(1, GB_QCTRL_RUN);
  for (uint32_t i = 0; i < 3; i++) env.submit(1, rejected(0xE010 + i));
  expect(env, step_until(env, [&] { return env.records.size() == 13; }, 10000),
         "records missing with both rings at 2^16 entries");
}

// Fetch order and the one descriptor fetched ahead, Q_CONS at a fence, a load that waits for
// its queue's jobs, and round-robin launch across queues
void test_probe_launch_order(Env& env) {
  std::mt19937_64 rng = start_test(env, 600000, 906);
  gbm::Image img = make_image(env, 12, 4, 2, kProbeKeys, 906);
  load(env, 0, 0, img, 0xF000);

  // A paused queue fetches nothing
  env.queue_ctrl(3, GB_QCTRL_PAUSE);
  uint32_t p = env.enqueue(3, rejected(0xF001));
  size_t pw = env.ct.add_request_watch(env.desc_addr(3, p), env.desc_addr(3, p) + 64);
  env.doorbell(3);
  env.step(1500);
  expect_eq(env, env.ct.request_watches[pw].beats, 0, "descriptor fetched from a PAUSED queue");
  env.queue_ctrl(3, GB_QCTRL_RUN);
  expect(env, wait_record(env, 3, p), "descriptor did not run after RUN");

  // A job, a fenced job, then two rejections on queue 1
  const int q = 1;
  std::vector<uint32_t> idx;
  gbm::Desc first = ks_desc(env, img, 0, 0, 3, true, true, 0xF010, rng);
  size_t first_out = env.ct.add_watch(first.dest, first.dest + 6 * gbm::limb_bytes(img.logn));
  idx.push_back(env.enqueue(q, first));
  gbm::Desc fenced = ks_desc(env, img, 0, 1, 1, true, false, 0xF011, rng);
  fenced.fence = true;
  idx.push_back(env.enqueue(q, fenced));
  idx.push_back(env.enqueue(q, rejected(0xF012)));
  idx.push_back(env.enqueue(q, rejected(0xF013)));
  std::vector<size_t> watch;
  for (uint32_t i : idx)
    watch.push_back(env.ct.add_request_watch(env.desc_addr(q, i), env.desc_addr(q, i) + 64));
  env.doorbell(q);
  expect(env, step_until(env, [&] { return env.ct.request_watches[watch[1]].beats > 0; }, 20000),
         "fenced descriptor not fetched");
  env.step(500);
  uint32_t cons = env.csr_read(GB_REG_Q(q, GB_Q_CONS));
  if (!env.ct.watch(first_out).beats)
    expect_eq(env, cons, idx[1], "Q_CONS while the fenced descriptor waits");
  else
    progress("Q_CONS not checked: the first job had reached its write-back");
  expect(env, wait_record(env, q, idx[3]), "records of queue 1 missing");
  const SeenRecord* fr = find_record(env, q, idx[1]);
  uint64_t fence_launch = fr ? env.cycle_base + fr->start : 0;
  for (size_t i = 0; i < watch.size(); i++) {
    const WatchRange& w = env.ct.request_watches[watch[i]];
    expect_eq(env, w.beats, 1, "fetches of descriptor " + std::to_string(idx[i]));
    if (i) expect(env, w.first_cycle > env.ct.request_watches[watch[i - 1]].first_cycle,
                  "descriptor " + std::to_string(idx[i]) + " fetched out of index order");
  }
  uint64_t third = env.ct.request_watches[watch[2]].first_cycle;
  expect(env, third + 32 >= fence_launch,
         "descriptor " + std::to_string(idx[2]) + " fetched at cycle " + std::to_string(third) +
             ", before the fenced descriptor ahead of it launched at " +
             std::to_string(fence_launch));

  // A load behind a job of its queue, and a job behind the load
  uint64_t image = env.place_image(img.encode());
  size_t iw = env.ct.add_request_watch(image, image + gbm::kImgBytes);
  uint32_t ja = env.enqueue(2, ks_desc(env, img, 0, 0, 3, false, true, 0xF020, rng));
  uint32_t jl = env.enqueue(2, env.load_desc(1, image, 0xF021));
  uint32_t jc = env.enqueue(2, ks_desc(env, img, 1, 0, 3, true, true, 0xF022, rng));
  env.doorbell(2);
  expect(env, wait_record(env, 2, jc), "records of queue 2 missing");
  const SeenRecord *ra = find_record(env, 2, ja), *rl = find_record(env, 2, jl),
                   *rc = find_record(env, 2, jc);
  if (ra && rl && rc) {
    uint64_t image_read = env.ct.request_watches[iw].first_cycle;
    expect(env, image_read >= env.cycle_base + ra->end,
           "image read at cycle " + std::to_string(image_read) + " before the older job's END at " +
               std::to_string(env.cycle_base + ra->end));
    expect(env, rc->start >= rl->end, "job launched at " + std::to_string(rc->start) +
                                          " before its queue's load record at " +
                                          std::to_string(rl->end));
  }

  // Three jobs on each of two queues, launched in turn
  MemoryTiming timing(env);
  timing.fixed_latency(100);
  size_t n = env.records.size();
  for (int j = 0; j < 3; j++) {
    env.enqueue(0, ks_desc(env, img, 0, 0, 3, true, true, 0xF030 + uint32_t(j), rng));
    env.enqueue(3, ks_desc(env, img, 0, 0, 3, true, true, 0xF040 + uint32_t(j), rng));
  }
  env.doorbell(0);
  env.doorbell(3);
  env.wait_records(n + 6);
  std::vector<std::pair<uint64_t, int>> launches;
  for (size_t i = n; i < env.records.size(); i++)
    launches.push_back({env.records[i].start, env.records[i].rec.queue});
  std::sort(launches.begin(), launches.end());
  std::string order;
  int left[4] = {0, 0, 0, 0};
  for (auto& l : launches) left[l.second]++;
  int repeats = 0;
  for (size_t i = 0; i < launches.size(); i++) {
    order += std::to_string(launches[i].second);
    int other = launches[i].second == 0 ? 3 : 0;
    if (i >= 2 && launches[i].second == launches[i - 1].second && left[other]) repeats++;
    left[launches[i].second]--;
  }
  std::printf("  launch order of queues 0 and 3: %s\n", order.c_str());
  expect_eq(env, repeats, 0,
            "launches of one queue in a row while the other waited, order " + order);
}

// Reserved descriptor bits, the ignored fields of a load and the low 12 address bits
void test_probe_reserved_fields(Env& env) {
  std::mt19937_64 rng = start_test(env, 300000, 907);
  gbm::Image img = make_image(env, 12, 4, 2, kProbeKeys, 907);

  auto dirty = [&](int q, uint32_t index, bool load) {
    uint8_t b[64];
    uint64_t a = env.desc_addr(q, index);
    env.mem.read(a, b, 64);
    b[1] |= 0xF8;
    b[3] |= 0xC0;
    b[4] |= 0xF0;
    for (int i = 5; i < 8; i++) b[i] = 0xFF;
    for (int i = 52; i < 64; i++) b[i] = uint8_t(rng());
    if (load) {
      b[2] = 0xFF;
      b[3] = 0xFF;
      b[4] |= 0x07;
      for (int i = 16; i < 48; i++) b[i] = uint8_t(rng());
    } else {
      b[2] |= 0xF0;
      for (int i = 40; i < 48; i++) b[i] = uint8_t(rng());
    }
    for (int f = 8; f < (load ? 16 : 40); f += 8) {
      b[f] = uint8_t(rng());
      b[f + 1] |= uint8_t(rng() & 0x0F);
    }
    env.mem.write(a, b, 64);
  };

  // A load with every ignored field set
  size_t n = env.records.size();
  gbm::Desc ld = env.load_desc(0, env.place_image(img.encode()), 0xA000);
  ld.irq = true;
  uint32_t li = env.enqueue(0, ld);
  dirty(0, li, true);
  env.doorbell(0);
  env.wait_records(n + 1);
  expect_eq(env, env.csr_read(GB_REG_P(0, GB_P_GEN)), 1, "P_GEN after the load");

  // KS jobs with reserved bits, ROTS and STRIDE set and address bits below 4 KiB
  clear_irq(env);
  gbm::Desc d = ks_desc(env, img, 0, 0, 3, true, true, 0xA001, rng);
  d.irq = true;
  uint32_t ji = env.enqueue(1, d);
  dirty(1, ji, false);
  gbm::Desc e = ks_desc(env, img, 0, 3, 1, false, false, 0xA002, rng);
  uint32_t ei = env.enqueue(2, e);
  dirty(2, ei, false);
  env.doorbell(1);
  env.doorbell(2);
  env.wait_records(n + 3);
  expect(env, wait_s_prod(env, uint32_t(n + 3)), "S_PROD did not count the jobs");
  expect(env, irq_status(env) & GB_IRQ_RECORD, "RECORD not set by a job with IRQ");
}

// Images with unused parts filled, several legality faults at once, CRC and read errors over
// legality faults, and a dirty image address
void test_probe_image_rules(Env& env) {
  std::mt19937_64 rng = start_test(env, 600000, 908);
  gbm::Image img = make_image(env, 12, 4, 2, kProbeKeys, 908);
  const int used = img.nq + img.np;
  const size_t crc_at = 519 * 64 + 60;

  auto seal = [&](std::vector<uint8_t>& b) {
    uint32_t c = gbm::crc32(b.data(), crc_at);
    std::memcpy(&b[crc_at], &c, 4);
  };
  auto put64 = [](std::vector<uint8_t>& b, size_t at, uint64_t v) { std::memcpy(&b[at], &v, 8); };

  // Unused prime beats, table entries with k = t or outside the basis, reserved bits
  std::vector<uint8_t> filled = img.encode();
  for (size_t i = 8; i < 64; i++) filled[i] = uint8_t(rng());
  for (int m = used; m < gbm::kBasisMax; m++)
    for (int i = 0; i < 64; i++) filled[64 * (1 + m) + i] = uint8_t(rng());
  for (int k = 0; k < gbm::kBasisMax; k++)
    for (int t = 0; t < gbm::kBasisMax; t++)
      if (k == t || k >= used || t >= used) put64(filled, 61 * 64 + 8 * (60 * k + t), rng());
  for (int e = 0; e < gbm::kKeySets; e++) {
    size_t at = 511 * 64 + 32 * e;
    bool in_use = img.keyset[e].dnum != 0;
    filled[at + 2] = uint8_t(rng());
    filled[at + 3] = uint8_t(rng());
    for (int i = 16; i < 32; i++) filled[at + i] = uint8_t(rng());
    if (!in_use)
      for (int i = 1; i < 16; i++) filled[at + i] = uint8_t(rng());
  }
  for (int i = 0; i < 60; i++) filled[519 * 64 + i] = uint8_t(rng());
  seal(filled);

  struct Case {
    const char* name;
    std::vector<uint8_t> bytes;
    uint8_t status;
    uint32_t detail;
    bool read_error;
  };
  std::vector<Case> cases;
  auto mutated = [&](const std::function<void(std::vector<uint8_t>&)>& f, bool reseal) {
    std::vector<uint8_t> b = img.encode();
    f(b);
    if (reseal) seal(b);
    return b;
  };
  uint64_t two_n = uint64_t(2) << img.logn;
  cases.push_back({"Q_RANGE and KEYDIR", mutated([&](std::vector<uint8_t>& b) {
                     put64(b, 64 * 2, img.q(1) + (uint64_t(1) << 36));
                     b[511 * 64 + 4] &= 0xFE;
                   }, true),
                   gbm::ST_PARAM_ILLEGAL, gbm::ILL_Q_RANGE, false});
  cases.push_back({"LOGN and COUNTS", mutated([&](std::vector<uint8_t>& b) {
                     b[5] = 17;
                     b[7] = 0;
                   }, true),
                   gbm::ST_PARAM_ILLEGAL, gbm::ILL_LOGN, false});
  cases.push_back({"version and Q_MOD", mutated([&](std::vector<uint8_t>& b) {
                     b[4] = 2;
                     put64(b, 64 * 1, img.q(0) + two_n / 2);
                   }, true),
                   gbm::ST_PARAM_ILLEGAL, gbm::ILL_MAGIC, false});
  cases.push_back({"DNUM 7", mutated([&](std::vector<uint8_t>& b) { b[511 * 64] = 7; }, true),
                   gbm::ST_PARAM_ILLEGAL, gbm::ILL_KEYDIR, false});
  cases.push_back({"GALOIS 2N + 1", mutated([&](std::vector<uint8_t>& b) {
                     uint32_t g = uint32_t(two_n + 1);
                     std::memcpy(&b[511 * 64 + 32 * 1 + 4], &g, 4);
                   }, true),
                   gbm::ST_PARAM_ILLEGAL, gbm::ILL_KEYDIR, false});
  cases.push_back({"CRC over a wrong magic",
                   mutated([&](std::vector<uint8_t>& b) { b[0] ^= 1; }, false),
                   gbm::ST_PARAM_CRC, 0, false});
  cases.push_back({"read error over a CRC mismatch",
                   mutated([&](std::vector<uint8_t>& b) { b[100 * 64 + 3] ^= 1; }, false),
                   gbm::ST_PARAM_READ, (GB_PORT_CT << 2) | GB_RESP_SLVERR, true});

  // The model must agree with the rules before the design is asked
  gbm::ImageCheck fc = gbm::check_image(filled.data());
  expect(env, fc.status == gbm::ST_OK, "model rejects the image with unused parts filled: status " +
                                           std::to_string(fc.status) + " detail " +
                                           std::to_string(fc.detail));
  for (const Case& c : cases) {
    if (c.read_error) continue;
    gbm::ImageCheck mc = gbm::check_image(c.bytes.data());
    expect(env, mc.status == c.status && mc.detail == c.detail,
           std::string("model check of '") + c.name + "': status " + std::to_string(mc.status) +
               " detail " + std::to_string(mc.detail));
  }

  // The filled image, from an address with low bits set, serves an exact job
  uint64_t fa = env.alloc(filled.size());
  env.host_write(fa, filled);
  size_t bursts = env.ct.add_request_watch(fa, fa + gbm::kImgBytes);
  size_t beats = env.ct.add_read_watch(fa, fa + gbm::kImgBytes);
  size_t n = env.records.size();
  env.submit(0, env.load_desc(0, fa | 0x9C0, 0xA100));
  env.wait_records(n + 1);
  expect_eq(env, env.records.back().rec.status, gbm::ST_OK, "load of the filled image");
  expect_eq(env, env.ct.request_watches[bursts].beats, 33, "bursts of one image read");
  expect_eq(env, env.ct.read_watches[beats].beats, 520, "beats of one image read");
  env.submit(1, ks_desc(env, img, 0, 0, 3, true, true, 0xA101, rng));
  env.wait_records(n + 2);

  // Every bad image leaves generation 1 in place
  for (size_t i = 0; i < cases.size(); i++) {
    const Case& c = cases[i];
    uint64_t a = env.alloc(c.bytes.size());
    env.host_write(a, c.bytes);
    if (c.read_error) {
      env.ct.add_error({a + 100 * 64, a + 101 * 64, GB_RESP_SLVERR, true, false, -1});
      env.emap.add_read(gbm::PORT_CT, a + 100 * 64, 64, gbm::RESP_SLVERR);
    }
    size_t before = env.records.size();
    uint32_t index = env.enqueue(2, env.load_desc(0, a, 0xA110 + uint32_t(i)));
    Expected& e = env.expected(2, index);
    e.rec.status = c.status;
    e.rec.detail = c.detail;
    e.rec.generation = 1;
    env.doorbell(2);
    env.wait_records(before + 1);
    const gbm::Record& r = env.records.back().rec;
    progress("image case %llu: status %llu detail %llu", i, r.status, r.detail);
    expect_eq(env, env.csr_read(GB_REG_P(0, GB_P_GEN)), 1,
              std::string("P_GEN after '") + c.name + "'");
    env.ct.clear_errors();
    env.emap.clear();
  }
  n = env.records.size();
  env.submit(3, ks_desc(env, img, 0, 3, 1, false, true, 0xA120, rng));
  env.wait_records(n + 1);
}

// R and B are taken while the other channels are held, BREADY stays high, and a record is
// written only after its job's write responses
void test_probe_axi_channels(Env& env) {
  MemoryTiming timing(env);
  timing.fixed_latency(200);
  std::mt19937_64 rng = start_test(env, 600000, 909);
  gbm::Image img = make_image(env, 12, 4, 2, kProbeKeys, 909);
  load(env, 0, 0, img, 0x9000);
  uint64_t lb = gbm::limb_bytes(img.logn);
  uint64_t s_base = env.csr_read(GB_REG_S_BASE_LO) | uint64_t(env.csr_read(GB_REG_S_BASE_HI)) << 32;
  uint32_t s_size = env.csr_read(GB_REG_S_SIZE);

  // Every key port burst falls in a key set's b-half
  std::vector<size_t> key_sets[2];
  for (int e = 0; e < gbm::kKeySets; e++) {
    if (!img.keyset[e].dnum) continue;
    uint64_t lo = img.keyset[e].b_base, hi = lo + uint64_t(img.keyset[e].dnum) * img.basis() * lb;
    key_sets[0].push_back(env.key0.add_request_watch(lo, hi));
    key_sets[1].push_back(env.key1.add_request_watch(lo, hi));
  }
  uint64_t key_bursts_before = env.key0.read_bursts + env.key1.read_bursts;
  auto key_bursts_in_sets = [&] {
    uint64_t sum = key_bursts_before;
    for (size_t w : key_sets[0]) sum += env.key0.request_watches[w].beats;
    for (size_t w : key_sets[1]) sum += env.key1.request_watches[w].beats;
    return sum;
  };

  uint64_t bready_low = 0, r_wait = 0, r_wait_max = 0, b_wait = 0, b_wait_max = 0;
  auto tick = [&](uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) {
      env.step();
      if (!env.top->m_ct_bready) bready_low++;
      bool r_stall = (env.top->m_ct_rvalid && !env.top->m_ct_rready) ||
                     (env.top->m_key0_rvalid && !env.top->m_key0_rready) ||
                     (env.top->m_key1_rvalid && !env.top->m_key1_rready);
      r_wait = r_stall ? r_wait + 1 : 0;
      r_wait_max = std::max(r_wait_max, r_wait);
      b_wait = env.top->m_ct_bvalid && !env.top->m_ct_bready ? b_wait + 1 : 0;
      b_wait_max = std::max(b_wait_max, b_wait);
    }
  };
  auto tick_until = [&](const std::function<bool()>& pred, uint64_t limit) {
    uint64_t start = env.cycle;
    while (!pred()) {
      if (env.cycle - start > limit) return false;
      tick(1);
    }
    return true;
  };

  // Job A writes back while job B reads; then AW and W stop for 20,000 cycles
  size_t n = env.records.size();
  gbm::Desc a = ks_desc(env, img, 0, 0, 3, true, true, 0x9001, rng);
  size_t a_out = env.ct.add_watch(a.dest, a.dest + 6 * lb);
  env.submit(0, a);
  expect(env, tick_until([&] { return env.ct.watch(a_out).beats > 0; }, 300000),
         "job A did not start its write-back");
  gbm::Desc b = ks_desc(env, img, 0, 0, 3, false, true, 0x9002, rng);
  env.submit(1, b);
  tick(300);
  env.ct.cfg.awready_p = env.ct.cfg.wready_p = 0.0;
  uint64_t rd0 = env.ct.read_beats + key_beats(env);
  tick(20000);
  uint64_t rd1 = env.ct.read_beats + key_beats(env);
  progress("%llu read beats taken while AW and W were held, longest R wait %llu cycles", rd1 - rd0,
           r_wait_max);
  expect(env, rd1 > rd0, "no read beat taken while AW and W were held");
  expect(env, r_wait_max < 1000, "R waited " + std::to_string(r_wait_max) +
                                     " cycles for RREADY while AW and W were held");
  env.ct.cfg.awready_p = env.ct.cfg.wready_p = 0.8;

  // Hold R on the ciphertext port while the write-back goes on
  env.ct.cfg.rgap_p = 1.0;
  uint64_t wb0 = env.ct.write_beats;
  tick(8000);
  env.ct.cfg.rgap_p = 0.1;
  progress("%llu write beats while R was held, longest B wait %llu cycles",
           env.ct.write_beats - wb0, b_wait_max);
  expect(env, env.ct.write_beats > wb0, "no write beat while R was held");
  expect(env, tick_until([&] { return env.records.size() >= n + 2; }, 300000),
         "records of jobs A and B missing");
  expect_eq(env, bready_low, 0, "cycles with BREADY low outside reset");
  expect(env, b_wait_max < 2, "B waited " + std::to_string(b_wait_max) + " cycles for BREADY");

  // Job C alone: its record beat follows its last data beat by at least the B latency, and
  // at level 1 of L = 3 it reads no key limb m = 2 or 3
  gbm::Desc c = ks_desc(env, img, 0, 1, 1, false, false, 0x9003, rng);
  uint64_t unused = img.keyset[1].b_base + 2 * lb;
  size_t unused_watch[2] = {env.key0.add_request_watch(unused, unused + 2 * lb),
                            env.key1.add_request_watch(unused, unused + 2 * lb)};
  size_t c_out = env.ct.add_watch(c.dest, c.dest + 4 * lb);
  uint32_t s_index = env.csr_read(GB_REG_S_PROD);
  while (s_index != n + 2) {
    tick(50);
    s_index = env.csr_read(GB_REG_S_PROD);
  }
  uint64_t rec_at = s_base + uint64_t(s_index & ((1u << s_size) - 1)) * 64;
  size_t rec_watch = env.ct.add_watch(rec_at, rec_at + 64);
  env.submit(2, c);
  expect(env, tick_until([&] { return env.records.size() >= n + 3; }, 300000),
         "record of C missing");
  uint64_t last_data = env.ct.watch(c_out).last_cycle;
  uint64_t rec_beat = env.ct.watch(rec_watch).first_cycle;
  progress("job C: last data beat at %llu, record beat at %llu", last_data, rec_beat);
  expect(env, rec_beat >= last_data + 200,
         "record written " + std::to_string(rec_beat - last_data) +
             " cycles after the last data beat, under the 200-cycle write response latency");
  expect_eq(env,
            env.key0.request_watches[unused_watch[0]].beats +
                env.key1.request_watches[unused_watch[1]].beats,
            0, "key bursts for limbs above the job's level");
  expect_eq(env, env.key0.read_bursts + env.key1.read_bursts, key_bursts_in_sets(),
            "key port bursts outside the key b-halves");
  expect(env, wait_s_prod(env, uint32_t(n + 3)), "S_PROD did not count job C");
  uint32_t jobs = env.csr_read(GB_REG_JOBS);
  expect_eq(env, jobs, 3, "JOBS after three jobs");
}

// Descriptor indices wrap a two-entry ring, an entry is reused once Q_CONS passes it, and the
// slot's LOADING bit and reference counts follow a load and two jobs
void test_probe_ring_wrap(Env& env) {
  env.set_deadline(400000);
  std::mt19937_64 rng(env.seed + 910);
  env.reset();
  env.setup_status_ring(6);
  env.setup_queue(0, 4);
  env.setup_queue(1, 4);
  env.setup_queue(3, 1);
  for (int q : {0, 1, 3}) env.queue_ctrl(q, GB_QCTRL_RUN);
  gbm::Image img = make_image(env, 12, 4, 2, kProbeKeys, 910);

  // LOADING while the image is read
  {
    MemoryTiming timing(env);
    timing.fixed_latency(300);
    size_t n = env.records.size();
    env.submit(0, env.load_desc(2, env.place_image(img.encode()), 0x7000));
    bool loading = step_until(
        env, [&] { return (env.csr_read(GB_REG_P(2, GB_P_STATE)) & GB_PSTATE_LOADING) != 0 ||
                          env.records.size() > n; },
        20000);
    expect(env, loading && env.records.size() == n, "LOADING never seen during the load");
    env.wait_records(n + 1);
    uint32_t st = env.csr_read(GB_REG_P(2, GB_P_STATE));
    expect_eq(env, st & (GB_PSTATE_VALID | GB_PSTATE_LOADING | GB_PSTATE_PARKED), GB_PSTATE_VALID,
              "P_STATE after the load");
  }

  // Two jobs on the slot hold two references on its active image
  size_t n = env.records.size();
  env.submit(0, ks_desc(env, img, 2, 0, 3, true, true, 0x7001, rng));
  env.submit(1, ks_desc(env, img, 2, 0, 3, false, true, 0x7002, rng));
  uint32_t most = 0, wrong = 0;
  while (env.records.size() < n + 2) {
    uint32_t st = env.csr_read(GB_REG_P(2, GB_P_STATE));
    bool active1 = st & GB_PSTATE_ACTIVE;
    uint32_t on_active = (st >> (active1 ? GB_PSTATE_REFS1_SHIFT : GB_PSTATE_REFS0_SHIFT)) & 0xF;
    uint32_t on_other = (st >> (active1 ? GB_PSTATE_REFS0_SHIFT : GB_PSTATE_REFS1_SHIFT)) & 0xF;
    most = std::max(most, on_active);
    if (on_other || on_active > 2) wrong = st;
    env.step(100);
  }
  expect_eq(env, most, 2, "most references seen on the active image with two jobs");
  expect_eq(env, wrong, 0, "P_STATE with references on the inactive image or above two");
  env.step(200);
  expect_eq(env, slot_refs(env, 2), 0, "references after both records");

  // Ten rejections through a two-entry ring, two at a time
  for (uint32_t i = 0; i < 10; i += 2) {
    size_t before = env.records.size();
    env.enqueue(3, rejected(0x7100 + i));
    env.enqueue(3, rejected(0x7101 + i));
    env.doorbell(3);
    env.wait_records(before + 2);
  }
  expect_eq(env, env.csr_read(GB_REG_Q(3, GB_Q_PROD)), 10, "Q_PROD after ten descriptors");
  expect_eq(env, env.csr_read(GB_REG_Q(3, GB_Q_CONS)), 10, "Q_CONS after ten descriptors");

  // Both rings moved while every queue is paused and idle; indices carry on
  for (int q : {0, 1, 3}) env.queue_ctrl(q, GB_QCTRL_PAUSE);
  env.step(500);
  uint32_t s_prod = env.csr_read(GB_REG_S_PROD);
  expect_eq(env, s_prod, env.records.size(), "S_PROD before the rings move");
  env.setup_queue(3, 3);
  env.setup_status_ring(5);
  for (int q : {0, 1, 3}) env.queue_ctrl(q, GB_QCTRL_RUN);
  for (uint32_t i = 0; i < 6; i += 2) {
    size_t before = env.records.size();
    env.enqueue(3, rejected(0x7180 + i));
    env.enqueue(3, rejected(0x7181 + i));
    env.doorbell(3);
    expect(env, step_until(env, [&] { return env.records.size() >= before + 2; }, 20000),
           "records missing after the rings moved");
  }

  // A job's entry overwritten once Q_CONS has passed it
  n = env.records.size();
  uint32_t ji = env.submit(3, ks_desc(env, img, 2, 0, 3, true, true, 0x7200, rng));
  expect(env,
         step_until(env, [&] { return env.csr_read(GB_REG_Q(3, GB_Q_CONS)) == ji + 1; }, 20000,
                    10),
         "Q_CONS did not pass the job");
  std::vector<uint8_t> junk(64, 0xEE);
  env.mem.write(env.desc_addr(3, ji), junk.data(), 64);
  env.submit(3, rejected(0x7201));
  env.wait_records(n + 2);
}

// FENCE waits only for its own queue, ABORT of a paused queue with a job in flight, and an
// abort after a job's write-back while its record waits for a full ring
void test_probe_abort_held(Env& env) {
  MemoryTiming timing(env);
  timing.fixed_latency(200);
  std::mt19937_64 rng = start_test(env, 500000, 911);
  gbm::Image img = make_image(env, 12, 4, 2, kProbeKeys, 911);
  load(env, 0, 0, img, 0x6000);
  uint64_t lb = gbm::limb_bytes(img.logn);

  // A fenced job on another queue does not wait
  uint32_t a = env.submit(0, ks_desc(env, img, 0, 0, 3, true, true, 0x6001, rng));
  expect(env, wait_key_traffic(env, 100), "no key traffic of the first job");
  gbm::Desc f = ks_desc(env, img, 0, 1, 1, false, true, 0x6002, rng);
  f.fence = true;
  uint32_t fi = env.submit(1, f);
  expect(env, wait_record(env, 0, a) && wait_record(env, 1, fi),
         "records of the fence case missing");
  const SeenRecord *ra = find_record(env, 0, a), *rf = find_record(env, 1, fi);
  if (ra && rf)
    expect(env, rf->start < ra->end,
           "fenced job of queue 1 launched at " + std::to_string(rf->start) +
               ", after queue 0's job ended at " + std::to_string(ra->end));

  // ABORT of a PAUSED queue whose job is in flight
  clear_irq(env);
  uint32_t j = env.submit(2, ks_desc(env, img, 0, 0, 3, false, false, 0x6003, rng));
  expect_aborted(env, 2, j);
  expect(env, wait_key_traffic(env, 200), "no key traffic of the job to abort");
  env.queue_ctrl(2, GB_QCTRL_PAUSE);
  env.queue_ctrl(2, GB_QCTRL_ABORT);
  uint32_t st = queue_state(env, 2);
  expect(env, st == GB_QST_ABORTING || st == GB_QST_PAUSED,
         "Q_STATUS after ABORT from PAUSED: " + hex(st));
  expect(env, wait_record(env, 2, j), "no record of the job aborted while paused");
  expect(env, wait_state(env, 2, GB_QST_PAUSED), "abort from PAUSED did not end");
  expect(env, irq_status(env) & GB_IRQ_STOPPED, "STOPPED not set by the abort from PAUSED");

  // The ring made full by S_CONS one ring behind S_PROD
  expect(env, wait_s_prod(env, uint32_t(env.records.size())), "S_PROD behind the records");
  env.auto_consume = false;
  env.step(50);
  uint32_t s_prod = env.csr_read(GB_REG_S_PROD);
  env.csr_write(GB_REG_S_CONS, s_prod - 64);
  clear_irq(env);

  // The job writes back, then its queue is aborted before its record can be written
  gbm::Desc k = ks_desc(env, img, 0, 0, 3, true, false, 0x6004, rng);
  size_t out = env.ct.add_watch(k.dest, k.dest + 6 * lb);
  uint32_t ki = env.submit(0, k);
  bool written = step_until(env, [&] { return env.ct.watch(out).beats >= 6 * lb / 64; }, 300000);
  expect(env, written, "the job did not write its output");
  env.step(1500);
  expect(env, !find_record(env, 0, ki), "record written into a full ring");
  expect(env, irq_status(env) & GB_IRQ_RING_FULL, "RING_FULL not set");
  env.queue_ctrl(0, GB_QCTRL_ABORT);
  progress("abort written %llu cycles after the job's last write beat",
           env.cycle - env.ct.watch(out).last_cycle);
  env.step(1000);
  env.csr_write(GB_REG_S_CONS, s_prod);
  env.auto_consume = true;
  expect(env, wait_record(env, 0, ki), "no record after the ring was freed");
  expect(env, wait_state(env, 0, GB_QST_PAUSED), "abort did not end after the record");
  expect_eq(env, slot_refs(env, 0), 0, "slot references at the end");
}

// An abort swept across the arrival of a failing descriptor fetch: a DESC_ERROR record comes
// with FETCH_ERROR and neither without the other, and the index runs once after RUN
void test_probe_fetch_abort_sweep(Env& env) {
  env.set_deadline(300000);
  MemoryTiming timing(env);
  timing.fixed_latency(40);
  env.reset();
  env.setup_status_ring(8);
  const int q = 1;
  env.setup_queue(q, 4);
  env.queue_ctrl(q, GB_QCTRL_RUN);
  int with_record = 0, without = 0;
  for (uint32_t delay = 0; delay <= 80; delay += 4) {
    std::string head = "abort " + std::to_string(delay) + " cycles after the fetch request: ";
    uint32_t i = env.enqueue_unchecked(q, rejected(0x5000 + delay));
    uint64_t a = env.desc_addr(q, i);
    env.ct.add_error({a, a + 64, GB_RESP_SLVERR, true, false, 1});
    size_t watch = env.ct.add_request_watch(a, a + 64);
    size_t before = env.records.size();
    env.doorbell(q);
    expect(env, step_until(env, [&] { return env.ct.request_watches[watch].beats > 0; }, 2000),
           head + "descriptor not fetched");
    env.step(delay);
    env.queue_ctrl(q, GB_QCTRL_ABORT);
    expect(env, wait_state(env, q, GB_QST_PAUSED, 5000), head + "abort did not end");
    env.step(300);
    bool record = env.records.size() > before;
    bool fetch_error = env.csr_read(GB_REG_Q(q, GB_Q_STATUS)) & GB_QST_FETCH_ERROR;
    (record ? with_record : without)++;
    expect(env, record == fetch_error,
           head + (record ? "DESC_ERROR record without FETCH_ERROR"
                          : "FETCH_ERROR without a record"));
    if (record) {
      expect_eq(env, env.records.size(), before + 1, head + "records");
      expect_eq(env, env.records.back().rec.status, gbm::ST_DESC_ERROR, head + "status");
    }
    expect_eq(env, env.csr_read(GB_REG_Q(q, GB_Q_CONS)), i, head + "Q_CONS");
    env.ct.clear_errors();
    env.expect_again(q, i);
    env.queue_ctrl(q, GB_QCTRL_RUN);
    expect(env, wait_record(env, q, i, 5000) && step_until(env, [&] {
             return env.records.size() == before + (record ? 2 : 1);
           }, 5000),
           head + "descriptor did not run once after RUN");
    env.step(100);
    expect_eq(env, env.records.size(), before + (record ? 2 : 1), head + "records after RUN");
    if (!env.ok()) break;
  }
  progress("%llu aborts landed after the error response, %llu before it", with_record, without);
}

// Resets at swept points of a load and two jobs, each followed by every register at its reset
// value and an exact run
void test_probe_reset_sweep(Env& env) {
  CheckerErrors guard(env);
  env.set_deadline(1500000);
  std::mt19937_64 rng(env.seed + 913);
  gbm::Image img = make_image(env, 12, 4, 2, kProbeKeys, 913);
  uint64_t lb = gbm::limb_bytes(img.logn);
  const char* const points[] = {"mid-load", "first key beat", "first output beat",
                                "last output beat", "first record"};
  for (int point = 0; point < 5; point++) {
    std::string head = std::string("reset at ") + points[point] + ": ";
    env.forget_jobs();
    env.engine.reset();
    standard_setup(env);
    uint64_t image = env.place_image(img.encode());
    size_t image_beats = env.ct.add_read_watch(image, image + gbm::kImgBytes);
    if (point == 0) {
      env.submit(0, env.load_desc(0, image, 0x4000));
      step_until(env, [&] { return env.ct.read_watches[image_beats].beats >= 100; }, 20000);
    } else {
      load(env, 0, 0, img, 0x4000);
      gbm::Desc a = ks_desc(env, img, 0, 0, 3, true, true, 0x4001, rng);
      size_t out = env.ct.add_watch(a.dest, a.dest + 6 * lb);
      env.submit(1, a);
      env.submit(2, ks_desc(env, img, 0, 3, 1, false, false, 0x4002, rng));
      size_t n = env.records.size();
      uint64_t key0 = key_beats(env);
      bool hit = step_until(env, [&] {
        switch (point) {
          case 1: return key_beats(env) > key0;
          case 2: return env.ct.watch(out).beats > 0;
          case 3: return env.ct.watch(out).beats >= 6 * lb / 64;
          default: return env.records.size() > n;
        }
      }, 300000);
      expect(env, hit, head + "point not reached");
    }
    progress("reset at cycle %llu, point %llu", env.cycle, point);
    env.reset_assert(16);
    env.forget_jobs();
    env.engine.reset();
    env.reset_release();
    uint64_t released = env.cycle;
    check_reset_values(env, head.substr(0, head.size() - 2), released);
    uint64_t bursts = env.ct.read_bursts + env.ct.write_bursts + env.key0.read_bursts +
                      env.key1.read_bursts;
    env.step(1000);
    expect_eq(env,
              env.ct.read_bursts + env.ct.write_bursts + env.key0.read_bursts +
                  env.key1.read_bursts,
              bursts, head + "AXI bursts after reset");

    // An exact run on the same block
    env.setup_status_ring(6);
    env.setup_queue(3, 4);
    env.queue_ctrl(3, GB_QCTRL_RUN);
    load(env, 3, 0, img, 0x4010);
    size_t n = env.records.size();
    env.submit(3, ks_desc(env, img, 0, 0, 3, true, true, 0x4011, rng));
    expect(env, step_until(env, [&] { return env.records.size() > n; }, 300000),
           head + "no record of the job after reset");
    if (!env.ok()) break;
  }
}

// BREADY high in every cycle outside reset and low in reset, over loads, jobs with random B
// gaps and two resets in mid-traffic; RREADY high on each port until its first read beat
void test_probe_bready(Env& env) {
  CheckerErrors guard(env);
  env.set_deadline(300000);
  std::mt19937_64 rng(env.seed + 914);
  MemoryTiming timing(env);
  timing.fixed_latency(150);
  AxiSlave* ports[3] = {&env.ct, &env.key0, &env.key1};
  const char* names[3] = {"ct", "key0", "key1"};
  auto rready = [&](int p) {
    return p == 0 ? env.top->m_ct_rready : p == 1 ? env.top->m_key0_rready : env.top->m_key1_rready;
  };

  // Count the cycles against the rules; a port's first beat since reset ends its RREADY check
  uint64_t outside = 0, bready_low = 0, inside = 0, bready_high = 0, rready_low = 0;
  uint64_t first_bad = 0;
  uint64_t beats_at_reset[3] = {};
  auto note = [&](uint64_t& count) {
    if (!count++ && !first_bad) first_bad = env.cycle;
  };
  auto check = [&] {
    if (env.in_reset) {
      inside++;
      if (env.top->m_ct_bready) note(bready_high);
      return;
    }
    outside++;
    if (!env.top->m_ct_bready) note(bready_low);
    for (int p = 0; p < 3; p++)
      if (ports[p]->read_beats == beats_at_reset[p] && !rready(p)) note(rready_low);
  };
  auto tick = [&](uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) {
      env.step();
      check();
    }
  };
  auto tick_until = [&](const std::function<bool()>& pred, uint64_t limit) {
    uint64_t start = env.cycle;
    while (!pred()) {
      if (env.cycle - start > limit) return false;
      tick(1);
    }
    return true;
  };

  // Reset one cycle at a time, so that every cycle of it is checked
  auto reset_checked = [&](const char* when) {
    env.reset_assert(1);
    for (int i = 1; i < 16; i++) {
      check();
      env.reset_assert(1);
    }
    check();
    env.reset_release();
    for (int p = 0; p < 3; p++) beats_at_reset[p] = ports[p]->read_beats;
    check();
    progress(when);
  };
  auto setup = [&] {
    env.setup_status_ring(6);
    for (int q = 0; q < GB_NUM_QUEUES; q++) {
      env.setup_queue(q, 4);
      env.queue_ctrl(q, GB_QCTRL_RUN);
    }
  };
  auto load_image = [&](const gbm::Image& img, uint32_t tag) {
    size_t n = env.records.size();
    env.submit(0, env.load_desc(0, env.place_image(img.encode()), tag));
    return tick_until([&] { return env.records.size() > n; }, 100000);
  };

  reset_checked("reset at the start");
  setup();
  gbm::Image img = make_image(env, 12, 4, 2, kProbeKeys, 914);
  expect(env, load_image(img, 0x8000), "no record of the first load");

  // Two jobs with write-backs under long B gaps, then a reset in the middle of the second
  env.ct.cfg.bgap_p = 0.9;
  size_t n = env.records.size();
  env.submit(1, ks_desc(env, img, 0, 0, 3, true, true, 0x8001, rng));
  gbm::Desc b = ks_desc(env, img, 0, 0, 3, false, true, 0x8002, rng);
  size_t b_out = env.ct.add_watch(b.dest, b.dest + 6 * gbm::limb_bytes(img.logn));
  env.submit(2, b);
  expect(env, tick_until([&] { return env.records.size() > n; }, 150000),
         "no record of the first job");
  expect(env, tick_until([&] { return env.ct.watch(b_out).beats >= 8; }, 150000),
         "second job did not start its write-back");
  reset_checked("reset during a write-back");
  env.forget_jobs();
  env.engine.reset();
  env.ct.cfg.bgap_p = 0.1;

  // A reset with nothing programmed, then an exact run
  tick(200);
  reset_checked("reset of an idle block");
  setup();
  expect(env, load_image(img, 0x8010), "no record of the load after reset");
  n = env.records.size();
  env.submit(3, ks_desc(env, img, 0, 0, 3, true, true, 0x8011, rng));
  expect(env, tick_until([&] { return env.records.size() > n; }, 150000),
         "no record of the job after reset");

  progress("%llu cycles outside reset: BREADY low in %llu, RREADY low before a read in %llu",
           outside, bready_low, rready_low);
  progress("%llu cycles in reset: BREADY high in %llu", inside, bready_high);
  if (first_bad) progress("first cycle against a rule: %llu", first_bad);
  expect_eq(env, bready_low, 0, "cycles with BREADY low outside reset");
  expect_eq(env, bready_high, 0, "cycles with BREADY high in reset");
  expect_eq(env, rready_low, 0, "cycles with RREADY low before the port's first read beat");
  for (int p = 0; p < 3; p++)
    expect(env, ports[p]->read_beats > beats_at_reset[p],
           std::string("no read beat on port ") + names[p] + " after the last reset");
}

// Each cause raised against a W1C write of its bit, with the write swept over the cycles
// around the event, once with the bit clear and once with it set before the event
void test_probe_w1c_same_cycle(Env& env) {
  env.set_deadline(600000);
  MemoryTiming timing(env);
  timing.repeatable(40);
  env.reset();
  env.auto_consume = false;
  env.lite.ready_p = 1.0;
  env.setup_status_ring(8);
  const int q = 1;
  env.setup_queue(q, 4);
  env.queue_ctrl(q, GB_QCTRL_RUN);
  const uint32_t ring = 1u << 8;

  struct Cause {
    const char* name;
    uint32_t bit;
  };
  const Cause causes[] = {{"RECORD", GB_IRQ_RECORD},
                          {"ERROR", GB_IRQ_ERROR},
                          {"STOPPED", GB_IRQ_STOPPED},
                          {"RING_FULL", GB_IRQ_RING_FULL}};

  // One event: a rejection whose record sets RECORD (with IRQ) and ERROR, ends a drain for
  // STOPPED, or waits on a full ring for RING_FULL. The fetch request is the time reference.
  uint32_t tag = 0x3000;
  uint64_t window = 1000;  // cycles watched after the fetch request
  struct Event {
    uint64_t anchor = 0;  // cycle of the descriptor fetch request
    uint64_t rise = 0, fall = 0;
    std::vector<std::pair<uint64_t, int>> edges;
    uint64_t write_at = 0;
    bool cleared = false;  // IRQ_STATUS bit clear after the event
  };
  auto settle = [&](const Cause& c) {
    expect(env, step_until(env, [&] { return env.csr_read(GB_REG_S_PROD) == env.records.size(); },
                           5000, 10),
           std::string(c.name) + ": S_PROD behind the records");
    env.csr_write(GB_REG_S_CONS, uint32_t(env.records.size()));
    if (c.bit == GB_IRQ_STOPPED) env.queue_ctrl(q, GB_QCTRL_RUN);
  };
  // Raise the event and push the W1C write `offset` cycles after the fetch request, or none
  auto event = [&](const Cause& c, bool write, int64_t offset) {
    Event e;
    size_t n = env.records.size();
    if (c.bit == GB_IRQ_RING_FULL) env.csr_write(GB_REG_S_CONS, uint32_t(n) - ring);
    uint32_t i = env.enqueue(q, rejected(tag++, c.bit == GB_IRQ_RECORD));
    uint64_t a = env.desc_addr(q, i);
    size_t watch = env.ct.add_request_watch(a, a + 64);
    env.lite.push_write(GB_REG_Q(q, GB_Q_PROD), i + 1, 0xF, true);
    if (c.bit == GB_IRQ_STOPPED)
      env.lite.push_write(GB_REG_Q(q, GB_Q_CTRL), GB_QCTRL_DRAIN, 0xF, true);
    int level = env.top->irq;
    uint64_t end = 0;
    for (uint64_t limit = env.cycle + 5000; env.cycle < limit;) {
      env.step();
      const WatchRange& w = env.ct.request_watches[watch];
      if (w.beats && !e.anchor) {
        e.anchor = w.first_cycle;
        end = e.anchor + window;
        if (write) {
          e.write_at = uint64_t(int64_t(e.anchor) + offset);
          if (e.write_at <= env.cycle) {
            env.fail(std::string(c.name) + ": write offset " + std::to_string(offset) +
                     " lies before the fetch request was seen");
            e.write_at = env.cycle + 1;
          }
        }
      }
      if (write && env.cycle == e.write_at)
        env.lite.push_write(GB_REG_IRQ_STATUS, c.bit, 0xF, true);
      if (int(env.top->irq) != level) {
        level = env.top->irq;
        e.edges.push_back({env.cycle, level});
        (level ? e.rise : e.fall) = env.cycle;
      }
      if (end && env.cycle >= end) break;
    }
    expect(env, e.anchor != 0, std::string(c.name) + ": descriptor not fetched");
    e.cleared = (env.csr_read(GB_REG_IRQ_STATUS) & c.bit) == 0;
    if (c.bit == GB_IRQ_RING_FULL) env.csr_write(GB_REG_S_CONS, uint32_t(n));
    expect(env, step_until(env, [&] { return env.records.size() > n; }, 5000),
           std::string(c.name) + ": no record of the event");
    settle(c);
    return e;
  };
  auto edges_text = [](const std::vector<std::pair<uint64_t, int>>& edges, uint64_t base) {
    std::string t;
    for (auto& x : edges)
      t += (t.empty() ? "" : ", ") + std::string(x.second ? "rise" : "fall") + " at +" +
           std::to_string(x.first - base);
    return t.empty() ? std::string("none") : t;
  };

  for (const Cause& c : causes) {
    std::string name = c.name;
    clear_irq(env);
    env.csr_write(GB_REG_IRQ_ENABLE, c.bit);

    // Time the event from the fetch request to the rise of irq
    window = 1000;
    Event cal = event(c, false, 0);
    expect(env, cal.rise != 0, name + ": irq did not rise for the cause");
    if (!cal.rise || !env.ok()) break;
    uint64_t rise_after = cal.rise - cal.anchor;

    // Time a W1C write from its push to the fall of irq
    env.step(20);
    uint64_t pushed = env.cycle;
    env.lite.push_write(GB_REG_IRQ_STATUS, c.bit, 0xF, true);
    expect(env, step_until(env, [&] { return !env.top->irq; }, 200),
           name + ": irq did not fall after the W1C write");
    uint64_t fall_after = env.cycle - pushed;
    env.step(20);
    std::printf("  %s: irq rises %llu cycles after the fetch request, falls %llu after a W1C push\n",
                c.name, (unsigned long long)rise_after, (unsigned long long)fall_after);
    if (!env.ok()) break;
    window = rise_after + 60;

    // Sweep the write so that its clear lands from three cycles before the set to three after
    int same_cycle[2] = {0, 0};
    for (int preset = 0; preset < 2; preset++) {
      for (int64_t d = -3; d <= 3; d++) {
        char head[120];
        std::snprintf(head, sizeof head, "%s, bit %s before, clear %+lld cycles from the set: ",
                      c.name, preset ? "set" : "clear", (long long)d);
        clear_irq(env);
        if (preset) event(c, false, 0);
        int64_t offset = int64_t(rise_after) - int64_t(fall_after) + d;
        Event e = event(c, true, offset);

        // Where the set and the clear reach irq
        uint64_t set_at = e.anchor + rise_after;
        uint64_t clear_at = e.write_at + fall_after;
        if (!preset && e.rise) set_at = e.rise;
        int64_t gap = int64_t(clear_at) - int64_t(set_at);
        if (gap == 0) same_cycle[preset]++;

        // The edges the Interrupt section gives
        std::vector<std::pair<uint64_t, int>> want;
        if (!preset) {
          want.push_back({set_at, 1});
          if (gap > 0) want.push_back({clear_at, 0});
        } else if (gap < 0) {
          want = {{clear_at, 0}, {set_at, 1}};
        } else if (gap > 0) {
          want = {{clear_at, 0}};
        }
        bool want_cleared = gap > 0;

        // Keep RING_FULL set after a later clear, because it is set in every cycle that the
        // record waits on the full ring
        if (c.bit == GB_IRQ_RING_FULL && gap > 0) {
          want.pop_back();
          want_cleared = false;
        }
        expect(env, e.edges == want,
               head + std::string("irq edges ") + edges_text(e.edges, e.anchor) + ", expected " +
                   edges_text(want, e.anchor) + " after the fetch request");
        expect(env, e.cleared == want_cleared,
               std::string(head) + "IRQ_STATUS bit " + (e.cleared ? "clear" : "set") + ", expected " +
                   (want_cleared ? "clear" : "set"));
      }
      if (!env.ok()) break;
    }
    std::printf("  %s: the clear met the set in its cycle %d times with the bit clear before, "
                "%d times with it set\n",
                c.name, same_cycle[0], same_cycle[1]);
    expect(env, same_cycle[0] && same_cycle[1],
           name + ": the same-cycle case was not reached in both variants");
    env.csr_write(GB_REG_IRQ_ENABLE, 0);
    if (!env.ok()) break;
  }
  env.lite.ready_p = 0.7;
  env.auto_consume = true;
}

// Random nonzero AWPROT and ARPROT on every control access, which must give the responses,
// register values, records and interrupts stated for any AxPROT
void test_probe_axil_prot(Env& env) {
  env.set_deadline(400000);
  std::mt19937_64 rng(env.seed + 916);
  env.reset();
  uint64_t start = env.cycle;
  uint64_t before[2][8];
  std::memcpy(before, env.lite.prot_handshakes, sizeof before);
  env.lite.random_prot = true;

  // Every address answers as in the register map
  for (uint32_t a = 0; a < 0x1000; a += 4) {
    if (is_mapped(env, a)) continue;
    uint32_t resp = 0;
    uint32_t v = env.csr_read(a, &resp);
    expect_eq(env, resp, GB_RESP_DECERR, "read response of unmapped " + hex(a));
    expect_eq(env, v, 0, "read data of unmapped " + hex(a));
  }
  check_reset_values(env, "with random AxPROT", start);

  // Read-write fields, each write with a read of ID in flight beside it
  for (const RwField& r : rw_fields()) {
    for (uint32_t v : {uint32_t(rng()), 0u}) {
      uint64_t w = env.lite.push_write(r.addr, v);
      uint64_t id = env.lite.push_read(GB_REG_ID);
      while (!env.lite.done(w) || !env.lite.done(id)) env.step();
      expect_eq(env, env.lite.take(w).resp, GB_RESP_OKAY, "write response of " + hex(r.addr));
      expect_eq(env, env.lite.take(id).data, GB_ID_VALUE, "ID read beside a write");
      expect_eq(env, env.csr_read(r.addr), v & r.ones, hex(v) + " written to " + hex(r.addr));
    }
  }

  // Responses of the control port in the order of its table
  uint32_t resp = 0;
  for (uint32_t a : {0x002u, 0x013u, 0x10Du}) {
    uint32_t v = env.csr_read(a, &resp);
    expect_eq(env, resp, GB_RESP_SLVERR, "read response of misaligned " + hex(a));
    expect_eq(env, v, 0, "read data of misaligned " + hex(a));
    expect_eq(env, env.csr_write(a, 0xF, 0x3), GB_RESP_SLVERR, "misaligned write to " + hex(a));
  }
  for (uint32_t strb : {0x1u, 0x6u, 0xEu}) {
    expect_eq(env, env.csr_write(GB_REG_IRQ_ENABLE, 0xF, strb), GB_RESP_SLVERR,
              "IRQ_ENABLE write with strobes " + hex(strb));
    expect_eq(env, env.csr_write(0x8F0, 0, strb), GB_RESP_DECERR,
              "unmapped write with strobes " + hex(strb));
  }
  for (uint32_t a : {GB_REG_ID, GB_REG_CONFIG, GB_REG_JOBS, GB_REG_S_PROD})
    expect_eq(env, env.csr_write(a, 0xFFFFFFFF), GB_RESP_OKAY, "write response of RO " + hex(a));
  check_reset_values(env, "after writes with random AxPROT", start);

  // Size writes keep bits 4:0 and ignore sizes outside 1 to 16
  env.csr_write(GB_REG_S_SIZE, 0x25);
  expect_eq(env, env.csr_read(GB_REG_S_SIZE), 5, "S_SIZE after 0x25");
  env.csr_write(GB_REG_S_SIZE, 0x31);
  expect_eq(env, env.csr_read(GB_REG_S_SIZE), 5, "S_SIZE after 0x31");

  // Rings, a load, an exact job with IRQ, then each cause against its enable and W1C
  env.setup_status_ring(6);
  for (int q = 0; q < GB_NUM_QUEUES; q++) {
    env.setup_queue(q, 4);
    env.queue_ctrl(q, GB_QCTRL_RUN);
  }
  expect_eq(env, queue_state(env, 3), GB_QST_RUNNING, "Q_STATUS after RUN");
  gbm::Image img = make_image(env, 12, 4, 2, kProbeKeys, 916);
  load(env, 0, 0, img, 0x2000);
  expect_eq(env, env.csr_read(GB_REG_P(0, GB_P_GEN)), 1, "P_GEN after the load");
  env.csr_write(GB_REG_IRQ_ENABLE, GB_IRQ_RECORD);
  size_t n = env.records.size();
  gbm::Desc d = ks_desc(env, img, 0, 0, 3, true, true, 0x2001, rng);
  d.irq = true;
  env.submit(1, d);
  env.wait_records(n + 1);
  expect(env, wait_s_prod(env, uint32_t(n + 1)), "S_PROD did not count the job");
  expect_eq(env, irq_status(env), GB_IRQ_RECORD, "IRQ_STATUS after a job with IRQ");
  expect_eq(env, env.csr_read(GB_REG_JOBS), 1, "JOBS after one job");
  expect(env, env.top->irq, "irq low with RECORD pending and enabled");
  env.csr_write(GB_REG_IRQ_STATUS, GB_IRQ_RECORD);
  env.step(2);
  expect(env, !env.top->irq, "irq high after RECORD was cleared");
  expect_eq(env, irq_status(env), 0, "IRQ_STATUS after clearing RECORD");

  env.csr_write(GB_REG_IRQ_ENABLE, GB_IRQ_ERROR | GB_IRQ_STOPPED);
  n = env.records.size();
  env.submit(2, rejected(0x2002));
  env.wait_records(n + 1);
  expect(env, wait_s_prod(env, uint32_t(n + 1)), "S_PROD did not count the rejection");
  env.queue_ctrl(2, GB_QCTRL_DRAIN);
  expect(env, wait_state(env, 2, GB_QST_PAUSED, 5000), "drain of an empty queue did not end");
  expect_eq(env, irq_status(env), GB_IRQ_ERROR | GB_IRQ_STOPPED, "IRQ_STATUS after the drain");
  env.csr_write(GB_REG_IRQ_STATUS, GB_IRQ_STOPPED);
  expect_eq(env, irq_status(env), GB_IRQ_ERROR, "IRQ_STATUS after clearing STOPPED");
  env.step(2);
  expect(env, env.top->irq, "irq low with ERROR pending and enabled");
  clear_irq(env);
  env.step(2);
  expect(env, !env.top->irq, "irq high with nothing pending");
  env.csr_write(GB_REG_IRQ_ENABLE, 0);

  // Every access carried a nonzero AxPROT, and every value went out on both channels
  env.lite.random_prot = false;
  const char* channel[2] = {"AWPROT", "ARPROT"};
  for (int c = 0; c < 2; c++) {
    uint64_t total = 0;
    for (int p = 0; p < 8; p++) {
      uint64_t k = env.lite.prot_handshakes[c][p] - before[c][p];
      total += k;
      if (p)
        expect(env, k > 0, std::string(channel[c]) + " " + std::to_string(p) + " never sent");
      else
        expect_eq(env, k, 0, std::string("handshakes with ") + channel[c] + " zero");
    }
    std::printf("  %llu handshakes with random nonzero %s\n", (unsigned long long)total,
                channel[c]);
  }
}

const std::vector<TestDef>& probe_tests() {
  static const std::vector<TestDef> tests = {
      {"top_probe_csr_map", test_probe_csr_map, true},
      {"top_probe_reset", test_probe_reset, true},
      {"top_probe_queue_ctrl", test_probe_queue_ctrl, true},
      {"top_probe_fetch_abort", test_probe_fetch_abort, true},
      {"top_probe_status_ring", test_probe_status_ring, true},
      {"top_probe_launch_order", test_probe_launch_order, true},
      {"top_probe_reserved_fields", test_probe_reserved_fields, true},
      {"top_probe_image_rules", test_probe_image_rules, true},
      {"top_probe_axi_channels", test_probe_axi_channels, true},
      {"top_probe_ring_wrap", test_probe_ring_wrap, true},
      {"top_probe_abort_held", test_probe_abort_held, true},
      {"top_probe_fetch_abort_sweep", test_probe_fetch_abort_sweep, true},
      {"top_probe_reset_sweep", test_probe_reset_sweep, true},
      {"top_probe_bready", test_probe_bready, true},
      {"top_probe_w1c_same_cycle", test_probe_w1c_same_cycle, true},
      {"top_probe_axil_prot", test_probe_axil_prot, true},
  };
  return tests;
}

}  // namespace gbtb
