// Goby-FHE model memory and formats
#include <cstdio>
#include <cstring>
#include <sstream>
#include <stdexcept>

#include "gb_model.h"

namespace gbm {

using u128 = unsigned __int128;

uint64_t limb_bytes(int logn) { return (uint64_t(1) << logn) * 9 / 2; }

// Little-endian field access
static uint64_t get_le(const uint8_t* p, int bytes) {
  uint64_t v = 0;
  for (int i = 0; i < bytes; i++) v |= uint64_t(p[i]) << (8 * i);
  return v;
}

static void put_le(uint8_t* p, uint64_t v, int bytes) {
  for (int i = 0; i < bytes; i++) p[i] = uint8_t(v >> (8 * i));
}

// Packing, 128 coefficients per 576 bytes
void pack_limb(const Limb& limb, uint8_t* out) {
  std::memset(out, 0, limb.size() * 9 / 2);
  for (size_t c = 0; c < limb.size(); c++) {
    uint64_t bit = 36 * uint64_t(c);
    u128 v = u128(limb[c] & kCoefMask) << (bit % 8);
    uint8_t* p = out + bit / 8;
    for (int b = 0; b < 6 && v != 0; b++) {
      p[b] |= uint8_t(v);
      v >>= 8;
    }
  }
}

Limb unpack_limb(const uint8_t* in, int logn) {
  const size_t n = size_t(1) << logn;
  const size_t bytes = n * 9 / 2;
  Limb limb(n);
  for (size_t c = 0; c < n; c++) {
    uint64_t bit = 36 * uint64_t(c);
    const uint8_t* p = in + bit / 8;
    u128 v = 0;
    for (size_t b = 0; b < 6 && bit / 8 + b < bytes; b++) v |= u128(p[b]) << (8 * b);
    limb[c] = uint64_t(v >> (bit % 8)) & kCoefMask;
  }
  return limb;
}

// Sparse memory
void Memory::write(uint64_t addr, const uint8_t* data, size_t len) {
  while (len > 0) {
    uint64_t page = addr >> kPageBits;
    uint64_t offset = addr & (kPageSize - 1);
    size_t chunk = std::min<uint64_t>(len, kPageSize - offset);
    std::vector<uint8_t>& bytes = pages_[page];
    if (bytes.empty()) bytes.assign(kPageSize, 0);
    std::memcpy(bytes.data() + offset, data, chunk);
    addr += chunk;
    data += chunk;
    len -= chunk;
  }
}

void Memory::read(uint64_t addr, uint8_t* data, size_t len) const {
  while (len > 0) {
    uint64_t page = addr >> kPageBits;
    uint64_t offset = addr & (kPageSize - 1);
    size_t chunk = std::min<uint64_t>(len, kPageSize - offset);
    auto it = pages_.find(page);
    if (it == pages_.end()) {
      std::memset(data, 0, chunk);
    } else {
      std::memcpy(data, it->second.data() + offset, chunk);
    }
    addr += chunk;
    data += chunk;
    len -= chunk;
  }
}

std::vector<uint8_t> Memory::read(uint64_t addr, size_t len) const {
  std::vector<uint8_t> out(len);
  read(addr, out.data(), len);
  return out;
}

void Memory::write(uint64_t addr, const std::vector<uint8_t>& data) {
  write(addr, data.data(), data.size());
}

void Memory::store_limb(uint64_t addr, const Limb& limb) {
  std::vector<uint8_t> bytes(limb.size() * 9 / 2);
  pack_limb(limb, bytes.data());
  write(addr, bytes);
}

Limb Memory::load_limb(uint64_t addr, int logn) const {
  std::vector<uint8_t> bytes = read(addr, limb_bytes(logn));
  return unpack_limb(bytes.data(), logn);
}

void Memory::store_poly(uint64_t addr, const Poly& poly) {
  for (size_t i = 0; i < poly.size(); i++) {
    store_limb(addr + i * poly[i].size() * 9 / 2, poly[i]);
  }
}

Poly Memory::load_poly(uint64_t addr, int logn, int limbs) const {
  Poly poly;
  for (int i = 0; i < limbs; i++) poly.push_back(load_limb(addr + i * limb_bytes(logn), logn));
  return poly;
}

bool Memory::load_segments(const std::string& path) {
  FILE* f = std::fopen(path.c_str(), "rb");
  if (f == nullptr) return false;
  uint8_t header[16];
  bool ok = true;
  while (true) {
    size_t got = std::fread(header, 1, 16, f);
    if (got == 0) break;
    if (got != 16) {
      ok = false;
      break;
    }
    uint64_t addr = get_le(header, 8);
    uint64_t len = get_le(header + 8, 8);
    std::vector<uint8_t> data(len);
    if (std::fread(data.data(), 1, len, f) != len) {
      ok = false;
      break;
    }
    write(addr, data);
  }
  std::fclose(f);
  return ok;
}

bool Memory::save_segments(const std::string& path,
                           const std::vector<std::pair<uint64_t, uint64_t>>& ranges) const {
  FILE* f = std::fopen(path.c_str(), "wb");
  if (f == nullptr) return false;
  bool ok = true;
  for (const auto& range : ranges) {
    uint8_t header[16];
    put_le(header, range.first, 8);
    put_le(header + 8, range.second, 8);
    std::vector<uint8_t> data = read(range.first, range.second);
    ok = ok && std::fwrite(header, 1, 16, f) == 16;
    ok = ok && std::fwrite(data.data(), 1, data.size(), f) == data.size();
  }
  std::fclose(f);
  return ok;
}

void Memory::clear() { pages_.clear(); }

// Descriptor
Desc Desc::decode(const uint8_t b[64]) {
  Desc d;
  d.opcode = b[0];
  d.slot = b[1] & 0x7;
  d.keyset = b[2] & 0xF;
  d.rots = b[2] >> 4;
  d.level = b[3] & 0x3F;
  d.rescale = (b[4] >> 0) & 1;
  d.add_c1 = (b[4] >> 1) & 1;
  d.fence = (b[4] >> 2) & 1;
  d.irq = (b[4] >> 3) & 1;
  d.input = get_le(b + 8, 8);
  d.c0 = get_le(b + 16, 8);
  d.c1 = get_le(b + 24, 8);
  d.dest = get_le(b + 32, 8);
  d.stride = get_le(b + 40, 8);
  d.host_tag = uint32_t(get_le(b + 48, 4));
  return d;
}

void Desc::encode(uint8_t b[64]) const {
  std::memset(b, 0, 64);
  b[0] = opcode;
  b[1] = slot & 0x7;
  b[2] = uint8_t((keyset & 0xF) | ((rots & 0xF) << 4));
  b[3] = level & 0x3F;
  b[4] = uint8_t((rescale ? 1 : 0) | (add_c1 ? 2 : 0) | (fence ? 4 : 0) | (irq ? 8 : 0));
  put_le(b + 8, input, 8);
  put_le(b + 16, c0, 8);
  put_le(b + 24, c1, 8);
  put_le(b + 32, dest, 8);
  put_le(b + 40, stride, 8);
  put_le(b + 48, host_tag, 4);
}

// Status record
void Record::encode(uint8_t b[64]) const {
  std::memset(b, 0, 64);
  b[0] = status;
  b[1] = uint8_t((queue & 0x3) | ((slot & 0x7) << 2));
  b[2] = opcode;
  b[3] = rots_done & 0xF;
  put_le(b + 4, host_tag, 4);
  put_le(b + 8, generation, 4);
  put_le(b + 12, detail, 4);
  put_le(b + 32, desc_index, 4);
}

Record Record::decode(const uint8_t b[64]) {
  Record r;
  r.status = b[0];
  r.queue = b[1] & 0x3;
  r.slot = (b[1] >> 2) & 0x7;
  r.opcode = b[2];
  r.rots_done = b[3] & 0xF;
  r.host_tag = uint32_t(get_le(b + 4, 4));
  r.generation = uint32_t(get_le(b + 8, 4));
  r.detail = uint32_t(get_le(b + 12, 4));
  r.desc_index = uint32_t(get_le(b + 32, 4));
  return r;
}

std::string Record::str() const {
  std::ostringstream s;
  s << "status=" << int(status) << " queue=" << int(queue) << " slot=" << int(slot)
    << " opcode=" << int(opcode) << " rots_done=" << int(rots_done) << " host_tag=" << host_tag
    << " gen=" << generation << " detail=" << detail << " desc_index=" << desc_index;
  return s.str();
}

bool Record::operator==(const Record& o) const {
  return status == o.status && queue == o.queue && slot == o.slot && opcode == o.opcode &&
         rots_done == o.rots_done && host_tag == o.host_tag && generation == o.generation &&
         detail == o.detail && desc_index == o.desc_index;
}

// Error oracles
uint8_t ErrorOracle::read_resp(int, uint64_t, uint64_t) const { return RESP_OKAY; }
uint8_t ErrorOracle::write_resp(uint64_t, uint64_t) const { return RESP_OKAY; }

static uint8_t worse(uint8_t a, uint8_t b) {
  auto rank = [](uint8_t r) { return r == RESP_DECERR ? 2 : r == RESP_SLVERR ? 1 : 0; };
  return rank(b) > rank(a) ? b : a;
}

static bool is_key_port(int port) { return port == PORT_KEY0 || port == PORT_KEY1; }

void ErrorMap::add_read(int port, uint64_t addr, uint64_t len, uint8_t resp) {
  entries_.push_back({false, port, addr, len, resp});
}

void ErrorMap::add_write(uint64_t addr, uint64_t len, uint8_t resp) {
  entries_.push_back({true, PORT_CT, addr, len, resp});
}

uint8_t ErrorMap::read_resp(int port, uint64_t addr, uint64_t len) const {
  uint8_t r = RESP_OKAY;
  for (const Entry& e : entries_) {
    bool port_match = e.port == port || (is_key_port(e.port) && is_key_port(port));
    if (!e.write && port_match && e.addr < addr + len && addr < e.addr + e.len) {
      r = worse(r, e.resp);
    }
  }
  return r;
}

uint8_t ErrorMap::write_resp(uint64_t addr, uint64_t len) const {
  uint8_t r = RESP_OKAY;
  for (const Entry& e : entries_) {
    if (e.write && e.addr < addr + len && addr < e.addr + e.len) r = worse(r, e.resp);
  }
  return r;
}

void ErrorMap::clear() { entries_.clear(); }

// Parameter image
Image Image::decode(const uint8_t* b) {
  Image img;
  img.magic = uint32_t(get_le(b, 4));
  img.version = b[4];
  img.logn = b[5];
  img.nq = b[6];
  img.np = b[7];
  for (int m = 0; m < kBasisMax; m++) {
    const uint8_t* p = b + (kImgPrimeBeat0 + m) * kBeatBytes;
    img.prime[m].q = get_le(p, 8);
    img.prime[m].mu = get_le(p + 8, 8);
    img.prime[m].psi = get_le(p + 16, 8);
    img.prime[m].psi_inv = get_le(p + 24, 8);
    std::memcpy(img.prime[m].seed.data(), p + 32, 32);
  }
  for (int e = 0; e < kBasisMax * kBasisMax; e++) {
    img.table[e] = get_le(b + kImgTableBeat0 * kBeatBytes + 8 * e, 8);
  }
  for (int s = 0; s < kKeySets; s++) {
    const uint8_t* p = b + kImgKeydirBeat0 * kBeatBytes + 32 * s;
    img.keyset[s].dnum = p[0];
    img.keyset[s].lmax = p[1];
    img.keyset[s].galois = uint32_t(get_le(p + 4, 4));
    img.keyset[s].b_base = get_le(p + 8, 8);
  }
  return img;
}

std::vector<uint8_t> Image::encode() const {
  std::vector<uint8_t> b(kImgBytes, 0);
  put_le(b.data(), magic, 4);
  b[4] = version;
  b[5] = logn;
  b[6] = nq;
  b[7] = np;
  for (int m = 0; m < kBasisMax; m++) {
    uint8_t* p = b.data() + (kImgPrimeBeat0 + m) * kBeatBytes;
    put_le(p, prime[m].q, 8);
    put_le(p + 8, prime[m].mu, 8);
    put_le(p + 16, prime[m].psi, 8);
    put_le(p + 24, prime[m].psi_inv, 8);
    std::memcpy(p + 32, prime[m].seed.data(), 32);
  }
  for (int e = 0; e < kBasisMax * kBasisMax; e++) {
    put_le(b.data() + kImgTableBeat0 * kBeatBytes + 8 * e, table[e], 8);
  }
  for (int s = 0; s < kKeySets; s++) {
    uint8_t* p = b.data() + kImgKeydirBeat0 * kBeatBytes + 32 * s;
    p[0] = keyset[s].dnum;
    p[1] = keyset[s].lmax;
    put_le(p + 4, keyset[s].galois, 4);
    put_le(p + 8, keyset[s].b_base, 8);
  }
  put_le(b.data() + kImgCrcOffset, crc32(b.data(), kImgCrcOffset), 4);
  return b;
}

// Legality checks in code order, so the first failure is the lowest code
static uint8_t legality(const Image& img) {
  if (img.magic != kImgMagic || img.version != kImgVersion) return ILL_MAGIC;
  if (img.logn < kLogNMin || img.logn > kLogNMax) return ILL_LOGN;
  if (img.nq < 1 || img.nq > kQMax || img.np < 1 || img.np > kPMax) return ILL_COUNTS;

  const int basis = img.basis();
  const uint64_t n = uint64_t(1) << img.logn;
  for (int m = 0; m < basis; m++) {
    uint64_t q = img.q(m);
    if (q <= (uint64_t(1) << 35) || q >= (uint64_t(1) << 36)) return ILL_Q_RANGE;
  }
  for (int m = 0; m < basis; m++) {
    if ((img.q(m) - 1) % (2 * n) != 0) return ILL_Q_MOD;
  }
  for (int m = 0; m < basis; m++) {
    if (img.prime[m].mu != barrett_mu(img.q(m))) return ILL_BARRETT;
  }
  for (int m = 0; m < basis; m++) {
    const PrimeRec& p = img.prime[m];
    if (p.psi >= p.q || pow_mod(p.psi, n, p.q) != p.q - 1) return ILL_PSI;
  }
  for (int m = 0; m < basis; m++) {
    const PrimeRec& p = img.prime[m];
    if (p.psi_inv >= p.q || mul_mod(p.psi, p.psi_inv, p.q) != 1) return ILL_PSI_INV;
  }
  for (int k = 0; k < basis; k++) {
    for (int t = 0; t < basis; t++) {
      if (k == t) continue;
      uint64_t e = img.inv(k, t);
      if (e >= img.q(t) || mul_mod(e, img.q(k), img.q(t)) != 1) return ILL_TABLE;
    }
  }
  for (int s = 0; s < kKeySets; s++) {
    const KeySetEntry& ks = img.keyset[s];
    if (ks.dnum == 0) continue;
    int alpha = (ks.lmax + 1 + ks.dnum - 1) / ks.dnum;
    if (ks.dnum > kDnumMax || ks.lmax > img.level_max() || alpha > img.np ||
        (ks.galois & 1) == 0 || ks.galois >= 2 * n) {
      return ILL_KEYDIR;
    }
  }
  return ILL_NONE;
}

ImageCheck check_image(const uint8_t* bytes) {
  ImageCheck result;
  uint32_t stored = uint32_t(get_le(bytes + kImgCrcOffset, 4));
  if (crc32(bytes, kImgCrcOffset) != stored) {
    result.status = ST_PARAM_CRC;
    return result;
  }
  uint8_t code = legality(Image::decode(bytes));
  if (code != ILL_NONE) {
    result.status = ST_PARAM_ILLEGAL;
    result.detail = code;
  }
  return result;
}

}  // namespace gbm
