// Top-level tests of the use cases at every ring degree
#include <algorithm>
#include <cstdio>
#include <map>
#include <random>

#include "top_util.h"

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace gbtb {

namespace {

// Small image of the quick tests and the wide one whose jobs fill over half the scratchpad
const std::vector<KeyDef> kSmall = {{2, 3}};
const std::vector<KeyDef> kWide = {{2, 23}};
constexpr int kWideLevel = 23;

uint64_t limb_bytes_of(const gbm::Image& img) { return gbm::limb_bytes(img.logn); }

// Output bytes of a KS job
uint64_t out_bytes(const gbm::Image& img, const gbm::Desc& d) {
  uint64_t limbs = d.rescale ? d.level : d.level + 1u;
  return 2 * limbs * limb_bytes_of(img);
}

// Key b range of digits [first, last) of key set s, every basis limb
std::pair<uint64_t, uint64_t> key_digits(const gbm::Image& img, int s, int first, int last) {
  uint64_t lb = limb_bytes_of(img);
  uint64_t base = img.keyset[s].b_base;
  return {base + uint64_t(first) * img.basis() * lb, base + uint64_t(last) * img.basis() * lb};
}

void clear_read_watches(Env& env) {
  for (auto* s : {&env.ct, &env.key0, &env.key1}) s->read_watches.clear();
}

// Step until the record with this host tag arrives; report how long it waited after END
const SeenRecord& wait_tag(Env& env, uint32_t tag) {
  for (;;) {
    for (const SeenRecord& r : env.records)
      if (r.rec.host_tag == tag) {
        std::printf("    record of tag %#x: END %llu, in the ring by %llu\n", tag,
                    (unsigned long long)r.end, (unsigned long long)(r.cycle - env.cycle_base));
        return r;
      }
    env.step();
  }
}

// A queue that ends an abort is PAUSED with STOPPED set
void expect_stopped(Env& env, int q, const std::string& what) {
  bool paused = step_until(env, [&] { return queue_state(env, q) == GB_QST_PAUSED; }, 200000, 50);
  expect(env, paused, what + ": queue " + std::to_string(q) + " did not reach PAUSED");
  expect(env, env.csr_read(GB_REG_IRQ_STATUS) & GB_IRQ_STOPPED, what + ": STOPPED cause not set");
  env.csr_write(GB_REG_IRQ_STATUS, GB_IRQ_STOPPED);
}

// Polynomial of `limbs` limbs with every coefficient at q_i - 1
uint64_t make_poly_max(Env& env, const gbm::Image& img, int limbs) {
  uint64_t lb = limb_bytes_of(img);
  uint64_t a = env.alloc(limbs * lb);
  gbm::Poly p(limbs);
  for (int i = 0; i < limbs; i++) p[i].assign(img.n(), img.q(i) - 1);
  env.model_mem.store_poly(a, p);
  env.sync_to_design(a, limbs * lb);
  return a;
}

// One image per ring case, its jobs submitted on queue 0 and checked by the scoreboard
struct RingJob {
  int l;
  bool rescale;
};

gbm::Image run_ring(Env& env, int logn, int nq, int np, KeyDef key,
                   const std::vector<RingJob>& jobs, uint64_t seed, uint64_t deadline = 60000000) {
  std::mt19937_64 rng(env.seed + seed);
  env.set_deadline(deadline);
  standard_setup(env, 6, 4);
  progress("N = 2^%llu: building %llu Q and %llu P primes and keys", logn, nq, np);
  gbm::Image img = make_image(env, logn, nq, np, {key}, seed);
  load(env, 0, 0, img, uint32_t(0x7000 + seed));
  for (const RingJob& j : jobs) {
    int alpha = (j.l + key.dnum) / key.dnum;
    int64_t f = gbm::footprint_limbs(false, j.l, alpha, np, 0);
    progress("job l = %llu, dnum %llu, footprint %llu limbs", j.l, key.dnum, uint64_t(f));
    std::printf("    K = %d, rescale %d, %d conversion sources in ModDown\n", np, int(j.rescale),
                np + int(j.rescale));
    size_t n = env.records.size();
    uint64_t c = env.cycle;
    env.submit(0, ks_desc(env, img, 0, 0, j.l, j.rescale, true, uint32_t(0x7100 + j.l), rng));
    env.wait_records(n + 1);
    expect_eq(env, env.records.back().rec.status, gbm::ST_OK, "status");
    progress("done in %llu cycles", env.cycle - c);
  }
  return img;
}

}  // namespace

// Use case 1 at N = 2^13: every level 1..24, dnum in {1,2,3,4,6}, with and without rescale
void test_uc1_13(Env& env) {
  CheckerErrors checker_errors(env);
  std::mt19937_64 rng(env.seed + 113);
  const uint64_t shards = plusarg_u64(env, "shards", 1), shard = plusarg_u64(env, "shard", 0);
  env.set_deadline(4000000);
  standard_setup(env, 8, 6);
  const int nq = 25, np = 12, logn = 13;
  const std::vector<int> dnums = {1, 2, 3, 4, 6};
  progress("shard %llu of %llu", shard, shards);

  // One key set per (dnum, alpha)
  Uc1Keys table = uc1_keys(nq, np, dnums);
  std::vector<Uc1Slot>& slots = table.slots;
  auto& where = table.where;
  for (size_t s = 0; s < slots.size(); s++) {
    progress("building keys for slot %llu (%llu key sets)", s, slots[s].keys.size());
    slots[s].img = make_image(env, logn, nq, np, slots[s].keys, 130 + s);
    load(env, int(s % 4), int(s), slots[s].img, 0xC00 + uint32_t(s));
  }

  // Inputs per level, shared by the jobs that only read them
  std::map<int, gbm::Desc> inputs;
  auto job = [&](int slot, int keyset, int l, bool rescale, uint32_t tag) {
    const gbm::Image& img = slots[slot].img;
    if (!inputs.count(l)) inputs[l] = ks_desc(env, img, slot, keyset, l, true, true, 0, rng);
    gbm::Desc d = inputs[l];
    d.slot = uint8_t(slot);
    d.keyset = uint8_t(keyset);
    d.rescale = rescale;
    d.dest = make_dest(env, img, l);
    d.host_tag = tag;
    return d;
  };

  size_t n = env.records.size(), submitted = 0, legal = 0, index = 0;
  std::map<uint32_t, uint8_t> want_status;
  for (int rescale = 1; rescale >= 0; rescale--) {
    for (int dn : dnums) {
      for (int l = 1; l <= nq - 1; l++, index++) {
        if (index % shards != shard) continue;
        int alpha = (l + dn) / dn;
        uint32_t tag = uint32_t(rescale * 1000 + dn * 100 + l);
        int a = std::min(alpha, np);
        while (!where.count({dn, a})) a--;
        auto w = where[{dn, a}];
        // Above K the largest key set of this dnum refuses the level
        want_status[tag] = alpha > np ? gbm::ST_BAD_LEVEL : gbm::ST_OK;
        if (alpha <= np) legal++;
        env.enqueue(int(submitted % 4), job(w.first, w.second, l, rescale != 0, tag));
        submitted++;
      }
    }
  }
  progress("%llu descriptors in this shard, %llu legal", submitted, legal);
  uint64_t start = env.cycle;
  env.set_deadline(2000000000);
  for (int q = 0; q < GB_NUM_QUEUES; q++) env.doorbell(q);
  size_t ok = 0, rejected = 0, shown = env.failures().size();
  for (size_t i = 0; i < submitted; i++) {
    env.wait_records(n + i + 1);
    const gbm::Record& r = env.records.back().rec;
    expect_eq(env, r.status, want_status[r.host_tag], "status of tag " + std::to_string(r.host_tag));
    (r.status == gbm::ST_OK ? ok : rejected)++;
    std::printf("  rescale %u dnum %u level %u: status %u\n", r.host_tag / 1000,
                r.host_tag / 100 % 10, r.host_tag % 100, r.status);
    // Print failures as they come, since a long shard may be stopped before its summary
    for (; shown < env.failures().size(); shown++)
      std::printf("    failure: %s\n", env.failures()[shown].c_str());
    std::fflush(stdout);
  }
  progress("%llu OK and %llu rejected records, in %llu cycles", ok, rejected, env.cycle - start);
}

// Key switches at the larger ring degrees
void test_ring_14(Env& env) {
  CheckerErrors checker_errors(env);
  // K = 12 with rescale converts from 13 sources
  run_ring(env, 14, 16, 12, {2, 15}, {{15, true}, {15, false}}, 14);
}

void test_ring_15(Env& env) { run_ring(env, 15, 8, 4, {2, 7}, {{7, true}, {7, false}}, 15); }

void test_ring_16(Env& env) { run_ring(env, 16, 4, 2, {2, 3}, {{3, true}}, 16); }

// The largest KS job: N = 2^16, l+1 = 48, K = 12, fused
void test_ring_16_max(Env& env) { run_ring(env, 16, 48, 12, {4, 47}, {{47, true}}, 17); }

// Smallest key switches at N = 2^14 to 2^16 on the 4 MiB scratchpad, 3,648 lines. K = 1 allows
// only alpha = 1, so l = 1 takes dnum = 2 and F = 16 limbs (1,024 lines at N = 2^14, 2,048 at
// N = 2^15). A limb at N = 2^16 is 256 lines, which leaves l = 0 with F = 13 (3,328 lines) as
// the only KS job that fits there, and it cannot rescale
constexpr uint64_t kRingQuickBudget = 1000000;

void test_ring_quick_14(Env& env) {
  CheckerErrors checker_errors(env);
  expect_footprint(env, false, 14, 1, 2, 1, 16);
  run_ring(env, 14, 2, 1, {2, 1}, {{1, true}, {1, false}}, 31, kRingQuickBudget);
}

void test_ring_quick_15(Env& env) {
  CheckerErrors checker_errors(env);
  expect_footprint(env, false, 15, 1, 2, 1, 16);
  run_ring(env, 15, 2, 1, {2, 1}, {{1, true}, {1, false}}, 32, kRingQuickBudget);
}

void test_ring_quick_16(Env& env) {
  CheckerErrors checker_errors(env);
  expect_footprint(env, false, 16, 0, 2, 1, 13);
  expect_footprint(env, false, 16, 1, 2, 1, 16);
  gbm::Image img = run_ring(env, 16, 2, 1, {2, 1}, {{0, false}}, 33, kRingQuickBudget);

  // Submit l = 1 on the same image, which the launch check refuses
  std::mt19937_64 rng(env.seed + 34);
  size_t n = env.records.size();
  env.submit(0, ks_desc(env, img, 0, 0, 1, false, true, 0x7134, rng));
  env.wait_records(n + 1);
  expect_eq(env, env.records.back().rec.status, gbm::ST_TOO_LARGE, "status of l = 1");
}

// Corner case: dnum = 1, one digit of K limbs, fused with 13 conversion sources
void test_corner_dnum1(Env& env) {
  CheckerErrors checker_errors(env);
  run_ring(env, 12, 12, 12, {1, 11}, {{11, true}, {11, false}}, 21);
}

// Corner case: a short last digit, 11 limbs as 4 + 4 + 3 and 10 limbs as 4 + 4 + 2
void test_corner_short_digit(Env& env) {
  CheckerErrors checker_errors(env);
  run_ring(env, 12, 12, 4, {3, 11}, {{10, true}, {9, false}}, 22);
}

// Corner case: rescale at level 1, with one and with two digits
void test_corner_rescale_l1(Env& env) {
  CheckerErrors checker_errors(env);
  std::mt19937_64 rng = start_test(env, 2000000, 23);
  gbm::Image img = make_image(env, 12, 4, 2, {{2, 1}, {1, 1}}, 23);
  load(env, 0, 0, img, 0x7300);
  size_t n = env.records.size();
  env.submit(0, ks_desc(env, img, 0, 0, 1, true, true, 0x7301, rng));
  env.submit(1, ks_desc(env, img, 0, 1, 1, true, false, 0x7302, rng));
  env.wait_records(n + 2);
  progress("both level-1 rescales finished by cycle %llu", env.cycle);
}

// Corner case: the largest primes under 2^36 and every input at q-1, so Barrett sees (q-1)^2
void test_corner_barrett_max(Env& env) {
  CheckerErrors checker_errors(env);
  env.set_deadline(4000000);
  standard_setup(env, 6, 4);
  const int logn = 12;
  gbm::Image img = make_image(env, logn, 12, 12, {{1, 11}, {3, 11}}, 24);
  uint64_t top = 0;
  for (int m = 0; m < img.basis(); m++) top = std::max(top, img.q(m));
  progress("largest prime 2^36 - %llu, smallest 2^36 - %llu", (uint64_t(1) << 36) - top,
           (uint64_t(1) << 36) - img.q(img.basis() - 1));
  expect(env, (uint64_t(1) << 36) - top < (uint64_t(1) << 20), "primes are not just under 2^36");
  load(env, 0, 0, img, 0x7400);
  size_t n = env.records.size();
  uint32_t tag = 0x7401;
  for (int keyset = 0; keyset < 2; keyset++) {
    for (int rescale = 1; rescale >= 0; rescale--) {
      gbm::Desc d;
      d.opcode = gbm::OP_KS;
      d.slot = 0;
      d.keyset = uint8_t(keyset);
      d.level = 11;
      d.rescale = rescale != 0;
      d.add_c1 = true;
      d.input = make_poly_max(env, img, 12);
      d.c0 = make_poly_max(env, img, 12);
      d.c1 = make_poly_max(env, img, 12);
      d.dest = make_dest(env, img, 11);
      d.host_tag = tag++;
      env.submit(keyset * 2 + rescale, d);
    }
  }
  env.wait_records(n + 4);
  progress("four jobs with every input at q-1 finished by cycle %llu", env.cycle);
}

// Corner case: a launch swept across a commit on the same slot
void test_corner_commit_race(Env& env) {
  CheckerErrors checker_errors(env);
  std::mt19937_64 rng(env.seed + 25);
  MemoryTiming timing(env);
  timing.repeatable(20);
  env.set_deadline(20000000);
  standard_setup(env, 8, 4);
  gbm::Image img[2] = {make_image(env, 12, 2, 1, {{2, 1}}, 251),
                       make_image(env, 12, 2, 1, {{2, 1}}, 252)};
  uint64_t addr[2] = {env.place_image(img[0].encode()), env.place_image(img[1].encode())};
  size_t n = env.records.size();
  env.enqueue_unchecked(1, env.load_desc(0, addr[0], 0x7500));
  env.doorbell(1);
  env.wait_records(n + 1);

  // Time from the load's doorbell to the first P_GEN read that shows the commit
  auto commit_after_doorbell = [&](uint32_t gen_before, uint64_t* lo, uint64_t* hi) {
    uint64_t last_old = env.cycle;
    for (;;) {
      uint64_t issued = env.cycle;
      uint32_t g = env.csr_read(GB_REG_P(0, GB_P_GEN));
      if (g != gen_before) {
        *lo = last_old;
        *hi = env.cycle;
        return;
      }
      last_old = issued;
    }
  };

  // Job and load latency, measured once
  uint64_t jl_ring = env.cycle;
  gbm::Desc probe = ks_desc(env, img[0], 0, 0, 1, false, true, 0x7501, rng);
  env.enqueue_unchecked(0, probe);
  env.doorbell(0);
  env.wait_records(n + 2);
  uint64_t launch_latency = env.cycle_base + env.records.back().start - jl_ring;
  uint64_t load_ring = env.cycle;
  env.enqueue_unchecked(1, env.load_desc(0, addr[1], 0x7502));
  env.doorbell(1);
  uint64_t lo = 0, hi = 0;
  commit_after_doorbell(1, &lo, &hi);
  env.wait_records(n + 3);
  uint64_t commit_latency = (lo + hi) / 2 - load_ring;
  progress("launch %llu cycles after its doorbell, commit about %llu after the load's doorbell "
           "(window %llu cycles)",
           launch_latency, commit_latency, hi - lo);

  // Sweep the job's doorbell over a window around the commit
  struct Run {
    int image;
    uint32_t gen;
    gbm::Desc job;
    uint64_t launch, commit_lo, commit_hi;
    uint32_t job_gen;
  };
  std::vector<Run> runs;
  std::map<uint32_t, int> image_of_gen = {{1, 0}, {2, 1}};
  const int window = int(plusarg_u64(env, "race_window", 24));
  int64_t base = int64_t(commit_latency) - int64_t(launch_latency);
  uint32_t gen = 2;
  for (int off = -window; off <= window; off++) {
    int next = int(gen % 2);  // alternate the images, so each commit changes the outputs
    gbm::Desc job = ks_desc(env, img[0], 0, 0, 1, false, true, uint32_t(0x7600 + off + window), rng);
    size_t before = env.records.size();
    env.enqueue_unchecked(1, env.load_desc(0, addr[next], uint32_t(0x7700 + off + window)));
    uint32_t ji = env.enqueue_unchecked(0, job);
    uint64_t ring = env.cycle;
    env.doorbell(1);

    // Poll P_GEN back to back while the job's doorbell goes out at its offset
    uint64_t t_job = uint64_t(std::max<int64_t>(int64_t(ring) + base + off, 0));
    uint64_t bell = 0, read = 0, read_issue = 0, last_old = env.cycle, clo = 0, chi = 0;
    while (!bell || !chi || !env.lite.done(bell)) {
      if (!bell && env.cycle >= t_job) bell = env.lite.push_write(GB_REG_Q(0, GB_Q_PROD), ji + 1, 0xF, true);
      if (!chi) {
        if (!read) {
          read = env.lite.push_read(GB_REG_P(0, GB_P_GEN), true);
          read_issue = env.cycle;
        } else if (env.lite.done(read)) {
          uint32_t g = env.lite.take(read).data;
          read = 0;
          if (g != gen) {
            clo = last_old;
            chi = env.cycle;
          } else {
            last_old = read_issue;
          }
        }
      }
      env.step();
    }
    env.lite.take(bell);
    while (read && !env.lite.done(read)) env.step();
    if (read) env.lite.take(read);
    env.wait_records(before + 2);
    gen++;
    image_of_gen[gen] = next;
    Run r{next, gen, job, 0, clo, chi, 0};
    for (size_t i = before; i < env.records.size(); i++) {
      const gbm::Record& rec = env.records[i].rec;
      if (rec.opcode == gbm::OP_PARAM_LOAD) {
        expect_eq(env, rec.status, gbm::ST_OK, "load status");
        expect_eq(env, rec.generation, gen, "load generation");
      } else {
        r.launch = env.cycle_base + env.records[i].start;
        r.job_gen = rec.generation;
        expect_eq(env, rec.status, gbm::ST_OK, "job status");
      }
    }
    runs.push_back(r);
  }

  // Each job exact under the image of its own generation, and old only when launched early
  int old_seen = 0, new_seen = 0, near = 0;
  for (const Run& r : runs) {
    if (!image_of_gen.count(r.job_gen) || (r.job_gen != r.gen && r.job_gen != r.gen - 1)) {
      env.fail("job with generation " + std::to_string(r.job_gen) + " around commit " +
               std::to_string(r.gen));
      continue;
    }
    bool old = r.job_gen == r.gen - 1;
    (old ? old_seen : new_seen)++;
    if (r.launch + 8 >= r.commit_lo && r.launch <= r.commit_hi + 8) near++;
    if (old && r.launch > r.commit_hi)
      env.fail("job launched at " + std::to_string(r.launch) + " after the commit (seen by " +
               std::to_string(r.commit_hi) + ") used the old generation");
    if (!old && r.launch < r.commit_lo)
      env.fail("job launched at " + std::to_string(r.launch) + " before the commit (not seen at " +
               std::to_string(r.commit_lo) + ") used the new generation");
    gbm::Engine model(env.ksr, env.spad_rows);
    uint8_t raw[64];
    env.load_desc(0, addr[image_of_gen[r.job_gen]], 0).encode(raw);
    model.run_job(env.model_mem, raw, 0, 0);
    r.job.encode(raw);
    gbm::Record want = model.run_job(env.model_mem, raw, 0, 0);
    expect_eq(env, want.status, gbm::ST_OK, "model status");
    std::string why;
    if (!env.compare_range(r.job.dest, out_bytes(img[0], r.job), &why))
      env.fail("job of generation " + std::to_string(r.job_gen) + " launched at " +
               std::to_string(r.launch) + " output mismatch at " + why);
    std::printf("    launch - commit window [%lld, %lld]: generation %u of commit %u (%s)\n",
                (long long)(int64_t(r.launch) - int64_t(r.commit_hi)),
                (long long)(int64_t(r.launch) - int64_t(r.commit_lo)), r.job_gen, r.gen,
                old ? "old" : "new");
  }
  progress("%llu jobs got the old image, %llu the new one, %llu launched near the commit",
           uint64_t(old_seen), uint64_t(new_seen), uint64_t(near));
  expect(env, old_seen && new_seen, "the sweep did not cross the commit");
#if VM_COVERAGE
  std::string path = std::string("coverage_seed") + std::to_string(env.seed) + ".dat";
  env.ctx.coveragep()->write(path.c_str());
  progress("coverage written");
#endif
}

// Use case 4: one queue aborted mid-job while the other three run key switches
void test_uc4_abort(Env& env) {
  CheckerErrors checker_errors(env);
  std::mt19937_64 rng = start_test(env, 2000000, 40);
  gbm::Image small = make_image(env, 12, 4, 2, kSmall, 401);
  gbm::Image wide = make_image(env, 12, kWideLevel + 1, 12, kWide, 402);
  load(env, 0, 0, small, 0x8000);
  load(env, 1, 1, wide, 0x8001);
  size_t n = env.records.size();

  // The victim first, so it holds a context; two jobs on each other queue
  gbm::Desc victim = ks_desc(env, wide, 1, 0, kWideLevel, true, true, 0x8002, rng);
  uint32_t vi = env.submit(2, victim);
  expect_aborted(env, 2, vi);
  for (int q : {0, 1, 3})
    for (int j = 0; j < 2; j++)
      env.submit(q, ks_desc(env, small, 0, 0, 3, j == 0, true, uint32_t(0x8010 + 2 * q + j), rng));
  auto digits = key_digits(wide, 0, 0, 1);
  bool mid = wait_key_beats(env, digits.first, digits.second, 600);
  expect(env, mid, "the victim never read its keys");
  expect(env, env.records.size() == n, "a record arrived before the abort");
  env.queue_ctrl(2, GB_QCTRL_ABORT);
  uint64_t abort_cycle = env.cycle;
  progress("abort of queue 2 at cycle %llu", abort_cycle);
  expect_stopped(env, 2, "abort mid-job");
  progress("queue 2 PAUSED within %llu cycles of the abort", env.cycle - abort_cycle);
  env.wait_records(n + 7);
  expect_eq(env, slot_refs(env, 1), 0, "references left on slot 1 after the abort");
  expect_eq(env, slot_refs(env, 0), 0, "references left on slot 0");

  // A job that fits only in the empty scratchpad
  int64_t f = gbm::footprint_limbs(false, kWideLevel, 12, 12, 0);
  progress("follow-up job of %llu limbs, the victim's was the same", uint64_t(f));
  expect(env, 2 * f * (1 << 12) / 256 > 12 * env.spad_rows, "follow-up fits beside the victim");
  env.queue_ctrl(2, GB_QCTRL_RUN);
  env.submit(2, ks_desc(env, wide, 1, 0, kWideLevel, true, true, 0x8020, rng));
  env.wait_records(n + 8);
  progress("follow-up finished at cycle %llu", env.cycle);
  clear_read_watches(env);
}

// Use case 4: abort of a draining queue
void test_uc4_abort_drain(Env& env) {
  CheckerErrors checker_errors(env);
  std::mt19937_64 rng = start_test(env, 2000000, 41);
  gbm::Image small = make_image(env, 12, 4, 2, kSmall, 411);
  load(env, 0, 0, small, 0x8100);
  size_t n = env.records.size();

  // Three jobs on paused queue 0, then DRAIN; one job on queue 1
  env.queue_ctrl(0, GB_QCTRL_PAUSE);
  std::vector<gbm::Desc> jobs;
  std::vector<uint32_t> index;
  for (int j = 0; j < 3; j++) {
    jobs.push_back(ks_desc(env, small, 0, 0, 3, true, true, uint32_t(0x8110 + j), rng));
    index.push_back(env.enqueue(0, jobs.back()));
    env.expected(0, index.back()).check_fields = false;
  }
  env.doorbell(0);
  env.submit(1, ks_desc(env, small, 0, 0, 3, false, true, 0x8120, rng));
  env.queue_ctrl(0, GB_QCTRL_DRAIN);
  expect_eq(env, queue_state(env, 0), GB_QST_DRAINING, "Q_STATUS after DRAIN");
  auto digits = key_digits(small, 0, 0, 2);
  expect(env, wait_key_beats(env, digits.first, digits.second, 400), "no key traffic");
  env.queue_ctrl(0, GB_QCTRL_ABORT);
  progress("abort during the drain at cycle %llu", env.cycle);
  expect_stopped(env, 0, "abort during DRAIN");
  uint32_t cons = env.csr_read(GB_REG_Q(0, GB_Q_CONS));
  uint32_t launched = cons - index[0];
  progress("%llu of the 3 descriptors left the ring before the abort", launched);
  expect(env, launched >= 1, "the first job had not launched");

  // Records of the launched jobs: the first ABORTED, later ones ABORTED or OK and exact
  std::map<uint32_t, gbm::Record> seen;
  for (size_t i = n; i < env.records.size(); i++)
    if (env.records[i].rec.queue == 0) seen[env.records[i].rec.desc_index] = env.records[i].rec;
  expect_eq(env, seen.size(), launched, "records of queue 0 after the abort");
  if (seen.count(index[0]))
    expect_eq(env, seen[index[0]].status, gbm::ST_ABORTED, "status of the first drained job");

  // RUN takes up the descriptors the abort left in the ring
  env.queue_ctrl(0, GB_QCTRL_RUN);
  env.wait_records(n + 4);
  for (size_t i = n; i < env.records.size(); i++) {
    const gbm::Record& r = env.records[i].rec;
    if (r.queue != 0) continue;
    seen[r.desc_index] = r;
  }
  for (int j = 0; j < 3; j++) {
    const gbm::Record& r = seen[index[j]];
    bool was_launched = index[j] < cons;
    if (!was_launched || r.status == gbm::ST_OK) {
      expect_eq(env, r.status, gbm::ST_OK, "status of drained job " + std::to_string(j));
      std::string why;
      if (!env.compare_range(jobs[j].dest, out_bytes(small, jobs[j]), &why))
        env.fail("drained job " + std::to_string(j) + " output mismatch at " + why);
    } else {
      expect_eq(env, r.status, gbm::ST_ABORTED, "status of drained job " + std::to_string(j));
    }
  }
  expect_eq(env, slot_refs(env, 0), 0, "references left on slot 0");
  clear_read_watches(env);
}

// Use case 4: abort of a queue whose job waits for a scratchpad region
void test_uc4_abort_waiting(Env& env) {
  CheckerErrors checker_errors(env);
  std::mt19937_64 rng = start_test(env, 2000000, 42);
  gbm::Image small = make_image(env, 12, 4, 2, kSmall, 421);
  gbm::Image wide = make_image(env, 12, kWideLevel + 1, 12, kWide, 422);
  load(env, 0, 1, wide, 0x8200);
  load(env, 0, 0, small, 0x8201);
  size_t n = env.records.size();
  env.submit(0, ks_desc(env, wide, 1, 0, kWideLevel, true, true, 0x8202, rng));
  auto digits = key_digits(wide, 0, 0, 1);
  expect(env, wait_key_beats(env, digits.first, digits.second, 200), "no key traffic");

  // Two regions of this size do not fit, so queue 2's job launches and waits
  uint32_t vi = env.submit(2, ks_desc(env, wide, 1, 0, kWideLevel, false, true, 0x8203, rng));
  expect_aborted(env, 2, vi);
  bool launched = step_until(env, [&] { return env.csr_read(GB_REG_Q(2, GB_Q_CONS)) == 1; }, 20000, 20);
  expect(env, launched, "queue 2's job did not launch");
  env.step(200);
  expect_eq(env, env.records.size(), n, "records before the abort");
  env.queue_ctrl(2, GB_QCTRL_ABORT);
  progress("abort of the waiting job at cycle %llu", env.cycle);
  env.wait_records(n + 1);
  expect_eq(env, env.records.back().rec.queue, 2, "the first record is not the aborted job's");
  expect_stopped(env, 2, "abort of a waiting job");
  env.wait_records(n + 2);

  // Queue 2 runs again, exact
  env.queue_ctrl(2, GB_QCTRL_RUN);
  env.submit(2, ks_desc(env, small, 0, 0, 3, true, true, 0x8204, rng));
  env.wait_records(n + 3);
  expect_eq(env, slot_refs(env, 1), 0, "references left on slot 1");
  clear_read_watches(env);
}

// Use case 4: the abort cancels a parked load, and the slot goes to another queue
void test_uc4_abort_parked_load(Env& env) {
  CheckerErrors checker_errors(env);
  std::mt19937_64 rng = start_test(env, 3000000, 43);
  gbm::Image x = make_image(env, 12, kWideLevel + 1, 12, kWide, 431);
  gbm::Image y = make_image(env, 12, 4, 2, kSmall, 432);
  gbm::Image z = make_image(env, 12, 4, 2, kSmall, 433);
  gbm::Image w = make_image(env, 12, 4, 2, kSmall, 434);
  load(env, 3, 3, x, 0x8300);

  // A long job holds image X, then Y commits, so X is the referenced inactive image
  size_t n = env.records.size();
  env.submit(0, ks_desc(env, x, 3, 0, kWideLevel, true, true, 0x8301, rng));
  expect(env, step_until(env, [&] { return env.csr_read(GB_REG_Q(0, GB_Q_CONS)) == 1; }, 20000, 20),
         "long job did not launch");
  env.submit(3, env.load_desc(3, env.place_image(y.encode()), 0x8302));
  bool committed = step_until(env, [&] { return env.csr_read(GB_REG_P(3, GB_P_GEN)) == 2; }, 40000, 20);
  expect(env, committed, "Y did not commit while the long job ran");

  // Queue 2's load of Z is parked, then queue 2 is aborted
  uint32_t zi = env.enqueue_unchecked(2, env.load_desc(3, env.place_image(z.encode()), 0x8303));
  env.doorbell(2);
  bool parked = step_until(
      env, [&] { return (env.csr_read(GB_REG_P(3, GB_P_STATE)) & GB_PSTATE_PARKED) != 0; }, 20000, 20);
  expect(env, parked, "queue 2's load was not parked");
  env.queue_ctrl(2, GB_QCTRL_ABORT);
  progress("abort of queue 2 with its load parked at cycle %llu", env.cycle);
  const gbm::Record zr = wait_tag(env, 0x8303).rec;
  expect_eq(env, zr.queue, 2, "record after the abort");
  expect_eq(env, zr.desc_index, zi, "index of the aborted load");
  expect_eq(env, zr.status, gbm::ST_ABORTED, "status of the parked load");
  expect_eq(env, zr.generation, 2, "generation in the aborted load's record");
  expect_stopped(env, 2, "abort with a parked load");
  expect_eq(env, env.csr_read(GB_REG_P(3, GB_P_GEN)), 2, "P_GEN after the cancelled load");
  expect_eq(env, env.csr_read(GB_REG_P(3, GB_P_STATE)) & GB_PSTATE_PARKED, 0,
            "PARKED after the cancelled load");

  // Queue 1 loads W into slot 3 and runs two jobs under it
  env.submit(1, env.load_desc(3, env.place_image(w.encode()), 0x8304));
  for (int j = 0; j < 2; j++) env.submit(1, ks_desc(env, w, 3, 0, 3, j == 0, true, uint32_t(0x8305 + j), rng));
  env.wait_records(n + 6);
  expect_eq(env, wait_tag(env, 0x8302).rec.generation, 2, "generation of Y");
  uint32_t wgen = 0;
  for (size_t i = n; i < env.records.size(); i++) {
    const gbm::Record& r = env.records[i].rec;
    if (r.queue != 1) continue;
    if (r.opcode == gbm::OP_PARAM_LOAD) wgen = r.generation;
    else expect_eq(env, r.generation, wgen, "generation of queue 1's job");
  }
  expect_eq(env, wgen, 3, "generation of W");
  env.step(5000);
  expect_eq(env, env.csr_read(GB_REG_P(3, GB_P_GEN)), 3, "P_GEN at the end");
  expect_eq(env, env.records.size(), n + 6, "records at the end");
}

// Use case 4: abort while the load's image is being read
void test_uc4_abort_loading(Env& env) {
  CheckerErrors checker_errors(env);
  std::mt19937_64 rng = start_test(env, 2000000, 44);
  gbm::Image x = make_image(env, 12, 4, 2, kSmall, 441);
  gbm::Image y = make_image(env, 12, 4, 2, kSmall, 442);
  load(env, 2, 4, x, 0x8400);
  size_t n = env.records.size();
  uint64_t ya = env.place_image(y.encode());
  size_t watch = env.ct.add_read_watch(ya, ya + gbm::kImgBytes);
  uint32_t yi = env.enqueue_unchecked(2, env.load_desc(4, ya, 0x8401));
  env.doorbell(2);
  bool reading = step_until(env, [&] { return env.ct.read_watches[watch].beats >= 100; }, 100000);
  expect(env, reading, "the image read did not start");
  uint64_t beats = env.ct.read_watches[watch].beats;
  env.queue_ctrl(2, GB_QCTRL_ABORT);
  progress("abort with %llu of %llu image beats read", beats, gbm::kImgBeats);
  env.wait_records(n + 1);
  const gbm::Record& r = env.records.back().rec;
  expect_eq(env, r.desc_index, yi, "index of the aborted load");
  expect_eq(env, r.status, gbm::ST_ABORTED, "status of the load aborted in its image read");
  expect_eq(env, r.generation, 1, "generation in its record");
  expect_stopped(env, 2, "abort of a running load");
  expect_eq(env, env.csr_read(GB_REG_P(4, GB_P_GEN)), 1, "P_GEN after the cancelled load");
  expect_eq(env, env.csr_read(GB_REG_P(4, GB_P_STATE)) & (GB_PSTATE_LOADING | GB_PSTATE_PARKED),
            0, "P_STATE after the cancelled load");

  // X still serves jobs; then a load from another queue commits Y
  env.submit(1, ks_desc(env, x, 4, 0, 3, true, true, 0x8402, rng));
  env.wait_records(n + 2);
  expect_eq(env, env.records.back().rec.generation, 1, "job generation after the cancelled load");
  env.submit(1, env.load_desc(4, ya, 0x8403));
  env.submit(1, ks_desc(env, y, 4, 0, 3, true, true, 0x8404, rng));
  env.wait_records(n + 4);
  expect_eq(env, env.records.back().rec.generation, 2, "job generation after the next load");
  clear_read_watches(env);
}

namespace {

// One image burst of an aborted load on the ciphertext port, its cycles 0 when not seen
struct ImageBurst {
  uint64_t addr = 0;
  uint32_t len = 0;
  uint64_t presented = 0, accepted = 0, last_beat = 0;
};

// What the trace of one round shows about the image [lo, hi) and the record at rec_addr
struct AbortTrace {
  std::map<uint64_t, ImageBurst> bursts;
  uint64_t beats = 0, beats_after_record = 0, record_aw = 0;
};

AbortTrace read_trace(const std::vector<AxiEvent>& trace, uint64_t lo, uint64_t hi,
                      uint64_t rec_addr, uint64_t since) {
  AbortTrace a;
  for (const AxiEvent& e : trace)
    if (e.kind == EV_AW_VALID && e.addr == rec_addr && e.cycle >= since && !a.record_aw)
      a.record_aw = e.cycle;
  for (const AxiEvent& e : trace) {
    if (e.addr < lo || e.addr >= hi) continue;
    ImageBurst& b = a.bursts[e.addr];
    b.addr = e.addr;
    if (e.kind == EV_AR_VALID && !b.presented) {
      b.presented = e.cycle;
      b.len = e.len;
    }
    if (e.kind == EV_AR_HS) b.accepted = e.cycle;
    if (e.kind == EV_R_BEAT) {
      a.beats++;
      if (a.record_aw && e.cycle > a.record_aw) a.beats_after_record++;
      if (e.last) b.last_beat = e.cycle;
    }
  }
  return a;
}

size_t accepted_in(const std::vector<AxiEvent>& trace, uint64_t lo, uint64_t hi) {
  size_t n = 0;
  for (const AxiEvent& e : trace) n += e.kind == EV_AR_HS && e.addr >= lo && e.addr < hi;
  return n;
}

// Image bursts accepted and not yet returned whole
size_t open_in(const std::vector<AxiEvent>& trace, uint64_t lo, uint64_t hi) {
  size_t n = 0;
  for (const AxiEvent& e : trace)
    if (e.addr >= lo && e.addr < hi) {
      if (e.kind == EV_AR_HS) n++;
      if (e.kind == EV_R_BEAT && e.last) n--;
    }
  return n;
}

// Offset of an address in the image
std::string image_offset(uint64_t addr, uint64_t base) {
  char buf[24];
  std::snprintf(buf, sizeof buf, "A+0x%llx", (unsigned long long)(addr - base));
  return buf;
}

// The first eight items of a list and its last one
std::string listing(const std::vector<std::string>& items) {
  std::string s;
  for (size_t i = 0; i < items.size() && i < 8; i++) s += " " + items[i] + ";";
  if (items.size() > 8)
    s += " ... " + std::to_string(items.size() - 8) + " more, the last " + items.back() + ";";
  return s;
}

// Offset of a cycle from the cycle t of the abort write
std::string rel(uint64_t cycle, uint64_t t) {
  int64_t d = int64_t(cycle) - int64_t(t);
  return d < 0 ? "t" + std::to_string(d) : "t+" + std::to_string(d);
}

}  // namespace

// Use case 4: an abort stops the image read of its queue's load, and the ABORTED record waits
// for the image bursts already issued
void test_abort_load_read(Env& env) {
  CheckerErrors checker_errors(env);
  std::mt19937_64 rng = start_test(env, kQuickBudget, 45);
  constexpr int kQueue = 2, kSlot = 3;
  constexpr uint32_t kLatency = 200;
  constexpr int kBursts = (gbm::kImgBeats + 15) / 16;
  const gbm::Image img[2] = {make_image(env, 12, 4, 2, kSmall, 451),
                             make_image(env, 12, 4, 2, kSmall, 452)};
  const uint64_t addr[2] = {env.place_image(img[0].encode()), env.place_image(img[1].encode())};
  load(env, kQueue, kSlot, img[0], 0x8600);
  uint32_t gen = 1;
  expect_eq(env, env.records.back().rec.generation, gen, "generation of the first load");
  int active = 0;

  // Image bursts accepted before the abort is written; the last point follows the last burst
  const int points[] = {1, 8, 24, 32, kBursts};
  for (int round = 0; round < 5; round++) {
    const int k = points[round];
    const int target = 1 - active;
    const uint64_t lo = addr[target], hi = lo + gbm::kImgBytes;
    const uint32_t tag = uint32_t(0x8610 + round);
    const std::string head =
        "abort after " + std::to_string(k) + " of " + std::to_string(kBursts) + " image bursts: ";
    progress("round %llu: load of image %llu into slot 3, abort after %llu image bursts", round,
             target, k);

    // Slow ciphertext port for the image read
    SeenRecord rec;
    uint32_t li = 0;
    AxilMaster::Result w;
    {
      MemoryTiming timing(env);
      env.ct.cfg.lat_min = env.ct.cfg.lat_max = kLatency;
      env.ct.cfg.arready_p = 0.25;
      env.ct.trace.clear();
      env.ct.tracing = true;
      li = env.enqueue_unchecked(kQueue, env.load_desc(kSlot, lo, tag));
      env.doorbell(kQueue);
      bool reached = step_until(
          env, [&] { return accepted_in(env.ct.trace, lo, hi) >= size_t(k); }, 20000);
      expect(env, reached, head + "the image read did not reach the abort point");

      // Write ABORT at once and follow its handshakes
      uint64_t id = env.lite.push_write(GB_REG_Q(kQueue, GB_Q_CTRL), GB_QCTRL_ABORT, 0xF, true);
      while (!env.lite.done(id)) env.step();
      w = env.lite.take(id);
      rec = wait_tag(env, tag);
      expect_stopped(env, kQueue, head + "abort of a load in its image read");

      // Follow the port until no image burst is open and four latencies have passed
      bool quiet = step_until(env, [&] {
        return open_in(env.ct.trace, lo, hi) == 0 && env.cycle > rec.cycle + 4 * kLatency;
      }, 40000, 10);
      expect(env, quiet, head + "image bursts still open 40,000 cycles after the record");
      env.ct.tracing = false;
    }

    // The figures of the round, relative to the cycle t in which the ABORT write was taken
    const uint64_t t = w.taken_cycle, bv = w.b_cycle;
    AbortTrace a = read_trace(env.ct.trace, lo, hi, env.status_addr(rec.ring_index), t);
    size_t issued = 0, at_t = 0;
    uint64_t last_data = 0;
    for (const auto& kv : a.bursts) {
      if (kv.second.accepted) issued++;
      if (kv.second.accepted && kv.second.accepted <= t) at_t++;
      last_data = std::max(last_data, kv.second.last_beat);
    }
    std::printf("    image at A = %#llx; t = cycle %llu with %zu of %d image bursts issued, "
                "BVALID at %s, record AW at %s; %zu bursts issued and %llu beats returned in all, "
                "the last RLAST at %s\n",
                (unsigned long long)lo, (unsigned long long)t, at_t, kBursts, rel(bv, t).c_str(),
                a.record_aw ? rel(a.record_aw, t).c_str() : "none", issued,
                (unsigned long long)a.beats, rel(last_data, t).c_str());
    std::fflush(stdout);
    if (!t || !bv) {
      env.fail(head + "the ABORT write was not seen taken and answered");
      return;
    }
    if (at_t < size_t(k) || !a.record_aw) {
      env.fail(head + "no record write seen after the abort, or the abort point was missed");
      return;
    }
    if (at_t == size_t(kBursts) && last_data && last_data <= t) {
      env.fail(head + "the image's last beat returned before the abort, so the case did not arise");
      return;
    }

    // 1: no image burst presented later than four cycles after BVALID
    std::vector<std::string> late;
    for (const auto& kv : a.bursts) {
      const ImageBurst& b = kv.second;
      if (b.presented > bv + 4)
        late.push_back(image_offset(b.addr, lo) + " (" + std::to_string(b.len + 1) +
                       " beats) at " + rel(b.presented, t));
    }
    if (!late.empty())
      env.fail(head + std::to_string(late.size()) + " image bursts presented later than BVALID (" +
               rel(bv, t) + ") + 4, ARVALID rising at" + listing(late));

    // 2: the record after the last beat of every issued burst, and no image traffic after it
    std::vector<std::string> early, after;
    for (const auto& kv : a.bursts) {
      const ImageBurst& b = kv.second;
      if (b.accepted && (!b.last_beat || b.last_beat >= a.record_aw))
        early.push_back(image_offset(b.addr, lo) + " issued at " + rel(b.accepted, t) +
                        ", RLAST " +
                        (b.last_beat ? "at " + rel(b.last_beat, t) : std::string("never")));
      if (b.presented > a.record_aw)
        after.push_back(image_offset(b.addr, lo) + " (" + std::to_string(b.len + 1) +
                        " beats) at " + rel(b.presented, t));
    }
    if (!early.empty())
      env.fail(head + "record AW at " + rel(a.record_aw, t) + " before the RLAST of " +
               std::to_string(early.size()) + " issued image bursts:" + listing(early));
    if (!after.empty() || a.beats_after_record)
      env.fail(head + std::to_string(after.size()) + " image bursts presented and " +
               std::to_string(a.beats_after_record) +
               " image beats returned after the record AW at " + rel(a.record_aw, t) + ":" +
               listing(after));

    // The record and the state it leaves
    expect_eq(env, rec.rec.status, gbm::ST_ABORTED, head + "status of the cancelled load");
    expect_eq(env, rec.rec.queue, kQueue, head + "queue of the record");
    expect_eq(env, rec.rec.opcode, gbm::OP_PARAM_LOAD, head + "opcode of the record");
    expect_eq(env, rec.rec.slot, kSlot, head + "slot of the record");
    expect_eq(env, rec.rec.desc_index, li, head + "index of the cancelled load");
    expect_eq(env, rec.rec.generation, gen, head + "generation in the record");
    expect_eq(env, rec.rec.detail, 0, head + "detail of the record");
    expect_eq(env, env.csr_read(GB_REG_P(kSlot, GB_P_GEN)), gen, head + "P_GEN");
    uint32_t ps = env.csr_read(GB_REG_P(kSlot, GB_P_STATE));
    expect_eq(env, ps & (GB_PSTATE_LOADING | GB_PSTATE_PARKED), 0, head + "LOADING or PARKED");
    expect(env, (ps & GB_PSTATE_VALID) != 0, head + "slot 3 lost its active image");
    expect_eq(env, queue_state(env, kQueue), GB_QST_PAUSED, head + "Q_STATUS after the abort");

    // 4: the same image loads and serves a job, exact under the new generation
    size_t n = env.records.size();
    env.queue_ctrl(kQueue, GB_QCTRL_RUN);
    env.submit(kQueue, env.load_desc(kSlot, lo, tag + 0x10));
    gbm::Desc job = ks_desc(env, img[target], kSlot, 0, 3, round % 2 == 0, true, tag + 0x20, rng);
    env.submit(kQueue, job);
    env.wait_records(n + 2);
    gen++;
    active = target;
    expect_eq(env, env.records[n].rec.generation, gen, head + "generation of the next load");
    expect_eq(env, env.records[n + 1].rec.generation, gen, head + "generation of the job");
    progress("round %llu: image %llu committed as generation %llu, its job checked", round,
             target, gen);
  }
  expect_eq(env, slot_refs(env, kSlot), 0, "references left on slot 3");
}

namespace {

// Image of the memory-error tests: three digits of two limbs at level 5
const std::vector<KeyDef> kThreeDigits = {{3, 5}};

struct ErrorCase {
  const char* name;
  int port;  // GB_PORT_*
  int target;  // 0 key digits 1-2, 1 input of digits 1-2, 2 c0, 3 c1
  uint32_t resp;
};

}  // namespace

// Use case 5: read errors mid-job on each port, each followed by an exact job
void run_mem_errors(Env& env, uint32_t resp, uint64_t seed) {
  env.set_deadline(3000000);
  std::mt19937_64 rng(env.seed + seed);
  standard_setup(env);
  gbm::Image img = make_image(env, 12, 6, 2, kThreeDigits, seed);
  load(env, 0, 0, img, 0x8500);
  uint64_t lb = limb_bytes_of(img);
  const char* rname = resp == GB_RESP_SLVERR ? "SLVERR" : "DECERR";
  const std::vector<ErrorCase> cases = {{"key port 0", GB_PORT_KEY0, 0, resp},
                                        {"key port 1", GB_PORT_KEY1, 0, resp},
                                        {"input fetch", GB_PORT_CT, 1, resp},
                                        {"c0 fetch", GB_PORT_CT, 2, resp},
                                        {"c1 fetch", GB_PORT_CT, 3, resp}};
  auto digit0 = key_digits(img, 0, 0, 1);
  for (size_t i = 0; i < cases.size(); i++) {
    const ErrorCase& c = cases[i];
    int q = int(i % 4);
    gbm::Desc d = ks_desc(env, img, 0, 0, 5, true, true, uint32_t(0x8510 + 2 * i), rng);
    uint64_t lo = 0, hi = 0;
    if (c.target == 0) {
      auto k = key_digits(img, 0, 1, 3);
      lo = k.first;
      hi = k.second;
    } else if (c.target == 1) {
      lo = d.input + 2 * lb;
      hi = d.input + 6 * lb;
    } else {
      lo = (c.target == 2 ? d.c0 : d.c1);
      hi = lo + 6 * lb;
    }
    AxiSlave& port = c.port == GB_PORT_KEY0 ? env.key0 : c.port == GB_PORT_KEY1 ? env.key1 : env.ct;
    port.add_error({lo, hi, resp, true, false, -1});
    env.emap.add_read(c.port == GB_PORT_CT ? gbm::PORT_CT : gbm::PORT_KEY0, lo, hi - lo, uint8_t(resp));
    size_t n = env.records.size();
    uint64_t errors = port.error_bursts;
    size_t w0 = env.key0.add_read_watch(digit0.first, digit0.second);
    size_t w1 = env.key1.add_read_watch(digit0.first, digit0.second);
    env.submit(q, d);
    bool hit = step_until(env, [&] { return port.error_bursts > errors || env.records.size() > n; }, 400000);
    uint64_t digit0_beats = env.key0.read_watches[w0].beats + env.key1.read_watches[w1].beats;
    env.wait_records(n + 1);
    const gbm::Record& r = env.records.back().rec;
    std::printf("    %s on the %s: first error burst after %llu of %llu digit-0 key beats, record %s\n",
                rname, c.name, (unsigned long long)digit0_beats,
                (unsigned long long)(8 * lb / 64), r.str().c_str());
    std::fflush(stdout);
    expect(env, hit && port.error_bursts > errors, std::string(c.name) + ": no error burst was returned");
    expect_eq(env, r.status, gbm::ST_MEM_ERROR, std::string(c.name) + ": status");
    expect_eq(env, r.detail, uint32_t(c.port) << 2 | resp, std::string(c.name) + ": detail (port, response)");
    expect_eq(env, slot_refs(env, 0), 0, std::string(c.name) + ": references after the error");
    port.clear_errors();
    env.emap.clear();
    clear_read_watches(env);

    // The next job on the same queue is exact
    env.submit(q, ks_desc(env, img, 0, 0, 5, i % 2 == 0, true, uint32_t(0x8511 + 2 * i), rng));
    env.wait_records(n + 2);
    expect_eq(env, env.records.back().rec.status, gbm::ST_OK, std::string(c.name) + ": next job");
  }
}

void test_uc5_slverr(Env& env) { run_mem_errors(env, GB_RESP_SLVERR, 51); }
void test_uc5_decerr(Env& env) { run_mem_errors(env, GB_RESP_DECERR, 52); }

// Use case 5: a failed job's region is freed, shown by a job that fits only the empty scratchpad
void test_uc5_region(Env& env) {
  CheckerErrors checker_errors(env);
  std::mt19937_64 rng = start_test(env, 2000000, 53);
  gbm::Image wide = make_image(env, 12, kWideLevel + 1, 12, kWide, 53);
  load(env, 0, 0, wide, 0x8600);
  auto k = key_digits(wide, 0, 1, 2);
  for (auto* p : {&env.key0, &env.key1}) p->add_error({k.first, k.second, GB_RESP_SLVERR, true, false, -1});
  env.emap.add_read(gbm::PORT_KEY0, k.first, k.second - k.first, gbm::RESP_SLVERR);
  size_t n = env.records.size();
  env.submit(1, ks_desc(env, wide, 0, 0, kWideLevel, true, true, 0x8601, rng));
  env.wait_records(n + 1);
  expect_eq(env, env.records.back().rec.status, gbm::ST_MEM_ERROR, "status of the failing job");
  for (auto* p : {&env.key0, &env.key1}) p->clear_errors();
  env.emap.clear();
  expect_eq(env, slot_refs(env, 0), 0, "references after the error");
  env.submit(1, ks_desc(env, wide, 0, 0, kWideLevel, true, true, 0x8602, rng));
  env.wait_records(n + 2);
  progress("job after the error finished at cycle %llu", env.cycle);
}

// Use case 5: a write-back error and a descriptor fetch error
void test_uc5_write_desc(Env& env) {
  CheckerErrors checker_errors(env);
  std::mt19937_64 rng = start_test(env, 2000000, 54);
  gbm::Image img = make_image(env, 12, 4, 2, kSmall, 54);
  load(env, 0, 0, img, 0x8700);

  // An error B response on the second output limb
  size_t n = env.records.size();
  gbm::Desc d = ks_desc(env, img, 0, 0, 3, true, true, 0x8701, rng);
  uint64_t lb = limb_bytes_of(img);
  env.ct.add_error({d.dest + lb, d.dest + 2 * lb, GB_RESP_DECERR, false, true, -1});
  env.emap.add_write(d.dest + lb, lb, gbm::RESP_DECERR);
  env.submit(2, d);
  env.wait_records(n + 1);
  const gbm::Record& wr = env.records.back().rec;
  expect_eq(env, wr.status, gbm::ST_WRITE_ERROR, "status of the write error");
  expect_eq(env, wr.detail, GB_PORT_CT << 2 | GB_RESP_DECERR, "detail of the write error");
  expect(env, env.ct.error_bursts > 0, "no error response was given");
  env.ct.clear_errors();
  env.emap.clear();
  expect_eq(env, slot_refs(env, 0), 0, "references after the write error");
  env.submit(2, ks_desc(env, img, 0, 0, 3, true, true, 0x8702, rng));
  env.wait_records(n + 2);

  // SLVERR on a descriptor fetch: DESC_ERROR, FETCH_ERROR, paused, the same index again on RUN
  gbm::Desc job = ks_desc(env, img, 0, 0, 3, false, true, 0x8703, rng);
  uint32_t index = env.enqueue_unchecked(3, job);
  uint64_t da = env.desc_addr(3, index);
  env.ct.add_error({da, da + 64, GB_RESP_SLVERR, true, false, 1});
  env.doorbell(3);
  env.wait_records(n + 3);
  const gbm::Record& dr = env.records.back().rec;
  expect_eq(env, dr.status, gbm::ST_DESC_ERROR, "status of the fetch error");
  expect_eq(env, dr.desc_index, index, "index of the fetch error");
  expect_eq(env, dr.detail, GB_PORT_CT << 2 | GB_RESP_SLVERR, "detail of the fetch error");
  expect_eq(env, dr.opcode, 0, "OPCODE of a DESC_ERROR record");
  expect_eq(env, dr.host_tag, 0, "HOST_TAG of a DESC_ERROR record");
  expect_eq(env, dr.generation, 0, "GEN of a DESC_ERROR record");
  expect_stopped(env, 3, "fetch error");
  expect(env, env.csr_read(GB_REG_Q(3, GB_Q_STATUS)) & GB_QST_FETCH_ERROR, "FETCH_ERROR not set");
  expect_eq(env, env.csr_read(GB_REG_Q(3, GB_Q_CONS)), index, "Q_CONS after the fetch error");
  env.ct.clear_errors();
  env.expect_again(3, index);
  env.queue_ctrl(3, GB_QCTRL_RUN);
  expect_eq(env, env.csr_read(GB_REG_Q(3, GB_Q_STATUS)) & GB_QST_FETCH_ERROR, 0,
            "FETCH_ERROR after RUN");
  env.wait_records(n + 4);
  expect_eq(env, env.records.back().rec.status, gbm::ST_OK, "the descriptor fetched again");
}

const std::vector<TestDef>& long_tests();

const std::vector<TestDef>& uc_tests() {
  static const std::vector<TestDef> tests = [] {
    std::vector<TestDef> list = {
        {"top_uc4_abort", test_uc4_abort, false},
        {"top_uc4_abort_drain", test_uc4_abort_drain, false},
        {"top_uc4_abort_waiting", test_uc4_abort_waiting, false},
        {"top_uc4_abort_parked_load", test_uc4_abort_parked_load, false},
        {"top_uc4_abort_loading", test_uc4_abort_loading, false},
        {"top_abort_load_read", test_abort_load_read, false},
        {"top_uc5_slverr", test_uc5_slverr, false},
        {"top_uc5_decerr", test_uc5_decerr, true},
        {"top_uc5_region", test_uc5_region, true},
        {"top_uc5_write_desc", test_uc5_write_desc, false},
        {"top_corner_rescale_l1", test_corner_rescale_l1, true},
        {"top_corner_dnum1", test_corner_dnum1, true},
        {"top_corner_short_digit", test_corner_short_digit, true},
        {"top_corner_barrett_max", test_corner_barrett_max, true},
        {"top_corner_commit_race", test_corner_commit_race, true},
#if !GB_TB_KSR
        // The KSR build would repeat these jobs exactly, so only the KS build lists them
        {"top_ring_quick_14", test_ring_quick_14, false},
        {"top_ring_quick_15", test_ring_quick_15, false},
        {"top_ring_quick_16", test_ring_quick_16, false},
#endif
#if GB_TB_SPAD_ROWS >= 4864
        // Only the full scratchpad holds these ring degrees and levels
        {"top_uc1_13", test_uc1_13, true},
        {"top_ring_14", test_ring_14, true},
        {"top_ring_15", test_ring_15, true},
        {"top_ring_16", test_ring_16, true},
        {"top_ring_16_max", test_ring_16_max, true},
#endif
    };
    list.insert(list.end(), long_tests().begin(), long_tests().end());
    return list;
  }();
  return tests;
}

}  // namespace gbtb
