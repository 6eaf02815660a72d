// Directed tests of the test plan's cover points
#include <algorithm>
#include <cstdio>
#include <random>
#include <string>

#include "top_util.h"

namespace gbtb {

namespace {

constexpr uint8_t kRotFill = 0x5A;

// Image of the read-error tests: N = 2^12, l = 23, dnum = 3 (alpha = 8), K = 8
constexpr int kErrLevel = 23;
constexpr int kErrDigits = 3;
constexpr int kErrSpecials = 8;

uint64_t limb_bytes_of(const gbm::Image& img) { return gbm::limb_bytes(img.logn); }

// Key b limb (digit, m) of key set s
uint64_t key_limb(const gbm::Image& img, int s, int digit, int m) {
  return img.keyset[s].b_base + (uint64_t(digit) * img.basis() + uint64_t(m)) * limb_bytes_of(img);
}

const char* resp_name(uint32_t resp) { return resp == GB_RESP_SLVERR ? "SLVERR" : "DECERR"; }

void clear_port_watches(Env& env) {
  for (auto* s : {&env.ct, &env.key0, &env.key1}) {
    s->read_watches.clear();
    s->request_watches.clear();
  }
}

// One read error: the key ports (either may read a limb) or the ciphertext port
struct ReadError {
  const char* what;
  bool key;
  uint64_t lo, hi;
  uint32_t resp;
};

// Run one job with a read error in [lo, hi), then check its record and the teardown
void run_read_error(Env& env, int q, const gbm::Desc& d, const ReadError& c) {
  std::vector<AxiSlave*> ports;
  if (c.key) {
    ports = {&env.key0, &env.key1};
    env.emap.add_read(gbm::PORT_KEY0, c.lo, c.hi - c.lo, uint8_t(c.resp));
  } else {
    ports = {&env.ct};
    env.emap.add_read(gbm::PORT_CT, c.lo, c.hi - c.lo, uint8_t(c.resp));
  }
  uint64_t errors = 0;
  for (AxiSlave* p : ports) {
    p->add_error({c.lo, c.hi, c.resp, true, false, -1});
    errors += p->error_bursts;
  }

  // Submit and wait for the record
  size_t n = env.records.size();
  uint64_t start = env.cycle;
  env.submit(q, d);
  env.wait_records(n + 1);
  const gbm::Record r = env.records.back().rec;
  uint64_t seen = 0;
  for (AxiSlave* p : ports) seen += p->error_bursts;
  std::printf("    %s, %s: record %s after %llu cycles, %llu error bursts\n", c.what,
              resp_name(c.resp), r.str().c_str(), (unsigned long long)(env.cycle - start),
              (unsigned long long)(seen - errors));
  std::fflush(stdout);

  // Check the record and the released reference
  std::string what = std::string(c.what) + " " + resp_name(c.resp);
  expect(env, seen > errors, what + ": no error burst was returned");
  expect_eq(env, r.status, gbm::ST_MEM_ERROR, what + ": status");
  expect_eq(env, r.detail & 3u, c.resp, what + ": response in DETAIL");
  uint32_t port = (r.detail >> 2) & 3u;
  if (c.key)
    expect(env, port == GB_PORT_KEY0 || port == GB_PORT_KEY1, what + ": port in DETAIL is not a key port");
  else
    expect_eq(env, port, GB_PORT_CT, what + ": port in DETAIL");
  expect_eq(env, slot_refs(env, d.slot), 0, what + ": slot references after the error");

  // Clear the error
  for (AxiSlave* p : ports) p->clear_errors();
  env.emap.clear();
}

// Read errors on the image of the read-error tests, one job each, then an exact job
enum class ErrorPhase { kModUp, kKmac, kModDown };

void run_phase_errors(Env& env, ErrorPhase phase, uint64_t seed) {
  env.set_deadline(4000000);
  std::mt19937_64 rng(env.seed + seed);
  standard_setup(env);
  progress("building the key set (N = 2^12, l+1 = 24, K = 8, dnum = 3)");
  gbm::Image img =
      make_image(env, 12, kErrLevel + 1, kErrSpecials, {{kErrDigits, kErrLevel}}, seed);
  load(env, 0, 0, img, 0x9000);
  expect_eq(env, env.records.back().rec.status, gbm::ST_OK, "status of the image load");
  const uint64_t lb = limb_bytes_of(img);
  const int alpha = (kErrLevel + kErrDigits) / kErrDigits;
  const int last = kErrDigits - 1;

  // Key order of digit j: its own limbs, then its targets, with the special limbs of the
  // last digit ahead of its Q targets. Key b limbs alternate over the key ports in this
  // order, so two neighbours in it reach both ports.
  struct KeyCase {
    int digit, m;
    uint32_t resp;
  };
  std::vector<KeyCase> keys;
  std::vector<ReadError> cts;
  uint32_t tag = 0x9010 + uint32_t(phase) * 0x40;
  if (phase == ErrorPhase::kModUp) {
    // The first key limbs arrive long before the first key a limb is expanded
    keys = {{0, 0, GB_RESP_SLVERR},
            {0, 1, GB_RESP_SLVERR},
            {0, 0, GB_RESP_DECERR},
            {0, 1, GB_RESP_DECERR}};
  } else if (phase == ErrorPhase::kKmac) {
    // The own limbs of digit 1, well inside the key inner product of digit 0
    keys = {{1, alpha, GB_RESP_SLVERR},
            {1, alpha + 1, GB_RESP_SLVERR},
            {1, alpha, GB_RESP_DECERR},
            {1, alpha + 1, GB_RESP_DECERR}};
  } else {
    // The last Q targets of the last digit, fetched after its own limbs let the PRE run
    keys = {{last, last * alpha - 1, GB_RESP_SLVERR},
            {last, last * alpha - 2, GB_RESP_SLVERR},
            {last, last * alpha - 1, GB_RESP_DECERR},
            {last, last * alpha - 2, GB_RESP_DECERR}};
  }

  // Key b errors
  for (const KeyCase& k : keys) {
    gbm::Desc d = ks_desc(env, img, 0, 0, kErrLevel, true, true, tag++, rng);
    uint64_t a = key_limb(img, 0, k.digit, k.m);
    char what[64];
    std::snprintf(what, sizeof what, "key b limb (%d, %d)", k.digit, k.m);
    run_read_error(env, int(tag % 4), d, {what, true, a, a + lb, k.resp});
  }

  // Ciphertext errors: every c0 limb while the key inner product runs, or the last c1
  // limbs, which the c ring takes only as the ModDown frees it
  for (uint32_t resp : {GB_RESP_SLVERR, GB_RESP_DECERR}) {
    if (phase == ErrorPhase::kModUp) break;
    gbm::Desc d = ks_desc(env, img, 0, 0, kErrLevel, true, true, tag++, rng);
    if (phase == ErrorPhase::kKmac) {
      run_read_error(env, int(tag % 4), d, {"every c0 limb", false, d.c0, d.c0 + 24 * lb, resp});
    } else {
      uint64_t lo = d.c1 + uint64_t(kErrLevel - 3) * lb;
      run_read_error(env, int(tag % 4), d, {"c1 limbs 20 to 22", false, lo, lo + 3 * lb, resp});
    }
  }

  // The next job is exact
  size_t n = env.records.size();
  env.submit(0, ks_desc(env, img, 0, 0, kErrLevel, true, true, tag++, rng));
  env.wait_records(n + 1);
  expect_eq(env, env.records.back().rec.status, gbm::ST_OK, "status of the job after the errors");
  progress("job after the errors finished at cycle %llu", env.cycle);
}

void test_cov_errors_modup(Env& env) { run_phase_errors(env, ErrorPhase::kModUp, 61); }
void test_cov_errors_kmac(Env& env) { run_phase_errors(env, ErrorPhase::kKmac, 62); }
void test_cov_errors_moddown(Env& env) { run_phase_errors(env, ErrorPhase::kModDown, 63); }

// KS jobs with K = 6, 7, 8 and 11, one slot each, run side by side on four queues
void test_cov_special_counts(Env& env) {
  std::mt19937_64 rng = start_test(env, 2 * kQuickBudget, 64);
  struct Shape {
    int k, nq, dnum, level;
    bool rescale;
  };
  const std::vector<Shape> shapes = {
      {6, 6, 1, 5, true}, {7, 8, 2, 7, false}, {8, 9, 3, 8, true}, {11, 11, 1, 10, true}};
  std::vector<gbm::Image> images;
  for (size_t s = 0; s < shapes.size(); s++) {
    const Shape& sh = shapes[s];
    progress("loading slot %llu: K = %llu, l+1 = %llu", s, sh.k, sh.nq);
    images.push_back(make_image(env, 12, sh.nq, sh.k, {{sh.dnum, sh.level}}, 640 + s));
    load(env, 0, int(s), images.back(), uint32_t(0x9100 + s));
    expect_eq(env, env.records.back().rec.status, gbm::ST_OK, "status of the image load");
  }

  // One job per slot and queue
  size_t n = env.records.size();
  for (size_t s = 0; s < shapes.size(); s++) {
    const Shape& sh = shapes[s];
    env.submit(int(s), ks_desc(env, images[s], int(s), 0, sh.level, sh.rescale, true,
                               uint32_t(0x9110 + s), rng));
  }
  env.wait_records(n + shapes.size());
  for (size_t i = n; i < env.records.size(); i++) {
    const gbm::Record& r = env.records[i].rec;
    expect_eq(env, r.status, gbm::ST_OK, "status of the job on slot " + std::to_string(r.slot));
    progress("slot %llu: K = %llu, %llu cycles launch to record", r.slot, shapes[r.slot].k,
             env.records[i].end - env.records[i].start);
  }
}

// PARAM_READ on a slot that holds an image and on an empty one, the second while a job
// of the first slot writes back and posts its record
void test_cov_param_read(Env& env) {
  std::mt19937_64 rng = start_test(env, 2 * kQuickBudget, 65);
  gbm::Image a = make_image(env, 12, 4, 2, {{2, 3}}, 651);
  gbm::Image b = make_image(env, 12, 4, 2, {{2, 3}}, 652, false);
  load(env, 0, 1, a, 0x9200);
  expect_eq(env, env.records.back().rec.status, gbm::ST_OK, "status of the first load");

  // DECERR on the trailer beat of the image
  uint64_t image = env.place_image(b.encode());
  uint64_t trailer = image + 519 * 64;
  env.ct.add_error({trailer, trailer + 64, GB_RESP_DECERR, true, false, -1});
  env.emap.add_read(gbm::PORT_CT, trailer, 64, gbm::RESP_DECERR);
  size_t n = env.records.size();
  env.submit(2, env.load_desc(1, image, 0x9201));
  env.wait_records(n + 1);
  const gbm::Record r1 = env.records.back().rec;
  progress("load with DECERR on its trailer: status %#llx, detail %#llx, generation %llu", r1.status,
           r1.detail, r1.generation);
  expect_eq(env, r1.status, gbm::ST_PARAM_READ, "status of the load with a trailer DECERR");
  expect_eq(env, r1.detail, GB_PORT_CT << 2 | GB_RESP_DECERR, "detail of the trailer DECERR");
  expect_eq(env, r1.generation, 1, "generation of the failed load");
  expect_eq(env, env.csr_read(GB_REG_P(1, GB_P_GEN)), 1, "P_GEN after the failed load");
  env.ct.clear_errors();
  env.emap.clear();

  // SLVERR inside the prime table, launched as a job on slot 1 starts its write-back
  uint64_t bad = image + 100 * 64;
  env.ct.add_error({bad, bad + 64, GB_RESP_SLVERR, true, false, -1});
  env.emap.add_read(gbm::PORT_CT, bad, 64, gbm::RESP_SLVERR);
  n = env.records.size();
  gbm::Desc job = ks_desc(env, a, 1, 0, 3, true, true, 0x9202, rng);
  uint64_t out = 2 * 3 * limb_bytes_of(a);
  size_t watch = env.ct.add_watch(job.dest, job.dest + out);
  env.submit(0, job);
  expect(env, step_until(env, [&] { return env.ct.watch(watch).beats > 0; }, kQuickBudget),
         "the job wrote no output");
  env.submit(1, env.load_desc(2, image, 0x9203));
  env.wait_records(n + 2);
  for (size_t i = n; i < env.records.size(); i++) {
    const gbm::Record& r = env.records[i].rec;
    if (r.opcode != gbm::OP_PARAM_LOAD) continue;
    progress("load with SLVERR beside the job: status %#llx, detail %#llx, generation %llu",
             r.status, r.detail, r.generation);
    expect_eq(env, r.status, gbm::ST_PARAM_READ, "status of the load with an SLVERR");
    expect_eq(env, r.detail, GB_PORT_CT << 2 | GB_RESP_SLVERR, "detail of the SLVERR");
    expect_eq(env, r.generation, 0, "generation of the failed load into an empty slot");
  }
  expect_eq(env, env.csr_read(GB_REG_P(2, GB_P_STATE)) & GB_PSTATE_VALID, 0,
            "P_STATE.VALID of the empty slot after the failed load");
  env.ct.clear_errors();
  env.emap.clear();

  // Slot 1 still serves generation 1, and slot 2 stays empty
  n = env.records.size();
  env.submit(2, ks_desc(env, a, 1, 0, 3, false, true, 0x9204, rng));
  env.submit(3, ks_desc(env, a, 2, 0, 3, false, true, 0x9205, rng));
  env.wait_records(n + 2);
  for (size_t i = n; i < env.records.size(); i++) {
    const gbm::Record& r = env.records[i].rec;
    if (r.slot == 1) {
      expect_eq(env, r.status, gbm::ST_OK, "job on slot 1 after the failed loads");
      expect_eq(env, r.generation, 1, "generation of the job on slot 1");
    } else {
      expect_eq(env, r.status, gbm::ST_BAD_SLOT, "job on the empty slot 2");
    }
  }
}

// Aborts written at swept delays after the descriptor is fetched, so that some land while
// the job is still in its launch steps
void test_cov_abort_launch(Env& env) {
  std::mt19937_64 rng = start_test(env, 4000000, 66);
  MemoryTiming timing(env);
  timing.repeatable(24);
  gbm::Image img = make_image(env, 12, 12, 4, {{3, 11}}, 661);
  load(env, 0, 0, img, 0x9300);
  const uint64_t lb = limb_bytes_of(img);
  const int level = 11;
  const auto& key = img.keyset[0];
  const uint64_t key_hi = key.b_base + uint64_t(img.basis()) * lb;

  int before_launch = 0, in_launch = 0, later = 0;
  uint32_t tag = 0x9310;
  for (uint64_t delay = 0; delay < 96; delay += 3) {
    gbm::Desc d = ks_desc(env, img, 0, 0, level, true, true, tag++, rng);
    uint32_t index = env.enqueue(0, d);
    Expected ok = env.expected(0, index);
    Expected& e = env.expected(0, index);
    e.rec.status = gbm::ST_ABORTED;
    e.out_ranges.clear();

    // Watch the descriptor fetch and every read the job could request
    uint64_t da = env.desc_addr(0, index);
    size_t fetch = env.ct.add_read_watch(da, da + 64);
    std::vector<std::pair<AxiSlave*, size_t>> reads;
    for (uint64_t base : {d.input, d.c0, d.c1})
      reads.push_back({&env.ct, env.ct.add_request_watch(base, base + uint64_t(level + 1) * lb)});
    for (AxiSlave* k : {&env.key0, &env.key1}) reads.push_back({k, k->add_request_watch(key.b_base, key_hi)});

    // Abort a fixed delay after the descriptor beat
    size_t n = env.records.size();
    env.doorbell(0);
    expect(env, step_until(env, [&] { return env.ct.read_watches[fetch].beats > 0; }, 100000),
           "descriptor was not fetched");
    env.step(delay);
    env.queue_ctrl(0, GB_QCTRL_ABORT);
    expect(env, step_until(env, [&] { return queue_state(env, 0) == GB_QST_PAUSED; }, 200000, 8),
           "queue did not pause after the abort");
    env.step(64);

    uint64_t requested = 0;
    for (auto& w : reads) requested += w.first->request_watches[w.second].beats;
    if (env.records.size() == n) {
      // Dropped before its launch: RUN fetches it again and it runs to its end
      before_launch++;
      env.expected(0, index) = ok;
      env.queue_ctrl(0, GB_QCTRL_RUN);
      env.wait_records(n + 1);
      expect_eq(env, env.records.back().rec.status, gbm::ST_OK, "status of the refetched job");
    } else {
      expect_eq(env, env.records.back().rec.status, gbm::ST_ABORTED, "status of the aborted job");
      expect_eq(env, env.records.back().rec.desc_index, index, "index of the aborted job");
      if (requested == 0)
        in_launch++;
      else
        later++;
      env.queue_ctrl(0, GB_QCTRL_RUN);
    }
    std::printf("    delay %3llu: %s, %llu read bursts requested\n", (unsigned long long)delay,
                env.records.back().rec.status == gbm::ST_ABORTED ? "ABORTED" : "dropped, then OK",
                (unsigned long long)requested);
    std::fflush(stdout);
    expect_eq(env, slot_refs(env, 0), 0, "slot references after the abort");
    clear_port_watches(env);
  }
  progress("%llu dropped before launch, %llu aborted before their first read, %llu aborted later",
           before_launch, in_launch, later);
  expect(env, in_launch > 0, "no abort landed between launch and the job's first read");

  // The queue runs an exact job after the sweep
  size_t n = env.records.size();
  env.submit(0, ks_desc(env, img, 0, 0, level, false, true, tag++, rng));
  env.wait_records(n + 1);
  expect_eq(env, env.records.back().rec.status, gbm::ST_OK, "status of the job after the sweep");
}

// Aborts in the key inner product. Each abort is written once a key port has delivered the
// first beat of an own key b limb of digit 1 or 2, which the command order puts inside the
// inner product of the digit before it, while the ModDown waits for the last digit
void test_cov_abort_kmac(Env& env) {
  std::mt19937_64 rng = start_test(env, 4000000, 68);
  gbm::Image img =
      make_image(env, 12, kErrLevel + 1, kErrSpecials, {{kErrDigits, kErrLevel}}, 681);
  load(env, 0, 0, img, 0x9600);
  const uint64_t lb = limb_bytes_of(img);
  const int alpha = (kErrLevel + kErrDigits) / kErrDigits;

  uint32_t tag = 0x9610;
  for (int digit = 1; digit < kErrDigits; digit++) {
    gbm::Desc d = ks_desc(env, img, 0, 0, kErrLevel, true, true, tag++, rng);
    uint32_t index = env.enqueue(0, d);
    Expected& e = env.expected(0, index);
    e.rec.status = gbm::ST_ABORTED;
    e.out_ranges.clear();

    // Abort at the first beat of the digit's first own limb on either key port
    uint64_t lo = key_limb(img, 0, digit, digit * alpha);
    size_t n = env.records.size();
    env.doorbell(0);
    expect(env, wait_key_beats(env, lo, lo + lb, 1, 1000000),
           "own key b limb of the digit was not read");
    env.queue_ctrl(0, GB_QCTRL_ABORT);
    uint64_t abort_cycle = env.cycle;
    expect(env, step_until(env, [&] { return queue_state(env, 0) == GB_QST_PAUSED; }, 200000, 8),
           "queue did not pause after the abort");
    env.wait_records(n + 1);
    std::printf("    abort at the own limbs of digit %d, cycle %llu: record %s\n", digit,
                (unsigned long long)abort_cycle, env.records.back().rec.str().c_str());
    std::fflush(stdout);
    expect_eq(env, env.records.back().rec.status, gbm::ST_ABORTED, "status of the aborted job");
    expect_eq(env, slot_refs(env, 0), 0, "slot references after the abort");
    clear_port_watches(env);
    env.queue_ctrl(0, GB_QCTRL_RUN);
  }

  // The queue runs an exact job after the aborts
  size_t n = env.records.size();
  env.submit(0, ks_desc(env, img, 0, 0, kErrLevel, true, true, tag++, rng));
  env.wait_records(n + 1);
  expect_eq(env, env.records.back().rec.status, gbm::ST_OK, "status of the job after the aborts");
}

// Rotation image: seven key sets with Galois elements 5^(r+1) mod 2N, each with the
// target sigma_k(s)
gbm::Image rot_image(Env& env, int sets, uint64_t seed) {
  std::vector<KeyDef> keys(size_t(sets), KeyDef{2, 3});
  gbm::Image img = make_image(env, 12, 4, 2, keys, seed, false);
  gbm::Rng rng(seed * 31 + 7);
  gbm::IntPoly s = rng.ternary(img.n(), gbm::kSecretWeight);
  const uint64_t two_n = uint64_t(2) << img.logn;
  uint64_t k = 1;
  for (int r = 0; r < sets; r++) {
    k = k * 5 % two_n;
    img.keyset[r].galois = uint32_t(k);
    gbm::store_keyset(env.model_mem, img, r, s, gbm::automorphism_coeff(s, uint32_t(k)), rng);
    env.sync_to_design(img.keyset[r].b_base, 2 * uint64_t(img.basis()) * limb_bytes_of(img));
  }
  return img;
}

gbm::Desc rot_desc(Env& env, const gbm::Image& img, int rots, int level, bool rescale,
                   uint32_t tag, std::mt19937_64& rng) {
  gbm::Desc d;
  d.opcode = gbm::OP_ROT;
  d.rots = uint8_t(rots);
  d.level = uint8_t(level);
  d.rescale = rescale;
  d.input = make_poly(env, img, level + 1, rng);
  d.c0 = make_poly(env, img, level + 1, rng);
  d.stride = (2 * uint64_t(level + 1) * limb_bytes_of(img) + 0xFFF) & ~0xFFFull;
  d.dest = env.alloc(d.stride * uint64_t(rots));
  env.host_write(d.dest, std::vector<uint8_t>(d.stride * uint64_t(rots), kRotFill));
  d.host_tag = tag;
  return d;
}

// ROT jobs with R = 6 (fused) and R = 7 (plain), every output bit-exact
void test_cov_rot_six_seven(Env& env) {
  std::mt19937_64 rng = start_test(env, 3 * kQuickBudget, 67);
  progress("building seven rotation key sets (N = 2^12, l = 3, K = 2, dnum = 2)");
  gbm::Image img = rot_image(env, 7, 671);
  load(env, 0, 0, img, 0x9400);
  expect_eq(env, env.records.back().rec.status, gbm::ST_OK, "status of the image load");
  for (int rots : {6, 7}) {
    size_t n = env.records.size();
    env.submit(0, rot_desc(env, img, rots, 3, rots == 6, uint32_t(0x9400 + rots), rng));
    env.wait_records(n + 1);
    const SeenRecord& s = env.records.back();
    progress("R = %llu: ROTS_DONE %llu, %llu cycles launch to record", rots, s.rec.rots_done,
             s.end - s.start);
    expect_eq(env, s.rec.status, gbm::ST_OK, "status of the rotation job");
    expect_eq(env, s.rec.rots_done, uint64_t(rots), "ROTS_DONE of the rotation job");
  }
}

// Both contexts busy with fast memory, so that the datapath units and the key traffic
// press on the scratchpad together
void test_cov_spad_contention(Env& env) {
  std::mt19937_64 rng = start_test(env, 3 * kQuickBudget, 68);
  MemoryTiming timing(env);
  timing.repeatable(2);
  gbm::Image img = make_image(env, 12, 12, 4, {{3, 11}}, 681);
  load(env, 0, 0, img, 0x9500);
  size_t n = env.records.size();
  for (int q = 0; q < 4; q++)
    env.submit(q, ks_desc(env, img, 0, 0, 11, q % 2 == 0, true, uint32_t(0x9510 + q), rng));
  env.wait_records(n + 4);
  for (size_t i = n; i < env.records.size(); i++) {
    expect_eq(env, env.records[i].rec.status, gbm::ST_OK, "status of a job under contention");
    progress("job of queue %llu: %llu cycles launch to record", env.records[i].rec.queue,
             env.records[i].end - env.records[i].start);
  }
}

// Context 0's job is aborted in its first ModUp digit, and context 1's job starts a swept delay
// after the abort, so that context 0 ends and frees its constant bank at points around the SETUP
// of context 1's second digit. With fixed memory latency the SETUP waits for gb_bconv as context
// 0 frees its bank at delays of about 1,160 to 1,210 cycles, and the sweep runs from 1,110 to
// 1,250.
void test_cov_bank_release(Env& env) {
  std::mt19937_64 rng = start_test(env, 4000000, 69);
  MemoryTiming timing(env);
  timing.repeatable(24);
  gbm::Image img = make_image(env, 12, 8, 2, {{4, 7}}, 691);
  load(env, 0, 0, img, 0x9700);

  uint32_t tag = 0x9710;
  for (uint64_t delay = 1110; delay <= 1250; delay += 10) {
    uint32_t victim = env.enqueue(0, ks_desc(env, img, 0, 0, 7, true, true, tag++, rng));
    expect_aborted(env, 0, victim);
    uint32_t other = env.enqueue(1, ks_desc(env, img, 0, 0, 7, false, true, tag++, rng));
    expect_aborted(env, 1, other);

    // Abort queue 0's job in its ModUp, then start queue 1's job in the other context
    const size_t n = env.records.size();
    auto key_beats = [&] { return env.key0.read_beats + env.key1.read_beats; };
    const uint64_t beats = key_beats();
    env.doorbell(0);
    expect(env, step_until(env, [&] { return key_beats() >= beats + 100; }, 400000),
           "no key traffic before the abort");
    env.queue_ctrl(0, GB_QCTRL_ABORT);
    const uint64_t abort_cycle = env.cycle;
    while (env.cycle - abort_cycle < delay) env.step();
    env.doorbell(1);
    env.wait_records(n + 1);
    const uint64_t freed = env.cycle - abort_cycle;
    env.queue_ctrl(1, GB_QCTRL_ABORT);
    env.wait_records(n + 2);

    const SeenRecord& a = env.records[n];
    const SeenRecord& b = env.records[n + 1];
    std::printf("    delay %4llu: ABORTED record %llu cycles after the abort, queue %u status %u\n",
                (unsigned long long)delay, (unsigned long long)freed, unsigned(b.rec.queue),
                unsigned(b.rec.status));
    std::fflush(stdout);
    expect_eq(env, a.rec.desc_index, victim, "index of the first record");
    expect_eq(env, a.rec.status, gbm::ST_ABORTED, "status of the aborted job");
    expect_eq(env, b.rec.desc_index, other, "index of the second record");
    expect_eq(env, b.rec.status, gbm::ST_ABORTED, "status of the job beside the abort");
    for (int q = 0; q < 2; q++) {
      expect(env, step_until(env, [&] { return queue_state(env, q) == GB_QST_PAUSED; }, 20000, 8),
             "queue did not pause after its abort");
      env.queue_ctrl(q, GB_QCTRL_RUN);
    }
    expect_eq(env, slot_refs(env, 0), 0, "slot references after the pair");
  }

  // One exact job in each context after the sweep
  const size_t n = env.records.size();
  env.submit(0, ks_desc(env, img, 0, 0, 7, true, true, tag++, rng));
  env.submit(1, ks_desc(env, img, 0, 0, 7, false, true, tag++, rng));
  env.wait_records(n + 2);
  for (size_t i = n; i < env.records.size(); i++)
    expect_eq(env, env.records[i].rec.status, gbm::ST_OK, "status of a job after the sweep");
}

}  // namespace

const std::vector<TestDef>& cov_tests() {
  static const std::vector<TestDef> tests = {
      {"top_cov_errors_modup", test_cov_errors_modup, true},
      {"top_cov_errors_kmac", test_cov_errors_kmac, true},
      {"top_cov_errors_moddown", test_cov_errors_moddown, true},
      {"top_cov_special_counts", test_cov_special_counts, true},
      {"top_cov_param_read", test_cov_param_read, true},
      {"top_cov_abort_launch", test_cov_abort_launch, true},
      {"top_cov_abort_kmac", test_cov_abort_kmac, true},
      {"top_cov_rot_six_seven", test_cov_rot_six_seven, true, true},
      {"top_cov_spad_contention", test_cov_spad_contention, true},
      {"top_cov_bank_release", test_cov_bank_release, true},
  };
  return tests;
}

}  // namespace gbtb
