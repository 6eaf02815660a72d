// Goby-FHE model engine
#include <algorithm>

#include "gb_model.h"

namespace gbm {

namespace {

uint32_t mem_detail(uint8_t resp, int port) {
  return uint32_t(resp & 0x3) | (uint32_t(port & 0x3) << 2);
}

bool is_error(uint8_t resp) { return resp == RESP_SLVERR || resp == RESP_DECERR; }

bool ranges_overlap(uint64_t a, uint64_t a_len, uint64_t b, uint64_t b_len) {
  unsigned __int128 a_end = (unsigned __int128)a + a_len;
  unsigned __int128 b_end = (unsigned __int128)b + b_len;
  return a < b_end && b < a_end;
}

// Limb reads of a job, in the order the model checks them
struct Fetch {
  int port;
  uint64_t addr;
};

}  // namespace

Engine::Engine(bool ksr, int spad_rows) : ksr_(ksr), spad_rows_(spad_rows) {}

void Engine::reset() {
  for (Slot& s : slot_) {
    s.valid = false;
    s.active = 0;
    s.generation = 0;
  }
}

Record Engine::param_load(Memory& mem, int queue, int slot, uint64_t image_addr,
                          const ErrorOracle& oracle) {
  Record rec;
  rec.queue = uint8_t(queue);
  rec.slot = uint8_t(slot);
  rec.opcode = OP_PARAM_LOAD;
  Slot& s = slot_[slot];
  rec.generation = s.generation;

  uint64_t addr = image_addr & kAddrMask;
  uint8_t resp = oracle.read_resp(PORT_CT, addr, kImgBytes);
  if (is_error(resp)) {
    rec.status = ST_PARAM_READ;
    rec.detail = mem_detail(resp, PORT_CT);
    return rec;
  }

  std::vector<uint8_t> bytes = mem.read(addr, kImgBytes);
  ImageCheck check = check_image(bytes.data());
  if (check.status != ST_OK) {
    rec.status = check.status;
    rec.detail = check.detail;
    return rec;
  }

  // Commit into the inactive image
  int target = 1 - s.active;
  s.image[target] = Image::decode(bytes.data());
  s.active = target;
  s.valid = true;
  s.generation++;
  rec.generation = s.generation;
  return rec;
}

uint8_t Engine::launch_check(const Desc& d) const {
  if (d.opcode != OP_KS && d.opcode != OP_ROT && d.opcode != OP_PARAM_LOAD) {
    return ST_BAD_OPCODE;
  }
  const bool rot = d.opcode == OP_ROT;
  if (rot && !ksr_) return ST_UNSUPPORTED;
  if (!slot_[d.slot].valid) return ST_BAD_SLOT;

  const Image& img = image(d.slot);
  const KeySetEntry& ks = img.keyset[d.keyset];
  if (ks.dnum == 0) return ST_BAD_KEYSET;
  if (rot && (d.rots < 1 || d.rots > kRotMax || d.keyset + d.rots > kKeySets)) {
    return ST_BAD_ROTS;
  }

  const int l = d.level;
  if (l > img.level_max() || l > ks.lmax || (l == 0 && d.rescale)) return ST_BAD_LEVEL;

  Digits job = digit_partition(l, ks.dnum);
  Digits key = digit_partition(ks.lmax, ks.dnum);
  if (job.alpha != key.alpha) return ST_BAD_PARTITION;
  if (rot) {
    for (int r = 1; r < d.rots; r++) {
      const KeySetEntry& other = img.keyset[d.keyset + r];
      if (other.dnum != ks.dnum || other.lmax != ks.lmax) return ST_BAD_PARTITION;
    }
  }

  const uint64_t lb = limb_bytes(img.logn);
  const int out_limbs = d.rescale ? l : l + 1;
  if (rot && d.rots > 1) {
    const uint64_t in_len = uint64_t(l + 1) * lb;
    const uint64_t out_len = 2 * uint64_t(out_limbs) * lb;
    const uint64_t input = d.input & kAddrMask;
    const uint64_t c0 = d.c0 & kAddrMask;
    for (int r = 0; r < d.rots; r++) {
      uint64_t out = (d.dest & kAddrMask) + uint64_t(r) * (d.stride & kAddrMask);
      if (ranges_overlap(out, out_len, input, in_len) || ranges_overlap(out, out_len, c0, in_len)) {
        return ST_OVERLAP;
      }
    }
  }

  if (too_large(rot, l, job.alpha, img.np, d.rots, img.logn, spad_rows_)) return ST_TOO_LARGE;
  return ST_OK;
}

Record Engine::run_job(Memory& mem, const uint8_t desc[64], int queue, uint32_t desc_index,
                       const ErrorOracle& oracle) {
  Desc d = Desc::decode(desc);
  Record rec;
  rec.queue = uint8_t(queue);
  rec.slot = d.slot;
  rec.opcode = d.opcode;
  rec.host_tag = d.host_tag;
  rec.desc_index = desc_index;

  if (d.opcode == OP_PARAM_LOAD) {
    Record load = param_load(mem, queue, d.slot, d.input, oracle);
    load.host_tag = d.host_tag;
    load.desc_index = desc_index;
    return load;
  }

  rec.status = launch_check(d);
  if (rec.status != ST_BAD_OPCODE && rec.status != ST_UNSUPPORTED &&
      rec.status != ST_BAD_SLOT) {
    rec.generation = slot_[d.slot].generation;
  }
  if (rec.status != ST_OK) return rec;
  return run_switch(mem, d, rec, oracle);
}

Record Engine::run_switch(Memory& mem, const Desc& d, Record rec, const ErrorOracle& oracle) {
  const Image& img = image(d.slot);
  const bool rot = d.opcode == OP_ROT;
  const int logn = img.logn;
  const int l = d.level;
  const uint64_t lb = limb_bytes(logn);
  const KeySetEntry& first = img.keyset[d.keyset];
  const Digits digits = digit_partition(l, first.dnum);
  const std::vector<int> basis = ext_basis(img, l);
  const int rotations = rot ? d.rots : 1;
  const bool add_c1 = !rot && d.add_c1;
  const int out_limbs = d.rescale ? l : l + 1;

  const uint64_t input = d.input & kAddrMask;
  const uint64_t c0_addr = d.c0 & kAddrMask;
  const uint64_t c1_addr = d.c1 & kAddrMask;
  const uint64_t dest = d.dest & kAddrMask;
  const uint64_t stride = d.stride & kAddrMask;

  // Check ciphertext reads
  std::vector<Fetch> ct_reads;
  for (int i = 0; i <= l; i++) ct_reads.push_back({PORT_CT, input + i * lb});
  for (int i = 0; i <= l; i++) ct_reads.push_back({PORT_CT, c0_addr + i * lb});
  if (add_c1) {
    for (int i = 0; i <= l; i++) ct_reads.push_back({PORT_CT, c1_addr + i * lb});
  }
  for (const Fetch& f : ct_reads) {
    uint8_t resp = oracle.read_resp(f.port, f.addr, lb);
    if (is_error(resp)) {
      rec.status = ST_MEM_ERROR;
      rec.detail = mem_detail(resp, f.port);
      return rec;
    }
  }

  const Poly x = mem.load_poly(input, logn, l + 1);
  const Poly c0 = mem.load_poly(c0_addr, logn, l + 1);
  const Poly c1 = add_c1 ? mem.load_poly(c1_addr, logn, l + 1) : Poly();

  // Extend every digit once
  std::vector<Poly> ext(digits.beta);
  for (int j = 0; j < digits.beta; j++) ext[j] = modup_digit(img, l, first.dnum, j, x);

  for (int r = 0; r < rotations; r++) {
    const int set = d.keyset + r;
    const KeySetEntry& ks = img.keyset[set];
    const uint64_t b_base = ks.b_base & kAddrMask;

    // Check this rotation's key reads
    for (int j = 0; j < digits.beta; j++) {
      for (int m : basis) {
        uint64_t addr = b_base + (uint64_t(j) * img.basis() + m) * lb;
        uint8_t resp = oracle.read_resp(PORT_KEY0, addr, lb);
        if (is_error(resp)) {
          rec.status = ST_MEM_ERROR;
          rec.detail = mem_detail(resp, PORT_KEY0);
          rec.rots_done = uint8_t(rot ? r : 0);
          return rec;
        }
      }
    }

    // Accumulate the key inner product over the digits
    Poly acc0;
    Poly acc1;
    for (int j = 0; j < digits.beta; j++) {
      Poly key_b;
      Poly key_a;
      Poly digit;
      for (size_t pos = 0; pos < basis.size(); pos++) {
        int m = basis[pos];
        key_b.push_back(mem.load_limb(b_base + (uint64_t(j) * img.basis() + m) * lb, logn));
        key_a.push_back(expand_key_a(img.prime[m].seed, set, j, img.q(m), logn));
        digit.push_back(rot ? automorphism_ntt(ext[j][pos], logn, ks.galois) : ext[j][pos]);
      }
      key_inner_product(img, l, digit, key_b, key_a, acc0, acc1);
    }

    // Divide by P and add the c terms
    Poly c0_term = c0;
    if (rot) {
      for (Limb& limb : c0_term) limb = automorphism_ntt(limb, logn, ks.galois);
    }
    Poly out0 = moddown(img, l, acc0, &c0_term, d.rescale);
    Poly out1 = moddown(img, l, acc1, add_c1 ? &c1 : nullptr, d.rescale);

    // Write back c0' and c1'
    const uint64_t out_base = dest + uint64_t(r) * stride;
    uint8_t write_fail = RESP_OKAY;
    for (int i = 0; i < out_limbs; i++) {
      const uint64_t addr0 = out_base + uint64_t(i) * lb;
      const uint64_t addr1 = out_base + uint64_t(out_limbs + i) * lb;
      uint8_t resp0 = oracle.write_resp(addr0, lb);
      uint8_t resp1 = oracle.write_resp(addr1, lb);
      if (!is_error(resp0)) mem.store_limb(addr0, out0[i]);
      if (!is_error(resp1)) mem.store_limb(addr1, out1[i]);
      if (write_fail == RESP_OKAY && is_error(resp0)) write_fail = resp0;
      if (write_fail == RESP_OKAY && is_error(resp1)) write_fail = resp1;
    }
    if (write_fail != RESP_OKAY) {
      rec.status = ST_WRITE_ERROR;
      rec.detail = mem_detail(write_fail, PORT_CT);
      rec.rots_done = uint8_t(rot ? r : 0);
      return rec;
    }
  }
  rec.rots_done = uint8_t(rot ? rotations : 0);
  return rec;
}

}  // namespace gbm
