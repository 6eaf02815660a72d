// Top-level tests of rotation jobs
#include <random>

#include "top_util.h"

namespace gbtb {

namespace {

// Hoisted rotations and the overlap rule (KSR build)
void test_rot(Env& env) {
  env.set_deadline(kQuickBudget);
  std::mt19937_64 rng(env.seed + 11);
  standard_setup(env);
  std::vector<KeyDef> keys = {{2, 3}, {2, 3}, {2, 3}};
  gbm::Image img = make_image(env, 12, 4, 2, keys, 91, false);
  img.keyset[0].galois = 5;
  img.keyset[1].galois = 25;
  img.keyset[2].galois = 2 * img.n() - 1;
  gbm::Rng krng(91);
  gbm::IntPoly s = krng.ternary(img.n(), gbm::kSecretWeight);
  for (int k = 0; k < 3; k++) {
    gbm::store_keyset(env.model_mem, img, k, s, gbm::automorphism_coeff(s, img.keyset[k].galois),
                      krng);
    env.sync_to_design(img.keyset[k].b_base, 2ull * img.basis() * gbm::limb_bytes(img.logn));
  }
  load(env, 0, 0, img, 0xC0);

  uint64_t lb = gbm::limb_bytes(img.logn);
  auto rot = [&](int rots, bool rescale, uint32_t tag) {
    gbm::Desc d = ks_desc(env, img, 0, 0, 3, rescale, false, tag, rng);
    d.opcode = gbm::OP_ROT;
    d.rots = uint8_t(rots);
    d.stride = (8 * lb + 0xFFF) & ~0xFFFull;
    d.dest = env.alloc(d.stride * rots);
    env.host_write(d.dest, std::vector<uint8_t>(d.stride * rots, 0x5A));
    return d;
  };
  size_t n = env.records.size();
  env.submit(0, rot(3, true, 0xC1));
  env.submit(0, rot(1, false, 0xC2));
  gbm::Desc in_place = rot(1, true, 0xC3);
  in_place.dest = in_place.c0;
  env.submit(0, in_place);
  gbm::Desc overlap = rot(2, true, 0xC4);
  overlap.dest = overlap.c0;
  env.submit(0, overlap);
  env.wait_records(n + 4);
  expect_eq(env, env.records[n + 3].rec.status, gbm::ST_OVERLAP, "R = 2 with DEST on c0");
}

}  // namespace

const std::vector<TestDef>& rot_tests() {
  static const std::vector<TestDef> tests = {
      {"top_rot", test_rot, false, true},
  };
  return tests;
}

}  // namespace gbtb
