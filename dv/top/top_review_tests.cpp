// Top-level tests of the rotation run-ahead review
#include <algorithm>
#include <cstdio>
#include <random>

#include "top_util.h"

namespace gbtb {

namespace {


// A KS job that writes over its own c0
gbm::Desc in_place_desc(Env& env, const gbm::Image& img, int slot, int l, uint32_t tag,
                        std::mt19937_64& rng) {
  gbm::Desc d = ks_desc(env, img, slot, 0, l, true, false, tag, rng);
  d.dest = d.c0;
  return d;
}

uint64_t output_bytes(Env& env, const gbm::Desc& d) {
  const uint64_t out_limbs = d.rescale ? d.level : d.level + 1u;
  return 2 * out_limbs * gbm::limb_bytes(env.engine.image(d.slot).logn);
}

// Index of the record of (queue, index) among those seen, or -1
int find_record(Env& env, int q, uint32_t index) {
  for (size_t i = 0; i < env.records.size(); i++)
    if (env.records[i].rec.queue == q && env.records[i].rec.desc_index == index) return int(i);
  return -1;
}

// Cycles from an output's last write beat to its last write response, at most, under the
// memory model's latency
constexpr uint64_t kWriteSettle = 1000;

// Check the record of a job that may have been aborted: every field as the model gives,
// except that ABORTED replaces the status and ROTS_DONE counts the outputs written whole
// before the abort. `writes` watches each output of a ROT job, and `abort_at` is the cycle in
// which the abort was written.
void check_maybe_aborted(Env& env, int q, uint32_t index, const std::string& what,
                         const std::vector<size_t>& writes = {}, uint64_t abort_at = 0) {
  const int at = find_record(env, q, index);
  if (at < 0) {
    env.fail(what + ": no record");
    return;
  }
  const SeenRecord& s = env.records[at];
  const Expected& e = env.expected(q, index);
  const gbm::Desc& d = e.desc;
  gbm::Record want = e.rec;
  if (s.rec.status == gbm::ST_ABORTED) {
    want.status = gbm::ST_ABORTED;
    want.detail = 0;
    want.rots_done = s.rec.rots_done;
  }
  if (!(s.rec == want)) env.fail(what + ": expected " + want.str() + ", seen " + s.rec.str());
  if (s.start > s.end) env.fail(what + ": START after END");

  // Outputs: every output is exact after OK; after ABORTED those in ROTS_DONE must be, and
  // an output whose writes ended well before the abort must be counted
  const bool rot = d.opcode == gbm::OP_ROT;
  const int outputs = rot ? d.rots : 1;
  const int whole = s.rec.status == gbm::ST_OK ? outputs : s.rec.rots_done;
  const uint64_t bytes = output_bytes(env, d);
  for (int k = 0; k < outputs; k++) {
    const uint64_t a = d.dest + uint64_t(k) * (rot ? d.stride : 0);
    std::string why;
    const bool exact = env.compare_range(a, bytes, &why);
    if (k < whole && !exact)
      env.fail(what + ": output " + std::to_string(k) + " should be whole: " + why);
    if (!rot || k < whole || !exact || size_t(k) >= writes.size()) continue;
    const uint64_t last = env.ct.watch(writes[k]).last_cycle;
    std::printf("    %s: output %d is whole, its last write beat %lld cycles before the abort, "
                "and ROTS_DONE %u leaves it out\n",
                what.c_str(), k, (long long)abort_at - (long long)last, s.rec.rots_done);
    if (last + kWriteSettle < abort_at)
      env.fail(what + ": output " + std::to_string(k) + " was written whole " +
               std::to_string(abort_at - last) + " cycles before the abort, but ROTS_DONE is " +
               std::to_string(s.rec.rots_done));
  }
}

// Per-pass watches of a rotation job on both key ports and on its output
struct PassWatch {
  size_t request[2];
  size_t write;
};

std::vector<PassWatch> watch_passes(Env& env, const gbm::Image& img, const gbm::Desc& d) {
  const uint64_t lb = gbm::limb_bytes(img.logn);
  AxiSlave* keys[2] = {&env.key0, &env.key1};
  for (AxiSlave* k : keys) k->request_watches.clear();
  std::vector<PassWatch> passes;
  for (int r = 0; r < d.rots; r++) {
    const gbm::KeySetEntry& e = img.keyset[d.keyset + r];
    const uint64_t lo = e.b_base, hi = lo + uint64_t(e.dnum) * img.basis() * lb;
    PassWatch w;
    for (int p = 0; p < 2; p++) w.request[p] = keys[p]->add_request_watch(lo, hi);
    const uint64_t out = d.dest + uint64_t(r) * d.stride;
    w.write = env.ct.add_watch(out, out + output_bytes(env, d));
    passes.push_back(w);
  }
  return passes;
}

bool requested(Env& env, const PassWatch& w) {
  return env.key0.request_watches[w.request[0]].beats || env.key1.request_watches[w.request[1]].beats;
}

// Step until the key b fetch of pass r+2 has started while output r is still unwritten, or
// until output r's first write beat; return true for the first
bool wait_two_ahead(Env& env, const std::vector<PassWatch>& passes, int r, uint64_t limit) {
  const uint64_t start = env.cycle;
  while (!requested(env, passes[r + 2]) && !env.ct.watch(passes[r].write).beats) {
    if (env.cycle - start > limit) throw Timeout("the rotation job never reached pass " + std::to_string(r));
    env.step();
  }
  const bool two_ahead = !env.ct.watch(passes[r].write).beats;
  std::printf("  at cycle %llu: key set of pass %d %s requested, output %d %s\n",
              (unsigned long long)env.cycle, r + 2, requested(env, passes[r + 2]) ? "already" : "not yet",
              r, env.ct.watch(passes[r].write).beats ? "being written" : "not yet written");
  std::fflush(stdout);
  return two_ahead;
}

void expect_idle_queue(Env& env, int q, const char* what) {
  expect(env, step_until(env, [&] { return queue_state(env, q) == GB_QST_PAUSED; }, 200000, 50),
         std::string(what) + ": queue " + std::to_string(q) + " did not pause");
}

// Step until every queue in `queues` has a record for each index up to `last`
void wait_indices(Env& env, const std::vector<std::pair<int, uint32_t>>& jobs) {
  for (;;) {
    bool all = true;
    for (auto& j : jobs) all = all && find_record(env, j.first, j.second) >= 0;
    if (all) return;
    env.step();
  }
}

// The job that needs both regions back: N = 2^13, l+1 = 12, K = 12, dnum = 1 takes more than
// the scratchpad less the smallest ROT region of these tests
void run_whole_scratchpad_job(Env& env, const gbm::Image& big, int q, int slot, uint32_t tag,
                              std::mt19937_64& rng) {
  const int64_t big_lines = gbm::footprint_limbs(false, 11, 12, 12, 1) * 32;
  const int64_t rot_lines = gbm::footprint_limbs(true, 3, 2, 2, 8) * 16;
  const int64_t capacity = int64_t(gbm::kSpadGroups) * env.spad_rows;
  expect(env, big_lines <= capacity && big_lines + rot_lines > capacity,
         "the whole-scratchpad job would fit beside a leaked rotation region");
  size_t n = env.records.size();
  const uint64_t c = env.cycle;
  env.submit(q, ks_desc(env, big, slot, 0, 11, true, true, tag, rng));
  env.wait_records(n + 1);
  progress("whole-scratchpad job: status %llu, %llu cycles", env.records.back().rec.status,
           env.cycle - c);
}

// F-4: a ROT job and an in-place KS job hold the two contexts and both queues are aborted,
// the second abort a swept number of cycles after the first
void test_review_abort_pair_sweep(Env& env) {
  std::mt19937_64 rng(env.seed + 301);
  standard_setup(env, 7, 6);
  const int offsets = int(plusarg_u64(env, "offsets", 16));
  env.set_deadline(uint64_t(offsets) * 90000 + 600000);
  progress("building eight rotation key sets (N = 2^12, l = 3, K = 2, dnum = 2)");
  gbm::Image rot = rot_image(env, 12, 4, 2, 2, 3, galois_elements(12, 8), 311);
  load(env, 0, 0, rot, 0x300);
  progress("building a relinearization key (N = 2^12, l = 7, K = 4, dnum = 2)");
  gbm::Image relin = make_image(env, 12, 8, 4, {{2, 7}}, 312);
  load(env, 1, 1, relin, 0x301);
  progress("building the whole-scratchpad key (N = 2^13, l+1 = 12, K = 12, dnum = 1)");
  gbm::Image big = make_image(env, 13, 12, 12, {{1, 11}}, 313);
  load(env, 2, 2, big, 0x302);

  int both_aborted = 0, one_finished = 0;
  uint32_t tag = 0x310;
  for (int i = 0; i < offsets; i++) {
    // First abort 2,000 to 14,000 cycles after the ROT doorbell, the gap swept 0 to 150
    // cycles around the 75 of the original case, and the order alternated
    const uint64_t first_at = 2000 + (uint64_t(i) * 3571) % 12000;
    const uint64_t gap = (uint64_t(i) * 37 + 75) % 151;
    const uint64_t ks_lag = (uint64_t(i) % 3) * 700;
    const int first_q = (i % 2) ? 1 : 0;

    gbm::Desc rd = rot_desc(env, rot, 0, 0, 8, 3, true, tag++, rng);
    gbm::Desc kd = in_place_desc(env, relin, 1, 7, tag++, rng);
    std::vector<size_t> writes;
    for (int k = 0; k < rd.rots; k++)
      writes.push_back(env.ct.add_watch(rd.dest + k * rd.stride,
                                        rd.dest + k * rd.stride + output_bytes(env, rd)));
    const uint32_t ri = env.enqueue(0, rd);
    const uint32_t ki = env.enqueue(1, kd);
    env.expected(0, ri).check_fields = false;
    env.expected(1, ki).check_fields = false;
    const uint64_t bell = env.cycle;
    env.doorbell(0);
    while (env.cycle - bell < ks_lag) env.step();
    env.doorbell(1);
    while (env.cycle - bell < first_at) env.step();
    uint64_t abort_at[2];
    abort_at[first_q] = env.cycle;
    const uint64_t first_id = env.lite.push_write(GB_REG_Q(first_q, GB_Q_CTRL), GB_QCTRL_ABORT, 0xF, true);
    const uint64_t mark = env.cycle;
    while (env.cycle - mark < gap) env.step();
    abort_at[1 - first_q] = env.cycle;
    const uint64_t second_id = env.lite.push_write(GB_REG_Q(1 - first_q, GB_Q_CTRL), GB_QCTRL_ABORT, 0xF, true);
    while (!env.lite.done(first_id) || !env.lite.done(second_id)) env.step();
    env.lite.take(first_id);
    env.lite.take(second_id);

    wait_indices(env, {{0, ri}, {1, ki}});
    check_maybe_aborted(env, 0, ri, "ROT job of offset " + std::to_string(i), writes, abort_at[0]);
    check_maybe_aborted(env, 1, ki, "in-place KS job of offset " + std::to_string(i));
    const uint8_t rs = env.records[find_record(env, 0, ri)].rec.status;
    const uint8_t ks = env.records[find_record(env, 1, ki)].rec.status;
    if (rs == gbm::ST_ABORTED && ks == gbm::ST_ABORTED)
      both_aborted++;
    else
      one_finished++;
    std::printf("  offset %d: first abort on queue %d at %llu, second %llu cycles later, KS lag "
                "%llu; ROT %s ROTS_DONE %u, KS %s\n",
                i, first_q, (unsigned long long)first_at, (unsigned long long)gap,
                (unsigned long long)ks_lag, rs == gbm::ST_ABORTED ? "ABORTED" : "OK",
                env.records[find_record(env, 0, ri)].rec.rots_done,
                ks == gbm::ST_ABORTED ? "ABORTED" : "OK");
    std::fflush(stdout);

    // Both queues pause, every reference is back, and the queues run again
    expect_idle_queue(env, 0, "after the abort pair");
    expect_idle_queue(env, 1, "after the abort pair");
    expect_eq(env, slot_refs(env, 0), 0, "slot 0 references after the abort pair");
    expect_eq(env, slot_refs(env, 1), 0, "slot 1 references after the abort pair");
    env.queue_ctrl(0, GB_QCTRL_RUN);
    env.queue_ctrl(1, GB_QCTRL_RUN);

    // Every eighth offset and the last: a next job on each queue, then one that needs the
    // whole scratchpad
    if (i % 8 == 7 || i == offsets - 1) {
      size_t n = env.records.size();
      env.submit(0, rot_desc(env, rot, 0, 0, 2, 3, true, tag++, rng));
      env.submit(1, in_place_desc(env, relin, 1, 7, tag++, rng));
      env.wait_records(n + 2);
      run_whole_scratchpad_job(env, big, 2, 2, tag++, rng);
    }
    if (!env.ok()) break;
  }
  std::printf("  %d offsets run: %d with both jobs aborted, %d with one job finished first\n",
              both_aborted + one_finished, both_aborted, one_finished);
  expect(env, both_aborted > 0, "no offset aborted both jobs");
}

// Launches beside a rotation job whose key traffic runs two passes ahead: an in-place KS job,
// a KS job over its own input, R = 1 and R = 2 jobs, all on the other queues
void test_review_launch_ahead(Env& env) {
  std::mt19937_64 rng = start_test(env, 4 * kQuickBudget, 302);
  progress("building eight rotation key sets and a relinearization key");
  gbm::Image rot = rot_image(env, 12, 4, 2, 2, 3, galois_elements(12, 8), 321);
  load(env, 0, 0, rot, 0x320);
  gbm::Image relin = make_image(env, 12, 8, 4, {{2, 7}}, 322);
  load(env, 1, 1, relin, 0x321);

  gbm::Desc rd = rot_desc(env, rot, 0, 0, 8, 3, true, 0x322, rng);
  std::vector<PassWatch> passes = watch_passes(env, rot, rd);
  size_t n = env.records.size();
  env.submit(0, rd);
  const bool two_ahead = wait_two_ahead(env, passes, 1, 3 * kQuickBudget);
  std::printf("  launching beside the rotation job %s\n",
              two_ahead ? "with its key traffic two passes ahead" : "at output 1's first write");

  env.submit(1, in_place_desc(env, relin, 1, 7, 0x323, rng));
  gbm::Desc over_input = ks_desc(env, relin, 1, 0, 6, false, true, 0x324, rng);
  over_input.dest = over_input.input;
  env.submit(1, over_input);
  env.submit(2, rot_desc(env, rot, 0, 3, 1, 3, true, 0x325, rng));
  env.submit(3, rot_desc(env, rot, 0, 6, 2, 3, false, 0x326, rng));
  env.wait_records(n + 5);
  for (size_t i = n; i < env.records.size(); i++)
    progress("tag %#llx: status %llu ROTS_DONE %llu", env.records[i].rec.host_tag,
             env.records[i].rec.status, env.records[i].rec.rots_done);
  expect_eq(env, slot_refs(env, 0), 0, "slot 0 references at the end");
  expect_eq(env, slot_refs(env, 1), 0, "slot 1 references at the end");
}

// Reset while a rotation job's key traffic runs two passes ahead beside a KS job, an access in
// the first cycle after reset, then the same jobs exact
void test_review_reset_ahead(Env& env) {
  std::mt19937_64 rng = start_test(env, 4 * kQuickBudget, 303);
  progress("building eight rotation key sets and a relinearization key");
  gbm::Image rot = rot_image(env, 12, 4, 2, 2, 3, galois_elements(12, 8), 331);
  load(env, 0, 0, rot, 0x330);
  gbm::Image relin = make_image(env, 12, 8, 4, {{2, 7}}, 332);
  load(env, 1, 1, relin, 0x331);

  gbm::Desc rd = rot_desc(env, rot, 0, 0, 8, 3, true, 0x332, rng);
  std::vector<PassWatch> passes = watch_passes(env, rot, rd);
  env.enqueue_unchecked(0, rd);
  env.doorbell(0);
  env.enqueue_unchecked(1, in_place_desc(env, relin, 1, 7, 0x333, rng));
  env.doorbell(1);
  const bool two_ahead = wait_two_ahead(env, passes, 2, 3 * kQuickBudget);
  progress(two_ahead ? "reset with the key traffic two passes ahead, at cycle %llu"
                     : "reset at output 2's first write, at cycle %llu",
           env.cycle);
  expect(env, !env.key0.idle() || !env.key1.idle(), "no key read in flight at the reset");

  env.reset_assert(16);
  env.reset_release();
  uint64_t id = env.lite.push_read(GB_REG_Q(0, GB_Q_STATUS), true);
  while (!env.lite.done(id)) env.step();
  AxilMaster::Result r = env.lite.take(id);
  expect_eq(env, r.resp, GB_RESP_OKAY, "first read after the reset, response");
  expect_eq(env, r.data & GB_QST_STATE_MASK, GB_QST_PAUSED, "Q_STATUS after the reset");
  expect_eq(env, env.csr_read(GB_REG_S_PROD), 0, "S_PROD after the reset");
  expect_eq(env, slot_refs(env, 0), 0, "slot 0 references after the reset");
  env.step(2000);
  expect(env, env.ct.idle() && env.key0.idle() && env.key1.idle(),
         "AXI traffic without any job after the reset");

  // Reload both slots and run the same shapes again, exact
  env.engine.reset();
  env.forget_jobs();
  env.setup_status_ring(6);
  for (int q = 0; q < GB_NUM_QUEUES; q++) {
    env.setup_queue(q, 4);
    env.queue_ctrl(q, GB_QCTRL_RUN);
  }
  load(env, 0, 0, rot, 0x334);
  load(env, 1, 1, relin, 0x335);
  size_t n = env.records.size();
  env.submit(0, rot_desc(env, rot, 0, 0, 8, 3, true, 0x336, rng));
  env.submit(1, in_place_desc(env, relin, 1, 7, 0x337, rng));
  env.wait_records(n + 2);
  for (size_t i = n; i < env.records.size(); i++)
    progress("tag %#llx after the reset: status %llu ROTS_DONE %llu", env.records[i].rec.host_tag,
             env.records[i].rec.status, env.records[i].rec.rots_done);
}

// R = 2 at N = 2^12 with l+1 = 48 and K = 12: submit one job with key sets of the given dnum
// and check it against the model
void run_wide_rotation(Env& env, int slot, int dnum, uint64_t seed, uint32_t tag,
                       std::mt19937_64& rng) {
  const int logn = 12, nq = 48, np = 12, l = nq - 1, rots = 2;
  const int alpha = (l + 1 + dnum - 1) / dnum;
  const int64_t footprint = gbm::footprint_limbs(true, l, alpha, np, rots);
  const int64_t kept = int64_t(dnum) * (l + 1 + np) - (l + 1);
  const int64_t capacity = int64_t(gbm::kSpadGroups) * env.spad_rows / 16;
  const int64_t limit = footprint > capacity / 2 ? capacity : capacity / 2;
  const bool keeps = footprint + kept + 20 <= limit;
  std::printf("  dnum = %d: footprint %lld limbs, kept digits %lld more (%lld in all), "
              "scratchpad %lld limbs, digits %s\n",
              dnum, (long long)footprint, (long long)kept, (long long)(footprint + kept),
              (long long)capacity, keeps ? "kept" : "not kept, ModUp repeated");
  std::fflush(stdout);
  progress("building two rotation key sets (48 Q and 12 P primes)");
  gbm::Image img = rot_image(env, logn, nq, np, dnum, l, galois_elements(logn, rots), seed);
  load(env, 0, slot, img, tag);
  expect_eq(env, env.records.back().rec.status, gbm::ST_OK, "status of the image load");
  progress("running the model");
  gbm::Desc d = rot_desc(env, img, slot, 0, rots, l, true, tag + 1, rng);
  size_t n = env.records.size();
  const uint64_t c = env.cycle;
  env.submit(0, d);
  env.wait_records(n + 1);
  progress("R = 2: status %llu, ROTS_DONE %llu, %llu cycles", env.records.back().rec.status,
           env.records.back().rec.rots_done, env.cycle - c);
}

// Rotation jobs whose kept digits and rings take the region past 511 limbs on the full
// scratchpad, where the half rule allows 1,824 limbs at N = 2^12: dnum = 5 comes to 459 limbs
// of footprint and kept digits, and dnum = 6 to 515. The same job with dnum = 4 (403 limbs,
// 469 with the deepest ring choice) runs first.
[[maybe_unused]] void test_review_kept_offsets(Env& env) {
  std::mt19937_64 rng = start_test(env, 12000000, 304);
  run_wide_rotation(env, 0, 4, 341, 0x340, rng);
  run_wide_rotation(env, 1, 5, 342, 0x342, rng);
}

// The dnum = 5 job on the 4 MiB scratchpad, where it cannot keep its digits and repeats its
// ModUp on one pair
void test_review_wide_recompute(Env& env) {
  std::mt19937_64 rng = start_test(env, 8000000, 305);
  run_wide_rotation(env, 0, 5, 343, 0x350, rng);
}

// dnum = 6 on the 4 MiB scratchpad: a KS job at l+1 = 48 and K = 12, an R = 2 rotation job at
// l+1 = 12 and K = 4, then the rotation job at l+1 = 48 and K = 12, which cannot keep its
// digits. A failing assertion stops the simulator, so each job reports its checks at once.
void test_review_wide_dnum6(Env& env) {
  std::mt19937_64 rng = start_test(env, 8000000, 306);
  auto report = [&](const char* what) {
    std::printf("  %s: status %u, %s\n", what, env.records.back().rec.status,
                env.ok() ? "record and outputs as the model gives" : "FAILED, see below");
    for (const std::string& f : env.failures()) std::printf("    %s\n", f.c_str());
    std::fflush(stdout);
  };

  progress("building a key set with dnum = 6 (N = 2^12, 48 Q and 12 P primes)");
  gbm::Image img = make_image(env, 12, 48, 12, {{6, 47}}, 344);
  load(env, 0, 1, img, 0x360);
  size_t n = env.records.size();
  env.submit(0, ks_desc(env, img, 1, 0, 47, true, true, 0x361, rng));
  env.wait_records(n + 1);
  report("KS job, l+1 = 48, K = 12, dnum = 6");

  progress("building two rotation key sets with dnum = 6 (N = 2^12, 12 Q and 4 P primes)");
  gbm::Image small = rot_image(env, 12, 12, 4, 6, 11, galois_elements(12, 2), 346);
  load(env, 0, 2, small, 0x363);
  n = env.records.size();
  env.submit(0, rot_desc(env, small, 2, 0, 2, 11, true, 0x364, rng));
  env.wait_records(n + 1);
  report("ROT job, R = 2, l+1 = 12, K = 4, dnum = 6");

  run_wide_rotation(env, 0, 6, 345, 0x365, rng);
  report("ROT job, R = 2, l+1 = 48, K = 12, dnum = 6");
}

}  // namespace

const std::vector<TestDef>& review_tests() {
  static const std::vector<TestDef> tests = {
      {"top_review_abort_pair_sweep", test_review_abort_pair_sweep, true, true},
      {"top_review_launch_ahead", test_review_launch_ahead, true, true},
      {"top_review_reset_ahead", test_review_reset_ahead, true, true},
      {"top_review_wide_recompute", test_review_wide_recompute, true, true},
      {"top_review_wide_dnum6", test_review_wide_dnum6, true, true},
#if GB_TB_SPAD_ROWS >= 4864
      {"top_review_kept_offsets", test_review_kept_offsets, true, true},
#endif
  };
  return tests;
}

}  // namespace gbtb
