// Top-level tests
#include "top_tests.h"
#include "top_util.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <numeric>
#include <random>

namespace gbtb {

namespace {

// The quick tests' image: four Q primes, two P primes
const std::vector<KeyDef> kSmallKeys = {{2, 3}, {1, 1}, {0, 0}, {2, 1}};

}  // namespace

// Reset values, register access, responses and the first access after reset
void test_reset_csr(Env& env) {
  env.set_deadline(200000);
  env.reset_assert(16);
  env.reset_release();
  uint64_t id = env.lite.push_read(GB_REG_ID, true);
  env.step();
  expect(env, env.top->s_axil_arvalid, "ARVALID not presented in the first cycle after reset");
  while (!env.lite.done(id)) env.step();
  AxilMaster::Result r = env.lite.take(id);
  expect_eq(env, r.resp, GB_RESP_OKAY, "first read after reset, response");
  expect_eq(env, r.data, GB_ID_VALUE, "first read after reset, ID");

  uint32_t cfg = env.csr_read(GB_REG_CONFIG);
  expect_eq(env, cfg & GB_CONFIG_KSR_MASK, env.ksr ? 1 : 0, "CONFIG.KSR");
  expect_eq(env, cfg >> GB_CONFIG_SPAD_ROWS_SHIFT, uint32_t(env.spad_rows), "CONFIG.SPAD_ROWS");

  // Reset values
  for (uint32_t a : {GB_REG_IRQ_STATUS, GB_REG_IRQ_ENABLE, GB_REG_JOBS, GB_REG_S_BASE_LO,
                     GB_REG_S_BASE_HI, GB_REG_S_SIZE, GB_REG_S_PROD, GB_REG_S_CONS})
    expect_eq(env, env.csr_read(a), 0, "reset value of register " + std::to_string(a));
  for (int q = 0; q < GB_NUM_QUEUES; q++) {
    for (uint32_t o : {GB_Q_BASE_LO, GB_Q_BASE_HI, GB_Q_SIZE, GB_Q_PROD, GB_Q_CONS, GB_Q_CTRL})
      expect_eq(env, env.csr_read(GB_REG_Q(q, o)), 0,
                "reset value of queue " + std::to_string(q) + " offset " + std::to_string(o));
    expect_eq(env, env.csr_read(GB_REG_Q(q, GB_Q_STATUS)), GB_QST_PAUSED,
              "reset Q_STATUS of queue " + std::to_string(q));
  }
  for (int s = 0; s < GB_NUM_SLOTS; s++) {
    expect_eq(env, env.csr_read(GB_REG_P(s, GB_P_STATE)), 0, "reset P_STATE");
    expect_eq(env, env.csr_read(GB_REG_P(s, GB_P_GEN)), 0, "reset P_GEN");
  }

  // Counting cycles
  uint32_t c0 = env.csr_read(GB_REG_CYCLE_LO);
  env.step(100);
  uint32_t c1 = env.csr_read(GB_REG_CYCLE_LO);
  expect(env, c1 - c0 >= 100 && c1 - c0 < 200, "CYCLE_LO does not count cycles");
  expect_eq(env, env.csr_read(GB_REG_CYCLE_HI), 0, "CYCLE_HI");

  // Read and write
  uint32_t q1 = 1;
  env.csr_write(GB_REG_Q(q1, GB_Q_BASE_LO), 0x12345678);
  expect_eq(env, env.csr_read(GB_REG_Q(q1, GB_Q_BASE_LO)), 0x12345640, "Q_BASE_LO low bits");
  env.csr_write(GB_REG_Q(q1, GB_Q_BASE_HI), 0x9ABCDEF0);
  expect_eq(env, env.csr_read(GB_REG_Q(q1, GB_Q_BASE_HI)), 0x9ABCDEF0, "Q_BASE_HI");
  env.csr_write(GB_REG_Q(q1, GB_Q_SIZE), 5);
  expect_eq(env, env.csr_read(GB_REG_Q(q1, GB_Q_SIZE)), 5, "Q_SIZE");
  env.csr_write(GB_REG_Q(q1, GB_Q_SIZE), 0);
  expect_eq(env, env.csr_read(GB_REG_Q(q1, GB_Q_SIZE)), 5, "Q_SIZE after writing 0");
  env.csr_write(GB_REG_Q(q1, GB_Q_SIZE), 17);
  expect_eq(env, env.csr_read(GB_REG_Q(q1, GB_Q_SIZE)), 5, "Q_SIZE after writing 17");
  env.csr_write(GB_REG_Q(q1, GB_Q_SIZE), 16);
  expect_eq(env, env.csr_read(GB_REG_Q(q1, GB_Q_SIZE)), 16, "Q_SIZE after writing 16");
  env.csr_write(GB_REG_S_BASE_LO, 0xFFFFFFFF);
  expect_eq(env, env.csr_read(GB_REG_S_BASE_LO), 0xFFFFFFC0, "S_BASE_LO low bits");
  env.csr_write(GB_REG_S_CONS, 3);
  expect_eq(env, env.csr_read(GB_REG_S_CONS), 3, "S_CONS");
  env.csr_write(GB_REG_IRQ_ENABLE, 0xFFFFFFFF);
  expect_eq(env, env.csr_read(GB_REG_IRQ_ENABLE), 0xF, "IRQ_ENABLE width");
  expect(env, !env.top->irq, "irq high with nothing pending");
  env.csr_write(GB_REG_IRQ_ENABLE, 0);

  // Read-only registers ignore writes with OKAY
  expect_eq(env, env.csr_write(GB_REG_Q(q1, GB_Q_CONS), 5), GB_RESP_OKAY, "write Q_CONS resp");
  expect_eq(env, env.csr_read(GB_REG_Q(q1, GB_Q_CONS)), 0, "Q_CONS after write");
  expect_eq(env, env.csr_write(GB_REG_ID, 0), GB_RESP_OKAY, "write ID resp");
  expect_eq(env, env.csr_read(GB_REG_ID), GB_ID_VALUE, "ID after write");
  expect_eq(env, env.csr_write(GB_REG_P(2, GB_P_GEN), 7), GB_RESP_OKAY, "write P_GEN resp");
  expect_eq(env, env.csr_read(GB_REG_P(2, GB_P_GEN)), 0, "P_GEN after write");

  // Unmapped, misaligned and partial-strobe accesses
  uint32_t resp = 0;
  for (uint32_t a : {0x008u, 0x03Cu, 0x11Cu, 0x17Cu, 0x214u, 0x308u, 0x30Cu, 0x380u, 0xFFCu}) {
    uint32_t v = env.csr_read(a, &resp);
    expect_eq(env, resp, GB_RESP_DECERR, "read of unmapped " + std::to_string(a));
    expect_eq(env, v, 0, "data of unmapped read " + std::to_string(a));
  }
  expect_eq(env, env.csr_write(0x11C, 1), GB_RESP_DECERR, "write of unmapped 0x11C");
  uint32_t v = env.csr_read(GB_REG_ID + 1, &resp);
  expect_eq(env, resp, GB_RESP_SLVERR, "misaligned read response");
  expect_eq(env, v, 0, "misaligned read data");
  expect_eq(env, env.csr_write(GB_REG_Q(q1, GB_Q_BASE_HI) + 2, 0x11111111), GB_RESP_SLVERR,
            "misaligned write response");
  expect_eq(env, env.csr_write(GB_REG_Q(q1, GB_Q_BASE_HI), 0x22222222, 0x3), GB_RESP_SLVERR,
            "partial strobe write response");
  expect_eq(env, env.csr_write(0x11C, 0x1, 0x1), GB_RESP_DECERR,
            "unmapped partial strobe write response");
  expect_eq(env, env.csr_read(GB_REG_Q(q1, GB_Q_BASE_HI)), 0x9ABCDEF0,
            "Q_BASE_HI after rejected writes");

  // RUN is ignored while a ring size is zero
  env.queue_ctrl(2, GB_QCTRL_RUN);
  expect_eq(env, env.csr_read(GB_REG_Q(2, GB_Q_STATUS)), GB_QST_PAUSED,
            "RUN with Q_SIZE zero");
}

// Reset in mid-traffic, then a clean run
void test_reset_traffic(Env& env) {
  env.set_deadline(kQuickBudget);
  std::mt19937_64 rng(env.seed);
  standard_setup(env);
  gbm::Image img = make_image(env, 12, 4, 2, kSmallKeys, 11);
  load(env, 0, 0, img, 0x100);
  for (int j = 0; j < 3; j++) env.submit(j, ks_desc(env, img, 0, 0, 3, true, true, j, rng));
  uint64_t start = env.cycle;
  while (env.key0.read_beats + env.key1.read_beats < 200 && env.cycle - start < 400000)
    env.step();
  expect(env, env.key0.read_beats + env.key1.read_beats >= 200, "no key traffic to reset into");
  progress("reset at cycle %llu with %llu key beats read", env.cycle,
           env.key0.read_beats + env.key1.read_beats);

  env.reset_assert(16);
  env.reset_release();
  uint64_t id = env.lite.push_read(GB_REG_P(0, GB_P_STATE), true);
  while (!env.lite.done(id)) env.step();
  AxilMaster::Result r = env.lite.take(id);
  expect_eq(env, r.resp, GB_RESP_OKAY, "first read after mid-traffic reset, response");
  expect_eq(env, r.data, 0, "P_STATE after reset");
  expect_eq(env, env.csr_read(GB_REG_Q(0, GB_Q_STATUS)), GB_QST_PAUSED, "Q_STATUS after reset");
  expect_eq(env, env.csr_read(GB_REG_S_PROD), 0, "S_PROD after reset");
  expect_eq(env, env.csr_read(GB_REG_Q(0, GB_Q_CONS)), 0, "Q_CONS after reset");
  env.step(2000);
  expect(env, env.ct.idle() && env.key0.idle() && env.key1.idle(),
         "AXI traffic without any job after reset");

  // A clean run after the reset gives exact results
  env.engine.reset();
  env.forget_jobs();
  size_t n = 0;
  env.setup_status_ring(6);
  env.setup_queue(0, 4);
  env.queue_ctrl(0, GB_QCTRL_RUN);
  uint64_t a = env.place_image(img.encode());
  env.submit(0, env.load_desc(0, a, 0x200));
  env.submit(0, ks_desc(env, img, 0, 0, 3, true, true, 0x201, rng));
  env.wait_records(n + 2);
}

// A legal load, its record, the slot state and the interrupt
void test_param_load(Env& env) {
  env.set_deadline(kQuickBudget);
  standard_setup(env);
  gbm::Image a = make_image(env, 12, 4, 2, kSmallKeys, 21, false);
  gbm::Image b = make_image(env, 12, 4, 2, kSmallKeys, 22, false);
  env.csr_write(GB_REG_IRQ_ENABLE, GB_IRQ_RECORD);

  load(env, 0, 0, a, 0x10);
  expect_eq(env, env.csr_read(GB_REG_P(0, GB_P_GEN)), 1, "P_GEN after first load");
  uint32_t st = env.csr_read(GB_REG_P(0, GB_P_STATE));
  expect_eq(env, st & (GB_PSTATE_VALID | GB_PSTATE_LOADING | GB_PSTATE_PARKED |
                       GB_PSTATE_REFS0_MASK | GB_PSTATE_REFS1_MASK),
            GB_PSTATE_VALID, "P_STATE after first load");
  expect(env, !env.top->irq, "irq without an IRQ-flagged record");

  gbm::Desc d = env.load_desc(0, env.place_image(b.encode()), 0x11);
  d.irq = true;
  size_t n = env.records.size();
  env.submit(1, d);
  env.wait_records(n + 1);
  expect_eq(env, env.csr_read(GB_REG_P(0, GB_P_GEN)), 2, "P_GEN after second load");
  uint32_t st2 = env.csr_read(GB_REG_P(0, GB_P_STATE));
  expect_eq(env, st2 & GB_PSTATE_VALID, GB_PSTATE_VALID, "P_STATE.VALID after second load");
  expect(env, (st2 & GB_PSTATE_ACTIVE) != (st & GB_PSTATE_ACTIVE),
         "second load did not switch the active image");
  // Wait for the record's write response, which S_PROD follows
  expect(env, step_until(env, [&] { return env.csr_read(GB_REG_S_PROD) == env.records.size(); }, 20000),
         "S_PROD did not reach the second load's record");
  env.step(4);
  expect(env, env.csr_read(GB_REG_IRQ_STATUS) & GB_IRQ_RECORD, "RECORD cause not set");
  expect(env, env.top->irq, "irq low with RECORD pending and enabled");
  env.csr_write(GB_REG_IRQ_STATUS, GB_IRQ_RECORD);
  env.step(2);
  expect(env, !env.top->irq, "irq high after the cause was cleared");

  load(env, 2, 5, a, 0x12);
  expect_eq(env, env.csr_read(GB_REG_P(5, GB_P_GEN)), 1, "P_GEN of slot 5");
  expect_eq(env, env.csr_read(GB_REG_P(0, GB_P_GEN)), 2, "P_GEN of slot 0 after slot 5 load");
}

// Illegal images are rejected and the old image stays in use
void test_param_illegal(Env& env) {
  std::mt19937_64 rng = start_test(env, kQuickBudget, 4);
  gbm::Image good = make_image(env, 12, 4, 2, kSmallKeys, 31);
  load(env, 0, 0, good, 0x20);
  uint32_t st = env.csr_read(GB_REG_P(0, GB_P_STATE));

  struct Case {
    const char* name;
    std::vector<uint8_t> bytes;
    uint8_t status;
    uint32_t detail;
  };
  std::vector<Case> cases;

  // q = 1 mod N but not 1 mod 2N, with its own Barrett constant
  gbm::Image bad_q = good;
  uint64_t q = good.q(1) + (uint64_t(1) << good.logn);
  bad_q.prime[1].q = q;
  bad_q.prime[1].mu = gbm::barrett_mu(q);
  cases.push_back({"q not 1 mod 2N", bad_q.encode(), gbm::ST_PARAM_ILLEGAL, gbm::ILL_Q_MOD});

  // dnum = 1 with l_max = 3 gives alpha = 4 > K = 2
  gbm::Image bad_alpha = good;
  bad_alpha.keyset[1].dnum = 1;
  bad_alpha.keyset[1].lmax = 3;
  cases.push_back({"alpha above K", bad_alpha.encode(), gbm::ST_PARAM_ILLEGAL, gbm::ILL_KEYDIR});

  // One flipped bit in a seed
  std::vector<uint8_t> bad_crc = good.encode();
  bad_crc[GB_IMG_PRIME_OFFSET(0) + GB_IMGP_SEED_OFFSET] ^= 0x10;
  cases.push_back({"CRC mismatch", bad_crc, gbm::ST_PARAM_CRC, 0});

  for (size_t i = 0; i < cases.size(); i++) {
    gbm::ImageCheck c = gbm::check_image(cases[i].bytes.data());
    expect(env, c.status == cases[i].status && c.detail == cases[i].detail,
           std::string("model check of case '") + cases[i].name + "' disagrees with the spec");
    uint64_t a = env.place_image(cases[i].bytes);
    size_t n = env.records.size();
    env.submit(0, env.load_desc(0, a, 0x21 + uint32_t(i)));
    env.wait_records(n + 1);
    const gbm::Record& r = env.records.back().rec;
    expect(env, r.status == cases[i].status && r.detail == cases[i].detail,
           std::string("case '") + cases[i].name + "': status " + std::to_string(r.status) +
               " detail " + std::to_string(r.detail));
    expect_eq(env, env.csr_read(GB_REG_P(0, GB_P_GEN)), 1,
              std::string("P_GEN after case '") + cases[i].name + "'");
    expect_eq(env, env.csr_read(GB_REG_P(0, GB_P_STATE)), st,
              std::string("P_STATE after case '") + cases[i].name + "'");
  }
  expect(env, env.csr_read(GB_REG_IRQ_STATUS) & GB_IRQ_ERROR, "ERROR cause not set");

  // The kept image still computes exactly
  size_t n = env.records.size();
  env.submit(1, ks_desc(env, good, 0, 0, 3, true, true, 0x30, rng));
  env.wait_records(n + 1);
}

// One KS job with and one without RESCALE, bit-exact to the model
void test_ks(Env& env) {
  std::mt19937_64 rng = start_test(env, kQuickBudget, 5);
  gbm::Image img = make_image(env, 12, 4, 2, kSmallKeys, 41);
  load(env, 0, 0, img, 0x40);
  size_t n = env.records.size();
  uint64_t c = env.cycle;
  env.submit(0, ks_desc(env, img, 0, 0, 3, true, true, 0x41, rng));
  env.wait_records(n + 1);
  progress("KS l=3 dnum=2 K=2 with RESCALE: %llu cycles", env.cycle - c);
  c = env.cycle;
  env.submit(0, ks_desc(env, img, 0, 0, 3, false, false, 0x42, rng));
  env.wait_records(n + 2);
  progress("KS l=3 dnum=2 K=2 without RESCALE: %llu cycles", env.cycle - c);

  // JOBS counts with S_PROD, after the record's write response
  while (env.csr_read(GB_REG_S_PROD) < n + 2) env.step(20);
  expect_eq(env, env.csr_read(GB_REG_JOBS), 2, "JOBS");
  expect(env, env.csr_read(GB_REG_NTT_BUSY_LO) > 0, "NTT_BUSY did not count");
}

// Record order and FENCE on one queue
void test_fence(Env& env) {
  std::mt19937_64 rng = start_test(env, kQuickBudget, 6);
  gbm::Image img = make_image(env, 12, 4, 2, kSmallKeys, 51);
  load(env, 0, 0, img, 0x50);
  uint64_t lb = gbm::limb_bytes(img.logn);

  // A long job then a short one, records in descriptor order
  size_t n = env.records.size();
  env.enqueue(0, ks_desc(env, img, 0, 0, 3, false, true, 0x51, rng));
  env.enqueue(0, ks_desc(env, img, 0, 1, 1, true, false, 0x52, rng));

  // A fenced job that switches the previous job's output ciphertext
  gbm::Desc producer = ks_desc(env, img, 0, 0, 3, false, true, 0x53, rng);
  size_t watch = env.ct.add_watch(producer.dest, producer.dest + 8 * lb);
  env.enqueue(0, producer);
  gbm::Desc consumer = ks_desc(env, img, 0, 0, 3, true, false, 0x54, rng);
  consumer.c0 = producer.dest;
  consumer.input = producer.dest + 4 * lb;
  consumer.fence = true;
  env.enqueue(0, consumer);
  env.doorbell(0);
  env.wait_records(n + 4);
  for (size_t i = n; i + 1 < env.records.size(); i++)
    expect(env, env.records[i].rec.host_tag < env.records[i + 1].rec.host_tag,
           "records of queue 0 out of descriptor order");
  // CYCLE counts from the first cycle after reset, one behind the harness
  const SeenRecord& f = env.records[n + 3];
  uint64_t launch = env.cycle_base + f.start;
  const WatchRange& w = env.ct.watch(watch);
  expect(env, w.beats == 8 * lb / 64, "producer write beats");
  expect(env, launch + 2 >= w.last_cycle,
         "fenced job launched at cycle " + std::to_string(launch) +
             " before its producer's last write beat at " + std::to_string(w.last_cycle));
}

// SLVERR on a key fetch mid-job, then a correct job
void test_mem_error(Env& env) {
  std::mt19937_64 rng = start_test(env, kQuickBudget, 7);
  gbm::Image img = make_image(env, 12, 4, 2, kSmallKeys, 61);
  load(env, 0, 0, img, 0x60);
  uint64_t lb = gbm::limb_bytes(img.logn);

  // Key set 0, digit 1, limb 2
  uint64_t bad = img.keyset[0].b_base + (1 * uint64_t(img.basis()) + 2) * lb;
  env.key0.add_error({bad, bad + lb, GB_RESP_SLVERR, true, false, -1});
  env.key1.add_error({bad, bad + lb, GB_RESP_SLVERR, true, false, -1});
  env.emap.add_read(gbm::PORT_KEY0, bad, lb, gbm::RESP_SLVERR);
  size_t n = env.records.size();
  env.submit(0, ks_desc(env, img, 0, 0, 3, true, true, 0x61, rng));
  env.wait_records(n + 1);
  expect_eq(env, env.records.back().rec.status, gbm::ST_MEM_ERROR, "status of the failing job");
  expect(env, env.key0.error_bursts + env.key1.error_bursts > 0, "no error was injected");

  env.key0.clear_errors();
  env.key1.clear_errors();
  env.emap.clear();
  env.submit(0, ks_desc(env, img, 0, 0, 3, true, true, 0x62, rng));
  env.wait_records(n + 2);
  expect_eq(env, env.records.back().rec.status, gbm::ST_OK, "status of the next job");
}

// Launch checks in their order, none of which touches memory
void test_launch_checks(Env& env) {
  std::mt19937_64 rng = start_test(env, kQuickBudget, 8);
  gbm::Image img = make_image(env, 12, 4, 2, kSmallKeys, 71);
  load(env, 0, 0, img, 0x70);
  std::vector<LaunchCase> cases;
  gbm::Desc base = ks_desc(env, img, 0, 0, 3, true, true, 0x71, rng);
  gbm::Desc d = base;
  d.opcode = 0x7F;
  cases.push_back({"unknown opcode", d, gbm::ST_BAD_OPCODE});
  if (!env.ksr) {
    d = base;
    d.opcode = gbm::OP_ROT;
    d.rots = 1;
    cases.push_back({"ROT in a KS build", d, gbm::ST_UNSUPPORTED});
  }
  d = base;
  d.slot = 3;
  cases.push_back({"slot without an image", d, gbm::ST_BAD_SLOT});
  d = base;
  d.keyset = 2;
  cases.push_back({"key set with dnum 0", d, gbm::ST_BAD_KEYSET});
  d = base;
  d.keyset = 7;
  cases.push_back({"key set past the directory's entries", d, gbm::ST_BAD_KEYSET});
  d = base;
  d.level = 4;
  cases.push_back({"level above L", d, gbm::ST_BAD_LEVEL});
  d = base;
  d.keyset = 1;
  d.level = 2;
  cases.push_back({"level above l_max", d, gbm::ST_BAD_LEVEL});
  d = base;
  d.keyset = 1;
  d.level = 0;
  cases.push_back({"level 0 with RESCALE", d, gbm::ST_BAD_LEVEL});
  d = base;
  d.level = 1;
  cases.push_back({"alpha 1 against a key set with alpha 2", d, gbm::ST_BAD_PARTITION});
  d = base;
  d.level = 0;
  d.rescale = false;
  cases.push_back({"level 0 against a key set with alpha 2", d, gbm::ST_BAD_PARTITION});

  // dnum = 3 and l_max = 23 give digits of 8 limbs; a job at level 20 has alpha 7
  gbm::Image wide = make_image(env, 12, 24, 8, {{3, 23}}, 72, false);
  load(env, 1, 1, wide, 0x72);
  d = base;
  d.slot = 1;
  d.level = 20;
  cases.push_back({"level 20 against dnum 3 and l_max 23", d, gbm::ST_BAD_PARTITION});

  uint64_t beats = env.ct.write_beats;
  run_launch_cases(env, cases, 0x80, false);
  expect(env, env.csr_read(GB_REG_IRQ_STATUS) & GB_IRQ_ERROR, "ERROR cause not set");
  expect_eq(env, env.ct.write_beats - beats, uint64_t(cases.size()),
            "write beats other than status records");
}

// Full status ring, PHASE wrap, drain with a doorbell during the drain
void test_ring_full_drain(Env& env) {
  env.set_deadline(kQuickBudget);
  standard_setup(env, 1, 4);
  env.auto_consume = false;
  env.queue_ctrl(0, GB_QCTRL_PAUSE);
  gbm::Desc d;
  d.opcode = gbm::OP_KS;
  d.slot = 6;
  for (uint32_t i = 0; i < 4; i++) {
    d.host_tag = 0x90 + i;
    env.enqueue(0, d);
  }
  env.doorbell(0);
  env.step(500);
  expect_eq(env, env.records.size(), 0, "records from a paused queue");
  env.queue_ctrl(0, GB_QCTRL_DRAIN);
  env.step(3000);
  expect_eq(env, env.records.size(), 2, "records in a two-entry ring");
  expect_eq(env, env.csr_read(GB_REG_S_PROD), 2, "S_PROD with the ring full");
  expect(env, env.csr_read(GB_REG_IRQ_STATUS) & GB_IRQ_RING_FULL, "RING_FULL cause not set");
  expect_eq(env, env.csr_read(GB_REG_Q(0, GB_Q_STATUS)) & GB_QST_STATE_MASK, GB_QST_DRAINING,
            "Q_STATUS while the drain is held");

  // A doorbell during the drain is kept for the next RUN
  for (uint32_t i = 4; i < 6; i++) {
    d.host_tag = 0x90 + i;
    env.enqueue(0, d);
  }
  env.doorbell(0);
  env.csr_write(GB_REG_S_CONS, 2);
  env.step(3000);
  expect_eq(env, env.records.size(), 4, "records after the ring was emptied");
  env.csr_write(GB_REG_S_CONS, 4);
  env.step(3000);
  expect_eq(env, env.records.size(), 4, "records past the drain target");
  expect_eq(env, env.csr_read(GB_REG_Q(0, GB_Q_STATUS)) & GB_QST_STATE_MASK, GB_QST_PAUSED,
            "Q_STATUS after the drain");
  expect_eq(env, env.csr_read(GB_REG_Q(0, GB_Q_CONS)), 4, "Q_CONS after the drain");
  expect(env, env.csr_read(GB_REG_IRQ_STATUS) & GB_IRQ_STOPPED, "STOPPED cause not set");
  env.auto_consume = true;
  env.queue_ctrl(0, GB_QCTRL_RUN);
  env.wait_records(6);
  for (size_t i = 0; i < env.records.size(); i++)
    expect_eq(env, env.records[i].phase, GB_REC_PHASE_OF(i, 1), "PHASE of record " +
                                                                     std::to_string(i));
}

// Abort of one queue mid-job while another queue runs
void test_abort(Env& env) {
  std::mt19937_64 rng = start_test(env, kQuickBudget, 10);
  gbm::Image img = make_image(env, 12, 4, 2, kSmallKeys, 81);
  load(env, 0, 0, img, 0xB0);

  size_t n = env.records.size();
  uint32_t victim = env.submit(0, ks_desc(env, img, 0, 0, 3, true, true, 0xB1, rng));
  Expected& e = env.expected(0, victim);
  e.rec.status = gbm::ST_ABORTED;
  e.out_ranges.clear();
  env.submit(1, ks_desc(env, img, 0, 0, 3, false, true, 0xB2, rng));
  uint64_t start = env.cycle;
  while (env.key0.read_beats + env.key1.read_beats < 100 && env.cycle - start < 400000) env.step();
  expect(env, env.records.size() == n, "a job finished before the abort");
  env.queue_ctrl(0, GB_QCTRL_ABORT);
  uint64_t abort_cycle = env.cycle;
  progress("abort written at cycle %llu", abort_cycle);
  env.wait_records(n + 2);
  progress("both records by cycle %llu", env.cycle);
  while ((env.csr_read(GB_REG_Q(0, GB_Q_STATUS)) & GB_QST_STATE_MASK) != GB_QST_PAUSED) env.step(50);
  progress("abort took %llu cycles to PAUSED", env.cycle - abort_cycle);
  expect(env, env.csr_read(GB_REG_IRQ_STATUS) & GB_IRQ_STOPPED, "STOPPED cause not set");
  uint32_t st = env.csr_read(GB_REG_P(0, GB_P_STATE));
  expect_eq(env, st & (GB_PSTATE_REFS0_MASK | GB_PSTATE_REFS1_MASK), 0,
            "slot references left after the abort");

  // The aborted queue runs again from RUN
  env.submit(0, ks_desc(env, img, 0, 0, 3, true, true, 0xB3, rng));
  env.step(2000);
  expect_eq(env, env.records.size(), n + 2, "a paused queue launched after the abort");
  env.queue_ctrl(0, GB_QCTRL_RUN);
  env.wait_records(n + 3);
}

// Two loads to one slot from two queues while a third queue launches on that slot
void test_two_loads(Env& env) {
  std::mt19937_64 rng = start_test(env, kQuickBudget, 12);
  gbm::Image img[3];
  uint64_t addr[3];
  for (int i = 0; i < 3; i++) {
    img[i] = make_image(env, 12, 4, 2, kSmallKeys, 101 + i);
    addr[i] = env.place_image(img[i].encode());
  }
  size_t n = env.records.size();
  env.submit(0, env.load_desc(0, addr[0], 0xD0));
  env.wait_records(n + 1);

  // Which load commits first, and which image each job sees, is decided by the race
  env.enqueue_unchecked(1, env.load_desc(0, addr[1], 0xD1));
  env.enqueue_unchecked(2, env.load_desc(0, addr[2], 0xD2));
  env.doorbell(1);
  env.doorbell(2);
  std::vector<gbm::Desc> jobs;
  for (int j = 0; j < 6; j++) {
    jobs.push_back(ks_desc(env, img[0], 0, 0, 3, true, true, 0xE0 + uint32_t(j), rng));
    env.enqueue_unchecked(3, jobs.back());
    env.doorbell(3);
    env.step(rng() % 3000);
  }
  env.wait_records(n + 9);

  std::map<uint32_t, const gbm::Record*> by_tag;
  for (size_t i = n; i < env.records.size(); i++) by_tag[env.records[i].rec.host_tag] = &env.records[i].rec;
  std::map<uint32_t, int> image_of_gen = {{1, 0}};
  for (int i = 1; i < 3; i++) {
    const gbm::Record* r = by_tag[0xD0 + uint32_t(i)];
    if (!r) {
      env.fail("no record for load " + std::to_string(i));
      return;
    }
    expect_eq(env, r->status, gbm::ST_OK, "status of load " + std::to_string(i));
    image_of_gen[r->generation] = i;
  }
  expect(env, image_of_gen.count(2) && image_of_gen.count(3), "loads did not commit as 2 and 3");
  expect_eq(env, env.csr_read(GB_REG_P(0, GB_P_GEN)), 3, "P_GEN after both loads");
  uint32_t st = env.csr_read(GB_REG_P(0, GB_P_STATE));
  expect_eq(env, st & ~GB_PSTATE_ACTIVE, GB_PSTATE_VALID, "P_STATE after both loads");

  // Each job is exact under the image of its own generation
  uint64_t lb = gbm::limb_bytes(12);
  uint32_t last_gen = 0;
  for (size_t j = 0; j < jobs.size(); j++) {
    const gbm::Record* r = by_tag[0xE0 + uint32_t(j)];
    if (!r) {
      env.fail("no record for job " + std::to_string(j));
      continue;
    }
    expect_eq(env, r->status, gbm::ST_OK, "status of job " + std::to_string(j));
    expect(env, r->generation >= last_gen, "a later job used an older generation");
    last_gen = r->generation;
    if (!image_of_gen.count(r->generation)) continue;
    gbm::Engine model(env.ksr, env.spad_rows);
    uint8_t raw[64];
    env.load_desc(0, addr[image_of_gen[r->generation]], 0).encode(raw);
    model.run_job(env.model_mem, raw, 0, 0);
    jobs[j].encode(raw);
    gbm::Record want = model.run_job(env.model_mem, raw, 3, r->desc_index);
    expect_eq(env, want.status, gbm::ST_OK, "model status of job " + std::to_string(j));
    std::string why;
    if (!env.compare_range(jobs[j].dest, 6 * lb, &why))
      env.fail("job " + std::to_string(j) + " (generation " + std::to_string(r->generation) +
               ") output mismatch at " + why);
  }
  progress("jobs saw generations up to %llu", last_gen);
}

// Use case 1: every level 1..24 and dnum in {1,2,3,4,6} at N = 2^12, K = 12
void test_uc1_sweep(Env& env) {
  std::mt19937_64 rng = start_test(env, kQuickBudget, 9, 8, 6);
  const int nq = 25, np = 12, logn = 12;
  const std::vector<int> dnums = {1, 2, 3, 4, 6};

  // One key set per (dnum, alpha)
  Uc1Keys table = uc1_keys(nq, np, dnums);
  std::vector<Uc1Slot>& slots = table.slots;
  auto& where = table.where;
  for (size_t s = 0; s < slots.size(); s++) {
    progress("building keys for slot %llu (%llu key sets)", s, slots[s].keys.size());
    slots[s].img = make_image(env, logn, nq, np, slots[s].keys, 100 + s);
    env.set_deadline(4000000);
    load(env, int(s % 4), int(s), slots[s].img, 0xA00 + uint32_t(s));
  }

  // An image whose key set asks for alpha above K is refused
  {
    gbm::Image bad = slots[0].img;
    bad.keyset[0].dnum = 1;
    bad.keyset[0].lmax = 12;
    size_t n = env.records.size();
    env.submit(0, env.load_desc(7, env.place_image(bad.encode()), 0xAFF));
    env.wait_records(n + 1);
  }

  // Inputs per level, shared by the jobs that only read them
  std::map<int, gbm::Desc> inputs;
  auto job = [&](int slot, int keyset, int l, uint32_t tag) {
    const gbm::Image& img = slots[slot].img;
    if (!inputs.count(l)) inputs[l] = ks_desc(env, img, slot, keyset, l, true, true, 0, rng);
    gbm::Desc d = inputs[l];
    d.slot = uint8_t(slot);
    d.keyset = uint8_t(keyset);
    d.dest = make_dest(env, img, l);
    d.host_tag = tag;
    return d;
  };

  size_t n = env.records.size(), submitted = 0, legal = 0;
  std::map<uint32_t, uint8_t> want_status;
  for (int dn : dnums) {
    for (int l = 1; l <= nq - 1; l++) {
      int alpha = (l + dn) / dn;
      uint32_t tag = uint32_t(dn * 100 + l);
      if (alpha > np) {
        // The largest key set of this dnum refuses the level
        int a = np;
        while (!where.count({dn, a})) a--;
        auto w = where[{dn, a}];
        env.enqueue(int(submitted % 4), job(w.first, w.second, l, tag));
        want_status[tag] = gbm::ST_BAD_LEVEL;
      } else {
        auto w = where[{dn, alpha}];
        env.enqueue(int(submitted % 4), job(w.first, w.second, l, tag));
        want_status[tag] = gbm::ST_OK;
        legal++;
      }
      submitted++;
    }
  }
  progress("%llu descriptors, %llu legal", submitted, legal);
  uint64_t start = env.cycle;
  env.set_deadline(400000000);
  for (int q = 0; q < GB_NUM_QUEUES; q++) env.doorbell(q);
  for (size_t i = 0; i < submitted; i++) {
    env.wait_records(n + i + 1);
    const gbm::Record& r = env.records.back().rec;
    expect_eq(env, r.status, want_status[r.host_tag], "status of tag " + std::to_string(r.host_tag));
    progress("dnum %llu level %llu: status %llu", r.host_tag / 100, r.host_tag % 100, r.status);
  }
  progress("%llu descriptors in %llu cycles", submitted, env.cycle - start);
}

namespace {

constexpr uint64_t kUc2JobCycles = 80000;
constexpr double kUc2NttUtilization = 0.85;
constexpr uint64_t kSlotChangeIdle = 1500;
constexpr uint64_t kUc3DefaultJobs = 200;

// Image variant v of use case 3: its own primes, seeds and keys
gbm::Image uc3_image(Env& env, int v, const std::vector<KeyDef>& keys, int nq, int np) {
  int first = (v * (nq + np)) % (gbm::kBasisMax - nq - np + 1);
  return make_image(env, 12, nq, np, keys, 300 + uint64_t(v), true, first);
}

}  // namespace

// Use case 2: sustained key switches at N = 2^13, l+1 = 24, dnum = 3, K = 8
void test_uc2_perf(Env& env) {
  std::mt19937_64 rng(env.seed + 14);
  MemoryTiming timing(env);
  timing.fixed_latency(300);
  standard_setup(env, 6, 4);
  const int logn = 13, nq = 24, np = 8, dnum = 3, l = nq - 1;
  // The window runs from record 4 to record 22, with two jobs still behind it. The record
  // intervals repeat in a pattern of three jobs, so the window spans six of them, and its
  // length keeps the partial work at its two ends well inside the 0.5-point cross-check
  const int jobs = 24, window_first = 4, window_last = 22;
  const int window_jobs = window_last - window_first;
  int alpha = (l + dnum) / dnum;
  if (gbm::too_large(false, l, alpha, np, 0, logn, env.spad_rows)) {
    env.fail("the job does not fit in SPAD_ROWS = " + std::to_string(env.spad_rows) +
             "; run it on the full scratchpad build");
    return;
  }

  // Count the transforms of one job and their butterfly cycles
  const uint64_t n = uint64_t(1) << logn;
  const uint64_t transform_cycles = n / 2 * logn / 128;
  const uint64_t modup = uint64_t(l + 1) + uint64_t(dnum) * (l + 1 + np) - (l + 1);
  const uint64_t moddown = 2 * (uint64_t(np + 1) + uint64_t(l));
  const uint64_t transforms = modup + moddown;
  const uint64_t job_busy = transforms * transform_cycles;
  progress("%llu transforms of %llu cycles per job, %llu butterfly cycles", transforms,
           transform_cycles, job_busy);

  // Load the image with its key set
  progress("memory latency %llu cycles on every port, random backpressure", 300);
  progress("building keys (N = 2^%llu, %llu Q and %llu P primes)", logn, nq, np);
  gbm::Image img = make_image(env, logn, nq, np, {{dnum, l}}, 141);
  progress("primes from %#llx down to %#llx", img.q(0), img.q(nq + np - 1));
  load(env, 0, 0, img, 0x140);
  env.set_deadline(uint64_t(jobs) * 150000);

  // Queue every job, alternating two queues
  size_t first_record = env.records.size();
  for (int j = 0; j < jobs; j++) {
    env.enqueue(j % 2, ks_desc(env, img, 0, 0, l, true, true, 0x141 + uint32_t(j), rng));
    progress("job %llu queued", j);
  }
  PortSnapshot ports = port_counts(env);
  env.doorbell(0);
  env.doorbell(1);

  // Sample the counters as the window's first and last records arrive
  Counters at_first, at_last;
  for (int j = 1; j <= jobs; j++) {
    env.wait_records(first_record + j);
    if (j == window_first) at_first = read_counters(env);
    if (j == window_last) at_last = read_counters(env);
    const SeenRecord& s = env.records.back();
    progress("record %llu: start %llu end %llu", j, s.start, s.end);
  }
  std::vector<uint64_t> ends;
  for (size_t i = first_record; i < env.records.size(); i++) {
    ends.push_back(env.records[i].end);
    expect_eq(env, env.records[i].rec.status, gbm::ST_OK,
              "status of job " + std::to_string(env.records[i].rec.host_tag - 0x141));
  }
  std::sort(ends.begin(), ends.end());
  check_backpressure(env, ports);
  for (int i = 0; i < 3; i++) {
    const AxiSlaveConfig& c = timing.port(i).cfg;
    expect(env, c.lat_min == 300 && c.lat_max == 300, "memory latency is not 300 cycles");
  }

  // Steady state in the middle of the stream
  const uint64_t window = at_last.cycle - at_first.cycle;
  const double per_job = double(window) / window_jobs;
  const double util = double(at_last.ntt_busy - at_first.ntt_busy) / double(window);
  const double idle = double(at_last.idle - at_first.idle) / double(window);
  const double expected_util = double(job_busy) / per_job;
  const double per_job_records = double(ends[window_last - 1] - ends[window_first - 1]) / window_jobs;
  std::printf("  first job, launch to record: %llu cycles\n",
              (unsigned long long)(ends[0] - env.records[first_record].start));
  for (int j = 1; j < jobs; j++)
    std::printf("  record %d ends %llu cycles after record %d\n", j + 1,
                (unsigned long long)(ends[j] - ends[j - 1]), j);
  std::printf("  window from record %d to record %d of %d: %llu cycles, %.0f cycles per job "
              "(%.0f by the records' END stamps), target at most %llu\n",
              window_first, window_last, jobs, (unsigned long long)window, per_job,
              per_job_records, (unsigned long long)kUc2JobCycles);
  std::printf("  NTT butterfly utilization in the window: %.2f %% by NTT_BUSY, %.2f %% by "
              "%llu / %.0f cycles per job; target at least %.0f %%; datapath idle %.1f %%\n",
              100 * util, 100 * expected_util, (unsigned long long)job_busy, per_job,
              100 * kUc2NttUtilization, 100 * idle);
  std::fflush(stdout);
  char buf[200];
  if (std::abs(util - expected_util) > 0.005) {
    std::snprintf(buf, sizeof buf, "use case 2: NTT_BUSY gives %.2f %% but %llu busy cycles per "
                  "job give %.2f %%, more than 0.5 points apart", 100 * util,
                  (unsigned long long)job_busy, 100 * expected_util);
    env.fail(buf);
  }
  if (per_job > double(kUc2JobCycles)) {
    std::snprintf(buf, sizeof buf, "use case 2: %.0f cycles per job, target at most %llu", per_job,
                  (unsigned long long)kUc2JobCycles);
    env.fail(buf);
  }
  if (util < kUc2NttUtilization) {
    std::snprintf(buf, sizeof buf, "use case 2: NTT utilization %.2f %%, target at least %.0f %%",
                  100 * util, 100 * kUc2NttUtilization);
    env.fail(buf);
  }
}

// Use case 3: random commits into four slots while jobs run on four queues
void test_uc3_reconfig(Env& env) {
  std::mt19937_64 rng(env.seed + 15);
  const uint64_t jobs = plusarg_u64(env, "jobs", kUc3DefaultJobs);
  const int slots = 4, variants = 6, nq = 4, np = 2, logn = 12;
  env.set_deadline(20000 * jobs + 2000000);
  standard_setup(env, 8, 9);
  uint64_t lb = gbm::limb_bytes(logn);

  // Image variants with their own primes, seeds and keys
  std::vector<gbm::Image> img(variants);
  std::vector<uint64_t> addr(variants);
  uint64_t bound = ~uint64_t(0);
  for (int v = 0; v < variants; v++) {
    img[v] = uc3_image(env, v, kSmallKeys, nq, np);
    addr[v] = env.place_image(img[v].encode());
    for (int i = 0; i < nq; i++) bound = std::min(bound, img[v].q(i));
  }

  // Illegal images, each built from a good one
  struct Bad {
    const char* name;
    uint64_t addr;
    gbm::ImageCheck want;
  };
  std::vector<Bad> bad;
  {
    gbm::Image q_mod = img[1];
    uint64_t q = q_mod.q(2) - (uint64_t(1) << logn);
    q_mod.prime[2].q = q;
    q_mod.prime[2].mu = gbm::barrett_mu(q);
    gbm::Image alpha = img[2];
    alpha.keyset[1].dnum = 1;
    alpha.keyset[1].lmax = 3;
    std::vector<uint8_t> crc = img[3].encode();
    crc[GB_IMG_PRIME_OFFSET(1) + GB_IMGP_SEED_OFFSET + 5] ^= 0x01;
    for (auto& c : std::vector<std::pair<const char*, std::vector<uint8_t>>>{
             {"q not 1 mod 2N", q_mod.encode()},
             {"alpha above K", alpha.encode()},
             {"CRC mismatch", crc}}) {
      Bad b{c.first, env.place_image(c.second), gbm::check_image(c.second.data())};
      expect(env, b.want.status != gbm::ST_OK,
             std::string("model accepts the illegal image '") + b.name + "'");
      bad.push_back(b);
    }
    expect(env, bad[0].want.status == gbm::ST_PARAM_ILLEGAL && bad[0].want.detail == gbm::ILL_Q_MOD,
           "model check of 'q not 1 mod 2N'");
    expect(env, bad[1].want.status == gbm::ST_PARAM_ILLEGAL && bad[1].want.detail == gbm::ILL_KEYDIR,
           "model check of 'alpha above K'");
    expect(env, bad[2].want.status == gbm::ST_PARAM_CRC, "model check of 'CRC mismatch'");
  }

  // Shared inputs under every variant's primes
  struct Input {
    int l;
    uint64_t input, c0, c1;
  };
  std::vector<Input> inputs;
  for (int l : {1, 3})
    for (int i = 0; i < 3; i++)
      inputs.push_back({l, make_poly_below(env, logn, l + 1, bound, rng),
                        make_poly_below(env, logn, l + 1, bound, rng),
                        make_poly_below(env, logn, l + 1, bound, rng)});

  // What was submitted, by queue and descriptor index
  struct Item {
    int kind = 0;  // 0 job, 1 good load, 2 illegal load
    int slot = 0, variant = 0, bad = 0;
    gbm::Desc desc;
    uint32_t min_gen = 0;         // newest generation of the slot committed before the doorbell
    int after_load = -1;          // index of the last load of the same slot on the same queue
    bool done = false;
    gbm::Record rec;
  };
  std::map<std::pair<int, uint32_t>, Item> items;
  std::map<std::pair<int, int>, int> gen_variant;  // (slot, generation) -> variant
  std::vector<uint32_t> newest_gen(slots, 0);
  std::vector<std::vector<uint32_t>> load_gens(slots);
  std::map<std::pair<int, int>, int> last_load;  // (queue, slot) -> descriptor index
  int outstanding[GB_NUM_QUEUES] = {};
  std::map<std::pair<int, int>, uint32_t> queue_slot_gen;  // (queue, slot) -> last job generation
  gbm::Engine checker(env.ksr, env.spad_rows);
  uint64_t submitted_jobs = 0, checked_jobs = 0, loads = 0, bad_loads = 0, races = 0;
  size_t next_record = env.records.size();

  auto submit = [&](int q, Item it) {
    uint32_t index = env.enqueue_unchecked(q, it.desc);
    if (it.kind == 0) {
      it.min_gen = newest_gen[it.slot];
      auto l = last_load.find({q, it.slot});
      if (l != last_load.end()) it.after_load = l->second;
    } else {
      last_load[{q, it.slot}] = int(index);
    }
    items[{q, index}] = it;
    outstanding[q]++;
    env.doorbell(q);
  };

  // Check one record against what its descriptor was
  auto take = [&](const SeenRecord& s) {
    const gbm::Record& r = s.rec;
    auto found = items.find({int(r.queue), r.desc_index});
    if (found == items.end()) return;
    Item& it = found->second;
    it.done = true;
    it.rec = r;
    outstanding[r.queue]--;
    std::string head = "q" + std::to_string(r.queue) + " index " + std::to_string(r.desc_index);
    if (it.kind == 1) {
      expect_eq(env, r.status, gbm::ST_OK, head + ": status of a legal load into slot " +
                                               std::to_string(it.slot));
      if (r.status != gbm::ST_OK) return;
      if (gen_variant.count({it.slot, int(r.generation)}))
        env.fail(head + ": generation " + std::to_string(r.generation) + " of slot " +
                 std::to_string(it.slot) + " committed twice");
      gen_variant[{it.slot, int(r.generation)}] = it.variant;
      load_gens[it.slot].push_back(r.generation);
      newest_gen[it.slot] = std::max(newest_gen[it.slot], r.generation);
      return;
    }
    if (it.kind == 2) {
      const Bad& b = bad[it.bad];
      if (r.status != b.want.status || r.detail != b.want.detail)
        env.fail(head + ": illegal image '" + b.name + "' into slot " + std::to_string(it.slot) +
                 ": expected status " + std::to_string(b.want.status) + " detail " +
                 std::to_string(b.want.detail) + ", seen status " + std::to_string(r.status) +
                 " detail " + std::to_string(r.detail));
      if (!gen_variant.count({it.slot, int(r.generation)}))
        env.fail(head + ": illegal load reports generation " + std::to_string(r.generation) +
                 " of slot " + std::to_string(it.slot) + ", which no load has committed");
      return;
    }

    // A job: its generation's image, then the model under that image alone
    head += " tag " + std::to_string(r.host_tag);
    expect_eq(env, r.status, gbm::ST_OK, head + ": job status");
    if (r.generation < it.min_gen)
      env.fail(head + ": generation " + std::to_string(r.generation) + " used after generation " +
               std::to_string(it.min_gen) + " of slot " + std::to_string(it.slot) +
               " was committed and its record seen");
    if (it.after_load >= 0) {
      const Item& load_item = items[{int(r.queue), uint32_t(it.after_load)}];
      if (load_item.done && r.generation < load_item.rec.generation)
        env.fail(head + ": generation " + std::to_string(r.generation) +
                 " used after a load on its own queue set generation " +
                 std::to_string(load_item.rec.generation));
    }
    uint32_t& last = queue_slot_gen[{int(r.queue), it.slot}];
    if (r.generation < last)
      env.fail(head + ": generation " + std::to_string(r.generation) + " after an older job of " +
               "its queue used " + std::to_string(last));
    last = std::max(last, r.generation);
    if (r.generation > it.min_gen) races++;
    auto gv = gen_variant.find({it.slot, int(r.generation)});
    if (gv == gen_variant.end()) {
      env.fail(head + ": generation " + std::to_string(r.generation) + " of slot " +
               std::to_string(it.slot) + " has no committed load");
      return;
    }
    gbm::Record lr = checker.param_load(env.model_mem, 0, it.slot, addr[gv->second]);
    if (lr.status != gbm::ST_OK) {
      env.fail(head + ": model rejected variant " + std::to_string(gv->second));
      return;
    }
    uint8_t raw[64];
    it.desc.encode(raw);
    gbm::Record want = checker.run_job(env.model_mem, raw, r.queue, r.desc_index);
    expect_eq(env, want.status, gbm::ST_OK, head + ": model status");
    uint64_t out_limbs = it.desc.rescale ? it.desc.level : it.desc.level + 1u;
    std::string why;
    if (!env.compare_range(it.desc.dest, 2 * out_limbs * lb, &why))
      env.fail(head + " (slot " + std::to_string(it.slot) + " generation " +
               std::to_string(r.generation) + ", variant " + std::to_string(gv->second) +
               ", level " + std::to_string(it.desc.level) + ") output mismatch at " + why);
    checked_jobs++;
  };
  auto drain = [&]() {
    while (next_record < env.records.size()) take(env.records[next_record++]);
  };

  // First image of every slot
  std::vector<int> current(slots);
  for (int s = 0; s < slots; s++) {
    Item it;
    it.kind = 1;
    it.slot = s;
    it.variant = current[s] = s % variants;
    it.desc = env.load_desc(s, addr[it.variant], 0x3000 + uint32_t(s));
    submit(s, it);
  }
  while (std::accumulate(outstanding, outstanding + GB_NUM_QUEUES, 0)) {
    env.step();
    drain();
  }
  progress("slots loaded at cycle %llu, %llu jobs to run", env.cycle, jobs);

  // Jobs on every queue, with a load or an illegal image now and then
  uint64_t start = env.cycle;
  Counters c_start = read_counters(env);
  uint32_t tag = 0x4000;
  const std::vector<std::pair<int, int>> kinds = {{0, 3}, {3, 1}, {1, 1}};  // (key set, level)
  while (submitted_jobs < jobs) {
    drain();
    int q = int(rng() % GB_NUM_QUEUES);
    if (outstanding[q] >= 2) {
      env.step();
      continue;
    }
    Item it;
    it.slot = int(rng() % slots);
    if (rng() % 8 == 0) {
      if (rng() % 4 == 0) {
        it.kind = 2;
        it.bad = int(bad_loads++ % bad.size());
        it.desc = env.load_desc(it.slot, bad[it.bad].addr, tag++);
      } else {
        it.kind = 1;
        int v = int(rng() % (variants - 1));
        it.variant = current[it.slot] = v >= current[it.slot] ? v + 1 : v;
        it.desc = env.load_desc(it.slot, addr[it.variant], tag++);
        loads++;
      }
    } else {
      const auto& k = kinds[rng() % kinds.size()];
      std::vector<const Input*> fit;
      for (const Input& in : inputs)
        if (in.l == k.second) fit.push_back(&in);
      const Input& in = *fit[rng() % fit.size()];
      gbm::Desc& d = it.desc;
      d.opcode = gbm::OP_KS;
      d.slot = uint8_t(it.slot);
      d.keyset = uint8_t(k.first);
      d.level = uint8_t(in.l);
      d.rescale = rng() & 1;
      d.add_c1 = rng() & 1;
      d.input = in.input;
      d.c0 = in.c0;
      d.c1 = in.c1;
      uint64_t bytes = 2 * uint64_t(in.l + 1) * lb;
      d.dest = env.alloc(bytes);
      env.host_write(d.dest, std::vector<uint8_t>(bytes, 0x5A));
      d.host_tag = tag++;
      submitted_jobs++;
      if (submitted_jobs % 20 == 0)
        progress("%llu jobs submitted, %llu checked, cycle %llu", submitted_jobs, checked_jobs,
                 env.cycle);
    }
    submit(q, it);
    env.step(rng() % 200);
  }
  while (std::accumulate(outstanding, outstanding + GB_NUM_QUEUES, 0)) {
    env.step();
    drain();
  }
  Counters c_end = read_counters(env);

  // No lost commit: generations 1..n per slot, and P_GEN agrees
  for (int s = 0; s < slots; s++) {
    std::vector<uint32_t> g = load_gens[s];
    std::sort(g.begin(), g.end());
    for (size_t i = 0; i < g.size(); i++)
      if (g[i] != i + 1) {
        env.fail("slot " + std::to_string(s) + ": committed generations do not count 1 to " +
                 std::to_string(g.size()));
        break;
      }
    expect_eq(env, env.csr_read(GB_REG_P(s, GB_P_GEN)), g.size(),
              "P_GEN of slot " + std::to_string(s));
  }
  for (auto& kv : items)
    if (!kv.second.done)
      env.fail("no record for q" + std::to_string(kv.first.first) + " index " +
               std::to_string(kv.first.second));
  std::printf("  %llu jobs checked bit-exact, %llu legal loads, %llu illegal loads, %llu jobs saw "
              "a newer generation than the one committed when they were queued\n",
              (unsigned long long)checked_jobs, (unsigned long long)loads,
              (unsigned long long)bad_loads, (unsigned long long)races);
  std::printf("  traffic phase: %llu cycles, %.0f cycles per job, NTT busy %.1f %%, idle %.1f %%\n",
              (unsigned long long)(env.cycle - start), double(env.cycle - start) / double(jobs),
              100.0 * double(c_end.ntt_busy - c_start.ntt_busy) / double(c_end.cycle - c_start.cycle),
              100.0 * double(c_end.idle - c_start.idle) / double(c_end.cycle - c_start.cycle));
  std::fflush(stdout);
}

// Use case 3: idle datapath cycles that a slot change adds between back-to-back jobs
void test_uc3_slot_change(Env& env) {
  std::mt19937_64 rng(env.seed + 16);
  MemoryTiming timing(env);
  timing.repeatable(300);
  env.set_deadline(3000000);
  standard_setup(env, 6, 4);

  struct Case {
    const char* name;
    int nq, np;
    std::vector<KeyDef> keys;
    int l;
  };
  const std::vector<Case> cases = {{"l = 3, K = 2, dnum = 2", 4, 2, {{2, 3}}, 3},
                                   {"l = 15, K = 8, dnum = 3", 16, 8, {{3, 15}}, 15}};
  int first_slot = 0;
  for (const Case& c : cases) {
    // One image in two slots, so both jobs of a pair compute the same thing
    gbm::Image img = uc3_image(env, 10 + first_slot, c.keys, c.nq, c.np);
    load(env, 0, first_slot, img, 0x5000 + uint32_t(first_slot));
    load(env, 0, first_slot + 1, img, 0x5001 + uint32_t(first_slot));
    gbm::Desc a = ks_desc(env, img, first_slot, 0, c.l, true, true, 0x5100, rng);
    gbm::Desc b = ks_desc(env, img, first_slot, 0, c.l, true, true, 0x5101, rng);

    // Warm up, then same-slot and changed-slot pairs in turn
    uint64_t idle[2][2] = {}, cycles[2][2] = {};
    for (int round = -1; round < 2; round++) {
      for (int change = 0; change < 2; change++) {
        if (round < 0 && change) continue;
        gbm::Desc x = a, y = b;
        y.slot = uint8_t(first_slot + change);
        x.dest = make_dest(env, img, c.l);
        y.dest = make_dest(env, img, c.l);
        size_t n = env.records.size();
        env.enqueue(0, x);
        env.enqueue(0, y);
        env.step(50);
        Counters before = read_counters(env);
        env.doorbell(0);
        env.wait_records(n + 2);
        Counters after = read_counters(env);
        if (round < 0) continue;
        idle[change][round] = after.idle - before.idle;
        cycles[change][round] = after.cycle - before.cycle;
        progress(change ? "slots differ: %llu idle cycles in %llu" :
                          "same slot:    %llu idle cycles in %llu",
                 idle[change][round], cycles[change][round]);
      }
    }
    int64_t cost = int64_t(std::max(idle[1][0], idle[1][1])) -
                   int64_t(std::min(idle[0][0], idle[0][1]));
    std::printf("  %s: a slot change adds %lld idle datapath cycles (limit %llu); the pair with "
                "differing slots has %llu idle cycles from doorbell to its second record\n",
                c.name, (long long)cost, (unsigned long long)kSlotChangeIdle,
                (unsigned long long)std::max(idle[1][0], idle[1][1]));
    std::fflush(stdout);
    if (cost > int64_t(kSlotChangeIdle))
      env.fail(std::string(c.name) + ": slot change adds " + std::to_string(cost) +
               " idle datapath cycles, limit " + std::to_string(kSlotChangeIdle));
    first_slot += 2;
  }
}

const std::vector<TestDef>& all_tests() {
  static const std::vector<TestDef> tests = {
      {"top_reset_csr", test_reset_csr, false},
      {"top_param_load", test_param_load, false},
      {"top_param_illegal", test_param_illegal, false},
      {"top_launch_checks", test_launch_checks, false},
      {"top_ring_full_drain", test_ring_full_drain, false},
      {"top_ks", test_ks, false},
      {"top_fence", test_fence, false},
      {"top_mem_error", test_mem_error, false},
      {"top_abort", test_abort, false},
      {"top_two_loads", test_two_loads, false},
      {"top_reset_traffic", test_reset_traffic, false},
      {"top_uc1_sweep", test_uc1_sweep, true},
      {"top_uc3_reconfig", test_uc3_reconfig, true},
      {"top_uc3_slot_change", test_uc3_slot_change, true},
#if GB_TB_SPAD_ROWS >= 4864
      // Use case 2 does not fit the smaller scratchpad builds, so only the full one lists it
      {"top_uc2_perf", test_uc2_perf, true},
#endif
  };
  static const std::vector<TestDef> all = [] {
    std::vector<TestDef> v = tests;
    v.insert(v.end(), rot_tests().begin(), rot_tests().end());
    v.insert(v.end(), uc_tests().begin(), uc_tests().end());
    v.insert(v.end(), cov_tests().begin(), cov_tests().end());
    v.insert(v.end(), review_tests().begin(), review_tests().end());
    v.insert(v.end(), probe_tests().begin(), probe_tests().end());
    return v;
  }();
  return all;
}

}  // namespace gbtb
